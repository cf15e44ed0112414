module btm_token_fv
  import btm_pkg::*;
#(
    parameter int unsigned MaxBaseTicks = 64,
    parameter int unsigned MaxDelay     = 2
) (
    input logic          clk,
    input logic          rst_ni,
    input logic          ctx_valid,
    input interval_ctx_t ctx,
    input cfg_t          cfg_gen0,
    input cfg_t          cfg_gen1,
    input bank_cfg_t     bank_cfg0,
    input bank_cfg_t     bank_cfg1,
    input logic          token_ready
);

  localparam int unsigned SlotW = $clog2(ContextDepth);
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned TicksW = $clog2(MaxBaseTicks + 1);
  localparam int unsigned FlightDepth = 16;
  localparam int unsigned FlightW = $clog2(FlightDepth);
  localparam int unsigned ShadowW = 5;
  localparam int unsigned ShadowDepth = 1 << ShadowW;

  cfg_t        cfg_gen     [2];
  bank_cfg_t   bank_cfg    [2];
  logic        token_valid;
  grid_token_t token;
  logic        overrun;

  assign cfg_gen[0]  = cfg_gen0;
  assign cfg_gen[1]  = cfg_gen1;
  assign bank_cfg[0] = bank_cfg0;
  assign bank_cfg[1] = bank_cfg1;

  btm_token_gen u_dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .ctx_valid_i  (ctx_valid),
      .ctx_i        (ctx),
      .cfg_gen_i    (cfg_gen),
      .bank_cfg_i   (bank_cfg),
      .token_valid_o(token_valid),
      .token_o      (token),
      .token_ready_i(token_ready),
      .overrun_o    (overrun)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;
  logic past_ok_q = 1'b0;
  logic past_ok;

  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
    past_ok_q     <= rst_ni;
  end

  assign past_ok = rst_ni && past_ok_q;

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // Short intervals and bank delays keep the walks within reach, and the FIFO never fills in
  // the depth of the proof.
  logic      [RateW-1:0] push_rate;
  bank_cfg_t             push_bank;

  assign push_rate = cfg_gen[ctx.generation].rate;
  assign push_bank = bank_cfg[cfg_gen[ctx.generation].bank];

  env_short_interval :
  assume property (@(posedge clk) !ctx_valid || ctx.base_ticks <= BaseTicksW'(MaxBaseTicks));

  env_legal_rate :
  assume property (@(posedge clk) !ctx_valid || push_rate <= RateW'(MaxRate));

  // a running interval holds 4N ticks of its rate, and a generation keeps its rate until a stop
  logic                  pushed_any_q;
  logic                  pushed_generation_q;
  logic [     RateW-1:0] pushed_rate_last_q;
  logic [BaseTicksW-1:0] whole_mask;

  assign whole_mask = (BaseTicksW'(4) << push_rate) - 1'b1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_any_q <= 1'b0;
    end else if (ctx_valid) begin
      pushed_any_q        <= ctx.run;
      pushed_generation_q <= ctx.generation;
      pushed_rate_last_q  <= push_rate;
    end
  end

  env_whole_records :
  assume property (@(posedge clk) !ctx_valid || !ctx.run || (ctx.base_ticks & whole_mask) == '0);

  env_generation_rate :
  assume property (@(posedge clk) !ctx_valid || !ctx.run || !pushed_any_q ||
      ctx.generation != pushed_generation_q || push_rate == pushed_rate_last_q);

  // What each FIFO slot was pushed with: interval length, rate, run and generation. The record
  // keeps the low 5 bits of the slot, which cannot alias within the depth of the proof.
  logic              pushed_run_q [ShadowDepth];
  logic              pushed_gen_q [ShadowDepth];
  logic [TicksW-1:0] pushed_base_q[ShadowDepth];
  logic [ RateW-1:0] pushed_rate_q[ShadowDepth];
  logic [  PtrW-1:0] tail_q;
  logic [  PtrW-1:0] head;
  logic [  PtrW-1:0] count;

  assign head  = u_dut.head;
  assign count = u_dut.count;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) tail_q <= '0;
    else if (u_dut.u_fifo.write) tail_q <= tail_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (u_dut.u_fifo.write) begin
      pushed_run_q[tail_q[ShadowW-1:0]]  <= ctx.run;
      pushed_gen_q[tail_q[ShadowW-1:0]]  <= ctx.generation;
      pushed_base_q[tail_q[ShadowW-1:0]] <= TicksW'(ctx.base_ticks);
      pushed_rate_q[tail_q[ShadowW-1:0]] <= push_rate;
    end
  end

  // The context RAM is a cut point in the proof. Its read data carry the pushed interval length,
  // run flag, generation and rate of the slot read, and any value in every other field, within
  // the short bank delay.
  logic [ShadowW-1:0] read_slot_s1_q;
  logic [ShadowW-1:0] read_slot_s2_q;
  logic               read_now;
  logic [ TicksW-1:0] read_base;
  logic               read_run;
  logic [  RateW-1:0] read_rate;
  logic               read_generation;

  assign read_now = u_dut.u_fifo.read_s2_q;
  assign read_base = pushed_base_q[read_slot_s2_q];
  assign read_run = pushed_run_q[read_slot_s2_q];
  assign read_rate = pushed_rate_q[read_slot_s2_q];
  assign read_generation = pushed_gen_q[read_slot_s2_q];

  always_ff @(posedge clk) begin
    if (u_dut.u_fifo.read) read_slot_s1_q <= u_dut.u_fifo.ram_addr[ShadowW-1:0];
    if (u_dut.u_fifo.read_s1_q) read_slot_s2_q <= read_slot_s1_q;
  end

  env_read_data :
  assume property (@(posedge clk) !read_now || (
      u_dut.u_fifo.ram_rdata.ctx.base_ticks == BaseTicksW'(read_base) &&
      u_dut.u_fifo.ram_rdata.ctx.run == read_run && u_dut.u_fifo.ram_rdata.rate == read_rate &&
      u_dut.u_fifo.ram_rdata.ctx.generation == read_generation &&
      u_dut.u_fifo.ram_rdata.delay[BankDelayW-1:16] <= (BankDelayW - 16)'(MaxDelay)));

  // tick side, counted from the context at the head
  logic              issue;
  logic              tick_last;
  logic              capture;
  logic              capture_ticks;
  logic              pop;
  logic [TicksW-1:0] head_ticks;
  logic              head_run;
  logic [TicksW-1:0] ticks_q;
  logic [TicksW-1:0] issued_q;
  logic              running_q;

  assign issue         = u_dut.issue;
  assign tick_last     = u_dut.tick_last;
  assign capture       = u_dut.tick_capture;
  assign capture_ticks = capture && u_dut.tick_has_ticks;
  assign pop           = u_dut.fifo_pop;
  assign head_ticks    = pushed_base_q[head[ShadowW-1:0]] >> pushed_rate_q[head[ShadowW-1:0]];
  assign head_run      = pushed_run_q[head[ShadowW-1:0]];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ticks_q   <= '0;
      issued_q  <= '0;
      running_q <= 1'b0;
    end else if (capture_ticks) begin
      ticks_q   <= head_ticks;
      issued_q  <= '0;
      running_q <= 1'b1;
    end else if (issue) begin
      issued_q <= issued_q + 1'b1;
      if (tick_last) running_q <= 1'b0;
    end
  end

  // a context runs exactly when it was pushed with run set and has ticks at its rate
  tick_capture_run :
  assert property (@(posedge clk) !rst_ni || !capture ||
      (u_dut.tick_has_ticks == (head_run && head_ticks != '0)));

  // no tick for a stopped generation, and exactly the interval's ticks
  tick_running :
  assert property (@(posedge clk) !rst_ni || !issue || (running_q && head_run));

  tick_within :
  assert property (@(posedge clk) !rst_ni || !issue || issued_q < ticks_q);

  tick_all :
  assert property (@(posedge clk) !rst_ni || !issue || (tick_last == (issued_q + 1'b1 == ticks_q)));

  // contiguous indices m / 4 within the interval
  tick_index :
  assert property (@(posedge clk) !rst_ni || !issue ||
      u_dut.job_token.tag.index == IndexW'(issued_q >> 2));

  // the head is popped only after its last tick or as a context without ticks, and never while
  // the projected side still holds it
  pop_after_last :
  assert property (@(posedge clk) !rst_ni || !pop || (issue && tick_last) ||
      (capture && !u_dut.tick_has_ticks));

  pop_not_projected :
  assert property (@(posedge clk) !rst_ni || !pop || !u_dut.proj_valid_q ||
      !u_dut.tick_valid_q || u_dut.proj_ptr_q != head);

  projected_held :
  assert property (@(posedge clk) !rst_ni || !u_dut.tick_valid_q || !u_dut.proj_valid_q ||
      PtrW'(u_dut.proj_ptr_q - head) < count);

  last_next_held :
  assert property (@(posedge clk) !rst_ni || !(issue && tick_last) || count >= PtrW'(2));

  // one token per issued tick, in issue order, with the issue's index, generation and last
  typedef struct packed {
    logic [IndexW-1:0] index;
    logic              generation;
    logic              last;
  } flight_t;

  flight_t               flight_q       [FlightDepth];
  logic    [FlightW-1:0] flight_wr_q;
  logic    [FlightW-1:0] flight_rd_q;
  logic    [  FlightW:0] flight_count_q;
  logic                  accept;
  flight_t               expected;

  assign accept   = token_valid && token_ready;
  assign expected = flight_q[flight_rd_q];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_wr_q    <= '0;
      flight_rd_q    <= '0;
      flight_count_q <= '0;
    end else begin
      if (issue) flight_wr_q <= flight_wr_q + 1'b1;
      if (accept) flight_rd_q <= flight_rd_q + 1'b1;
      flight_count_q <= flight_count_q + (FlightW + 1)'(issue) - (FlightW + 1)'(accept);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      flight_q[flight_wr_q] <= '{
          index: u_dut.job_token.tag.index,
          generation: u_dut.job_token.generation,
          last: u_dut.job_token.last
      };
    end
  end

  token_from_tick :
  assert property (@(posedge clk) !rst_ni || !token_valid || flight_count_q != '0);

  token_in_order :
  assert property (@(posedge clk) !rst_ni || !token_valid || (token.tag.index == expected.index &&
      token.generation == expected.generation && token.last == expected.last));

  token_no_overrun :
  assert property (@(posedge clk) !rst_ni || !overrun);

  // reachability
  cover_interval_end :
  cover property (@(posedge clk) past_ok && issue && tick_last);

  cover_index_one :
  cover property (@(posedge clk) past_ok && accept && token.tag.index == IndexW'(1));

  cover_dropped :
  cover property (@(posedge clk) past_ok && capture && !u_dut.tick_has_ticks);

endmodule
