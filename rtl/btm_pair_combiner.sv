module btm_pair_combiner
  import btm_pkg::*;
  import btm_pair_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned OutDepth = 8,
    localparam int unsigned OutCountW = $clog2(OutDepth + 1)
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  logic                              run_i,
    input  logic                              start_i,
    input  pair_cfg_t                         pair_cfg_i,
    input  logic            [NumChannels-1:0] converged_i,
    input  logic                              in_valid_i,
    input  grid_sample_t                      in_i,
    output logic                              in_ready_o,
    output logic            [    StreamW-1:0] health_stream_o,
    input  logic            [    HealthW-1:0] health_i,
    input  logic            [  OutCountW-1:0] out_count_i,
    output logic                              out_push_o,
    output channel_sample_t                   out_data_o,
    output logic                              fallback_o,
    output logic                              gain_rd_en_o,
    output logic            [   ChannelW-1:0] gain_rd_channel_o,
    input  logic signed     [      GainW-1:0] gain_i,
    output logic                              front_busy_o,
    output logic                              pair_valid_o,
    output logic            [   ChannelW-1:0] pair_channel_o,
    output sample_t                           pair_a_o,
    output sample_t                           pair_b_o,
    output logic                              pair_a_bad_o,
    output logic                              pair_b_bad_o,
    output logic                              pair_generation_o
);

  localparam int unsigned NumStreams = 2 * NumChannels;
  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned SmoothShift = 4;
  localparam int unsigned SmoothW = SampleW + SmoothShift;
  localparam int unsigned WeightW = 32;
  localparam int unsigned StepW = WeightW + 1;
  localparam int unsigned LengthW = 16;
  localparam int unsigned CountW = 16;
  localparam int unsigned WideW = SampleW + 1;
  localparam int unsigned CreditW = OutCountW + 2;
  localparam int unsigned InflightW = 4;
  localparam int unsigned TurnW = 3;
  localparam int unsigned ProductW = SampleW + GainW;
  localparam int unsigned RoundW = ProductW - GainFracW + 1;

  // cycles of ready low after the last stream of a tick, so a channel's next read
  // never comes before its state write-back (c4, or one cycle later when deferred)
  localparam logic [TurnW-1:0] Turnaround = TurnW'(6);

  localparam logic [StreamW-1:0] LastStream = StreamW'(NumStreams - 1);
  localparam logic [ChannelAddrW-1:0] LastChannel = ChannelAddrW'(NumChannels - 1);

  typedef struct packed {
    logic [CountW-1:0]  count;
    logic [SmoothW-1:0] smooth;
  } disagree_t;

  localparam int unsigned AccW = $bits(disagree_t);

  // acc holds the weight during a crossfade and the disagreement state while averaging
  typedef struct packed {
    logic [AccW-1:0] acc;
    logic            a_bad;
    logic            b_bad;
    logic            hold;
    logic            from_b;
    logic            settling;
    pair_source_e    source;
  } chan_state_t;

  localparam int unsigned StateW = $bits(chan_state_t);

  typedef struct packed {
    logic [ChannelW-1:0] channel;
    logic                generation;
    tick_tag_t           tag;
  } pair_info_t;

  typedef struct packed {
    sample_t sample;
    sample_flags_t      flags;
    logic [HealthW-1:0] health;
  } stream_in_t;

  typedef struct packed {
    sample_flags_t      flags;
    logic [HealthW-1:0] health;
  } stream_tag_t;

  localparam chan_state_t StartState = '{
      acc: '0,
      a_bad: 1'b0,
      b_bad: 1'b0,
      hold: 1'b0,
      from_b: 1'b0,
      settling: 1'b1,
      source: SourceA
  };

  logic                             active_q;
  logic                             take;
  logic                             turn_busy;
  logic          [       TurnW-1:0] turn_q;
  logic                             sweep_q;
  logic          [ChannelAddrW-1:0] sweep_addr_q;
  logic          [   InflightW-1:0] inflight;
  logic                             credit_ok;
  logic          [       StepW-1:0] step;
  logic                             step_valid;

  // configuration copies
  logic          [     SampleW-1:0] limit_q;
  logic                             time_zero_q;
  logic          [      CountW-1:0] time_last_q;

  // input and health lookup
  logic                             s1_valid_q;
  grid_sample_t                     s1_sample_q;
  logic          [    ChannelW-1:0] s1_channel;
  logic          [ MaxChannels-1:0] converged_all;
  logic                             s2_valid_q;
  grid_sample_t                     s2_sample_q;
  logic                             s2_converged_q;
  stream_in_t                       hold_a_q;
  pair_info_t                       hold_info_q;
  logic                             hold_converged_q;

  // gain stages m1 to m3
  logic                             m1_valid_q;
  logic                             m2_valid_q;
  logic                             m3_valid_q;
  stream_in_t                       m1_a_q;
  stream_in_t                       m2_a_q;
  stream_in_t                       m3_a_q;
  stream_tag_t                      m1_b_q;
  stream_tag_t                      m2_b_q;
  stream_tag_t                      m3_b_q;
  pair_info_t                       m1_info_q;
  pair_info_t                       m2_info_q;
  pair_info_t                       m3_info_q;
  logic                             m1_converged_q;
  logic                             m2_converged_q;
  logic                             m3_converged_q;
  logic signed   [    ProductW-1:0] m3_product;
  logic signed   [      RoundW-1:0] m3_round_sum;
  logic signed   [      RoundW-1:0] m3_rounded;
  logic                             unused_rounded;
  sample_t                          m3_gained;
  logic                             m3_clip;

  // state memory
  logic                             state_rd_en;
  logic          [ChannelAddrW-1:0] state_rd_addr;
  logic          [      StateW-1:0] state_rd_data;
  logic                             state_write_due;
  logic                             state_write;
  logic                             state_defer_q;
  logic                             state_ram_en;
  logic                             state_ram_we;
  logic          [ChannelAddrW-1:0] state_ram_addr;
  chan_state_t                      state_ram_wdata;
  logic                             read_s1_q;
  logic                             read_s2_q;
  chan_state_t                      state_q;

  // stage c1
  logic                             c1_valid_q;
  pair_info_t                       c1_info_q;
  stream_in_t                       c1_a_q;
  stream_in_t                       c1_b_q;
  logic                             c1_converged_q;
  logic                             c1_a_bad;
  logic                             c1_b_bad;
  logic                             c1_restart;
  pair_source_e                     c1_base_source;
  logic                             c1_enter;
  logic          [       WideW-1:0] c1_sum;
  logic                             unused_sum;
  logic          [       WideW-1:0] c1_diff;
  logic          [     SampleW-1:0] c1_neg_diff;
  logic          [     WeightW-1:0] c1_weight;
  disagree_t                        c1_disagree;

  // stage c2
  logic                             c2_valid_q;
  pair_info_t                       c2_info_q;
  stream_in_t                       c2_a_q;
  stream_in_t                       c2_b_q;
  logic                             c2_from_b_q;
  logic          [     SmoothW-1:0] c2_smooth_base_q;
  logic                             c2_a_bad_q;
  logic                             c2_b_bad_q;
  pair_source_e                     c2_base_source_q;
  logic                             c2_base_settling_q;
  logic                             c2_enter_q;
  logic                             c2_hold_q;
  logic          [     WeightW-1:0] c2_weight_base_q;
  sample_t                          c2_average_q;
  logic          [     SampleW-1:0] c2_abs_q;
  logic                             c2_count_reach_q;
  logic          [      CountW-1:0] c2_count_inc_q;
  logic          [     SmoothW-1:0] c2_smooth;
  logic          [       StepW-1:0] c2_weight;
  logic          [       WideW-1:0] c2_delta_a;
  logic          [       WideW-1:0] c2_delta_b;

  // stage c3
  logic                             c3_valid_q;
  pair_info_t                       c3_info_q;
  stream_in_t                       c3_a_q;
  stream_in_t                       c3_b_q;
  logic                             c3_from_b_q;
  logic                             c3_a_bad_q;
  logic                             c3_b_bad_q;
  pair_source_e                     c3_base_source_q;
  logic                             c3_base_settling_q;
  logic                             c3_enter_q;
  logic                             c3_hold_q;
  sample_t                          c3_average_q;
  logic          [     SmoothW-1:0] c3_smooth_q;
  logic          [       StepW-1:0] c3_weight_q;
  logic          [       WideW-1:0] c3_delta_a_q;
  logic          [       WideW-1:0] c3_delta_b_q;
  logic                             c3_count_reach_q;
  logic          [      CountW-1:0] c3_count_inc_q;
  logic                             c3_above;
  logic                             c3_fire;
  chan_state_t                      c3_next;
  sample_t                          c3_direct;
  sample_flags_t                    c3_flags;

  // stages c4 to c6, crossfade product and output
  logic                             c4_valid_q;
  pair_info_t                       c4_info_q;
  chan_state_t                      c4_state_q;
  logic                             c4_fire_q;
  sample_t                          c4_direct_q;
  sample_flags_t                    c4_flags_q;
  sample_t                          c4_origin_q;
  logic          [       WideW-1:0] c4_delta_q;
  logic          [            15:0] c4_weight_q;
  logic                             c5_valid;
  logic                             c6_valid;

  // crossfade step from the programmed length
  btm_pair_recip #(
      .LengthW(LengthW),
      .WeightW(WeightW)
  ) u_recip (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .length_i(pair_cfg_i.crossfade_length),
      .step_o  (step),
      .valid_o (step_valid)
  );

  // input acceptance
  assign inflight = InflightW'(s1_valid_q & s1_sample_q.stream[0]) +
      InflightW'(s2_valid_q & s2_sample_q.stream[0]) + InflightW'(m1_valid_q) +
      InflightW'(m2_valid_q) + InflightW'(m3_valid_q) + InflightW'(c1_valid_q) +
      InflightW'(c2_valid_q) + InflightW'(c3_valid_q) + InflightW'(c4_valid_q) +
      InflightW'(c5_valid) + InflightW'(c6_valid);
  assign credit_ok = (CreditW'(out_count_i) + CreditW'(inflight)) < CreditW'(OutDepth);
  assign turn_busy = (turn_q != '0);
  assign in_ready_o = active_q & (~run_i | (~sweep_q & ~turn_busy & step_valid & credit_ok));
  assign take = in_valid_i & in_ready_o & run_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      turn_q   <= '0;
    end else begin
      active_q <= 1'b1;
      if (take && in_i.stream == LastStream) turn_q <= Turnaround;
      else if (turn_busy) turn_q <= turn_q - 1'b1;
    end
  end

  // clearing sweep after reset and at run rising
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (start_i) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == LastChannel) sweep_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q     <= '0;
      time_zero_q <= 1'b1;
      time_last_q <= '0;
    end else begin
      limit_q     <= pair_cfg_i.disagree_limit;
      time_zero_q <= (pair_cfg_i.disagree_time == '0);
      time_last_q <= pair_cfg_i.disagree_time - 1'b1;
    end
  end

  // s1: input register, health address and state read for stream A
  assign s1_channel = s1_sample_q.stream[StreamW-1:1];
  assign converged_all = MaxChannels'(converged_i);
  assign health_stream_o = s1_sample_q.stream;
  assign state_rd_en = m1_valid_q;
  assign state_rd_addr = ChannelAddrW'(m1_info_q.channel);
  assign gain_rd_en_o = take & in_i.stream[0];
  assign gain_rd_channel_o = in_i.stream[StreamW-1:1];
  assign front_busy_o = s1_valid_q | s2_valid_q | m1_valid_q | m2_valid_q | m3_valid_q | c1_valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
      c1_valid_q <= 1'b0;
      read_s1_q  <= 1'b0;
      read_s2_q  <= 1'b0;
    end else begin
      s1_valid_q <= take;
      s2_valid_q <= s1_valid_q & run_i;
      m1_valid_q <= s2_valid_q & s2_sample_q.stream[0] & run_i;
      m2_valid_q <= m1_valid_q & run_i;
      m3_valid_q <= m2_valid_q & run_i;
      c1_valid_q <= m3_valid_q & run_i;
      read_s1_q  <= state_rd_en;
      read_s2_q  <= read_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take) s1_sample_q <= in_i;
    if (s1_valid_q) begin
      s2_sample_q    <= s1_sample_q;
      s2_converged_q <= converged_all[s1_channel];
    end
  end

  // s2: health arrives, stream A waits for its partner
  always_ff @(posedge clk) begin
    if (s2_valid_q && !s2_sample_q.stream[0]) begin
      hold_a_q.sample        <= s2_sample_q.sample;
      hold_a_q.flags         <= s2_sample_q.flags;
      hold_a_q.health        <= health_i;
      hold_info_q.channel    <= s2_sample_q.stream[StreamW-1:1];
      hold_info_q.generation <= s2_sample_q.generation;
      hold_info_q.tag        <= s2_sample_q.tag;
      hold_converged_q       <= s2_converged_q;
    end
    if (s2_valid_q && s2_sample_q.stream[0]) begin
      m1_a_q         <= hold_a_q;
      m1_info_q      <= hold_info_q;
      m1_converged_q <= hold_converged_q;
      m1_b_q.flags   <= s2_sample_q.flags;
      m1_b_q.health  <= health_i;
    end
    if (m1_valid_q) begin
      m2_a_q         <= m1_a_q;
      m2_info_q      <= m1_info_q;
      m2_converged_q <= m1_converged_q;
      m2_b_q         <= m1_b_q;
    end
    if (m2_valid_q) begin
      m3_a_q         <= m2_a_q;
      m3_info_q      <= m2_info_q;
      m3_converged_q <= m2_converged_q;
      m3_b_q         <= m2_b_q;
    end
    if (m3_valid_q) begin
      c1_a_q            <= m3_a_q;
      c1_info_q         <= m3_info_q;
      c1_converged_q    <= m3_converged_q;
      c1_b_q.sample     <= m3_gained;
      c1_b_q.flags      <= m3_b_q.flags;
      c1_b_q.flags.clip <= m3_b_q.flags.clip | m3_clip;
      c1_b_q.health     <= m3_b_q.health;
    end
    if (read_s2_q) state_q <= chan_state_t'(state_rd_data);
  end

  // gain on B, the gain read in the cycle of the take arrives with s2
  btm_pair_lms_mult #(
      .AW(SampleW),
      .BW(GainW)
  ) u_gain_mult (
      .clk      (clk),
      .en_i     ({m2_valid_q, m1_valid_q, s2_valid_q & s2_sample_q.stream[0]}),
      .a_i      (s2_sample_q.sample),
      .b_i      (gain_i),
      .product_o(m3_product)
  );

  // m3: gB = floor((g x B + 2^21) / 2^22), saturated to 24 bits
  assign m3_round_sum = $signed(m3_product[ProductW-1:GainFracW-1]) + RoundW'(1);
  assign m3_rounded = m3_round_sum >>> 1;
  assign unused_rounded = ^{m3_product[GainFracW-2:0], m3_rounded[RoundW-1]};
  always_comb begin
    m3_clip = 1'b0;
    if (m3_rounded > RoundW'(SampleMax)) begin
      m3_gained = SampleMax;
      m3_clip   = 1'b1;
    end else if (m3_rounded < RoundW'(SampleMin)) begin
      m3_gained = SampleMin;
      m3_clip   = 1'b1;
    end else begin
      m3_gained = m3_rounded[SampleW-1:0];
    end
  end

  // pair for the estimator
  assign pair_valid_o = c1_valid_q;
  assign pair_channel_o = c1_info_q.channel;
  assign pair_a_o = c1_a_q.sample;
  assign pair_b_o = c1_b_q.sample;
  assign pair_a_bad_o = c1_a_q.flags.unstable;
  assign pair_b_bad_o = c1_b_q.flags.unstable;
  assign pair_generation_o = c1_info_q.generation;

  // one port: a write-back that meets a read waits one cycle, and reads and
  // write-backs each come at most every second cycle, so it never waits longer
  assign state_write_due = c4_valid_q & run_i;
  assign state_write = (state_write_due & ~state_rd_en) | state_defer_q;
  assign state_ram_en = sweep_q | state_rd_en | state_write;
  assign state_ram_we = sweep_q | ~state_rd_en;
  assign state_ram_addr = sweep_q ? sweep_addr_q :
      state_rd_en ? state_rd_addr : ChannelAddrW'(c4_info_q.channel);
  assign state_ram_wdata = sweep_q ? StartState : c4_state_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_defer_q <= 1'b0;
    end else begin
      state_defer_q <= state_write_due & state_rd_en;
    end
  end

  btm_ram_sp #(
      .Depth(NumChannels),
      .Width(StateW)
  ) u_state_ram (
      .clk    (clk),
      .en_i   (state_ram_en),
      .we_i   (state_ram_we),
      .addr_i (state_ram_addr),
      .wdata_i(state_ram_wdata),
      .rdata_o(state_rd_data)
  );

  // c1: restart detection, sums and differences
  assign c1_a_bad = c1_a_q.flags.unstable;
  assign c1_b_bad = c1_b_q.flags.unstable;
  assign c1_restart = (state_q.a_bad & ~c1_a_bad) | (state_q.b_bad & ~c1_b_bad);
  assign c1_base_source = c1_restart ? SourceA : state_q.source;
  assign c1_enter = ~c1_a_bad & ~c1_b_bad & ~c1_restart & c1_converged_q & ~state_q.hold &
      ((state_q.source == SourceA) | (state_q.source == SourceB));
  assign c1_weight = (state_q.source == SourceCrossfade) ? state_q.acc[WeightW-1:0] : '0;
  assign c1_disagree = (state_q.source == SourceAverage) ? disagree_t'(state_q.acc) : '0;
  assign c1_sum = WideW'(c1_a_q.sample) + WideW'(c1_b_q.sample) + 1'b1;
  assign unused_sum = c1_sum[0];
  assign c1_diff = WideW'(c1_a_q.sample) - WideW'(c1_b_q.sample);
  assign c1_neg_diff = c1_b_q.sample - c1_a_q.sample;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q & run_i;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_valid_q) begin
      c2_info_q <= c1_info_q;
      c2_a_q <= c1_a_q;
      c2_b_q <= c1_b_q;
      c2_from_b_q <= state_q.from_b;
      c2_smooth_base_q <= c1_disagree.smooth;
      c2_a_bad_q <= c1_a_bad;
      c2_b_bad_q <= c1_b_bad;
      c2_base_source_q <= c1_base_source;
      c2_base_settling_q <= c1_restart | state_q.settling;
      c2_enter_q <= c1_enter;
      c2_hold_q <= state_q.hold & c1_converged_q & ~c1_restart;
      c2_weight_base_q <= c1_weight;
      c2_average_q <= c1_sum[WideW-1:1];
      c2_abs_q <= c1_diff[WideW-1] ? c1_neg_diff : c1_diff[SampleW-1:0];
      c2_count_reach_q <= time_zero_q | (c1_disagree.count >= time_last_q);
      c2_count_inc_q <= (c1_disagree.count == '1) ? c1_disagree.count : c1_disagree.count + 1'b1;
    end
  end

  // c2: average, smoothed difference, crossfade weight
  assign c2_smooth  = c2_smooth_base_q - (c2_smooth_base_q >> SmoothShift) + SmoothW'(c2_abs_q);
  assign c2_weight  = StepW'(c2_weight_base_q) + step;
  assign c2_delta_a = WideW'(c2_average_q) - WideW'(c2_a_q.sample);
  assign c2_delta_b = WideW'(c2_average_q) - WideW'(c2_b_q.sample);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_valid_q <= 1'b0;
    end else begin
      c3_valid_q <= c2_valid_q & run_i;
    end
  end

  always_ff @(posedge clk) begin
    if (c2_valid_q) begin
      c3_info_q          <= c2_info_q;
      c3_a_q             <= c2_a_q;
      c3_b_q             <= c2_b_q;
      c3_from_b_q        <= c2_from_b_q;
      c3_a_bad_q         <= c2_a_bad_q;
      c3_b_bad_q         <= c2_b_bad_q;
      c3_base_source_q   <= c2_base_source_q;
      c3_base_settling_q <= c2_base_settling_q;
      c3_enter_q         <= c2_enter_q;
      c3_hold_q          <= c2_hold_q;
      c3_average_q       <= c2_average_q;
      c3_smooth_q        <= c2_smooth;
      c3_weight_q        <= c2_weight;
      c3_delta_a_q       <= c2_delta_a;
      c3_delta_b_q       <= c2_delta_b;
      c3_count_reach_q   <= c2_count_reach_q;
      c3_count_inc_q     <= c2_count_inc_q;
    end
  end

  // c3: disagreement test and source selection
  assign c3_above = (c3_smooth_q[SmoothW-1:SmoothShift] > limit_q);
  assign c3_fire = (c3_base_source_q == SourceAverage) & ~c3_a_bad_q & ~c3_b_bad_q & c3_above &
      c3_count_reach_q;

  always_comb begin
    c3_next.a_bad    = c3_a_bad_q;
    c3_next.b_bad    = c3_b_bad_q;
    c3_next.settling = c3_base_settling_q & ~c3_enter_q;
    c3_next.hold     = c3_hold_q | c3_fire;
    c3_next.from_b   = c3_enter_q ? (c3_base_source_q == SourceB) : c3_from_b_q;

    if (c3_a_bad_q && c3_b_bad_q) begin
      c3_next.source = (c3_base_source_q == SourceB) ? SourceB : SourceA;
    end else if (c3_a_bad_q) begin
      c3_next.source = SourceB;
    end else if (c3_b_bad_q) begin
      c3_next.source = SourceA;
    end else begin
      unique case (c3_base_source_q)
        SourceCrossfade: begin
          c3_next.source = c3_weight_q[WeightW] ? SourceAverage : SourceCrossfade;
        end
        SourceAverage: begin
          if (!c3_fire) c3_next.source = SourceAverage;
          else if (c3_a_q.health <= c3_b_q.health) c3_next.source = SourceA;
          else c3_next.source = SourceB;
        end
        SourceA, SourceB: begin
          if (!c3_enter_q) c3_next.source = c3_base_source_q;
          else c3_next.source = c3_weight_q[WeightW] ? SourceAverage : SourceCrossfade;
        end
      endcase
    end

    unique case (c3_next.source)
      SourceCrossfade: c3_next.acc = AccW'(c3_weight_q[WeightW-1:0]);
      SourceAverage: c3_next.acc = {c3_above ? c3_count_inc_q : CountW'(0), c3_smooth_q};
      SourceA, SourceB: c3_next.acc = '0;
    endcase
  end

  always_comb begin
    unique case (c3_next.source)
      SourceA: begin
        c3_direct = c3_a_q.sample;
        c3_flags  = c3_a_q.flags;
      end
      SourceB: begin
        c3_direct = c3_b_q.sample;
        c3_flags  = c3_b_q.flags;
      end
      SourceAverage, SourceCrossfade: begin
        c3_direct = c3_average_q;
        c3_flags  = c3_a_q.flags | c3_b_q.flags;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      c4_valid_q <= 1'b0;
      c4_fire_q  <= 1'b0;
    end else begin
      c4_valid_q <= c3_valid_q & run_i;
      c4_fire_q  <= c3_valid_q & run_i & c3_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (c3_valid_q) begin
      c4_info_q   <= c3_info_q;
      c4_state_q  <= c3_next;
      c4_direct_q <= c3_direct;
      c4_flags_q  <= c3_flags;
      c4_origin_q <= c3_next.from_b ? c3_b_q.sample : c3_a_q.sample;
      c4_delta_q  <= c3_next.from_b ? c3_delta_b_q : c3_delta_a_q;
      c4_weight_q <= c3_weight_q[WeightW-1:WeightW-16];
    end
  end

  assign fallback_o = c4_fire_q;

  // c4 to c6: crossfade product and output
  btm_pair_combiner_mix u_mix (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .run_i          (run_i),
      .c4_valid_i     (c4_valid_q),
      .c4_channel_i   (c4_info_q.channel),
      .c4_generation_i(c4_info_q.generation),
      .c4_tag_i       (c4_info_q.tag),
      .c4_settling_i  (c4_state_q.settling),
      .c4_source_i    (c4_state_q.source),
      .c4_direct_i    (c4_direct_q),
      .c4_flags_i     (c4_flags_q),
      .c4_origin_i    (c4_origin_q),
      .c4_delta_i     (c4_delta_q),
      .c4_weight_i    (c4_weight_q),
      .c5_valid_o     (c5_valid),
      .c6_valid_o     (c6_valid),
      .out_push_o     (out_push_o),
      .out_data_o     (out_data_o)
  );

endmodule
