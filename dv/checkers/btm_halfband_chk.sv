module btm_halfband_chk
  import btm_pkg::*;
  import btm_hb_pkg::*;
#(
    parameter int unsigned NumStreams = 256,
    parameter int unsigned InputCountW = 2,
    parameter int unsigned RecircCountW = 4,
    parameter int unsigned OutCountW = 3,
    parameter int unsigned TagCountW = 3,
    parameter int unsigned FlightW = 3
) (
    input logic                              clk,
    input logic                              rst_ni,
    input logic                              stopped,
    input logic                              slot_q,
    input logic                              sweep_full_busy,
    input logic                              sweep_hb_busy,
    // ports
    input logic                              droop_valid_i,
    input stream_sample_t                    droop_i,
    input logic                              droop_ready_o,
    input logic                              local_valid_o,
    input stream_sample_t                    local_o,
    input logic                              local_ready_i,
    input logic                              grid_valid_i,
    input grid_sample_t                      grid_i,
    input logic                              grid_ready_o,
    input logic                              grid_valid_o,
    input grid_sample_t                      grid_o,
    input logic                              grid_ready_i,
    input logic                              overrun_o,
    // queues
    input logic                              droop_push,
    input logic                              droop_pop,
    input logic                              droop_drop,
    input logic                              droop_valid,
    input logic                              droop_full,
    input logic           [ InputCountW-1:0] droop_count,
    input logic                              h6_push,
    input logic                              h6_pop,
    input logic                              h6_drop,
    input logic                              h6_valid,
    input logic                              h6_full,
    input logic           [ InputCountW-1:0] h6_count,
    input logic                              recirc_push,
    input logic                              recirc_pop,
    input logic                              recirc_drop,
    input logic                              recirc_valid,
    input logic                              recirc_full,
    input logic           [RecircCountW-1:0] recirc_count,
    input logic                              tag_push,
    input logic                              tag_pop,
    input logic                              tag_valid,
    input logic                              tag_full,
    input logic           [   TagCountW-1:0] tag_count,
    input logic                              local_push,
    input logic                              local_full,
    input logic           [   OutCountW-1:0] local_count,
    input logic                              grid_push,
    input logic                              grid_full,
    input logic           [   OutCountW-1:0] grid_count,
    // pipeline
    input logic                              issue_valid,
    input dest_e                             issue_dest,
    input logic                              exit_valid,
    input logic                              result_valid,
    input logic           [     FlightW-1:0] flight_q       [3]
);

  // a head waits at most this long while its outputs can drain
  localparam int unsigned WaitLimit = 2 * NumStages * NumStreams + NumStreams + 64;

  int unsigned queued;
  int unsigned inflight;
  int unsigned droop_wait;
  int unsigned recirc_wait;
  int unsigned h6_wait;
  logic [PipeStages:0] issue_history;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_ni);

  // nothing is accepted or offered in reset, and ready stays low for the sweep after it
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) since_reset <= 0;
    else if (since_reset <= NumStreams) since_reset <= since_reset + 1;
  end

  assert property (disable iff (1'b0) !rst_ni |-> !droop_ready_o && !grid_ready_o &&
                   !local_valid_o && !grid_valid_o)
  else $error("transfer possible in reset");
  assert property (droop_ready_o || grid_ready_o |-> since_reset > NumStreams)
  else $error("ready before the sweep after reset");

  // handshakes
  assert property (droop_valid_i && !droop_ready_o |=> droop_valid_i && $stable(droop_i))
  else $error("droop input changed while stalled");
  assert property (grid_valid_i && !grid_ready_o |=> grid_valid_i && $stable(grid_i))
  else $error("grid input changed while stalled");
  assert property (local_valid_o && !local_ready_i |=> local_valid_o && $stable(local_o))
  else $error("local output changed while stalled");
  assert property (grid_valid_o && !grid_ready_i |=> grid_valid_o && $stable(grid_o))
  else $error("grid output changed while stalled");
  assert property (droop_valid_i |-> droop_i.stream < NumStreams)
  else $error("droop stream out of range");
  assert property (grid_valid_i |-> grid_i.stream < NumStreams)
  else $error("grid stream out of range");

  // no queue overruns or underruns
  assert property (!overrun_o)
  else $error("halfband queue overrun");
  assert property (!(droop_push && droop_full && !droop_pop))
  else $error("droop queue overrun");
  assert property (!(h6_push && h6_full && !h6_pop))
  else $error("H6 queue overrun");
  assert property (!(recirc_push && recirc_full && !recirc_pop))
  else $error("recirculation queue overrun");
  assert property (!(tag_push && tag_full && !tag_pop))
  else $error("tag queue overrun");
  assert property (!(local_push && local_full && !(local_valid_o && local_ready_i)))
  else $error("local output overrun");
  assert property (!(grid_push && grid_full && !(grid_valid_o && grid_ready_i)))
  else $error("grid output overrun");
  assert property (!(droop_pop && !droop_valid) && !(h6_pop && !h6_valid) &&
                   !(recirc_pop && !recirc_valid) && !(tag_pop && !tag_valid))
  else $error("queue underrun");

  // reserved room covers every output still in flight
  assert property (int'(recirc_count) + int'(flight_q[DestRecirc]) <= RecircDepth)
  else $error("recirculation room overbooked");
  assert property (int'(local_count) + int'(flight_q[DestLocal]) <= OutDepth)
  else $error("local room overbooked");
  assert property (int'(grid_count) + int'(flight_q[DestGrid]) <= OutDepth)
  else $error("grid room overbooked");
  assert property (int'(tag_count) == int'(flight_q[DestGrid]))
  else $error("tags and H6 jobs in flight differ");

  // one issue per two cycles, in ram read slots
  assert property (issue_valid |-> slot_q)
  else $error("issue outside a read slot");
  assert property (issue_valid |-> !stopped && !sweep_full_busy)
  else $error("issue while stopped or sweeping");
  assert property (issue_valid && issue_dest != DestGrid |-> !sweep_hb_busy)
  else $error("H1 to H5 issue during a sweep");
  assert property (result_valid |-> exit_valid)
  else $error("result without a job");
  assert property (local_push || grid_push || recirc_push |-> result_valid)
  else $error("output without a result");

  // every issued job leaves after the pipeline depth, unless a stop kills it
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) issue_history <= '0;
    else if (stopped) issue_history <= '0;
    else issue_history <= {issue_history[PipeStages-1:0], issue_valid};
  end

  assert property (exit_valid == issue_history[PipeStages-1])
  else $error("job lost or duplicated in the pipeline");

  // jobs queued equal jobs accepted or created and not yet issued or discarded
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queued   <= 0;
      inflight <= 0;
    end else if (stopped) begin
      queued   <= 0;
      inflight <= 0;
    end else begin
      queued <= queued + int'(droop_push) + int'(h6_push) + int'(recirc_push) - int'(droop_pop) -
          int'(h6_pop) - int'(recirc_pop);
      inflight <= inflight + int'(issue_valid) - int'(exit_valid);
    end
  end

  assert property (queued == int'(droop_count) + int'(h6_count) + int'(recirc_count))
  else $error("job count differs from queue contents");
  assert property (int'(droop_pop) + int'(h6_pop) + int'(recirc_pop) ==
                   int'(issue_valid) + int'(droop_drop) + int'(h6_drop) + int'(recirc_drop))
  else $error("queue pop without issue or discard");
  assert property (inflight <= InFlight)
  else $error("too many jobs in flight");

  // no head waits forever while its outputs can drain
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      droop_wait  <= 0;
      recirc_wait <= 0;
      h6_wait     <= 0;
    end else begin
      droop_wait <= (droop_valid && !droop_pop) ? droop_wait + int'(local_ready_i) : 0;
      recirc_wait <= (recirc_valid && !recirc_pop) ? recirc_wait + int'(local_ready_i) : 0;
      h6_wait <= (h6_valid && !h6_pop) ? h6_wait + int'(grid_ready_i) : 0;
    end
  end

  assert property (droop_wait < WaitLimit && recirc_wait < WaitLimit && h6_wait < WaitLimit)
  else $error("a job waits forever");

endmodule

bind btm_halfband btm_halfband_chk #(
    .NumStreams  (NumStreams),
    .InputCountW (InputCountW),
    .RecircCountW(RecircCountW),
    .OutCountW   (OutCountW),
    .TagCountW   (TagCountW),
    .FlightW     (FlightW)
) u_chk (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .stopped        (stopped),
    .slot_q         (slot_q),
    .sweep_full_busy(sweep_full_busy),
    .sweep_hb_busy  (sweep_hb_busy),
    .droop_valid_i  (droop_valid_i),
    .droop_i        (droop_i),
    .droop_ready_o  (droop_ready_o),
    .local_valid_o  (local_valid_o),
    .local_o        (local_o),
    .local_ready_i  (local_ready_i),
    .grid_valid_i   (grid_valid_i),
    .grid_i         (grid_i),
    .grid_ready_o   (grid_ready_o),
    .grid_valid_o   (grid_valid_o),
    .grid_o         (grid_o),
    .grid_ready_i   (grid_ready_i),
    .overrun_o      (overrun_o),
    .droop_push     (droop_push),
    .droop_pop      (droop_pop),
    .droop_drop     (droop_drop),
    .droop_valid    (droop_valid),
    .droop_full     (droop_full),
    .droop_count    (droop_count),
    .h6_push        (h6_push),
    .h6_pop         (h6_pop),
    .h6_drop        (h6_drop),
    .h6_valid       (h6_valid),
    .h6_full        (h6_full),
    .h6_count       (h6_count),
    .recirc_push    (recirc_push),
    .recirc_pop     (recirc_pop),
    .recirc_drop    (recirc_drop),
    .recirc_valid   (recirc_valid),
    .recirc_full    (recirc_full),
    .recirc_count   (recirc_count),
    .tag_push       (tag_push),
    .tag_pop        (tag_pop),
    .tag_valid      (tag_valid),
    .tag_full       (tag_full),
    .tag_count      (tag_count),
    .local_push     (local_push),
    .local_full     (local_full),
    .local_count    (local_count),
    .grid_push      (grid_push),
    .grid_full      (grid_full),
    .grid_count     (grid_count),
    .issue_valid    (issue_valid),
    .issue_dest     (issue_dest),
    .exit_valid     (exit_valid),
    .result_valid   (result_valid),
    .flight_q       (flight_q)
);
