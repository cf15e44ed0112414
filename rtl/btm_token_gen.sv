module btm_token_gen
  import btm_pkg::*;
(
    input  logic          clk,
    input  logic          rst_ni,
    input  logic          ctx_valid_i,
    input  interval_ctx_t ctx_i,
    input  cfg_t          cfg_gen_i    [2],
    input  bank_cfg_t     bank_cfg_i   [2],
    output logic          token_valid_o,
    output grid_token_t   token_o,
    input  logic          token_ready_i,
    output logic          overrun_o
);

  localparam int unsigned SlotW = $clog2(ContextDepth);
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned FracW = 16;
  localparam int unsigned FractionW = BaseTicksW + FracW + 1;
  localparam int unsigned JobFractionW = BaseTicksW + FracW;
  localparam int unsigned WholeW = FractionW - FracW;
  localparam int unsigned SpanW = TapsW + 2;
  localparam int unsigned LeadTicks = 12;
  localparam int unsigned StepBase = 48;
  localparam int unsigned IndexShift = 2;
  localparam logic TargetTick = 1'b0;
  localparam logic TargetProjected = 1'b1;

  // tick side context, the interval whose ticks are being made
  typedef struct packed {
    logic [LabelW-1:0]       label;
    logic signed [SlewW-1:0] slew;
    logic [SlewRateW-1:0]    slew_rate;
    logic [SlewLimitW-1:0]   slew_limit;
    logic                    generation;
    logic                    epoch;
    logic                    locked;
    logic                    holdover;
    logic [RateW-1:0]        rate;
    logic [BaseTicksW-1:0]   last_tick;
    logic [SpanW-1:0]        step_span;
  } tick_ctx_t;

  // projected side context, the interval where the tick's instant lands
  typedef struct packed {
    logic [GridPosW-1:0]          position;
    logic [TickLenW-1:0]          tick_length;
    logic signed [DriftTickW-1:0] drift;
    logic signed [SlewW-1:0]      slew;
    logic [SlewRateW-1:0]         slew_rate;
    logic [BaseTicksW-1:0]        base_ticks;
    logic                         step;
  } proj_ctx_t;

  // context FIFO
  logic                           fifo_pop;
  logic                           read_req;
  logic                           read_target;
  logic          [     SlotW-1:0] read_slot;
  logic                           read_grant;
  logic                           read_valid;
  logic                           read_target_q;
  interval_ctx_t                  read_ctx;
  logic                           next_epoch;
  logic          [     SlotW-1:0] next_slot;
  logic          [      PtrW-1:0] head;
  logic          [      PtrW-1:0] count;
  logic                           read_busy_q;

  // tick side
  logic                           tick_valid_q;
  tick_ctx_t                      tick_q;
  logic          [BaseTicksW-1:0] tick_m_q;
  logic                           tick_last;
  logic                           prev_run_q;
  logic                           prev_generation_q;
  logic                           tick_capture;
  logic                           tick_has_ticks;
  logic                           tick_restart;
  logic          [     RateW-1:0] read_rate;
  logic                           push_bank;
  logic          [BankDelayW-1:0] read_delay;
  logic          [     TapsW-1:0] read_length;
  logic          [BaseTicksW-1:0] read_ticks;
  logic          [ FractionW-1:0] read_start;

  // projected side
  logic                           proj_valid_q;
  proj_ctx_t                      proj_q;
  logic          [      PtrW-1:0] proj_ptr_q;
  logic          [      PtrW-1:0] proj_ptr_next;
  logic          [ FractionW-1:0] fraction_q;
  logic          [    WholeW-1:0] fraction_whole;
  logic                           proj_capture;
  logic                           reduce;
  logic                           next_present;

  // step span
  logic                           step_seen_q;
  logic          [      PtrW-1:0] step_ptr_q;
  logic          [     SpanW-1:0] step_left_q;
  logic                           step_start;
  logic                           step_flag;

  // issue into the datapath
  logic                           advance;
  logic                           issue;
  grid_token_t                    job_token;

  // rate and bank of the context's generation, taken with the context
  assign push_bank = cfg_gen_i[ctx_i.generation].bank;

  btm_ctx_fifo u_fifo (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .push_valid_i (ctx_valid_i),
      .push_ctx_i   (ctx_i),
      .push_rate_i  (cfg_gen_i[ctx_i.generation].rate),
      .push_delay_i (bank_cfg_i[push_bank].delay),
      .push_length_i(bank_cfg_i[push_bank].length),
      .pop_i        (fifo_pop),
      .read_req_i   (read_req),
      .read_target_i(read_target),
      .read_slot_i  (read_slot),
      .read_grant_o (read_grant),
      .read_valid_o (read_valid),
      .read_target_o(read_target_q),
      .read_ctx_o   (read_ctx),
      .read_rate_o  (read_rate),
      .read_delay_o (read_delay),
      .read_length_o(read_length),
      .epoch_slot_i (next_slot),
      .epoch_o      (next_epoch),
      .head_o       (head),
      .count_o      (count),
      .overrun_o    (overrun_o)
  );

  assign next_slot = SlotW'(head + 1'b1);

  // context reads, one in flight, the tick side first
  assign fraction_whole = fraction_q[FractionW-1:FracW];
  assign reduce = tick_valid_q & proj_valid_q & (fraction_whole >= WholeW'(proj_q.base_ticks));
  assign proj_ptr_next = reduce ? proj_ptr_q + 1'b1 : proj_ptr_q;
  assign next_present = (proj_ptr_next - head) < count;

  always_comb begin
    read_req    = 1'b0;
    read_target = TargetTick;
    read_slot   = head[SlotW-1:0];
    if (!read_busy_q) begin
      if (!tick_valid_q && count != '0) begin
        read_req = 1'b1;
      end else if (tick_valid_q && (!proj_valid_q || reduce) && next_present) begin
        read_req    = 1'b1;
        read_target = TargetProjected;
        read_slot   = proj_ptr_next[SlotW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
    end else if (read_grant) begin
      read_busy_q <= 1'b1;
    end else if (read_valid) begin
      read_busy_q <= 1'b0;
    end
  end

  assign tick_capture = read_valid & (read_target_q == TargetTick);
  assign proj_capture = read_valid & (read_target_q == TargetProjected);

  // tick side capture: tick count and first projected instant
  assign read_ticks = read_ctx.base_ticks >> read_rate;
  assign tick_has_ticks = read_ctx.run & (read_ticks != '0);
  assign read_start = FractionW'({
    read_delay[BankDelayW-1:FracW] + (BankDelayW - FracW + 1)'(LeadTicks),
    read_delay[FracW-1:0]
  }) << read_rate;

  // the walk restarts at an epoch, after a stop and after reset; otherwise the first tick
  // continues from the last tick of the interval before
  assign tick_restart = ~prev_run_q | (read_ctx.generation != prev_generation_q);

  assign tick_last = (tick_m_q == tick_q.last_tick);
  assign fifo_pop = (issue & tick_last) | (tick_capture & ~tick_has_ticks);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_valid_q      <= 1'b0;
      prev_run_q        <= 1'b0;
      prev_generation_q <= 1'b0;
      proj_valid_q      <= 1'b0;
    end else begin
      if (tick_capture) begin
        tick_valid_q <= tick_has_ticks;
        if (!tick_has_ticks) prev_run_q <= 1'b0;
        if (tick_has_ticks && tick_restart) proj_valid_q <= 1'b0;
      end else if (issue && tick_last) begin
        tick_valid_q      <= 1'b0;
        prev_run_q        <= 1'b1;
        prev_generation_q <= tick_q.generation;
      end
      if (proj_capture) proj_valid_q <= 1'b1;
      else if (reduce) proj_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_capture && tick_has_ticks) begin
      tick_q.label      <= read_ctx.label;
      tick_q.slew       <= read_ctx.slew;
      tick_q.slew_rate  <= read_ctx.slew_rate;
      tick_q.slew_limit <= read_ctx.slew_limit;
      tick_q.generation <= read_ctx.generation;
      tick_q.epoch      <= read_ctx.epoch;
      tick_q.locked     <= read_ctx.locked;
      tick_q.holdover   <= read_ctx.holdover;
      tick_q.rate       <= read_rate;
      tick_q.last_tick  <= read_ticks - 1'b1;
      tick_q.step_span  <= SpanW'(StepBase) + (SpanW'(read_length) << 1);
    end
    if (tick_capture && tick_has_ticks) begin
      tick_m_q <= '0;
    end else if (issue) begin
      tick_m_q <= tick_m_q + 1'b1;
    end
  end

  // projected side: the walk moves one context per reduction, loading each on the way
  always_ff @(posedge clk) begin
    if (tick_capture && tick_has_ticks && tick_restart) begin
      proj_ptr_q <= head;
      fraction_q <= read_start;
    end else if (reduce) begin
      proj_ptr_q <= proj_ptr_next;
      fraction_q[FractionW-1:FracW] <= fraction_whole - WholeW'(proj_q.base_ticks);
    end else if (issue) begin
      fraction_q <= fraction_q + (FractionW'(1) << (FracW + 32'(tick_q.rate)));
    end
    if (proj_capture) begin
      proj_q.position    <= read_ctx.position;
      proj_q.tick_length <= read_ctx.tick_length;
      proj_q.drift       <= read_ctx.drift;
      proj_q.slew        <= read_ctx.slew;
      proj_q.slew_rate   <= read_ctx.slew_rate;
      proj_q.base_ticks  <= read_ctx.base_ticks;
      proj_q.step        <= read_ctx.step;
    end
  end

  // step span starts at the first tick that projects into a step interval
  assign step_start = proj_q.step & ~(step_seen_q & (step_ptr_q == proj_ptr_q));
  assign step_flag  = step_start | (step_left_q != '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      step_seen_q <= 1'b0;
      step_left_q <= '0;
    end else begin
      if (issue && step_start) begin
        step_seen_q <= 1'b1;
        step_left_q <= tick_q.step_span - 1'b1;
      end else begin
        if (fifo_pop && step_ptr_q == head) step_seen_q <= 1'b0;
        if (issue && step_left_q != '0) step_left_q <= step_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue && step_start) step_ptr_q <= proj_ptr_q;
  end

  // one tick per cycle at most, held with the datapath while the output is stalled
  assign advance = ~token_valid_o | token_ready_i;
  assign issue   = tick_valid_q & proj_valid_q & ~reduce & advance;

  always_comb begin
    job_token              = '0;
    job_token.generation   = tick_q.generation;
    job_token.last         = tick_last & next_epoch;
    job_token.tag.label    = tick_q.label;
    job_token.tag.index    = IndexW'(tick_m_q >> IndexShift);
    job_token.tag.epoch    = tick_q.epoch & (tick_m_q < BaseTicksW'(4));
    job_token.tag.locked   = tick_q.locked;
    job_token.tag.holdover = tick_q.holdover;
    job_token.tag.step     = step_flag;
  end

  btm_token_datapath #(
      .FractionW(JobFractionW),
      .OffsetW  (BaseTicksW)
  ) u_datapath (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .advance_i           (advance),
      .job_valid_i         (issue),
      .job_token_i         (job_token),
      .job_fraction_i      (fraction_q[JobFractionW-1:0]),
      .job_position_i      (proj_q.position),
      .job_tick_length_i   (proj_q.tick_length),
      .job_drift_i         (proj_q.drift),
      .job_slew_i          (proj_q.slew),
      .job_slew_rate_i     (proj_q.slew_rate),
      .job_tick_slew_i     (tick_q.slew),
      .job_tick_slew_rate_i(tick_q.slew_rate),
      .job_tick_offset_i   (tick_m_q << tick_q.rate),
      .job_slew_limit_i    (tick_q.slew_limit),
      .token_valid_o       (token_valid_o),
      .token_o             (token_o)
  );

endmodule
