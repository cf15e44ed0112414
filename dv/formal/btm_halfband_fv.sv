module btm_halfband_fv
  import btm_pkg::*;
  import btm_hb_pkg::*;
#(
    parameter int unsigned NumStreams = 1,
    // 1: run, rate and generation fixed after reset, so every job must come out
    parameter bit SteadyConfig = 1'b1,
    // 1: both outputs always ready
    parameter bit Draining = 1'b0
) (
    input logic           clk,
    input logic           rst_ni,
    input cfg_t           cfg,
    input cfg_t           cfg_gen0,
    input cfg_t           cfg_gen1,
    input logic           droop_valid,
    input stream_sample_t droop_sample,
    input logic           local_ready,
    input logic           grid_in_valid,
    input grid_sample_t   grid_in,
    input logic           grid_out_ready
);

  localparam int unsigned StreamIndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned SeqW = 6;
  localparam int unsigned OwedW = 5;

  cfg_t           cfg_gen        [2];
  logic           droop_ready;
  logic           local_valid;
  stream_sample_t local_sample;
  logic           grid_in_ready;
  logic           grid_out_valid;
  grid_sample_t   grid_out;
  logic           overrun;

  assign cfg_gen[0] = cfg_gen0;
  assign cfg_gen[1] = cfg_gen1;

  btm_halfband #(
      .NumStreams(NumStreams)
  ) u_dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .cfg_gen_i    (cfg_gen),
      .droop_valid_i(droop_valid),
      .droop_i      (droop_sample),
      .droop_ready_o(droop_ready),
      .local_valid_o(local_valid),
      .local_o      (local_sample),
      .local_ready_i(local_ready),
      .grid_valid_i (grid_in_valid),
      .grid_i       (grid_in),
      .grid_ready_o (grid_in_ready),
      .grid_valid_o (grid_out_valid),
      .grid_o       (grid_out),
      .grid_ready_i (grid_out_ready),
      .overrun_o    (overrun)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;
  logic checked_q = 1'b0;

  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
    checked_q     <= rst_ni;
  end

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // input streams follow the valid/ready rules and name existing streams
  logic           droop_wait_q;
  logic           grid_wait_q;
  stream_sample_t droop_sample_q;
  grid_sample_t   grid_in_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      droop_wait_q <= 1'b0;
      grid_wait_q  <= 1'b0;
    end else begin
      droop_wait_q <= droop_valid && !droop_ready;
      grid_wait_q  <= grid_in_valid && !grid_in_ready;
    end
  end

  always_ff @(posedge clk) begin
    droop_sample_q <= droop_sample;
    grid_in_q      <= grid_in;
  end

  env_droop_held :
  assume property (@(posedge clk) !rst_ni || !droop_wait_q ||
      (droop_valid && droop_sample == droop_sample_q));

  env_grid_held :
  assume property (@(posedge clk) !rst_ni || !grid_wait_q ||
      (grid_in_valid && grid_in == grid_in_q));

  env_streams :
  assume property (@(posedge clk) 32'(droop_sample.stream) < NumStreams &&
      32'(grid_in.stream) < NumStreams);

  // steady configuration: running, one rate, one generation, every input of that generation
  cfg_t cfg_first_q;

  always_ff @(posedge clk) begin
    if (!checked_q) cfg_first_q <= cfg;
  end

  env_steady :
  assume property (@(posedge clk) !SteadyConfig || (cfg.run && cfg_gen[cfg.generation].run &&
      droop_sample.generation == cfg.generation && grid_in.generation == cfg.generation &&
      (!checked_q || (cfg.rate == cfg_first_q.rate && cfg.generation == cfg_first_q.generation))));

  env_draining :
  assume property (@(posedge clk) !Draining || (local_ready && grid_out_ready));

  // H6 inputs are numbered per stream in their tag
  logic [        SeqW-1:0] grid_in_seq_q   [NumStreams];
  logic [        SeqW-1:0] grid_out_seq_q  [NumStreams];
  logic                    grid_take;
  logic                    grid_give;
  logic [StreamIndexW-1:0] grid_in_stream;
  logic [StreamIndexW-1:0] grid_out_stream;

  assign grid_in_stream = StreamIndexW'(grid_in.stream);
  assign grid_out_stream = StreamIndexW'(grid_out.stream);
  assign grid_take = grid_in_valid && grid_in_ready;
  assign grid_give = grid_out_valid && grid_out_ready;

  env_grid_numbered :
  assume property (@(posedge clk) !SteadyConfig || !grid_in_valid ||
      grid_in.tag.index[SeqW-1:0] == grid_in_seq_q[grid_in_stream]);

  // engine state seen from inside
  logic                  stopped;
  logic                  slot;
  logic                  hb_enable;
  logic                  issue;
  logic                  exit_job;
  logic                  result;
  logic                  recirc_head;
  logic                  recirc_last_stage;
  logic                  quiet;
  logic [PipeStages-1:0] issue_history_q;

  assign stopped = u_dut.stopped;
  assign slot = u_dut.slot_q;
  assign hb_enable = u_dut.hb_enable;
  assign issue = u_dut.issue_valid;
  assign exit_job = u_dut.exit_valid;
  assign result = u_dut.result_valid;
  assign recirc_head = u_dut.recirc_valid && !u_dut.recirc_drop;
  assign recirc_last_stage = u_dut.recirc_head.stage >= StageW'(u_dut.rate_q);
  assign quiet = !u_dut.droop_valid && !u_dut.recirc_valid && !u_dut.h6_valid &&
      (issue_history_q == '0) && !issue && !local_valid && !grid_out_valid;

  // outputs owed per stream: one local output per 2^(r+1) inputs, one H6 output per 2 inputs
  logic [       RateW-1:0] rate;
  logic                    droop_take;
  logic [StreamIndexW-1:0] droop_stream;
  logic [StreamIndexW-1:0] local_stream;
  logic [       MaxRate:0] phase_q      [NumStreams];
  logic [       OwedW-1:0] local_owed_q [NumStreams];
  logic [       OwedW-1:0] grid_owed_q  [NumStreams];
  logic                    phase_wrap;
  logic                    local_give;

  assign rate = (cfg.rate > RateW'(MaxRate)) ? RateW'(MaxRate) : cfg.rate;
  assign droop_take = droop_valid && droop_ready && u_dut.run_q;
  assign droop_stream = StreamIndexW'(droop_sample.stream);
  assign local_stream = StreamIndexW'(local_sample.stream);
  assign phase_wrap = (phase_q[droop_stream] == ((MaxRate + 1)'(1) << (rate + 1'b1)) - 1'b1);
  assign local_give = local_valid && local_ready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        phase_q[s]        <= '0;
        local_owed_q[s]   <= '0;
        grid_owed_q[s]    <= '0;
        grid_in_seq_q[s]  <= '0;
        grid_out_seq_q[s] <= '0;
      end
      issue_history_q <= '0;
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (droop_take && droop_stream == StreamIndexW'(s)) begin
          phase_q[s] <= phase_wrap ? '0 : phase_q[s] + 1'b1;
        end
        local_owed_q[s] <= local_owed_q[s] +
            OwedW'(droop_take && droop_stream == StreamIndexW'(s) && phase_wrap) -
            OwedW'(local_give && local_stream == StreamIndexW'(s));
        grid_owed_q[s] <= grid_owed_q[s] +
            OwedW'(grid_take && grid_in_stream == StreamIndexW'(s) &&
                   grid_in_seq_q[s][0]) -
            OwedW'(grid_give && grid_out_stream == StreamIndexW'(s));
        if (grid_take && grid_in_stream == StreamIndexW'(s))
          grid_in_seq_q[s] <= grid_in_seq_q[s] + 1'b1;
        if (grid_give && grid_out_stream == StreamIndexW'(s))
          grid_out_seq_q[s] <= grid_out_seq_q[s] + 1'b1;
      end
      issue_history_q <= stopped ? '0 : {issue_history_q[PipeStages-2:0], issue};
    end
  end

  logic past_ok;
  assign past_ok = rst_ni && checked_q;

  // no queue overruns, and the recirculation path never waits for room
  queue_no_overrun :
  assert property (@(posedge clk) !rst_ni || !overrun);

  queue_recirc_never_waits :
  assert property (@(posedge clk) !rst_ni ||
      !(slot && hb_enable && recirc_head && !recirc_last_stage) || u_dut.recirc_pop);

  // every started job leaves the pipeline once, and every pop starts or discards one job
  job_pipeline_once :
  assert property (@(posedge clk) !rst_ni || exit_job == issue_history_q[PipeStages-1]);

  job_pop_once :
  assert property (@(posedge clk) !rst_ni ||
      (32'(u_dut.droop_pop) + 32'(u_dut.h6_pop) + 32'(u_dut.recirc_pop) ==
       32'(issue) + 32'(u_dut.droop_drop) + 32'(u_dut.h6_drop) + 32'(u_dut.recirc_drop)));

  job_result_pushed :
  assert property (@(posedge clk) !rst_ni || !result || stopped ||
      (32'(u_dut.recirc_push) + 32'(u_dut.local_push) + 32'(u_dut.grid_push) == 1));

  // per stream, outputs match inputs: none extra, none lost, H6 in order with its own tag
  stream_local_owed :
  assert property (@(posedge clk) !(past_ok && SteadyConfig) || !local_give ||
      local_owed_q[local_stream] != '0);

  stream_grid_owed :
  assert property (@(posedge clk) !(past_ok && SteadyConfig) || !grid_give ||
      (grid_owed_q[grid_out_stream] != '0 &&
       grid_out.tag.index[SeqW-1:0] == {grid_out_seq_q[grid_out_stream][SeqW-2:0], 1'b1}));

  stream_none_lost :
  assert property (@(posedge clk) !(past_ok && SteadyConfig) || !quiet ||
      (local_owed_q[0] == '0 && grid_owed_q[0] == '0 &&
       (NumStreams < 2 || (local_owed_q[NumStreams-1] == '0 && grid_owed_q[NumStreams-1] == '0))));

  // progress: recirculated jobs go first, and a ready droop or H6 head is started at its next
  // read slot, or at the one after when the other input took its turn
  logic droop_passed_q;
  logic h6_passed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      droop_passed_q <= 1'b0;
      h6_passed_q    <= 1'b0;
    end else begin
      if (u_dut.u_arbiter.grant_droop || stopped) droop_passed_q <= 1'b0;
      else if (u_dut.u_arbiter.droop_ready && u_dut.u_arbiter.grant_h6) droop_passed_q <= 1'b1;
      if (u_dut.u_arbiter.grant_h6 || stopped) h6_passed_q <= 1'b0;
      else if (u_dut.u_arbiter.h6_ready && u_dut.u_arbiter.grant_droop) h6_passed_q <= 1'b1;
    end
  end

  progress_droop_turn :
  assert property (@(posedge clk) !rst_ni ||
      !(u_dut.u_arbiter.droop_ready && !u_dut.u_arbiter.recirc_ready) ||
      u_dut.u_arbiter.grant_droop || (u_dut.u_arbiter.grant_h6 && !droop_passed_q));

  progress_h6_turn :
  assert property (@(posedge clk) !rst_ni ||
      !(u_dut.u_arbiter.h6_ready && !u_dut.u_arbiter.recirc_ready) ||
      u_dut.u_arbiter.grant_h6 || (u_dut.u_arbiter.grant_droop && !h6_passed_q));

  // reachability
  cover_recirc_issue :
  cover property (@(posedge clk) past_ok && u_dut.u_arbiter.grant_recirc);

  cover_local_output :
  cover property (@(posedge clk) past_ok && local_give);

  cover_grid_output :
  cover property (@(posedge clk) past_ok && grid_give && grid_out_seq_q[0] == SeqW'(1));

  cover_droop_passed :
  cover property (@(posedge clk) past_ok && droop_passed_q && u_dut.u_arbiter.grant_droop);

  // invariants that tie the model to the design's own state, for the induction
  logic [3:0] pipe_dest_count[3];

  always_comb begin
    for (int d = 0; d < 3; d++) begin
      pipe_dest_count[d] = '0;
      for (int c = 1; c <= PipeStages; c++) begin
        pipe_dest_count[d] += 4'(u_dut.ctrl_valid_q[c] && u_dut.ctrl_q[c].dest == dest_e'(d));
      end
    end
  end

  lemma_flight :
  assert property (@(posedge clk) !rst_ni ||
      (32'(u_dut.flight_q[0]) == 32'(pipe_dest_count[0]) &&
       32'(u_dut.flight_q[1]) == 32'(pipe_dest_count[1]) &&
       32'(u_dut.flight_q[2]) == 32'(pipe_dest_count[2]) &&
       32'(u_dut.tag_count) == 32'(u_dut.flight_q[DestGrid])));

  lemma_room :
  assert property (@(posedge clk) !rst_ni ||
      (32'(u_dut.recirc_count) + 32'(u_dut.flight_q[DestRecirc]) <= RecircDepth &&
       32'(u_dut.local_count) + 32'(u_dut.flight_q[DestLocal]) <= OutDepth &&
       32'(u_dut.grid_count) + 32'(u_dut.flight_q[DestGrid]) <= OutDepth &&
       32'(u_dut.droop_count) <= InputDepth && 32'(u_dut.h6_count) <= InputDepth));

  lemma_turns :
  assert property (@(posedge clk) !rst_ni ||
      ((!h6_passed_q || u_dut.u_arbiter.prefer_h6_q) &&
       (!droop_passed_q || !u_dut.u_arbiter.prefer_h6_q)));

  lemma_pipeline :
  assert property (@(posedge clk) !rst_ni ||
      (u_dut.ctrl_valid_q[1] == issue_history_q[0] || !checked_q));

endmodule
