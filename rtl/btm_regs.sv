module btm_regs #(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned NumModulators = 2,
    parameter int unsigned MaxTaps = 256
) (
    input logic clk,
    input logic rst_ni,

    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    output logic irq_o,

    input logic [63:0] cycle_i,
    input logic pulse_valid_i,
    input btm_pkg::pulse_t pulse_i,
    input logic pulse_ptp_i,
    input logic glitch_i,
    input logic missed_i,
    input logic holdover_i,
    input logic tracking_i,
    input logic holdover_enter_i,

    input btm_pkg::servo_status_t servo_status_i,
    input logic step_i,
    input logic lock_lost_i,
    input logic [31:0] local_start_i,
    input logic local_run_i,
    input logic local_generation_i,

    output logic [31:0] window_o,
    output logic [ 7:0] miss_limit_o,
    output logic        next_label_valid_o,
    output logic [31:0] next_label_o,

    output btm_pkg::servo_cfg_t servo_cfg_o,

    output btm_pkg::cfg_t cfg_o,
    output btm_pkg::cfg_t cfg_gen_o[2],
    output logic epoch_o,
    output btm_pkg::bank_cfg_t bank_cfg_o[2],
    output btm_pkg::capture_cfg_t capture_cfg_o,
    output btm_pkg::inst_cfg_t inst_cfg_o,
    output btm_pkg::pair_cfg_t pair_cfg_o,
    output btm_pair_pkg::lms_cfg_t lms_cfg_o,
    output logic pair_read_en_o,
    output logic [6:0] pair_read_channel_o,
    output logic [1:0] pair_read_select_o,
    input logic [31:0] pair_read_data_i,
    output logic reset_pulse_valid_o,
    output logic [7:0] reset_pulse_stream_o,
    output logic coef_write_valid_o,
    output btm_pkg::coef_write_t coef_write_o,

    input logic                             instability_i,
    input logic [                      7:0] instability_stream_i,
    input logic                             pair_fallback_i,
    input logic                             gap_i,
    input logic                             record_i,
    input logic                             framer_generation_i,
    input logic [btm_pkg::OverrunCount-1:0] overrun_i,

    input  logic        group_delay_rd_en_i,
    input  logic [ 6:0] group_delay_rd_channel_i,
    input  logic        group_delay_rd_generation_i,
    output logic [23:0] group_delay_rd_data_o,

    output logic        test_req_o,
    output logic [ 5:0] test_addr_o,
    output logic        test_write_o,
    output logic [31:0] test_wdata_o,
    output logic [ 3:0] test_strb_o,
    input  logic [31:0] test_rdata_i,
    input  logic        test_error_i,

    output logic                                                       time_source_o,
    output logic                      [     btm_pkg::PulsePeriodW-1:0] shadow_pulse_period_o,
    output logic                                                       ptp_set_valid_o,
    output btm_ptp_pkg::ptp_set_t                                      ptp_set_time_o,
    output logic                                                       ptp_step_valid_o,
    output logic                      [     btm_ptp_pkg::PtpStepW-1:0] ptp_step_o,
    output logic                                                       ptp_addend_valid_o,
    output logic                      [   btm_ptp_pkg::PtpAddendW-1:0] ptp_addend_o,
    output logic                                                       ptp_sync_valid_o,
    output logic                                                       ptp_sync_o,
    output logic                      [    btm_ptp_pkg::PtpEvents-1:0] ptp_event_enable_o,
    output logic                                                       ptp_latch_o,
    output logic                                                       ptp_pop_o,
    input  btm_ptp_pkg::ptp_time_t                                     ptp_time_i,
    input  btm_ptp_pkg::ptp_capture_t                                  ptp_capture_i,
    input  logic                      [btm_ptp_pkg::PtpFifoCountW-1:0] ptp_capture_count_i,
    input  logic                                                       ptp_captured_i,
    input  logic                      [    btm_ptp_pkg::PtpEvents-1:0] ptp_lost_i,
    input  logic                      [                           2:0] ptp_pending_i,
    input  logic                      [   btm_ptp_pkg::PtpAddendW-1:0] ptp_addend_i,
    input  logic                                                       ptp_synchronized_i,
    input  logic                                                       ptp_applied_i,
    input  btm_ptp_pkg::ptp_pulse_t                                    ptp_pulse_i
);

  import btm_pkg::*;
  import btm_regs_pkg::*;

  localparam int unsigned NumStreams = NumChannels * NumModulators;

  function automatic logic [31:0] merge(input logic [31:0] stored, input logic [31:0] written,
                                        input logic [31:0] mask);
    return (stored & ~mask) | (written & mask);
  endfunction

  // address decode of the setup cycle
  reg_index_e read_index;
  logic       read_only;

  btm_regs_decode #(
      .NumChannels(NumChannels)
  ) u_decode (
      .word_addr_i(paddr_i[AddrW-1:2]),
      .index_o    (read_index),
      .read_only_o(read_only)
  );

  // APB front end
  logic                      start;
  logic                      read_sample;
  logic                      access;
  logic                      cmd_write;
  logic       [        31:0] cmd_wdata;
  logic       [         3:0] cmd_strb;
  logic       [        31:0] read_data;
  logic                      write_error;
  logic                      ram_read_req;
  logic                      ram_read_grant;
  logic       [        23:0] ram_read_data;
  logic                      group_delay_init;
  reg_index_e                cmd_index_q;
  logic                      cmd_read_only_q;
  logic       [ChannelW-1:0] cmd_channel_q;

  btm_regs_apb u_apb (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .start_o         (start),
      .read_sample_o   (read_sample),
      .read_data_i     (read_data),
      .read_error_i    (read_index == IdxNone),
      .ram_read_i      (read_index == IdxGroupDelay),
      .ram_write_i     (read_index == IdxGroupDelay),
      .access_o        (access),
      .cmd_write_o     (cmd_write),
      .cmd_wdata_o     (cmd_wdata),
      .cmd_strb_o      (cmd_strb),
      .write_error_i   (write_error),
      .ram_read_req_o  (ram_read_req),
      .ram_read_grant_i(ram_read_grant),
      .ram_read_data_i (ram_read_data),
      .ram_write_busy_i(group_delay_init),
      .ext_i           (read_index == IdxTest),
      .ext_req_o       (test_req_o),
      .ext_rdata_i     (test_rdata_i),
      .ext_error_i     (test_error_i),
      .time_read_i     (read_index == IdxPtpTimeNs),
      .time_latch_o    (ptp_latch_o),
      .time_data_i     ({2'd0, ptp_time_i.ns})
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_index_q     <= IdxNone;
      cmd_read_only_q <= 1'b0;
      cmd_channel_q   <= '0;
    end else if (start) begin
      cmd_index_q     <= read_index;
      cmd_read_only_q <= read_only;
      cmd_channel_q   <= paddr_i[8:2];
    end
  end

  // the test unit sees the registered transfer in its access cycles
  assign test_addr_o  = cmd_channel_q[5:0];
  assign test_write_o = cmd_write;
  assign test_wdata_o = cmd_wdata;
  assign test_strb_o  = cmd_strb;

  // write qualification
  logic [        31:0] byte_mask;
  logic [IrqCount-1:0] written_bytes;
  logic                write_req;
  logic                write_done;

  assign byte_mask     = {{8{cmd_strb[3]}}, {8{cmd_strb[2]}}, {8{cmd_strb[1]}}, {8{cmd_strb[0]}}};
  assign written_bytes = cmd_wdata[IrqCount-1:0] & byte_mask[IrqCount-1:0];
  assign write_req     = access & cmd_write & (|cmd_strb);
  assign write_done    = pready_o & cmd_write;

  function automatic logic is_write(input reg_index_e index, input reg_index_e target,
                                    input logic request);
    return request & (index == target);
  endfunction

  // shadow configuration
  logic      [      LabelW-1:0] apply_label_q;
  logic                         shadow_run_q;
  logic      [       RateW-1:0] shadow_rate_q;
  logic                         shadow_bank_q;
  logic      [      PhaseW-1:0] shadow_phase_q;
  logic      [PulsePeriodW-1:0] shadow_pulse_period_q;
  logic      [      LabelW-1:0] apply_label_next;
  logic                         shadow_run_next;
  logic      [       RateW-1:0] shadow_rate_next;
  logic                         shadow_bank_next;
  logic      [      PhaseW-1:0] shadow_phase_next;
  logic      [PulsePeriodW-1:0] shadow_pulse_period_next;
  logic                         shadow_refuse;
  logic      [     StreamW-1:0] instability_last_q;

  // submodule outputs
  logic                         armed;
  logic                         apply_pulse;
  logic                         apply_done;
  logic                         apply_refused;
  logic      [             6:0] apply_reasons;
  logic                         in_transition;
  logic                         local_run_seen;
  bank_cfg_t                    bank_cfg                 [2];
  logic      [             1:0] coef_select;
  logic      [            13:0] coef_addr;
  logic      [            31:0] coef_crc;
  logic      [            31:0] coef_crc_actual;
  logic      [             2:0] coef_valid;
  logic      [             1:0] bank_valid_next;
  logic      [             2:0] coef_protected;
  logic                         crc_error;
  logic      [    IrqCount-1:0] irq_status;
  logic      [    IrqCount-1:0] irq_enable;
  logic      [OverrunCount-1:0] error_info;
  logic      [            31:0] glitch_count;
  logic      [            31:0] missed_count;
  logic      [            31:0] instability_count;
  logic      [            31:0] gap_count;
  logic      [            31:0] config_error_count;
  logic      [            31:0] record_count;
  logic      [            31:0] cycle_lo;
  logic      [            31:0] cycle_hi;
  logic      [            31:0] timestamp_lo;
  logic      [            31:0] timestamp_hi;
  logic      [            31:0] last_label;
  logic      [            31:0] pair_read_word;
  logic      [            31:0] pair_read_data_word;
  logic                         servo_refuse;
  logic                         chain_refuse;
  logic                         time_refuse;
  logic                         coef_refuse;
  logic                         ptp_refuse;
  logic      [            31:0] ptp_lost0_count;
  logic      [            31:0] ptp_lost1_count;
  logic                         ptp_locked;
  logic                         data_path_stopped;

  // register words as read
  logic      [            31:0] word_build;
  logic      [            31:0] word_active0;
  logic      [            31:0] word_active1;
  logic      [            31:0] word_status;

  assign word_build = {7'd0, 9'(MaxTaps), 6'd0, 2'(NumModulators), 8'(NumChannels)};
  assign word_active0 = {
    6'd0,
    cfg_o.pulse_period_ms,
    3'd0,
    cfg_o.generation,
    3'd0,
    cfg_o.bank,
    1'b0,
    cfg_o.rate,
    3'd0,
    cfg_o.run
  };
  assign word_active1 = {23'd0, cfg_o.phase_offset};
  assign word_status = {
    9'd0,
    apply_reasons,
    6'd0,
    framer_generation_i,
    group_delay_init,
    coef_protected,
    coef_valid,
    in_transition,
    armed
  };


  // in PTP mode the servo idles and LOCKED is the host's synchronized bit
  logic [31:0] word_time_status;
  logic [31:0] word_phase_error;
  logic [31:0] word_drift;
  logic [31:0] word_slew_remaining;

  always_comb begin
    if (time_source_o) begin
      word_time_status    = {29'd0, ptp_locked, 2'b00};
      word_phase_error    = '0;
      word_drift          = '0;
      word_slew_remaining = '0;
    end else begin
      word_time_status = {
        26'd0,
        servo_status_i.mode,
        servo_status_i.slewing,
        servo_status_i.locked,
        holdover_i,
        tracking_i
      };
      word_phase_error = servo_status_i.phase_error;
      word_drift = servo_status_i.drift;
      word_slew_remaining = servo_status_i.slew_remaining;
    end
  end

  logic [31:0] word_ptp_status;
  logic [31:0] word_ptp_capture_info;

  assign word_ptp_status = {
    19'd0, ptp_capture_count_i, 3'd0, time_source_o, ptp_synchronized_i, ptp_pending_i
  };
  assign word_ptp_capture_info = {
    8'd0,
    ptp_capture_i.lost1,
    ptp_capture_i.lost0,
    5'd0,
    ptp_capture_i.lost,
    ptp_capture_i.event_index,
    ptp_capture_count_i != '0
  };

  logic [31:0] register_word[IdxTest+1];

  always_comb begin
    for (int index = 0; index <= IdxTest; index++) register_word[index] = '0;
    register_word[IdxId] = BlockId;
    register_word[IdxBuild] = word_build;
    register_word[IdxCtrl] = {31'd0, armed};
    register_word[IdxApplyLabel] = apply_label_q;
    register_word[IdxShRun] = {31'd0, shadow_run_q};
    register_word[IdxShRate] = {29'd0, shadow_rate_q};
    register_word[IdxShBank] = {31'd0, shadow_bank_q};
    register_word[IdxShPhase] = {23'd0, shadow_phase_q};
    register_word[IdxShPulsePeriod] = {22'd0, shadow_pulse_period_q};
    register_word[IdxActive0] = word_active0;
    register_word[IdxActive1] = word_active1;
    register_word[IdxStatus] = word_status;
    register_word[IdxIrqStatus] = 32'(irq_status);
    register_word[IdxIrqEnable] = 32'(irq_enable);
    register_word[IdxErrorInfo] = 32'(error_info);
    register_word[IdxCycleLo] = cycle_lo;
    register_word[IdxCycleHi] = cycle_hi;
    register_word[IdxTimestampLo] = timestamp_lo;
    register_word[IdxTimestampHi] = timestamp_hi;
    register_word[IdxLastLabel] = last_label;
    register_word[IdxNextLabel] = next_label_o;
    register_word[IdxWindow] = window_o;
    register_word[IdxMissLimit] = {24'd0, miss_limit_o};
    register_word[IdxGlitchCount] = glitch_count;
    register_word[IdxMissedCount] = missed_count;
    register_word[IdxTimeStatus] = word_time_status;
    register_word[IdxLocalStart] = local_start_i;
    register_word[IdxPhaseError] = word_phase_error;
    register_word[IdxFreqError] = servo_status_i.freq_error;
    register_word[IdxDrift] = word_drift;
    register_word[IdxSlewRemaining] = word_slew_remaining;
    register_word[IdxCapture] = {7'd0, capture_cfg_o.capture_b, 7'd0, capture_cfg_o.capture_a};
    register_word[IdxInstRunLimit] = {16'd0, inst_cfg_o.run_limit};
    register_word[IdxInstDensityWindow] = {24'd0, inst_cfg_o.density_window};
    register_word[IdxInstDensityLimits] = {
      4'd0, inst_cfg_o.density_high, 4'd0, inst_cfg_o.density_low
    };
    register_word[IdxResetWidth] = {16'd0, inst_cfg_o.reset_width};
    register_word[IdxBlanking] = {16'd0, inst_cfg_o.blanking};
    register_word[IdxResetCtrl] = {31'd0, inst_cfg_o.auto_reset};
    register_word[IdxInstabilityCount] = instability_count;
    register_word[IdxInstabilityLast] = {24'd0, instability_last_q};
    register_word[IdxPairCrossfade] = {16'd0, pair_cfg_o.crossfade_length};
    register_word[IdxPairDisagreeLimit] = {8'd0, pair_cfg_o.disagree_limit};
    register_word[IdxPairDisagreeTime] = {16'd0, pair_cfg_o.disagree_time};
    register_word[IdxPairLmsStep] = {
      16'd0, lms_cfg_o.metric_shift, lms_cfg_o.energy_shift, lms_cfg_o.mu_delay, lms_cfg_o.mu_gain
    };
    register_word[IdxPairLmsEnergy] = {1'b0, lms_cfg_o.energy_threshold};
    register_word[IdxPairLmsSlope] = {1'b0, lms_cfg_o.slope_threshold};
    register_word[IdxPairLmsUpdateLimit] = {1'b0, lms_cfg_o.update_limit};
    register_word[IdxPairLmsResidualLimit] = {1'b0, lms_cfg_o.residual_limit};
    register_word[IdxPairLmsCount] = {16'd0, lms_cfg_o.converge_count};
    register_word[IdxPairRead] = pair_read_word;
    register_word[IdxPairReadData] = pair_read_data_word;
    register_word[IdxBank0Cfg] = {15'd0, bank_cfg[0].mode, 7'd0, bank_cfg[0].length};
    register_word[IdxBank0Delay] = {8'd0, bank_cfg[0].delay};
    register_word[IdxBank1Cfg] = {15'd0, bank_cfg[1].mode, 7'd0, bank_cfg[1].length};
    register_word[IdxBank1Delay] = {8'd0, bank_cfg[1].delay};
    register_word[IdxCoefSelect] = {30'd0, coef_select};
    register_word[IdxCoefAddr] = {18'd0, coef_addr};
    register_word[IdxCoefCrc] = coef_crc;
    register_word[IdxCoefCrcActual] = coef_crc_actual;
    register_word[IdxGapCount] = gap_count;
    register_word[IdxConfigErrorCount] = config_error_count;
    register_word[IdxRecordCount] = record_count;
    register_word[IdxGainTrackPhase] = 32'(servo_cfg_o.track_phase);
    register_word[IdxGainTrackFreq] = 32'(servo_cfg_o.track_freq);
    register_word[IdxGainTrackDrift] = 32'(servo_cfg_o.track_drift);
    register_word[IdxGainAcqPhase] = 32'(servo_cfg_o.acq_phase);
    register_word[IdxGainAcqFreq] = 32'(servo_cfg_o.acq_freq);
    register_word[IdxGainAcqDrift] = 32'(servo_cfg_o.acq_drift);
    register_word[IdxSettleLimit] = servo_cfg_o.settle_limit;
    register_word[IdxSettleCount] = {24'd0, servo_cfg_o.settle_count};
    register_word[IdxStepThreshold] = servo_cfg_o.step_threshold;
    register_word[IdxSlewRate] = servo_cfg_o.slew_rate;
    register_word[IdxSlewLimit] = {10'd0, servo_cfg_o.slew_limit};
    register_word[IdxBiasLimit] = servo_cfg_o.bias_limit;
    register_word[IdxLockCount] = {16'd0, servo_cfg_o.lock_count};
    register_word[IdxPtpTimeNs] = {2'd0, ptp_time_i.ns};
    register_word[IdxPtpTimeSecLo] = ptp_time_i.sec[31:0];
    register_word[IdxPtpTimeSecHi] = {16'd0, ptp_time_i.sec[47:32]};
    register_word[IdxPtpTimeFrac] = ptp_time_i.frac;
    register_word[IdxPtpSetNs] = {2'd0, ptp_set_time_o.ns};
    register_word[IdxPtpSetSecLo] = ptp_set_time_o.sec[31:0];
    register_word[IdxPtpSetSecHi] = {16'd0, ptp_set_time_o.sec[47:32]};
    register_word[IdxPtpStep] = ptp_step_o;
    register_word[IdxPtpAddend] = ptp_addend_o;
    register_word[IdxPtpSync] = {31'd0, ptp_sync_o};
    register_word[IdxPtpStatus] = word_ptp_status;
    register_word[IdxPtpAddendActive] = ptp_addend_i;
    register_word[IdxPtpEventEnable] = {30'd0, ptp_event_enable_o};
    register_word[IdxPtpCaptureInfo] = word_ptp_capture_info;
    register_word[IdxPtpCaptureFrac] = {16'd0, ptp_capture_i.frac};
    register_word[IdxPtpCaptureNs] = {2'd0, ptp_capture_i.ns};
    register_word[IdxPtpCaptureSecLo] = ptp_capture_i.sec[31:0];
    register_word[IdxPtpCaptureSecHi] = {16'd0, ptp_capture_i.sec[47:32]};
    register_word[IdxPtpLost0] = ptp_lost0_count;
    register_word[IdxPtpLost1] = ptp_lost1_count;
    register_word[IdxTimeSource] = {31'd0, time_source_o};
  end

  // registers are read from the index registered in the setup cycle
  assign read_data = register_word[cmd_index_q];

  // writes to stored registers keep the bytes whose strobe is low. Write-only registers
  // read as zero, so the same merge gives them zero in those bytes.
  logic [31:0] merged;

  assign merged = merge(register_word[cmd_index_q], cmd_wdata, byte_mask);

  // coefficient and bank words merged directly, off the read multiplexer
  logic      [1:0] merged_coef_select;
  logic            cmd_bank;
  bank_cfg_t       merged_bank_cfg;

  assign merged_coef_select = 2'(merge(32'(coef_select), cmd_wdata, byte_mask));

  assign cmd_bank = (cmd_index_q == IdxBank1Cfg) || (cmd_index_q == IdxBank1Delay);

  always_comb begin
    merged_bank_cfg.mode =
        fir_mode_e'(1'(merge(32'(bank_cfg[cmd_bank].mode), cmd_wdata >> 16, byte_mask >> 16)));
    merged_bank_cfg.length = TapsW'(merge(32'(bank_cfg[cmd_bank].length), cmd_wdata, byte_mask));
    merged_bank_cfg.delay = BankDelayW'(merge(32'(bank_cfg[cmd_bank].delay), cmd_wdata, byte_mask));
  end

  // write requests
  logic       req_ctrl;
  logic       req_irq_status;
  logic       req_irq_enable;
  logic       req_error_info;
  logic [1:0] req_bank_cfg;
  logic [1:0] req_bank_delay;
  logic       req_coef_select;
  logic       req_coef_data;
  logic       req_coef_crc;
  logic       req_coef_check;
  logic       req_counter_clear;
  logic       req_group_delay;

  assign req_ctrl = is_write(cmd_index_q, IdxCtrl, write_req);
  assign req_irq_status = is_write(cmd_index_q, IdxIrqStatus, write_req);
  assign req_irq_enable = is_write(cmd_index_q, IdxIrqEnable, write_req);
  assign req_error_info = is_write(cmd_index_q, IdxErrorInfo, write_req);
  assign req_bank_cfg[0] = is_write(cmd_index_q, IdxBank0Cfg, write_req);
  assign req_bank_cfg[1] = is_write(cmd_index_q, IdxBank1Cfg, write_req);
  assign req_bank_delay[0] = is_write(cmd_index_q, IdxBank0Delay, write_req);
  assign req_bank_delay[1] = is_write(cmd_index_q, IdxBank1Delay, write_req);
  assign req_coef_select = is_write(cmd_index_q, IdxCoefSelect, write_req);
  assign req_coef_data = is_write(cmd_index_q, IdxCoefData, write_req);
  assign req_coef_crc = is_write(cmd_index_q, IdxCoefCrc, write_req);
  assign req_coef_check = is_write(cmd_index_q, IdxCoefCheck, write_req & written_bytes[0]);
  assign req_counter_clear = is_write(cmd_index_q, IdxCounterClear, write_req);
  assign req_group_delay = is_write(cmd_index_q, IdxGroupDelay, write_req);

  // refused writes held here; the submodules refuse their own
  logic group_delay_refuse;
  logic local_refuse;

  // old-generation ticks read the previous group delays until the transition ends
  assign group_delay_refuse = (cmd_strb[2:0] != 3'b111) ||
                              (cmd_wdata[GroupDelayW-1:0] > MaxGroupDelay) || in_transition;

  assign local_refuse = req_group_delay & group_delay_refuse;

  assign write_error = (cmd_index_q == IdxNone) | cmd_read_only_q | local_refuse | coef_refuse |
                       servo_refuse | chain_refuse | time_refuse | shadow_refuse | ptp_refuse;

  btm_regs_shadow u_shadow (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .index_i            (cmd_index_q),
      .request_i          (write_req),
      .commit_i           (write_done),
      .wdata_i            (cmd_wdata),
      .byte_mask_i        (byte_mask),
      .refuse_o           (shadow_refuse),
      .apply_label_o      (apply_label_q),
      .run_o              (shadow_run_q),
      .rate_o             (shadow_rate_q),
      .bank_o             (shadow_bank_q),
      .phase_o            (shadow_phase_q),
      .pulse_period_o     (shadow_pulse_period_q),
      .apply_label_next_o (apply_label_next),
      .run_next_o         (shadow_run_next),
      .rate_next_o        (shadow_rate_next),
      .bank_next_o        (shadow_bank_next),
      .phase_next_o       (shadow_phase_next),
      .pulse_period_next_o(shadow_pulse_period_next)
  );

  // apply at a pulse
  btm_regs_apply u_apply (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .arm_i                (write_done & req_ctrl & written_bytes[0]),
      .cancel_i             (write_done & req_ctrl & written_bytes[1]),
      .apply_label_i        (apply_label_next),
      .shadow_run_i         (shadow_run_next),
      .shadow_rate_i        (shadow_rate_next),
      .shadow_bank_i        (shadow_bank_next),
      .shadow_phase_i       (shadow_phase_next),
      .shadow_pulse_period_i(shadow_pulse_period_next),
      .bank_valid_i         (bank_valid_next),
      .framer_generation_i  (framer_generation_i),
      .record_i             (record_i),
      .gap_i                (gap_i),
      .local_run_i          (local_run_i),
      .local_generation_i   (local_generation_i),
      .pulse_valid_i        (apply_pulse),
      .pulse_label_i        (pulse_i.label),
      .ptp_mode_i           (time_source_o),
      .grid_ok_i            (ptp_pulse_i.grid_ok),
      .grid_label_i         (ptp_pulse_i.grid_label),
      .grid_period_i        (ptp_pulse_i.grid_period),
      .armed_o              (armed),
      .transition_o         (in_transition),
      .local_run_o          (local_run_seen),
      .cfg_o                (cfg_o),
      .cfg_gen_o            (cfg_gen_o),
      .epoch_o              (epoch_o),
      .done_o               (apply_done),
      .refused_o            (apply_refused),
      .reasons_o            (apply_reasons)
  );

  // coefficient loading and bank settings
  btm_regs_coef #(
      .MaxTaps(MaxTaps)
  ) u_coef (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .commit_i          (write_done),
      .select_req_i      (req_coef_select),
      .select_target_i   (merged_coef_select),
      .data_req_i        (req_coef_data),
      .data_whole_i      (&cmd_strb),
      .data_word_i       (cmd_wdata),
      .check_req_i       (req_coef_check),
      .crc_req_i         (req_coef_crc),
      .crc_word_i        (merged),
      .bank_cfg_req_i    (req_bank_cfg),
      .bank_cfg_word_i   (merged_bank_cfg),
      .bank_delay_req_i  (req_bank_delay),
      .refuse_o          (coef_refuse),
      .run_i             (cfg_o.run),
      .local_run_i       (local_run_seen),
      .bank_i            (cfg_o.bank),
      .previous_bank_i   (cfg_gen_o[~cfg_o.generation].bank),
      .transition_i      (in_transition),
      .bank_cfg_o        (bank_cfg),
      .select_o          (coef_select),
      .addr_o            (coef_addr),
      .crc_o             (coef_crc),
      .crc_actual_o      (coef_crc_actual),
      .valid_o           (coef_valid),
      .bank_valid_next_o (bank_valid_next),
      .protected_o       (coef_protected),
      .crc_error_o       (crc_error),
      .coef_write_valid_o(coef_write_valid_o),
      .coef_write_o      (coef_write_o)
  );

  assign bank_cfg_o = bank_cfg;

  // group delays
  btm_regs_group_delay #(
      .NumChannels(NumChannels)
  ) u_group_delay (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .init_busy_o         (group_delay_init),
      .apply_i             (apply_done),
      .generation_i        (cfg_o.generation),
      .host_read_req_i     (ram_read_req),
      .host_read_channel_i (cmd_channel_q),
      .host_read_grant_o   (ram_read_grant),
      .host_read_data_o    (ram_read_data),
      .host_write_i        (write_done & req_group_delay & ~group_delay_refuse),
      .host_write_channel_i(cmd_channel_q),
      .host_write_data_i   (cmd_wdata[GroupDelayW-1:0]),
      .rd_en_i             (group_delay_rd_en_i),
      .rd_channel_i        (group_delay_rd_channel_i),
      .rd_generation_i     (group_delay_rd_generation_i),
      .rd_data_o           (group_delay_rd_data_o)
  );

  // counters and interrupts
  btm_regs_events u_events (
      .clk(clk),
      .rst_ni(rst_ni),
      .pulse_i(pulse_valid_i),
      .apply_done_i(apply_done),
      .apply_refused_i(apply_refused),
      .crc_error_i(crc_error),
      .glitch_i(glitch_i),
      .missed_i(missed_i),
      .holdover_enter_i(holdover_enter_i),
      .step_i(step_i),
      .lock_lost_i(lock_lost_i),
      .instability_i(instability_i),
      .pair_fallback_i(pair_fallback_i),
      .gap_i(gap_i),
      .record_i(record_i),
      .overrun_i(overrun_i),
      .ptp_captured_i(ptp_captured_i),
      .ptp_lost_i(ptp_lost_i),
      .ptp_applied_i(ptp_applied_i),
      .irq_clear_i({IrqCount{write_done & req_irq_status}} & written_bytes[IrqCount-1:0]),
      .irq_enable_write_i(write_done & req_irq_enable),
      .irq_enable_i(merged[IrqCount-1:0]),
      .error_clear_i({OverrunCount{write_done & req_error_info}} & written_bytes[OverrunCount-1:0]),
      .counter_clear_i(write_done & req_counter_clear & written_bytes[0]),
      .irq_status_o(irq_status),
      .irq_enable_o(irq_enable),
      .error_info_o(error_info),
      .glitch_count_o(glitch_count),
      .missed_count_o(missed_count),
      .instability_count_o(instability_count),
      .gap_count_o(gap_count),
      .config_error_count_o(config_error_count),
      .record_count_o(record_count),
      .ptp_lost0_count_o(ptp_lost0_count),
      .ptp_lost1_count_o(ptp_lost1_count),
      .irq_o(irq_o)
  );

  // time base settings and captures
  btm_regs_time u_time (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .index_i           (cmd_index_q),
      .request_i         (write_req),
      .commit_i          (write_done),
      .read_sample_i     (read_sample),
      .merged_i          (merged),
      .wdata_i           (cmd_wdata),
      .byte_mask_i       (byte_mask),
      .refuse_o          (time_refuse),
      .cycle_i           (cycle_i),
      .pulse_valid_i     (pulse_valid_i),
      .pulse_i           (pulse_i),
      .ptp_mode_i        (time_source_o),
      .window_o          (window_o),
      .miss_limit_o      (miss_limit_o),
      .next_label_valid_o(next_label_valid_o),
      .next_label_o      (next_label_o),
      .cycle_lo_o        (cycle_lo),
      .cycle_hi_o        (cycle_hi),
      .timestamp_lo_o    (timestamp_lo),
      .timestamp_hi_o    (timestamp_hi),
      .last_label_o      (last_label)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      instability_last_q <= '0;
    end else if (instability_i) begin
      instability_last_q <= instability_stream_i;
    end
  end

  // servo settings
  btm_regs_servo u_servo (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .index_i    (cmd_index_q),
      .request_i  (write_req),
      .commit_i   (write_done),
      .merged_i   (merged),
      .wdata_i    (cmd_wdata),
      .byte_mask_i(byte_mask),
      .refuse_o   (servo_refuse),
      .servo_cfg_o(servo_cfg_o)
  );

  // modulator interface, combiner and pair estimator settings
  btm_regs_chain #(
      .NumStreams(NumStreams)
  ) u_chain (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .index_i              (cmd_index_q),
      .request_i            (write_req),
      .commit_i             (write_done),
      .merged_i             (merged),
      .wdata_i              (cmd_wdata),
      .strb_i               (cmd_strb),
      .byte_mask_i          (byte_mask),
      .run_i                (cfg_o.run),
      .refuse_o             (chain_refuse),
      .capture_cfg_o        (capture_cfg_o),
      .inst_cfg_o           (inst_cfg_o),
      .pair_cfg_o           (pair_cfg_o),
      .lms_cfg_o            (lms_cfg_o),
      .reset_pulse_valid_o  (reset_pulse_valid_o),
      .reset_pulse_stream_o (reset_pulse_stream_o),
      .pair_read_en_o       (pair_read_en_o),
      .pair_read_channel_o  (pair_read_channel_o),
      .pair_read_select_o   (pair_read_select_o),
      .pair_read_data_i     (pair_read_data_i),
      .pair_read_word_o     (pair_read_word),
      .pair_read_data_word_o(pair_read_data_word)
  );

  assign shadow_pulse_period_o = shadow_pulse_period_q;

  // PTP clock, capture and source; the data path is stopped once RUN is clear, the local stages
  // have halted and no transition is left
  assign data_path_stopped = ~cfg_o.run & ~local_run_seen & ~in_transition;

  btm_regs_ptp u_ptp (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .index_i             (cmd_index_q),
      .request_i           (write_req),
      .commit_i            (write_done),
      .read_sample_i       (read_sample),
      .wdata_i             (cmd_wdata),
      .byte_mask_i         (byte_mask),
      .refuse_o            (ptp_refuse),
      .stopped_i           (data_path_stopped),
      .armed_i             (armed),
      .cycle_i             (cycle_i),
      .pulse_valid_i       (pulse_valid_i),
      .pulse_ptp_i         (pulse_ptp_i),
      .pulse_timestamp_i   (ptp_pulse_i.timestamp),
      .pulse_synchronized_i(ptp_pulse_i.synchronized),
      .apply_pulse_o       (apply_pulse),
      .set_valid_o         (ptp_set_valid_o),
      .set_time_o          (ptp_set_time_o),
      .step_valid_o        (ptp_step_valid_o),
      .step_o              (ptp_step_o),
      .addend_valid_o      (ptp_addend_valid_o),
      .addend_o            (ptp_addend_o),
      .sync_valid_o        (ptp_sync_valid_o),
      .sync_o              (ptp_sync_o),
      .event_enable_o      (ptp_event_enable_o),
      .pop_o               (ptp_pop_o),
      .time_source_o       (time_source_o),
      .locked_o            (ptp_locked)
  );

  // pprot is accepted and ignored
  logic unused_inputs;
  assign unused_inputs = ^{
    penable_i,
    pprot_i,
    paddr_i[1:0],
    ptp_pulse_i.label,
    ptp_pulse_i.period,
    ptp_pulse_i.phase,
    ptp_pulse_i.delta,
    ptp_pulse_i.remainder,
    ptp_pulse_i.addend,
    ptp_pulse_i.step
  };

endmodule
