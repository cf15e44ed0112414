module btm_pair_lms
  import btm_pkg::*;
  import btm_pair_pkg::*;
#(
    parameter int unsigned NumChannels = 128
) (
    input  logic                             clk,
    input  logic                             rst_ni,
    input  logic                             run_i,
    input  logic                             start_i,
    input  lms_cfg_t                         lms_cfg_i,
    input  logic                             pair_valid_i,
    input  logic        [      ChannelW-1:0] pair_channel_i,
    input  sample_t                          pair_a_i,
    input  sample_t                          pair_b_i,
    input  logic                             pair_a_bad_i,
    input  logic                             pair_b_bad_i,
    input  logic        [         RateW-1:0] pair_rate_i,
    output logic                             busy_o,
    output logic                             sweep_o,
    output logic        [   NumChannels-1:0] converged_o,
    input  logic                             gain_rd_en_i,
    input  logic        [      ChannelW-1:0] gain_rd_channel_i,
    output logic signed [         GainW-1:0] gain_o,
    input  logic                             trim_rd_en_i,
    input  logic        [      ChannelW-1:0] trim_rd_channel_i,
    input  logic        [     TrimTickW-1:0] trim_rd_tick_i,
    output logic signed [         TrimW-1:0] trim_o,
    input  logic                             readout_rd_en_i,
    input  logic        [      ChannelW-1:0] readout_rd_channel_i,
    input  logic        [ReadoutSelectW-1:0] readout_rd_select_i,
    output logic        [      ReadoutW-1:0] readout_o
);

  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned Stages = 15;
  localparam int unsigned WideW = SampleW + 1;
  localparam int unsigned SlopeW = SampleW + 5;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned LogW = 5;
  localparam int unsigned AgeW = 16;
  localparam int unsigned TotalShiftW = 7;
  localparam int unsigned GainPreShift = 16;
  localparam int unsigned TrimPreShift = 24;
  localparam int unsigned ScaleW = ProductW + TrimPreShift + 2;
  localparam int unsigned GainStepW = 23;
  localparam int unsigned TrimStepW = 27;
  localparam int unsigned EnergyShift = 15;
  localparam int unsigned ResidualPreShift = 25;
  localparam int unsigned GainShift = GainStateW - GainW;
  localparam int unsigned TrimShift = TrimStateW - TrimW;
  localparam logic [FillW-1:0] HistoryFull = FillW'(HistoryDepth);
  localparam logic [ChannelAddrW-1:0] LastChannel = ChannelAddrW'(NumChannels - 1);
  localparam int unsigned BlockTickW = PairBlockLog + 1;
  localparam logic [PairBlockLog-1:0] LastBlockTick = PairBlockLog'(PairBlock - 1);
  localparam logic signed [GainW-1:0] StartGain = GainW'(GainOne >>> GainShift);

  typedef struct packed {
    sample_t a1;
    sample_t a2;
    sample_t h1;
    sample_t h2;
    sample_t h3;
    sample_t h4;
    logic [FillW-1:0] fill;
  } history_t;

  typedef struct packed {
    logic [EnergyW-1:0] energy;
    logic [EnergyW-1:0] slope_energy;
    logic [AgeW-1:0] age;
    logic signed [EnergyW:0] update;
    logic [EnergyW-1:0] residual;
    logic [ConvergeCountW-1:0] count;
    logic converged;
    logic signed [GainStateW-1:0] gain;
    logic signed [TrimStateW-1:0] trim;
  } loop_state_t;

  localparam int unsigned HistoryW = $bits(history_t);
  localparam int unsigned LoopW = $bits(loop_state_t);

  localparam loop_state_t StartLoop = '{
      energy: '0,
      slope_energy: '0,
      age: '0,
      update: '0,
      residual: EnergyMax,
      count: '0,
      converged: 1'b0,
      gain: GainOne,
      trim: '0
  };

  typedef struct packed {
    logic [ChannelAddrW-1:0] channel;
    logic [RateW-1:0] rate;
    logic publish;
    logic slot;
    logic flagged;
    logic full;
    sample_t a;
    sample_t b;
    sample_t c;
    logic signed [WideW-1:0] diff_x;
    logic signed [WideW-1:0] diff_y;
    logic signed [WideW-1:0] err_raw;
    sample_t err;
    sample_t slope;
    loop_state_t loop;
    logic signed [ProductW-1:0] prod_gain;
    logic signed [ProductW-1:0] prod_trim;
    logic signed [ProductW-1:0] prod_err;
    logic signed [EnergyW:0] diff_energy;
    logic signed [EnergyW:0] diff_slope;
    logic [EnergyW-1:0] energy;
    logic [EnergyW-1:0] slope_energy;
    logic [AgeW-1:0] age;
    logic [ShiftW-1:0] energy_step;
    logic settled;
    logic [LogW-1:0] energy_log;
    logic energy_ok;
    logic slope_ok;
    logic [EnergyW-1:0] residual_in;
    logic signed [EnergyW:0] diff_residual;
    logic [EnergyW-1:0] residual;
    logic signed [GainStepW-1:0] gain_scaled;
    logic signed [TrimStepW-1:0] trim_scaled;
    logic signed [GainStepW-2:0] gain_step;
    logic signed [TrimStepW-2:0] trim_step;
    logic signed [GainStateW-1:0] gain;
    logic signed [TrimStateW-1:0] trim;
    logic signed [EnergyW:0] update_in;
    logic signed [EnergyW:0] diff_update;
    logic signed [EnergyW:0] update;
    lms_status_t status;
  } stage_t;

  // floor(log2(x)), zero for zero
  function automatic logic [LogW-1:0] log2_floor(input logic [EnergyW-1:0] value);
    log2_floor = '0;
    for (int i = 1; i < EnergyW; i++) begin
      if (value[i]) log2_floor = LogW'(i);
    end
  endfunction

  // floor(x / 2^shift) of a signed difference, for the smoothing filters
  function automatic logic [EnergyW-1:0] smooth(input logic [EnergyW-1:0] state,
                                                input logic signed [EnergyW:0] diff,
                                                input logic [ShiftW-1:0] shift);
    logic signed [EnergyW:0] step;
    step   = diff >>> shift;
    smooth = EnergyW'({1'b0, state} + step);
  endfunction

  // min(floor(x / 2^15), 2^31 - 1) of a square
  function automatic logic [EnergyW-1:0] energy_of(input logic signed [ProductW-1:0] square);
    logic [ProductW-1:0] scaled;
    scaled = ProductW'(square) >> EnergyShift;
    energy_of = (scaled > ProductW'(EnergyMax)) ? EnergyMax : scaled[EnergyW-1:0];
  endfunction

  // floor(p x 2^(pre + 1 - shift)), limited to +/-limit
  function automatic logic signed [TrimStepW-1:0] scale(
      input logic signed [ProductW-1:0] product, input int unsigned pre,
      input logic [TotalShiftW-1:0] shift, input longint limit);
    logic signed [ScaleW-1:0] wide;
    logic signed [ScaleW-1:0] moved;
    wide  = ScaleW'(product) <<< pre;
    moved = (shift == '0) ? (wide <<< 1) : (wide >>> (shift - 1'b1));
    if (moved > ScaleW'(limit)) scale = TrimStepW'(limit);
    else if (moved < -ScaleW'(limit)) scale = -TrimStepW'(limit);
    else scale = moved[TrimStepW-1:0];
  endfunction

  logic                             valid_q              [1:Stages];
  stage_t                           pipe_q               [1:Stages];
  stage_t                           next                 [1:Stages];
  logic                             sweep_q;
  logic        [  ChannelAddrW-1:0] sweep_addr_q;
  lms_cfg_t                         cfg_q;
  logic        [    BlockTickW-1:0] block_tick_q;

  logic                             hist_write_due;
  logic                             hist_write;
  logic                             hist_defer_q;
  logic                             hist_ram_en;
  logic                             hist_ram_we;
  logic        [  ChannelAddrW-1:0] hist_ram_addr;
  history_t                         hist_ram_wdata;
  history_t                         hist_rd;
  history_t                         hist_next;
  logic        [      HistoryW-1:0] hist_rd_data;
  logic        [  ChannelAddrW-1:0] hist_write_channel_q;
  history_t                         hist_write_data_q;

  logic                             loop_read;
  logic                             loop_write_due;
  logic                             loop_write;
  logic                             loop_defer_q;
  logic                             loop_ram_en;
  logic                             loop_ram_we;
  logic        [  ChannelAddrW-1:0] loop_ram_addr;
  logic        [         LoopW-1:0] loop_rd_data;
  loop_state_t                      loop_rd;

  logic                             out_write;
  logic        [  ChannelAddrW-1:0] out_addr;
  loop_state_t                      out_loop;
  lms_status_t                      out_status;
  logic signed [         GainW-1:0] out_gain;
  logic signed [         TrimW-1:0] out_trim;
  logic        [               1:0] slot_write;
  logic signed [         TrimW-1:0] slot_trim            [       2];
  logic                             slot_select_q;
  logic                             slot_select_2q;
  logic                             slot_zero_q;
  logic                             slot_zero_2q;
  logic                             slot_read_q;
  logic        [         TrimW-1:0] readout_trim;
  logic        [      ReadoutW-1:0] readout_gain_status;
  logic        [ReadoutSelectW-1:0] select_q;
  logic        [ReadoutSelectW-1:0] select_2q;
  logic                             readout_start_q;
  logic                             readout_start_2q;
  logic        [   NumChannels-1:0] converged_q;

  logic signed [      ProductW-1:0] square;
  logic signed [      ProductW-1:0] product;
  logic signed [      ProductW-1:0] square_err;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= DefaultLmsCfg;
    end else begin
      cfg_q <= lms_cfg_i;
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

  assign sweep_o = sweep_q;

  // tick number within the block, counted at the pair of the last channel
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      block_tick_q <= '0;
    end else if (start_i || sweep_q) begin
      block_tick_q <= '0;
    end else if (pair_valid_i && ChannelAddrW'(pair_channel_i) == LastChannel) begin
      block_tick_q <= block_tick_q + 1'b1;
    end
  end

  // channel numbers are wider than the RAM address in small builds
  logic unused_channel;
  assign unused_channel = ^{
    pair_channel_i,
    gain_rd_channel_i,
    trim_rd_channel_i,
    readout_rd_channel_i
  };

  // only the block parity of a read's tick selects the slot
  logic unused_tick;
  assign unused_tick = ^{trim_rd_tick_i[TrimTickW-1:PairBlockLog+2], trim_rd_tick_i[PairBlockLog:0]};

  // stage valids, flushed by a start
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 1; i <= Stages; i++) valid_q[i] <= 1'b0;
    end else begin
      valid_q[1] <= pair_valid_i & ~start_i & ~sweep_q;
      for (int i = 2; i <= Stages; i++) valid_q[i] <= valid_q[i-1] & ~start_i;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_valid_i) pipe_q[1] <= next[1];
    for (int i = 2; i <= Stages; i++) begin
      if (valid_q[i-1]) pipe_q[i] <= next[i];
    end
  end

  always_comb begin
    busy_o = hist_defer_q | loop_defer_q;
    for (int i = 1; i <= Stages; i++) busy_o = busy_o | valid_q[i];
  end

  // state reads at the pair, history write-back at e2, loop write-back at the end
  assign hist_rd = history_t'(hist_rd_data);
  assign loop_rd = loop_state_t'(loop_rd_data);
  assign hist_write_due = valid_q[2];
  assign hist_write = (hist_write_due & ~pair_valid_i) | hist_defer_q;
  assign hist_ram_en = sweep_q | pair_valid_i | hist_write;
  assign hist_ram_we = sweep_q | ~pair_valid_i;
  assign hist_ram_addr = sweep_q ? sweep_addr_q :
      pair_valid_i ? ChannelAddrW'(pair_channel_i) :
      hist_defer_q ? hist_write_channel_q : pipe_q[2].channel;
  assign hist_ram_wdata = sweep_q ? history_t'('0) : hist_defer_q ? hist_write_data_q : hist_next;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_defer_q <= 1'b0;
      loop_defer_q <= 1'b0;
    end else begin
      hist_defer_q <= hist_write_due & pair_valid_i & ~sweep_q;
      loop_defer_q <= loop_write_due & loop_read & ~sweep_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hist_write_due) begin
      hist_write_channel_q <= pipe_q[2].channel;
      hist_write_data_q    <= hist_next;
    end
  end

  btm_ram_sp #(
      .Depth(NumChannels),
      .Width(HistoryW)
  ) u_history_ram (
      .clk    (clk),
      .en_i   (hist_ram_en),
      .we_i   (hist_ram_we),
      .addr_i (hist_ram_addr),
      .wdata_i(hist_ram_wdata),
      .rdata_o(hist_rd_data)
  );

  // the loop state is read in e3, when its first field is two cycles from use
  assign loop_read = valid_q[3];
  assign loop_write_due = valid_q[Stages];
  assign loop_write = (loop_write_due & ~loop_read) | loop_defer_q;
  assign loop_ram_en = sweep_q | loop_read | loop_write;
  assign loop_ram_we = sweep_q | ~loop_read;
  assign loop_ram_addr = sweep_q ? sweep_addr_q :
      loop_read ? pipe_q[3].channel : pipe_q[Stages].channel;

  btm_ram_sp #(
      .Depth(NumChannels),
      .Width(LoopW)
  ) u_loop_ram (
      .clk    (clk),
      .en_i   (loop_ram_en),
      .we_i   (loop_ram_we),
      .addr_i (loop_ram_addr),
      .wdata_i(out_loop),
      .rdata_o(loop_rd_data)
  );

  // the last stage holds its values while a write-back is deferred, because a
  // new pair can reach it no earlier than two cycles later
  assign out_write  = sweep_q | loop_write_due;
  assign out_addr   = sweep_q ? sweep_addr_q : pipe_q[Stages].channel;
  assign out_loop   = sweep_q ? StartLoop : pipe_q[Stages].loop;
  assign out_status = sweep_q ? lms_status_t'('0) : pipe_q[Stages].status;
  assign out_gain   = GainW'(out_loop.gain >>> GainShift);
  assign out_trim   = TrimW'(out_loop.trim >>> TrimShift);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      converged_q <= '0;
    end else if (sweep_q) begin
      converged_q <= '0;
    end else if (loop_write_due) begin
      converged_q[pipe_q[Stages].channel] <= pipe_q[Stages].loop.converged;
    end
  end

  assign converged_o = converged_q;

  // read-only copies for the combiner, the resampler and the host
  btm_ram_1r1w #(
      .Depth(NumChannels),
      .Width(GainW)
  ) u_gain_ram (
      .clk      (clk),
      .wr_en_i  (out_write),
      .wr_addr_i(out_addr),
      .wr_data_i(out_gain),
      .rd_en_i  (gain_rd_en_i),
      .rd_addr_i(ChannelAddrW'(gain_rd_channel_i)),
      .rd_data_o(gain_o)
  );

  // published trims, slot by block parity
  assign slot_write[0] = sweep_q | (loop_write_due & pipe_q[Stages].publish & ~pipe_q[Stages].slot);
  assign slot_write[1] = sweep_q | (loop_write_due & pipe_q[Stages].publish & pipe_q[Stages].slot);

  for (genvar i = 0; i < 2; i++) begin : g_slot
    btm_ram_1r1w #(
        .Depth(NumChannels),
        .Width(TrimW)
    ) u_slot_ram (
        .clk      (clk),
        .wr_en_i  (slot_write[i]),
        .wr_addr_i(out_addr),
        .wr_data_i(out_trim),
        .rd_en_i  (trim_rd_en_i),
        .rd_addr_i(ChannelAddrW'(trim_rd_channel_i)),
        .rd_data_o(slot_trim[i])
    );
  end

  // a read in the sweep may meet a channel not yet cleared, so it returns the start value,
  // and so does a read while stopped, whose tick belongs to no run of the estimator
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_read_q    <= 1'b0;
      slot_select_q  <= 1'b0;
      slot_select_2q <= 1'b0;
      slot_zero_q    <= 1'b1;
      slot_zero_2q   <= 1'b1;
    end else begin
      slot_read_q <= trim_rd_en_i;
      if (trim_rd_en_i) begin
        slot_select_q <= trim_rd_tick_i[PairBlockLog+1];
        slot_zero_q   <= sweep_q | ~run_i;
      end
      if (slot_read_q) begin
        slot_select_2q <= slot_select_q;
        slot_zero_2q   <= slot_zero_q;
      end
    end
  end

  assign trim_o = slot_zero_2q ? '0 : slot_trim[slot_select_2q];

  btm_ram_1r1w #(
      .Depth(NumChannels),
      .Width(TrimW)
  ) u_readout_trim_ram (
      .clk      (clk),
      .wr_en_i  (out_write),
      .wr_addr_i(out_addr),
      .wr_data_i(out_trim),
      .rd_en_i  (readout_rd_en_i),
      .rd_addr_i(ChannelAddrW'(readout_rd_channel_i)),
      .rd_data_o(readout_trim)
  );

  btm_ram_1r1w #(
      .Depth(NumChannels),
      .Width(ReadoutW)
  ) u_readout_gain_ram (
      .clk      (clk),
      .wr_en_i  (out_write),
      .wr_addr_i(out_addr),
      .wr_data_i({out_status, out_gain}),
      .rd_en_i  (readout_rd_en_i),
      .rd_addr_i(ChannelAddrW'(readout_rd_channel_i)),
      .rd_data_o(readout_gain_status)
  );

  // a readout issued at a start or in the sweep may meet a channel not yet cleared, and no
  // channel is updated before the sweep ends, so it returns the start state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q         <= '0;
      select_2q        <= '0;
      readout_start_q  <= 1'b1;
      readout_start_2q <= 1'b1;
    end else begin
      if (readout_rd_en_i) begin
        select_q        <= readout_rd_select_i;
        readout_start_q <= sweep_q | start_i;
      end
      select_2q        <= select_q;
      readout_start_2q <= readout_start_q;
    end
  end

  always_comb begin
    unique case (select_2q)
      ReadTrim: readout_o = ReadoutW'($signed(readout_trim));
      ReadGain: readout_o = ReadoutW'($signed(readout_gain_status[GainW-1:0]));
      ReadStatus: readout_o = ReadoutW'(readout_gain_status[ReadoutW-1:GainW]);
      default: readout_o = '0;
    endcase
    if (readout_start_2q) readout_o = (select_2q == ReadGain) ? ReadoutW'(StartGain) : '0;
  end

  // products, three stages each; pairs are at least two cycles apart, so two of the
  // multipliers take a second product of the same pair one cycle after the first
  btm_pair_lms_mult u_square (
      .clk      (clk),
      .en_i     ({valid_q[4] | valid_q[5], valid_q[3] | valid_q[4], valid_q[2] | valid_q[3]}),
      .a_i      (valid_q[2] ? hist_rd.h2 : next[4].slope),
      .b_i      (valid_q[2] ? hist_rd.h2 : next[4].slope),
      .product_o(square)
  );

  btm_pair_lms_mult u_product (
      .clk      (clk),
      .en_i     ({valid_q[5] | valid_q[6], valid_q[4] | valid_q[5], valid_q[3] | valid_q[4]}),
      .a_i      (valid_q[3] ? next[4].err : pipe_q[4].err),
      .b_i      (valid_q[3] ? next[4].c : pipe_q[4].slope),
      .product_o(product)
  );

  btm_pair_lms_mult u_square_err (
      .clk      (clk),
      .en_i     ({valid_q[5], valid_q[4], valid_q[3]}),
      .a_i      (next[4].err),
      .b_i      (next[4].err),
      .product_o(square_err)
  );

  // new history, written back at e2
  always_comb begin
    hist_next = hist_rd;
    if (pipe_q[2].flagged) begin
      hist_next = '0;
    end else begin
      hist_next.a2 = hist_rd.a1;
      hist_next.a1 = pipe_q[2].a;
      hist_next.h4 = hist_rd.h3;
      hist_next.h3 = hist_rd.h2;
      hist_next.h2 = hist_rd.h1;
      hist_next.h1 = pipe_q[2].b;
      if (hist_rd.fill != HistoryFull) hist_next.fill = hist_rd.fill + 1'b1;
    end
  end

  always_comb begin
    logic signed [SlopeW-1:0] slope_full;
    logic signed [SlopeW-1:0] slope_div;
    logic [TotalShiftW-1:0] gain_shift;
    logic signed [TotalShiftW:0] trim_shift;
    logic [ProductW+ResidualPreShift-1:0] residual_scaled;
    logic signed [GainStateW:0] gain_sum;
    logic signed [TrimStateW:0] trim_sum;
    logic keep_count;
    logic signed [TrimStepW-2:0] trim_round;
    logic signed [EnergyW:0] update_round;
    logic [EnergyW:0] update_bound;
    logic [EnergyW:0] residual_bound;
    logic [ConvergeCountW-1:0] count;
    logic [LogW-1:0] age_log;

    for (int i = 2; i <= Stages; i++) next[i] = pipe_q[i-1];

    // e0: the pair
    next[1] = '0;
    next[1].channel = ChannelAddrW'(pair_channel_i);
    next[1].rate = pair_rate_i;
    next[1].publish = (block_tick_q[PairBlockLog-1:0] == LastBlockTick);
    next[1].slot = block_tick_q[PairBlockLog];
    next[1].flagged = pair_a_bad_i | pair_b_bad_i;
    next[1].a = pair_a_i;
    next[1].b = pair_b_i;

    // e2: history arrives
    next[3].full = (hist_rd.fill == HistoryFull);
    next[3].c = hist_rd.h2;
    next[3].diff_x = WideW'(hist_rd.h1) - WideW'(hist_rd.h3);
    next[3].diff_y = WideW'(pipe_q[2].b) - WideW'(hist_rd.h4);
    next[3].err_raw = WideW'(hist_rd.a2) - WideW'(hist_rd.h2);

    // e3: derivative and error
    slope_full = (SlopeW'(pipe_q[3].diff_x) <<< 3) - SlopeW'(pipe_q[3].diff_y);
    slope_div = slope_full >>> 4;
    if (slope_div > SlopeW'(SampleMax)) next[4].slope = SampleMax;
    else if (slope_div < SlopeW'(SampleMin)) next[4].slope = SampleMin;
    else next[4].slope = slope_div[SampleW-1:0];
    if (pipe_q[3].err_raw > WideW'(SampleMax)) next[4].err = SampleMax;
    else if (pipe_q[3].err_raw < WideW'(SampleMin)) next[4].err = SampleMin;
    else next[4].err = pipe_q[3].err_raw[SampleW-1:0];

    // e5: loop state arrives, energy of the centre sample, start-up age
    next[6].loop = loop_rd;
    next[6].diff_energy = $signed({1'b0, energy_of(square)}) - $signed({1'b0, loop_rd.energy});
    next[6].age = (loop_rd.age == '1) ? loop_rd.age : loop_rd.age + 1'b1;
    age_log = log2_floor(EnergyW'(next[6].age));
    next[6].settled = (age_log >= LogW'(cfg_q.energy_shift));
    next[6].energy_step = next[6].settled ? cfg_q.energy_shift : age_log[ShiftW-1:0];

    // e6: energy filter, products arrive
    next[7].energy = smooth(pipe_q[6].loop.energy, pipe_q[6].diff_energy, pipe_q[6].energy_step);
    next[7].prod_gain = product;
    next[7].prod_err = square_err;
    next[7].diff_slope = $signed({1'b0, energy_of(square)}) -
        $signed({1'b0, pipe_q[6].loop.slope_energy});

    // e7: normalization of the energy, slope energy filter, trim product arrives
    next[8].prod_trim = product;
    next[8].energy_log = log2_floor(pipe_q[7].energy);
    next[8].energy_ok = pipe_q[7].full & ~pipe_q[7].flagged & pipe_q[7].settled &
        (pipe_q[7].energy > cfg_q.energy_threshold);
    next[8].slope_energy =
        smooth(pipe_q[7].loop.slope_energy, pipe_q[7].diff_slope, pipe_q[7].energy_step);

    // e8: gain step, normalized residual, slope energy test
    gain_shift = TotalShiftW'(pipe_q[8].energy_log) + TotalShiftW'(cfg_q.mu_gain) + 1'b1;
    next[9].gain_scaled =
        GainStepW'(scale(pipe_q[8].prod_gain, GainPreShift, gain_shift, 2 * GainStepMax));
    residual_scaled = (ProductW + ResidualPreShift)'(pipe_q[8].prod_err) << ResidualPreShift;
    residual_scaled = residual_scaled >> pipe_q[8].energy_log;
    next[9].residual_in = (residual_scaled > (ProductW + ResidualPreShift)'(EnergyMax)) ?
        EnergyMax : residual_scaled[EnergyW-1:0];
    next[9].energy_log = log2_floor(pipe_q[8].slope_energy);
    next[9].slope_ok = pipe_q[8].energy_ok & (pipe_q[8].slope_energy > cfg_q.slope_threshold);

    // e9: gain step rounded, trim step scaled by the slope energy and the rate
    next[10].gain_step = (GainStepW - 1)'((pipe_q[9].gain_scaled + 1'b1) >>> 1);
    next[10].diff_residual = $signed({1'b0, pipe_q[9].residual_in}) -
        $signed({1'b0, pipe_q[9].loop.residual});
    trim_shift = $signed({1'b0, TotalShiftW'(pipe_q[9].energy_log) + TotalShiftW'(cfg_q.mu_delay) +
                          TotalShiftW'(4)}) - $signed((TotalShiftW + 1)'(pipe_q[9].rate));
    next[10].trim_scaled = scale(
      pipe_q[9].prod_trim,
      TrimPreShift,
      (trim_shift < 0) ? '0 : trim_shift[TotalShiftW-1:0],
      2 * TrimStepMax
    );

    // e10: gain and residual updates, trim step rounded
    gain_sum = (GainStateW + 1)'(pipe_q[10].loop.gain) + (GainStateW + 1)'(pipe_q[10].gain_step);
    if (gain_sum > (GainStateW + 1)'(GainMax)) next[11].gain = GainMax;
    else if (gain_sum < (GainStateW + 1)'(GainMin)) next[11].gain = GainMin;
    else next[11].gain = gain_sum[GainStateW-1:0];
    next[11].residual =
        smooth(pipe_q[10].loop.residual, pipe_q[10].diff_residual, cfg_q.metric_shift);
    trim_round = (TrimStepW - 1)'((pipe_q[10].trim_scaled + 1'b1) >>> 1);
    next[11].trim_step = pipe_q[10].slope_ok ? trim_round : '0;

    // e11: trim update
    trim_sum = (TrimStateW + 1)'(pipe_q[11].loop.trim) + (TrimStateW + 1)'(pipe_q[11].trim_step);
    if (trim_sum[TrimStateW] != trim_sum[TrimStateW-1]) begin
      next[12].trim = trim_sum[TrimStateW] ? {1'b1, {(TrimStateW - 1) {1'b0}}} :
          {1'b0, {(TrimStateW - 1) {1'b1}}};
    end else begin
      next[12].trim = trim_sum[TrimStateW-1:0];
    end

    // the filter of the step rounds, so half of its shift goes in with the step
    update_round = ((EnergyW + 1)'(1) << cfg_q.metric_shift) >> 1;
    next[12].update_in = (EnergyW + 1)'(pipe_q[11].trim_step) + update_round;

    // e12: average trim step
    next[13].diff_update = pipe_q[12].update_in - pipe_q[12].loop.update;

    // e13: update filter
    next[14].update = pipe_q[13].loop.update + (pipe_q[13].diff_update >>> cfg_q.metric_shift);

    // e14: convergence count and the new state
    // a converged channel keeps counting up to twice the limits
    update_bound = pipe_q[14].loop.converged ? {cfg_q.update_limit, 1'b0} :
        {1'b0, cfg_q.update_limit};
    residual_bound = pipe_q[14].loop.converged ? {cfg_q.residual_limit, 1'b0} :
        {1'b0, cfg_q.residual_limit};
    keep_count = ($signed({pipe_q[14].update[EnergyW], pipe_q[14].update}) <=
                  $signed({1'b0, update_bound})) &
        ($signed({pipe_q[14].update[EnergyW], pipe_q[14].update}) >=
         -$signed({1'b0, update_bound})) & ({1'b0, pipe_q[14].residual} <= residual_bound);
    count = pipe_q[14].loop.count;
    if (!keep_count) count = '0;
    else if (count != '1) count = count + 1'b1;

    next[15].status = '0;
    next[15].status.flagged = pipe_q[14].flagged;
    next[15].status.energy_ok = pipe_q[14].energy_ok;
    next[15].status.slope_ok = pipe_q[14].slope_ok;
    if (pipe_q[14].flagged) begin
      next[15].loop = StartLoop;
      next[15].loop.gain = pipe_q[14].loop.gain;
      next[15].loop.trim = pipe_q[14].loop.trim;
    end else if (pipe_q[14].full) begin
      next[15].loop.energy = pipe_q[14].energy;
      next[15].loop.slope_energy = pipe_q[14].slope_energy;
      next[15].loop.age = pipe_q[14].age;
      if (pipe_q[14].energy_ok) begin
        next[15].loop.gain = pipe_q[14].gain;
        next[15].loop.trim = pipe_q[14].trim;
        next[15].loop.residual = pipe_q[14].residual;
        next[15].loop.update = pipe_q[14].update;
        next[15].loop.count = count;
        next[15].loop.converged = (count >= cfg_q.converge_count);
      end
    end
    next[15].status.converged = next[15].loop.converged;
  end

endmodule
