module btm_final_fir_fv
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 2,
    parameter int unsigned MaxTaps = 64,
    // 1: out_ready always high and ticks offered back to back, for the latency bounds
    parameter bit Draining = 1'b0
) (
    input logic            clk,
    input logic            rst_ni,
    input logic            generation_q0,
    input fir_mode_e       mode0,
    input fir_mode_e       mode1,
    input logic            in_valid,
    input channel_sample_t in_sample,
    input logic            out_ready
);

  localparam int unsigned ChannelIndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned Depth = 8;
  localparam int unsigned SeqW = $clog2(Depth) + 1;
  localparam int unsigned TimeW = 9;
  localparam int unsigned LinearSteps = MaxTaps / 2;
  localparam int unsigned MinimumSteps = MaxTaps;
  localparam int unsigned IdleGap = 2 * NumChannels + 8;
  localparam int unsigned QuietBound = 2 * NumChannels + MinimumSteps + 12;

  cfg_t            cfg;
  cfg_t            cfg_gen    [2];
  bank_cfg_t       bank_cfg   [2];
  logic            in_ready;
  logic            out_valid;
  channel_sample_t out_sample;
  logic            overrun;

  // running from reset, generation g on bank g, both banks at the full length with a fixed mode
  always_comb begin
    cfg = '0;
    cfg.run = 1'b1;
    cfg.generation = generation_q0;
    cfg_gen[0] = cfg;
    cfg_gen[0].bank = 1'b0;
    cfg_gen[1] = cfg;
    cfg_gen[1].bank = 1'b1;
    bank_cfg[0] = '{mode: mode0, length: TapsW'(MaxTaps), delay: '0};
    bank_cfg[1] = '{mode: mode1, length: TapsW'(MaxTaps), delay: '0};
  end

  btm_final_fir #(
      .NumChannels(NumChannels),
      .MaxTaps    (MaxTaps)
  ) u_dut (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .cfg_gen_i         (cfg_gen),
      .bank_cfg_i        (bank_cfg),
      .coef_write_valid_i(1'b0),
      .coef_write_i      ('0),
      .in_valid_i        (in_valid),
      .in_i              (in_sample),
      .in_ready_o        (in_ready),
      .out_valid_o       (out_valid),
      .out_o             (out_sample),
      .out_ready_i       (out_ready),
      .overrun_o         (overrun)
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

  fir_mode_e mode0_q;
  fir_mode_e mode1_q;
  logic      generation_first_q;

  always_ff @(posedge clk) begin
    if (!checked_q) begin
      mode0_q            <= mode0;
      mode1_q            <= mode1;
      generation_first_q <= generation_q0;
    end
  end

  env_steady :
  assume property (@(posedge clk) !checked_q ||
      (mode0 == mode0_q && mode1 == mode1_q && generation_q0 == generation_first_q));

  // inputs follow the valid/ready rules, one sample per channel per tick in channel order
  logic                                in_wait_q;
  channel_sample_t                     in_sample_q;
  logic            [ChannelIndexW-1:0] in_channel_q;
  logic            [ChannelIndexW-1:0] out_channel_q;
  logic                                take;
  logic                                give;
  logic                                last_channel;

  assign take = in_valid && in_ready;
  assign give = out_valid && out_ready;
  assign last_channel = 32'(in_channel_q) == NumChannels - 1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q     <= 1'b0;
      in_channel_q  <= '0;
      out_channel_q <= '0;
    end else begin
      in_wait_q <= in_valid && !in_ready;
      if (take) in_channel_q <= last_channel ? '0 : in_channel_q + 1'b1;
      if (give)
        out_channel_q <= (32'(out_channel_q) == NumChannels - 1) ? '0 : out_channel_q + 1'b1;
    end
  end

  always_ff @(posedge clk) in_sample_q <= in_sample;

  env_in_held :
  assume property (@(posedge clk) !rst_ni || !in_wait_q || (in_valid && in_sample == in_sample_q));

  env_in_order :
  assume property (@(posedge clk) !in_valid || in_sample.channel == ChannelW'(in_channel_q));

  env_draining :
  assume property (@(posedge clk) !Draining || out_ready);

  // ticks: every channel shares the input parity, so a tick is all outputs or none; the time tag's
  // step bit is the tag that each output must carry from its input
  logic            odd_q;
  logic [SeqW-1:0] in_seq_q;
  logic [SeqW-1:0] out_seq_q;
  logic [SeqW-1:0] owed;
  logic            tag_q         [Depth];
  logic            expected_tag;
  logic            input_minimum;

  assign owed = in_seq_q - out_seq_q;
  assign expected_tag = tag_q[out_seq_q[SeqW-2:0]];
  assign input_minimum = in_sample.generation ? (mode1 == ModeMinimum) : (mode0 == ModeMinimum);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_q     <= 1'b0;
      in_seq_q  <= '0;
      out_seq_q <= '0;
    end else begin
      if (take && last_channel) odd_q <= !odd_q;
      if (take && odd_q) in_seq_q <= in_seq_q + 1'b1;
      if (give) out_seq_q <= out_seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take && odd_q) tag_q[in_seq_q[SeqW-2:0]] <= in_sample.tag.step;
  end

  // the generation only changes between ticks
  logic tick_generation_q;

  always_ff @(posedge clk) begin
    if (take) tick_generation_q <= in_sample.generation;
  end

  env_generation_per_tick :
  assume property (@(posedge clk) !rst_ni || !in_valid || in_channel_q == '0 ||
      in_sample.generation == tick_generation_q);

  // every output is owed, in channel order, and carries its input's tag
  sched_owed :
  assert property (@(posedge clk) !rst_ni || !give ||
      (owed != '0 && out_sample.channel == ChannelW'(out_channel_q) &&
       out_sample.tag.step == expected_tag));

  sched_no_overrun :
  assert property (@(posedge clk) !rst_ni || !overrun);

  // nothing is lost: an output owed is offered once the lane could have finished it
  logic [TimeW-1:0] quiet_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) quiet_q <= '0;
    else if (take || give) quiet_q <= '0;
    else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
  end

  sched_none_lost :
  assert property (@(posedge clk) !rst_ni || owed == '0 || out_valid ||
      quiet_q <= TimeW'(QuietBound));

  // bounds with the output not held: an odd tick whose first sample meets an idle lane gives its
  // first output K + 12 cycles and its last C x K + 12 cycles after that sample
  logic [TimeW-1:0] now_q;
  logic [TimeW-1:0] tick_start_q;
  logic [TimeW-1:0] steps_q;
  logic             tick_armed_q;
  logic             first_pending_q;
  logic [TimeW-1:0] since_start;
  logic             lane_idle;

  assign since_start = now_q - tick_start_q;
  assign lane_idle   = owed == '0 && quiet_q >= TimeW'(IdleGap);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q           <= '0;
      tick_start_q    <= '0;
      steps_q         <= '0;
      tick_armed_q    <= 1'b0;
      first_pending_q <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      if (take && odd_q && in_channel_q == '0 && lane_idle) begin
        tick_start_q    <= now_q;
        steps_q         <= TimeW'(input_minimum ? MinimumSteps : LinearSteps);
        tick_armed_q    <= 1'b1;
        first_pending_q <= 1'b1;
      end else begin
        if (give) first_pending_q <= 1'b0;
        if (give && 32'(out_channel_q) == NumChannels - 1) tick_armed_q <= 1'b0;
      end
    end
  end

  // back to back: the rest of an armed tick is offered without a gap
  env_back_to_back :
  assume property (@(posedge clk) !(Draining && tick_armed_q && in_channel_q != '0) || in_valid);

  sched_first_bound :
  assert property (@(posedge clk) !(rst_ni && Draining && first_pending_q) ||
      since_start <= steps_q + TimeW'(12));

  sched_tick_bound :
  assert property (@(posedge clk) !(rst_ni && Draining && tick_armed_q) ||
      32'(since_start) <= NumChannels * 32'(steps_q) + 12);

  // reachability: both banks, both modes, a stalled output and a full input buffer
  cover_bank0_linear :
  cover property (@(posedge clk) rst_ni && give && !out_sample.generation && mode0 == ModeLinear);

  cover_bank1_minimum :
  cover property (@(posedge clk) rst_ni && give && out_sample.generation && mode1 == ModeMinimum);

  cover_output_stall :
  cover property (@(posedge clk) rst_ni && out_valid && !out_ready && owed > SeqW'(1));

  cover_input_stall :
  cover property (@(posedge clk) rst_ni && in_valid && !in_ready && owed > SeqW'(NumChannels));

  cover_first_exact :
  cover property (@(posedge clk) rst_ni && Draining && first_pending_q && give &&
      since_start == steps_q + TimeW'(12));

endmodule
