module btm_modif_pulse
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 2
) (
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic [    PhaseW-1:0] mod_phase_i,
    input  logic                  period_parity_i,
    input  logic                  mark_enable_i,
    input  logic [          15:0] reset_width_i,
    // pulse requests from the host and from the detector
    input  logic                  host_valid_i,
    input  logic [   StreamW-1:0] host_stream_i,
    input  logic                  auto_valid_i,
    input  logic [   StreamW-1:0] auto_stream_i,
    // pulsed marks, read and cleared by the detector
    input  logic                  mark_clear_i,
    input  logic                  mark_read_i,
    input  logic [   StreamW-1:0] mark_stream_i,
    input  logic                  mark_parity_i,
    output logic                  mark_o,
    output logic [NumStreams-1:0] mod_rst_o
);

  localparam int unsigned SlotW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam logic [SlotW-1:0] LastIndex = SlotW'(NumStreams - 1);

  logic [NumStreams-1:0] pending_q;
  logic [NumStreams-1:0] mark_q        [2];

  // visit pipeline, one stream per cycle from phase 0
  logic                  sweep_q;
  logic [     SlotW-1:0] sweep_index_q;
  logic                  parity_q;
  logic                  marking_q;
  logic                  visit_v1_q;
  logic                  visit_v2_q;
  logic                  visit_v3_q;
  logic [     SlotW-1:0] index_v1_q;
  logic [     SlotW-1:0] index_v2_q;
  logic [     SlotW-1:0] index_v3_q;
  logic                  pending_v2_q;
  logic                  active_v2_q;
  logic [          15:0] count_v2;
  logic                  active_v3_q;
  logic                  mark_v3_q;
  logic [          15:0] count_v3_q;
  logic                  pending_v1;
  logic                  active_v1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b0;
      sweep_index_q <= '0;
      parity_q      <= 1'b0;
      marking_q     <= 1'b0;
    end else if (mod_phase_i == '0) begin
      sweep_q       <= 1'b1;
      sweep_index_q <= '0;
      parity_q      <= period_parity_i;
      marking_q     <= mark_enable_i;
    end else if (sweep_q) begin
      sweep_q       <= (sweep_index_q != LastIndex);
      sweep_index_q <= sweep_index_q + 1'b1;
    end
  end

  btm_ram_1r1w #(
      .Depth(NumStreams),
      .Width(16)
  ) u_count (
      .clk      (clk),
      .wr_en_i  (visit_v3_q),
      .wr_addr_i(index_v3_q),
      .wr_data_i(count_v3_q),
      .rd_en_i  (sweep_q),
      .rd_addr_i(sweep_index_q),
      .rd_data_o(count_v2)
  );

  assign pending_v1 = pending_q[index_v1_q];
  assign active_v1  = mod_rst_o[index_v1_q];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_v1_q   <= 1'b0;
      visit_v2_q   <= 1'b0;
      visit_v3_q   <= 1'b0;
      index_v1_q   <= '0;
      index_v2_q   <= '0;
      index_v3_q   <= '0;
      pending_v2_q <= 1'b0;
      active_v2_q  <= 1'b0;
      active_v3_q  <= 1'b0;
      mark_v3_q    <= 1'b0;
      count_v3_q   <= '0;
    end else begin
      visit_v1_q <= sweep_q;
      visit_v2_q <= visit_v1_q;
      visit_v3_q <= visit_v2_q;
      index_v1_q <= sweep_index_q;
      index_v2_q <= index_v1_q;
      index_v3_q <= index_v2_q;
      if (visit_v1_q) begin
        pending_v2_q <= pending_v1;
        active_v2_q  <= active_v1;
      end
      if (visit_v2_q) begin
        if (pending_v2_q) begin
          count_v3_q  <= reset_width_i;
          active_v3_q <= (reset_width_i != '0);
        end else if (active_v2_q) begin
          count_v3_q  <= count_v2 - 1'b1;
          active_v3_q <= (count_v2 != 16'd1);
        end else begin
          count_v3_q  <= count_v2;
          active_v3_q <= 1'b0;
        end
        mark_v3_q <= active_v2_q || (pending_v2_q && (reset_width_i != '0));
      end
    end
  end

  // a request is kept when it arrives in the cycle its stream is sampled
  logic [NumStreams-1:0] host_mask;
  logic [NumStreams-1:0] auto_mask;
  logic [NumStreams-1:0] visit_v1_mask;
  logic [NumStreams-1:0] set_mask;
  logic [NumStreams-1:0] read_mask;

  assign host_mask = (host_valid_i && ({1'b0, host_stream_i} < (StreamW + 1)'(NumStreams))) ?
      (NumStreams'(1) << host_stream_i) : '0;
  assign auto_mask = auto_valid_i ? (NumStreams'(1) << auto_stream_i) : '0;
  assign visit_v1_mask = visit_v1_q ? (NumStreams'(1) << index_v1_q) : '0;
  assign set_mask = (visit_v3_q && mark_v3_q && marking_q) ? (NumStreams'(1) << index_v3_q) : '0;
  assign read_mask = mark_read_i ? (NumStreams'(1) << mark_stream_i) : '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~visit_v1_mask) | host_mask | auto_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mod_rst_o <= '0;
    end else if (visit_v3_q) begin
      mod_rst_o[index_v3_q] <= active_v3_q;
    end
  end

  for (genvar p = 0; p < 2; p++) begin : gen_parity
    logic [NumStreams-1:0] set_parity;
    logic [NumStreams-1:0] clear_parity;
    assign set_parity   = (parity_q == 1'(p)) ? set_mask : '0;
    assign clear_parity = mark_clear_i ? '1 : ((mark_parity_i == 1'(p)) ? read_mask : '0);
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        mark_q[p] <= '0;
      end else begin
        mark_q[p] <= (mark_q[p] & ~clear_parity) | set_parity;
      end
    end
  end

  assign mark_o = mark_q[mark_parity_i][mark_stream_i[SlotW-1:0]];

endmodule
