module btm_test_count
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               clip_valid_i,
    input  logic [StreamW-1:0] clip_stream_i,
    input  logic               instability_i,
    input  logic [StreamW-1:0] instability_stream_i,
    input  logic [StreamW-1:0] select_stream_i,
    input  logic               select_i,
    input  logic               clear_selected_i,
    input  logic               clear_all_i,
    output logic               snapshot_load_o,
    output logic [       15:0] snapshot_clip_next_o,
    output logic [       15:0] snapshot_instability_next_o,
    output logic [       15:0] snapshot_clip_o,
    output logic [       15:0] snapshot_instability_o,
    output logic               clearing_o,
    output logic               lost_o
);

  localparam int unsigned CountW = 16;
  localparam int unsigned PendingW = 3;
  localparam int unsigned RamW = 2 * CountW;
  localparam logic [PendingW-1:0] PendingMax = '1;
  localparam logic [StreamW-1:0] LastStream = StreamW'(NumStreams - 1);
  localparam int unsigned SlotW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  typedef struct packed {
    logic [PendingW-1:0] instability;
    logic [PendingW-1:0] clip;
  } pending_t;

  typedef struct packed {
    logic [CountW-1:0] instability;
    logic [CountW-1:0] clip;
  } counts_t;

  typedef enum logic [1:0] {
    VisitRead,
    VisitWait,
    VisitCompute,
    VisitWrite
  } visit_e;

  function automatic logic [CountW-1:0] saturate_add(logic [CountW-1:0] count,
                                                     logic [PendingW:0] add);
    logic [CountW:0] sum;
    sum = (CountW + 1)'(count) + (CountW + 1)'(add);
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  // clear sweep after reset and on a clear of all streams
  logic               clearing_q;
  logic [StreamW-1:0] clear_addr_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b1;
      clear_addr_q <= '0;
    end else if (clear_all_i) begin
      clearing_q   <= 1'b1;
      clear_addr_q <= '0;
    end else if (clearing_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == LastStream) clearing_q <= 1'b0;
    end
  end

  // visit of one stream: read its counts, add its pending events, write them back
  visit_e                 visit_q;
  logic     [StreamW-1:0] visit_stream_q;
  pending_t               visit_taken_q;
  logic                   visit_kill_q;
  counts_t                visit_counts_q;
  pending_t               visit_pending;
  logic                   visit_read;
  logic                   visit_write;
  logic                   visit_skip;
  logic                   host_port;
  logic                   in_flight;

  pending_t               pending_q      [NumStreams];

  assign host_port = (select_i || clear_selected_i) && !clearing_q;
  assign visit_pending = pending_q[SlotW'(visit_stream_q)];
  assign in_flight = (visit_q != VisitRead);
  assign visit_read = (visit_q == VisitRead) && !clearing_q && !clear_all_i && !host_port &&
                      (visit_pending != '0);
  assign visit_skip = (visit_q == VisitRead) && !clearing_q && !clear_all_i &&
                      (visit_pending == '0);
  assign visit_write = (visit_q == VisitWrite) && !clear_all_i && !host_port;

  counts_t ram_rdata;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_q <= VisitRead;
      visit_stream_q <= '0;
      visit_taken_q <= '0;
      visit_kill_q <= 1'b0;
      visit_counts_q <= '0;
    end else if (clear_all_i) begin
      visit_q <= VisitRead;
      visit_kill_q <= 1'b0;
    end else begin
      unique case (visit_q)
        VisitRead: begin
          if (visit_read) begin
            visit_taken_q <= visit_pending;
            visit_kill_q <= 1'b0;
            visit_q <= VisitWait;
          end else if (visit_skip) begin
            visit_stream_q <= (visit_stream_q == LastStream) ? '0 : visit_stream_q + 1'b1;
          end
        end
        VisitWait: visit_q <= VisitCompute;
        VisitCompute: begin
          visit_counts_q.clip <= saturate_add(ram_rdata.clip, {1'b0, visit_taken_q.clip});
          visit_counts_q.instability <= saturate_add(
              ram_rdata.instability, {1'b0, visit_taken_q.instability}
          );
          visit_q <= VisitWrite;
        end
        default: begin
          if (visit_write) begin
            visit_stream_q <= (visit_stream_q == LastStream) ? '0 : visit_stream_q + 1'b1;
            visit_q <= VisitRead;
          end
        end
      endcase
      if (clear_selected_i && in_flight && (visit_stream_q == select_stream_i))
        visit_kill_q <= 1'b1;
    end
  end

  // pending events per stream, taken by a visit or dropped by a clear
  logic lost_q;
  logic lost_event;
  logic [NumStreams-1:0] clip_hit;
  logic [NumStreams-1:0] instability_hit;
  logic [NumStreams-1:0] pending_full;

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      clip_hit[s] = clip_valid_i && (clip_stream_i == StreamW'(s));
      instability_hit[s] = instability_i && (instability_stream_i == StreamW'(s));
      pending_full[s] = (clip_hit[s] && (pending_q[s].clip == PendingMax)) ||
                        (instability_hit[s] && (pending_q[s].instability == PendingMax));
    end
  end

  assign lost_event = |pending_full;

  for (genvar s = 0; s < NumStreams; s++) begin : g_pending
    logic     drop;
    pending_t base;

    assign drop = clear_all_i ||
                  (clear_selected_i && (select_stream_i == StreamW'(s))) ||
                  (visit_read && (visit_stream_q == StreamW'(s)));
    assign base = drop ? '0 : pending_q[s];

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[s] <= '0;
      end else begin
        if (clip_hit[s] && (base.clip != PendingMax)) pending_q[s].clip <= base.clip + 1'b1;
        else pending_q[s].clip <= base.clip;
        if (instability_hit[s] && (base.instability != PendingMax)) begin
          pending_q[s].instability <= base.instability + 1'b1;
        end else begin
          pending_q[s].instability <= base.instability;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) lost_q <= 1'b0;
    else if (clear_all_i) lost_q <= 1'b0;
    else if (lost_event) lost_q <= 1'b1;
  end

  // single-port counter ram, the host access wins and a visit waits
  logic                  ram_enable;
  logic                  ram_write;
  logic    [StreamW-1:0] ram_addr;
  counts_t               ram_wdata;

  always_comb begin
    ram_enable = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = visit_stream_q;
    ram_wdata  = '0;
    if (clearing_q) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = clear_addr_q;
    end else if (clear_all_i) begin
      ram_enable = 1'b0;
    end else if (host_port) begin
      ram_enable = 1'b1;
      ram_write  = clear_selected_i;
      ram_addr   = select_stream_i;
    end else if (visit_write) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_wdata  = visit_kill_q ? '0 : visit_counts_q;
    end else if (visit_read) begin
      ram_enable = 1'b1;
    end
  end

  btm_ram_sp #(
      .Depth(MaxStreams),
      .Width(RamW)
  ) u_ram (
      .clk    (clk),
      .en_i   (ram_enable),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // snapshot of the selected stream: ram, plus the events in flight, plus the pending ones
  logic     [1:0] snapshot_step_q;
  logic           snapshot_ram_q;
  pending_t       snapshot_pending_q;
  pending_t       snapshot_flight_q;
  counts_t        snapshot_q;
  counts_t        snapshot_next;
  counts_t        snapshot_base;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_step_q <= '0;
      snapshot_ram_q <= 1'b0;
      snapshot_pending_q <= '0;
      snapshot_flight_q <= '0;
    end else begin
      snapshot_step_q <= {snapshot_step_q[0], select_i};
      if (select_i) begin
        snapshot_ram_q <= !clearing_q;
        snapshot_pending_q <= pending_q[SlotW'(select_stream_i)];
        // a visit between its read and its write still owes the ram its taken events
        if (in_flight && !visit_kill_q && (visit_stream_q == select_stream_i)) begin
          snapshot_flight_q <= visit_taken_q;
        end else begin
          snapshot_flight_q <= '0;
        end
      end
    end
  end

  assign snapshot_base = snapshot_ram_q ? ram_rdata : '0;
  assign snapshot_next.clip = saturate_add(
      snapshot_base.clip,
      (PendingW + 1)'(snapshot_pending_q.clip) + (PendingW + 1)'(snapshot_flight_q.clip)
  );
  assign snapshot_next.instability = saturate_add(
      snapshot_base.instability,
      (PendingW + 1)'(snapshot_pending_q.instability) +
      (PendingW + 1)'(snapshot_flight_q.instability)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) snapshot_q <= '0;
    else if (clear_selected_i || clear_all_i) snapshot_q <= '0;
    else if (snapshot_step_q[1]) snapshot_q <= snapshot_next;
  end

  assign snapshot_load_o = snapshot_step_q[1];
  assign snapshot_clip_next_o = snapshot_next.clip;
  assign snapshot_instability_next_o = snapshot_next.instability;
  assign snapshot_clip_o = snapshot_q.clip;
  assign snapshot_instability_o = snapshot_q.instability;
  assign clearing_o = clearing_q;
  assign lost_o = lost_q;

endmodule
