module btm_modif_capture
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 1
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   rise_i,
    input  logic [           31:0] mod_period_i,
    input  logic [     PhaseW-1:0] capture_i,
    input  logic [NumChannels-1:0] mod_data_i,
    output logic                   slot_valid_o,
    output logic [           31:0] slot_label_o,
    output logic                   slot_fill_o,
    output logic [NumChannels-1:0] slot_bits_o,
    output logic [NumChannels-1:0] slot_fill_bits_o
);

  // a stretched period of group B lasts at most 799 cycles
  localparam int unsigned SinceW = 10;
  localparam logic [SinceW-1:0] SinceMax = '1;

  logic [NumChannels-1:0] data_sync;
  logic                   edge_seen_q;
  logic [     SinceW-1:0] since;
  logic [     SinceW-1:0] since_q;
  logic [           31:0] label_q;
  logic [           31:0] label_now;
  logic                   strobe_s0;
  logic                   strobe_s1_q;
  logic                   strobe_s2_q;
  logic [           31:0] label_s1_q;
  logic [           31:0] label_s2_q;

  btm_sync #(
      .Width(NumChannels)
  ) u_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .async_i(mod_data_i),
      .sync_o(data_sync)
  );

  // cycles since the group's own rising edge
  assign since = rise_i ? '0 : since_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q     <= SinceMax;
      edge_seen_q <= 1'b0;
    end else begin
      since_q <= (since == SinceMax) ? since : since + 1'b1;
      if (rise_i) edge_seen_q <= 1'b1;
    end
  end

  // edge number: the period counter in the first high cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      label_q <= '0;
    end else if (rise_i) begin
      label_q <= mod_period_i;
    end
  end

  assign label_now = rise_i ? mod_period_i : label_q;
  assign strobe_s0 = (rise_i || edge_seen_q) && (since == SinceW'(capture_i));

  // the pin is sampled by the synchronizer at the end of the strobe cycle, so the strobe follows the
  // two synchronizer flops before the bits are taken
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_s1_q <= 1'b0;
      strobe_s2_q <= 1'b0;
      label_s1_q  <= '0;
      label_s2_q  <= '0;
    end else begin
      strobe_s1_q <= strobe_s0;
      strobe_s2_q <= strobe_s1_q;
      if (strobe_s0) label_s1_q <= label_now;
      if (strobe_s1_q) label_s2_q <= label_s1_q;
    end
  end

  // slot: new bits, and the previous bits where group B skipped an edge number
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_o     <= 1'b0;
      slot_label_o     <= '0;
      slot_fill_o      <= 1'b0;
      slot_bits_o      <= '0;
      slot_fill_bits_o <= '0;
    end else begin
      slot_valid_o <= strobe_s2_q;
      if (strobe_s2_q) begin
        slot_label_o     <= label_s2_q;
        slot_fill_o      <= (label_s2_q[1:0] - slot_label_o[1:0]) == 2'd2;
        slot_bits_o      <= data_sync;
        slot_fill_bits_o <= slot_bits_o;
      end
    end
  end

endmodule
