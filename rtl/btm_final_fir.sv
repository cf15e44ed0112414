module btm_final_fir
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned MaxTaps     = 256
) (
    input  logic            clk,
    input  logic            rst_ni,
    input  cfg_t            cfg_i,
    input  cfg_t            cfg_gen_i         [2],
    input  bank_cfg_t       bank_cfg_i        [2],
    input  logic            coef_write_valid_i,
    input  coef_write_t     coef_write_i,
    input  logic            in_valid_i,
    input  channel_sample_t in_i,
    output logic            in_ready_o,
    output logic            out_valid_o,
    output channel_sample_t out_o,
    input  logic            out_ready_i,
    output logic            overrun_o
);

  localparam int unsigned HistIndexW = $clog2(MaxTaps);
  localparam int unsigned SlotW = HistIndexW - 1;
  localparam int unsigned ChannelAddrW = (NumChannels > 1) ? $clog2(NumChannels) : 1;
  localparam int unsigned HistDepth = NumChannels << SlotW;
  localparam int unsigned HistAddrW = $clog2(HistDepth);
  localparam int unsigned CoefAddrW = $clog2(MaxTaps);
  localparam int unsigned BufferCountW = $clog2(NumChannels + 1);
  localparam int unsigned OutSlots = 2;
  localparam int unsigned SlotCountW = 2;
  localparam logic [TapsW-1:0] ShortestTaps = TapsW'(MinTaps);
  localparam logic [TapsW-1:0] LongestTaps = TapsW'(MaxTaps);
  localparam logic [HistAddrW-1:0] SweepLast = HistAddrW'(HistDepth - 1);

  if (MaxTaps < MinTaps || MaxTaps > MaxTapsLimit || MaxTaps % 2 != 0) begin : g_bad_taps
    $error("MaxTaps must be even and within 64..256");
  end
  if (NumChannels < 1 || NumChannels > MaxChannels) begin : g_bad_channels
    $error("NumChannels must be within 1..128");
  end

  typedef enum logic [1:0] {
    StateSweep = 2'd0,
    StateIdle  = 2'd1,
    StateRun   = 2'd2
  } state_e;

  typedef struct packed {
    sample_flags_t   flags;
    sample_t sample;
  } hist_word_t;

  typedef struct packed {
    logic [ChannelAddrW-1:0] channel;
    hist_word_t              newest;
    logic [HistIndexW-1:0]   newest_index;
    logic                    output_job;
    fir_mode_e               mode;
    logic                    bank;
    logic [TapsW-1:0]        last_step;
  } job_t;

  typedef struct packed {
    logic       first;
    logic       last;
    logic       use_newest;
    logic       read_even;
    logic       read_odd;
    logic       bank;
    hist_word_t newest;
  } tap_side_t;

  fir_mode_e                          bank_mode_q        [          2];
  logic            [       TapsW-1:0] bank_last_linear_q [          2];
  logic            [       TapsW-1:0] bank_last_minimum_q[          2];
  logic            [  HistIndexW-1:0] bank_older_offset_q[          2];

  state_e                             state_q;
  logic            [   HistAddrW-1:0] sweep_addr_q;
  logic                               sweeping;
  logic                               abort;

  logic                               buffer_push;
  logic                               buffer_full;
  logic            [BufferCountW-1:0] buffer_count;
  logic                               head_valid;
  channel_sample_t                    head;
  logic            [ChannelAddrW-1:0] head_channel;

  logic            [  HistIndexW-1:0] index_q            [NumChannels];
  logic            [  HistIndexW-1:0] head_index;
  logic                               head_bank;
  logic                               head_output_job;
  logic                               slot_free;
  logic                               consume;

  job_t                               job_q;
  logic                               job_active_q;
  logic            [       TapsW-1:0] step_q;
  logic            [  HistIndexW-1:0] newer_index_q;
  logic            [  HistIndexW-1:0] older_index_q;
  logic                               step_first;
  logic                               step_last;

  logic                               hist_en            [          2];
  logic                               hist_we            [          2];
  logic            [   HistAddrW-1:0] hist_addr          [          2];
  hist_word_t                         hist_wdata         [          2];
  hist_word_t                         hist_rdata         [          2];
  logic                               hist_read          [          2];
  logic                               read_newer;
  logic                               read_older;

  logic                               coef_read          [          2];
  logic                               coef_write         [          2];
  logic                               coef_en            [          2];
  logic            [   CoefAddrW-1:0] coef_addr          [          2];
  logic            [       CoefW-1:0] coef_rdata         [          2];
  logic                               coef_target_valid;

  logic                               side_valid_s0;
  tap_side_t                          side_s0;
  tap_side_t                          side_s1_q;
  tap_side_t                          side_s2_q;
  logic                               side_valid_s1_q;
  logic                               side_valid_s2_q;
  sample_t                            tap_odd;
  sample_t                            tap_even;
  sample_flags_t                      tap_flags;
  logic            [       CoefW-1:0] tap_coef;

  logic                               result_valid;
  sample_t                            result;
  sample_flags_t                      result_flags;

  channel_sample_t                    slot_q             [   OutSlots];
  logic                               slot_read_ptr_q;
  logic            [  SlotCountW-1:0] slot_reserved_q;
  logic            [  SlotCountW-1:0] slot_filled_q;
  logic                               slot_reserve_ptr;
  logic                               slot_fill_ptr;
  logic                               slot_take;
  logic                               slot_reserve;
  logic            [  SlotCountW-1:0] slot_filled_d;
  logic                               overrun_d;
  logic                               overrun_q;

  logic                               unused_inputs;

  // bank settings, clamped to a legal even length
  for (genvar b = 0; b < 2; b++) begin : g_bank_cfg
    logic [TapsW-1:0] length_even;
    logic [TapsW-1:0] length;

    always_comb begin
      length_even = {bank_cfg_i[b].length[TapsW-1:1], 1'b0};
      if (length_even < ShortestTaps) length = ShortestTaps;
      else if (length_even > LongestTaps) length = LongestTaps;
      else length = length_even;
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_mode_q[b]         <= ModeLinear;
        bank_last_linear_q[b]  <= '0;
        bank_last_minimum_q[b] <= '0;
        bank_older_offset_q[b] <= '0;
      end else begin
        bank_mode_q[b]         <= bank_cfg_i[b].mode;
        bank_last_linear_q[b]  <= (length >> 1) - 1'b1;
        bank_last_minimum_q[b] <= length - 1'b1;
        bank_older_offset_q[b] <= HistIndexW'(1'b1) - HistIndexW'(length);
      end
    end
  end

  // run state and clearing sweep
  assign sweeping = state_q == StateSweep;
  assign abort    = (state_q == StateRun) & ~cfg_i.run;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StateSweep;
      sweep_addr_q <= '0;
    end else begin
      case (state_q)
        StateSweep: begin
          sweep_addr_q <= sweep_addr_q + 1'b1;
          if (sweep_addr_q == SweepLast) state_q <= cfg_i.run ? StateRun : StateIdle;
        end
        StateIdle: begin
          sweep_addr_q <= '0;
          if (cfg_i.run) state_q <= StateSweep;
        end
        StateRun: begin
          sweep_addr_q <= '0;
          if (!cfg_i.run) state_q <= StateIdle;
        end
        default: begin
          sweep_addr_q <= '0;
          state_q      <= StateSweep;
        end
      endcase
    end
  end

  // input buffer, one sample per channel
  assign buffer_full = buffer_count == BufferCountW'(NumChannels);
  assign in_ready_o  = (state_q == StateIdle) | ((state_q == StateRun) & ~buffer_full);
  assign buffer_push = in_valid_i & in_ready_o & (state_q == StateRun) & cfg_i.run;

  btm_fir_input_buffer #(
      .Depth(NumChannels),
      .Width($bits(channel_sample_t))
  ) u_buffer (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (abort),
      .push_i      (buffer_push),
      .push_data_i (in_i),
      .count_o     (buffer_count),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (consume)
  );

  // job start
  assign head_channel = head.channel[ChannelAddrW-1:0];
  assign head_index = index_q[head_channel];
  assign head_bank = cfg_gen_i[head.generation].bank;
  assign head_output_job = head_index[0];
  assign slot_free = slot_reserved_q != SlotCountW'(OutSlots);
  assign consume = (state_q == StateRun) & cfg_i.run & head_valid &
                   (~job_active_q | step_last) & (~head_output_job | slot_free);

  for (genvar c = 0; c < NumChannels; c++) begin : g_index
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        index_q[c] <= '0;
      end else if (sweeping) begin
        index_q[c] <= '0;
      end else if (consume && head_channel == ChannelAddrW'(c)) begin
        index_q[c] <= head_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
    end else if (abort) begin
      job_active_q <= 1'b0;
    end else if (consume || step_last) begin
      job_active_q <= consume;
    end
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      job_q.channel      <= head_channel;
      job_q.newest       <= {head.flags, head.sample};
      job_q.newest_index <= head_index;
      job_q.output_job   <= head_output_job;
      job_q.mode         <= bank_mode_q[head_bank];
      job_q.bank         <= head_bank;
      if (!head_output_job) job_q.last_step <= '0;
      else if (bank_mode_q[head_bank] == ModeLinear)
        job_q.last_step <= bank_last_linear_q[head_bank];
      else job_q.last_step <= bank_last_minimum_q[head_bank];
    end
  end

  // tap issue
  assign step_first = step_q == '0;
  assign step_last  = job_active_q & (step_q == job_q.last_step);

  always_ff @(posedge clk) begin
    if (consume) begin
      step_q        <= '0;
      newer_index_q <= head_index;
      older_index_q <= head_index + bank_older_offset_q[head_bank];
    end else if (job_active_q) begin
      step_q        <= step_q + 1'b1;
      newer_index_q <= newer_index_q - 1'b1;
      older_index_q <= older_index_q + 1'b1;
    end
  end

  // the newest sample comes from the job, so step 0 writes it while the older bank reads
  assign read_newer = job_active_q & job_q.output_job & ~step_first;
  assign read_older = job_active_q & job_q.output_job & (job_q.mode == ModeLinear);

  for (genvar b = 0; b < 2; b++) begin : g_hist
    logic             write_newest;
    logic             read_newer_here;
    logic [SlotW-1:0] slot;

    assign write_newest    = job_active_q & step_first & (job_q.newest_index[0] == b[0]);
    assign read_newer_here = read_newer & (newer_index_q[0] == b[0]);
    assign hist_read[b]    = read_newer_here | (read_older & (older_index_q[0] == b[0]));

    always_comb begin
      hist_en[b]    = sweeping | write_newest | hist_read[b];
      hist_we[b]    = sweeping | write_newest;
      hist_wdata[b] = sweeping ? '0 : job_q.newest;
      if (write_newest) slot = job_q.newest_index[HistIndexW-1:1];
      else if (read_newer_here) slot = newer_index_q[HistIndexW-1:1];
      else slot = older_index_q[HistIndexW-1:1];
    end

    if (NumChannels > 1) begin : g_channel_addr
      assign hist_addr[b] = sweeping ? sweep_addr_q : {job_q.channel, slot};
    end else begin : g_single_addr
      logic unused_channel;
      assign unused_channel = ^job_q.channel;
      assign hist_addr[b]   = sweeping ? sweep_addr_q : slot;
    end

    btm_ram_sp #(
        .Depth(HistDepth),
        .Width($bits(hist_word_t))
    ) u_hist (
        .clk    (clk),
        .en_i   (hist_en[b]),
        .we_i   (hist_we[b]),
        .addr_i (hist_addr[b]),
        .wdata_i(hist_wdata[b]),
        .rdata_o(hist_rdata[b])
    );
  end

  // coefficient banks, host writes take the port
  assign coef_target_valid = coef_write_valid_i &
                             (coef_write_i.target inside {CoefTargetBank0, CoefTargetBank1}) &
                             (32'(coef_write_i.addr) < MaxTaps);

  for (genvar b = 0; b < 2; b++) begin : g_coef
    assign coef_write[b] = coef_target_valid & (coef_write_i.target[0] == b[0]);
    assign coef_read[b]  = job_active_q & job_q.output_job & (job_q.bank == b[0]);
    assign coef_en[b]    = coef_write[b] | coef_read[b];
    assign coef_addr[b]  = coef_write[b] ? coef_write_i.addr[CoefAddrW-1:0] : step_q[CoefAddrW-1:0];

    btm_ram_sp #(
        .Depth(MaxTaps),
        .Width(CoefW)
    ) u_coef (
        .clk    (clk),
        .en_i   (coef_en[b]),
        .we_i   (coef_write[b]),
        .addr_i (coef_addr[b]),
        .wdata_i(coef_write_i.data),
        .rdata_o(coef_rdata[b])
    );
  end

  // tap sideband across the RAM latency
  assign side_valid_s0 = job_active_q & job_q.output_job;

  always_comb begin
    side_s0.first      = step_first;
    side_s0.last       = step_last;
    side_s0.use_newest = step_first;
    side_s0.read_even  = hist_read[0];
    side_s0.read_odd   = hist_read[1];
    side_s0.bank       = job_q.bank;
    side_s0.newest     = job_q.newest;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_s1_q <= 1'b0;
      side_valid_s2_q <= 1'b0;
    end else begin
      side_valid_s1_q <= side_valid_s0 & ~abort;
      side_valid_s2_q <= side_valid_s1_q & ~abort;
    end
  end

  always_ff @(posedge clk) begin
    if (side_valid_s0) side_s1_q <= side_s0;
    if (side_valid_s1_q) side_s2_q <= side_s1_q;
  end

  // operands, an unread bank contributes zero
  always_comb begin
    tap_odd   = '0;
    tap_even  = '0;
    tap_flags = '0;
    if (side_s2_q.use_newest) begin
      tap_odd   = side_s2_q.newest.sample;
      tap_flags = side_s2_q.newest.flags;
    end else if (side_s2_q.read_odd) begin
      tap_odd   = hist_rdata[1].sample;
      tap_flags = hist_rdata[1].flags;
    end
    if (side_s2_q.read_even) begin
      tap_even  = hist_rdata[0].sample;
      tap_flags = tap_flags | hist_rdata[0].flags;
    end
    tap_coef = side_s2_q.bank ? coef_rdata[1] : coef_rdata[0];
  end

  btm_fir_mac u_mac (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .abort_i       (abort),
      .tap_valid_i   (side_valid_s2_q),
      .tap_first_i   (side_s2_q.first),
      .tap_last_i    (side_s2_q.last),
      .tap_odd_i     (tap_odd),
      .tap_even_i    (tap_even),
      .tap_flags_i   (tap_flags),
      .tap_coef_i    (tap_coef),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_flags_o(result_flags)
  );

  // output slots, reserved when an output job starts and filled by the lane
  assign slot_take = out_valid_o & out_ready_i;
  assign slot_reserve = consume & head_output_job;
  assign slot_reserve_ptr = slot_read_ptr_q ^ slot_reserved_q[0];
  assign slot_fill_ptr = slot_read_ptr_q ^ slot_filled_q[0];
  assign slot_filled_d = slot_filled_q + SlotCountW'(result_valid) - SlotCountW'(slot_take);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_read_ptr_q <= 1'b0;
      slot_reserved_q <= '0;
      slot_filled_q   <= '0;
    end else begin
      if (slot_take) slot_read_ptr_q <= ~slot_read_ptr_q;
      slot_filled_q <= slot_filled_d;
      if (abort) begin
        slot_reserved_q <= slot_filled_d;
      end else if (slot_reserve || slot_take) begin
        slot_reserved_q <= slot_reserved_q + SlotCountW'(slot_reserve) - SlotCountW'(slot_take);
      end
    end
  end

  for (genvar s = 0; s < OutSlots; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (slot_reserve && slot_reserve_ptr == s[0]) begin
        slot_q[s].channel    <= head.channel;
        slot_q[s].pair       <= head.pair;
        slot_q[s].generation <= head.generation;
        slot_q[s].tag        <= head.tag;
      end
      if (result_valid && slot_fill_ptr == s[0]) begin
        slot_q[s].sample <= result;
        slot_q[s].flags  <= result_flags;
      end
    end
  end

  assign out_valid_o = slot_filled_q != '0;
  assign out_o = slot_q[slot_read_ptr_q];

  // design-error strobe, never raised while the flow control holds
  assign overrun_d = (buffer_push & buffer_full) | (result_valid & (slot_filled_q == slot_reserved_q));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
    end else begin
      overrun_q <= overrun_d;
    end
  end

  assign overrun_o = overrun_q;

  // the bank delay belongs to the resampler
  assign unused_inputs = ^{
    cfg_i.rate,
    cfg_i.bank,
    cfg_i.phase_offset,
    cfg_i.pulse_period_ms,
    cfg_i.epoch_label,
    cfg_i.generation,
    cfg_gen_i[0].run,
    cfg_gen_i[0].rate,
    cfg_gen_i[0].phase_offset,
    cfg_gen_i[0].pulse_period_ms,
    cfg_gen_i[0].epoch_label,
    cfg_gen_i[0].generation,
    cfg_gen_i[1].run,
    cfg_gen_i[1].rate,
    cfg_gen_i[1].phase_offset,
    cfg_gen_i[1].pulse_period_ms,
    cfg_gen_i[1].epoch_label,
    cfg_gen_i[1].generation,
    bank_cfg_i[0].delay,
    bank_cfg_i[1].delay,
    bank_cfg_i[0].length[0],
    bank_cfg_i[1].length[0]
  };

endmodule
