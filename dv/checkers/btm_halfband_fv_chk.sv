module btm_halfband_fv_chk
  import btm_pkg::*;
  import btm_hb_pkg::*;
#(
    parameter int unsigned NumStreams = 256
) (
    input logic                       clk,
    input logic                       rst_ni,
    input cfg_t                       cfg_i,
    input logic                       droop_valid_i,
    input stream_sample_t             droop_i,
    input logic                       droop_ready_o,
    input logic                       local_valid_o,
    input stream_sample_t             local_o,
    input logic                       local_ready_i,
    input logic                       grid_valid_i,
    input grid_sample_t               grid_i,
    input logic                       grid_ready_o,
    input logic                       grid_valid_o,
    input grid_sample_t               grid_o,
    input logic                       grid_ready_i,
    input logic                       stopped,
    input logic                       run_q,
    input logic           [RateW-1:0] rate_q,
    input logic                       slot_q,
    input logic                       hb_enable,
    input logic                       issue_valid,
    input logic                       result_valid,
    input logic                       droop_valid,
    input logic                       h6_valid,
    input logic                       recirc_valid,
    input logic                       recirc_drop,
    input logic                       recirc_pop,
    input job_t                       recirc_head,
    input logic                       recirc_push,
    input logic                       local_push,
    input logic                       grid_push,
    input logic                       droop_ready,
    input logic                       h6_ready,
    input logic                       recirc_ready,
    input logic                       grant_droop,
    input logic                       grant_h6
);

  localparam int unsigned StreamIndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  // recirculated jobs that recirculate again are started in their read slot
  queue_recirc_never_waits :
  assert property (@(posedge clk) disable iff (!rst_ni)
      slot_q && hb_enable && recirc_valid && !recirc_drop &&
      recirc_head.stage < StageW'(rate_q) |-> recirc_pop);

  // every result not killed by a stop goes to exactly one queue
  job_result_pushed :
  assert property (@(posedge clk) disable iff (!rst_ni) result_valid && !stopped |-> $onehot(
      {recirc_push, local_push, grid_push}
  ));

  // a ready droop or H6 head waits for at most one job of the other input
  logic droop_passed_q;
  logic h6_passed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      droop_passed_q <= 1'b0;
      h6_passed_q    <= 1'b0;
    end else begin
      if (grant_droop || stopped) droop_passed_q <= 1'b0;
      else if (droop_ready && grant_h6) droop_passed_q <= 1'b1;
      if (grant_h6 || stopped) h6_passed_q <= 1'b0;
      else if (h6_ready && grant_droop) h6_passed_q <= 1'b1;
    end
  end

  progress_droop_turn :
  assert property (@(posedge clk) disable iff (!rst_ni)
      droop_ready && !recirc_ready |-> grant_droop || (grant_h6 && !droop_passed_q));

  progress_h6_turn :
  assert property (@(posedge clk) disable iff (!rst_ni)
      h6_ready && !recirc_ready |-> grant_h6 || (grant_droop && !h6_passed_q));

  // outputs owed per stream, while the configuration has not changed since reset
  logic                    steady_q;
  logic [       RateW-1:0] rate_first_q;
  logic                    generation_first_q;
  logic                    started_q;
  logic [       MaxRate:0] phase_q            [NumStreams];
  int                      local_owed_q       [NumStreams];
  int                      grid_owed_q        [NumStreams];
  logic                    grid_half_q        [NumStreams];
  logic [       MaxRate:0] phase_last;
  logic [       RateW-1:0] rate;
  logic [StreamIndexW-1:0] droop_stream;
  logic [StreamIndexW-1:0] local_stream;
  logic [StreamIndexW-1:0] grid_in_stream;
  logic [StreamIndexW-1:0] grid_out_stream;
  logic                    droop_take;
  logic                    grid_take;
  logic                    local_give;
  logic                    grid_give;
  logic                    quiet;
  logic [  PipeStages-1:0] issue_history_q;
  int                      owed_total;

  assign rate = (cfg_i.rate > RateW'(MaxRate)) ? RateW'(MaxRate) : cfg_i.rate;
  assign phase_last = ((MaxRate + 1)'(1) << (rate + 1'b1)) - 1'b1;
  assign droop_stream = StreamIndexW'(droop_i.stream);
  assign local_stream = StreamIndexW'(local_o.stream);
  assign grid_in_stream = StreamIndexW'(grid_i.stream);
  assign grid_out_stream = StreamIndexW'(grid_o.stream);
  assign droop_take = droop_valid_i && droop_ready_o && run_q;
  assign grid_take = grid_valid_i && grid_ready_o && run_q;
  assign local_give = local_valid_o && local_ready_i;
  assign grid_give = grid_valid_o && grid_ready_i;
  assign quiet = !droop_valid && !recirc_valid && !h6_valid && (issue_history_q == '0) &&
      !issue_valid && !local_valid_o && !grid_valid_o;

  always_comb begin
    owed_total = 0;
    for (int s = 0; s < NumStreams; s++) owed_total += local_owed_q[s] + grid_owed_q[s];
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_q        <= 1'b1;
      started_q       <= 1'b0;
      issue_history_q <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        phase_q[s]      <= '0;
        local_owed_q[s] <= 0;
        grid_owed_q[s]  <= 0;
        grid_half_q[s]  <= 1'b0;
      end
    end else begin
      issue_history_q <= stopped ? '0 : {issue_history_q[PipeStages-2:0], issue_valid};
      if (!started_q && cfg_i.run) begin
        started_q          <= 1'b1;
        rate_first_q       <= cfg_i.rate;
        generation_first_q <= cfg_i.generation;
      end
      if ((started_q && (!cfg_i.run || cfg_i.rate != rate_first_q ||
                         cfg_i.generation != generation_first_q)) ||
          (droop_valid_i && droop_i.generation != cfg_i.generation) ||
          (grid_valid_i && grid_i.generation != cfg_i.generation)) begin
        steady_q <= 1'b0;
      end
      for (int s = 0; s < NumStreams; s++) begin
        if (droop_take && droop_stream == StreamIndexW'(s)) begin
          phase_q[s] <= (phase_q[s] == phase_last) ? '0 : phase_q[s] + 1'b1;
        end
        if (grid_take && grid_in_stream == StreamIndexW'(s)) grid_half_q[s] <= !grid_half_q[s];
        local_owed_q[s] <= local_owed_q[s] +
            int'(droop_take && droop_stream == StreamIndexW'(s) && phase_q[s] == phase_last) -
            int'(local_give && local_stream == StreamIndexW'(s));
        grid_owed_q[s] <= grid_owed_q[s] +
            int'(grid_take && grid_in_stream == StreamIndexW'(s) && grid_half_q[s]) -
            int'(grid_give && grid_out_stream == StreamIndexW'(s));
      end
    end
  end

  stream_local_owed :
  assert property (@(posedge clk) disable iff (!rst_ni || !steady_q)
      local_give |-> local_owed_q[local_stream] > 0);

  stream_grid_owed :
  assert property (@(posedge clk) disable iff (!rst_ni || !steady_q)
      grid_give |-> grid_owed_q[grid_out_stream] > 0);

  stream_none_lost :
  assert property (@(posedge clk) disable iff (!rst_ni || !steady_q) quiet |-> owed_total == 0);

  cover_steady_output :
  cover property (@(posedge clk) disable iff (!rst_ni || !steady_q) local_give);

endmodule

bind btm_halfband btm_halfband_fv_chk #(
    .NumStreams(NumStreams)
) u_fv_chk (
    .clk          (clk),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .droop_valid_i(droop_valid_i),
    .droop_i      (droop_i),
    .droop_ready_o(droop_ready_o),
    .local_valid_o(local_valid_o),
    .local_o      (local_o),
    .local_ready_i(local_ready_i),
    .grid_valid_i (grid_valid_i),
    .grid_i       (grid_i),
    .grid_ready_o (grid_ready_o),
    .grid_valid_o (grid_valid_o),
    .grid_o       (grid_o),
    .grid_ready_i (grid_ready_i),
    .stopped      (stopped),
    .run_q        (run_q),
    .rate_q       (rate_q),
    .slot_q       (slot_q),
    .hb_enable    (hb_enable),
    .issue_valid  (issue_valid),
    .result_valid (result_valid),
    .droop_valid  (droop_valid),
    .h6_valid     (h6_valid),
    .recirc_valid (recirc_valid),
    .recirc_drop  (recirc_drop),
    .recirc_pop   (recirc_pop),
    .recirc_head  (recirc_head),
    .recirc_push  (recirc_push),
    .local_push   (local_push),
    .grid_push    (grid_push),
    .droop_ready  (u_arbiter.droop_ready),
    .h6_ready     (u_arbiter.h6_ready),
    .recirc_ready (u_arbiter.recirc_ready),
    .grant_droop  (u_arbiter.grant_droop),
    .grant_h6     (u_arbiter.grant_h6)
);
