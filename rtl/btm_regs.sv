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
    input  logic [31:0] test_rdata_i,
    input  logic        test_error_i
);

  import btm_pkg::*;

  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam logic [8:0] LastPhase = 9'd399;
  localparam logic [9:0] LongestPulsePeriod = 10'd1000;

  typedef enum logic [6:0] {
    IdxNone,
    IdxId,
    IdxBuild,
    IdxCtrl,
    IdxApplyLabel,
    IdxShRun,
    IdxShRate,
    IdxShBank,
    IdxShPhase,
    IdxShPulsePeriod,
    IdxActive0,
    IdxActive1,
    IdxStatus,
    IdxIrqStatus,
    IdxIrqEnable,
    IdxErrorInfo,
    IdxCycleLo,
    IdxCycleHi,
    IdxTimestampLo,
    IdxTimestampHi,
    IdxLastLabel,
    IdxNextLabel,
    IdxWindow,
    IdxMissLimit,
    IdxGlitchCount,
    IdxMissedCount,
    IdxTimeStatus,
    IdxLocalStart,
    IdxPhaseError,
    IdxFreqError,
    IdxDrift,
    IdxSlewRemaining,
    IdxCapture,
    IdxInstRunLimit,
    IdxInstDensityWindow,
    IdxInstDensityLimits,
    IdxResetWidth,
    IdxBlanking,
    IdxResetCtrl,
    IdxResetPulse,
    IdxInstabilityCount,
    IdxInstabilityLast,
    IdxPairCrossfade,
    IdxPairDisagreeLimit,
    IdxPairDisagreeTime,
    IdxPairLmsStep,
    IdxPairLmsEnergy,
    IdxPairLmsSlope,
    IdxPairLmsUpdateLimit,
    IdxPairLmsResidualLimit,
    IdxPairLmsCount,
    IdxPairRead,
    IdxPairReadData,
    IdxBank0Cfg,
    IdxBank0Delay,
    IdxBank1Cfg,
    IdxBank1Delay,
    IdxCoefSelect,
    IdxCoefData,
    IdxCoefAddr,
    IdxCoefCrc,
    IdxCoefCheck,
    IdxCoefCrcActual,
    IdxGapCount,
    IdxConfigErrorCount,
    IdxRecordCount,
    IdxCounterClear,
    IdxGainTrackPhase,
    IdxGainTrackFreq,
    IdxGainTrackDrift,
    IdxGainAcqPhase,
    IdxGainAcqFreq,
    IdxGainAcqDrift,
    IdxSettleLimit,
    IdxSettleCount,
    IdxStepThreshold,
    IdxSlewRate,
    IdxSlewLimit,
    IdxBiasLimit,
    IdxGroupDelay,
    IdxTest
  } reg_index_e;

  // byte address bits 1:0 are ignored
  function automatic reg_index_e decode(input logic [AddrW-1:2] word_addr);
    logic [AddrW-1:0] word;
    word = {word_addr, 2'b00};
    if (word[AddrW-1:9] == RegGroupDelayBase[AddrW-1:9]) begin
      return (32'(word[8:2]) < NumChannels) ? IdxGroupDelay : IdxNone;
    end
    if (word[AddrW-1:8] == RegTestBase[AddrW-1:8]) return IdxTest;
    case (word)
      RegId:                   return IdxId;
      RegBuild:                return IdxBuild;
      RegCtrl:                 return IdxCtrl;
      RegApplyLabel:           return IdxApplyLabel;
      RegShRun:                return IdxShRun;
      RegShRate:               return IdxShRate;
      RegShBank:               return IdxShBank;
      RegShPhase:              return IdxShPhase;
      RegShPulsePeriod:        return IdxShPulsePeriod;
      RegActive0:              return IdxActive0;
      RegActive1:              return IdxActive1;
      RegStatus:               return IdxStatus;
      RegIrqStatus:            return IdxIrqStatus;
      RegIrqEnable:            return IdxIrqEnable;
      RegErrorInfo:            return IdxErrorInfo;
      RegCycleLo:              return IdxCycleLo;
      RegCycleHi:              return IdxCycleHi;
      RegTimestampLo:          return IdxTimestampLo;
      RegTimestampHi:          return IdxTimestampHi;
      RegLastLabel:            return IdxLastLabel;
      RegNextLabel:            return IdxNextLabel;
      RegWindow:               return IdxWindow;
      RegMissLimit:            return IdxMissLimit;
      RegGlitchCount:          return IdxGlitchCount;
      RegMissedCount:          return IdxMissedCount;
      RegTimeStatus:           return IdxTimeStatus;
      RegLocalStart:           return IdxLocalStart;
      RegPhaseError:           return IdxPhaseError;
      RegFreqError:            return IdxFreqError;
      RegDrift:                return IdxDrift;
      RegSlewRemaining:        return IdxSlewRemaining;
      RegCapture:              return IdxCapture;
      RegInstRunLimit:         return IdxInstRunLimit;
      RegInstDensityWindow:    return IdxInstDensityWindow;
      RegInstDensityLimits:    return IdxInstDensityLimits;
      RegResetWidth:           return IdxResetWidth;
      RegBlanking:             return IdxBlanking;
      RegResetCtrl:            return IdxResetCtrl;
      RegResetPulse:           return IdxResetPulse;
      RegInstabilityCount:     return IdxInstabilityCount;
      RegInstabilityLast:      return IdxInstabilityLast;
      RegPairCrossfade:        return IdxPairCrossfade;
      RegPairDisagreeLimit:    return IdxPairDisagreeLimit;
      RegPairDisagreeTime:     return IdxPairDisagreeTime;
      RegPairLmsStep:          return IdxPairLmsStep;
      RegPairLmsEnergy:        return IdxPairLmsEnergy;
      RegPairLmsSlope:         return IdxPairLmsSlope;
      RegPairLmsUpdateLimit:   return IdxPairLmsUpdateLimit;
      RegPairLmsResidualLimit: return IdxPairLmsResidualLimit;
      RegPairLmsCount:         return IdxPairLmsCount;
      RegPairRead:             return IdxPairRead;
      RegPairReadData:         return IdxPairReadData;
      RegBank0Cfg:             return IdxBank0Cfg;
      RegBank0Delay:           return IdxBank0Delay;
      RegBank1Cfg:             return IdxBank1Cfg;
      RegBank1Delay:           return IdxBank1Delay;
      RegCoefSelect:           return IdxCoefSelect;
      RegCoefData:             return IdxCoefData;
      RegCoefAddr:             return IdxCoefAddr;
      RegCoefCrc:              return IdxCoefCrc;
      RegCoefCheck:            return IdxCoefCheck;
      RegCoefCrcActual:        return IdxCoefCrcActual;
      RegGapCount:             return IdxGapCount;
      RegConfigErrorCount:     return IdxConfigErrorCount;
      RegRecordCount:          return IdxRecordCount;
      RegCounterClear:         return IdxCounterClear;
      RegGainTrackPhase:       return IdxGainTrackPhase;
      RegGainTrackFreq:        return IdxGainTrackFreq;
      RegGainTrackDrift:       return IdxGainTrackDrift;
      RegGainAcqPhase:         return IdxGainAcqPhase;
      RegGainAcqFreq:          return IdxGainAcqFreq;
      RegGainAcqDrift:         return IdxGainAcqDrift;
      RegSettleLimit:          return IdxSettleLimit;
      RegSettleCount:          return IdxSettleCount;
      RegStepThreshold:        return IdxStepThreshold;
      RegSlewRate:             return IdxSlewRate;
      RegSlewLimit:            return IdxSlewLimit;
      RegBiasLimit:            return IdxBiasLimit;
      default:                 return IdxNone;
    endcase
  endfunction

  function automatic logic read_only(input reg_index_e index);
    case (index)
      IdxId, IdxBuild, IdxActive0, IdxActive1, IdxStatus, IdxCycleLo, IdxCycleHi, IdxTimestampLo,
      IdxTimestampHi, IdxLastLabel, IdxGlitchCount, IdxMissedCount, IdxTimeStatus, IdxLocalStart,
      IdxPhaseError, IdxFreqError, IdxDrift, IdxSlewRemaining,
      IdxInstabilityCount, IdxInstabilityLast, IdxCoefAddr, IdxCoefCrcActual, IdxGapCount,
      IdxConfigErrorCount, IdxRecordCount, IdxPairReadData:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] stored, input logic [31:0] written,
                                        input logic [31:0] mask);
    return (stored & ~mask) | (written & mask);
  endfunction

  // APB front end
  logic                      start;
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
  reg_index_e                read_index;
  reg_index_e                cmd_index_q;
  logic       [ChannelW-1:0] cmd_channel_q;
  logic       [ChannelW-1:0] ram_read_channel;

  assign read_index = decode(paddr_i[AddrW-1:2]);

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
      .ext_error_i     (test_error_i)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_index_q   <= IdxNone;
      cmd_channel_q <= '0;
    end else if (start) begin
      cmd_index_q   <= read_index;
      cmd_channel_q <= paddr_i[8:2];
    end
  end

  // write qualification
  logic [        31:0] byte_mask;
  logic [IrqCount-1:0] written_bytes;
  logic                write_req;
  logic                write_done;
  logic                local_refuse;
  logic                coef_refuse;

  assign byte_mask     = {{8{cmd_strb[3]}}, {8{cmd_strb[2]}}, {8{cmd_strb[1]}}, {8{cmd_strb[0]}}};
  assign written_bytes = cmd_wdata[IrqCount-1:0] & byte_mask[IrqCount-1:0];
  assign write_req     = access & cmd_write & (|cmd_strb);
  assign write_done    = pready_o & cmd_write;

  function automatic logic is_write(input reg_index_e index, input reg_index_e target,
                                    input logic request);
    return request & (index == target);
  endfunction

  // stored registers
  logic         [      LabelW-1:0] apply_label_q;
  logic                            shadow_run_q;
  logic         [       RateW-1:0] shadow_rate_q;
  logic                            shadow_bank_q;
  logic         [      PhaseW-1:0] shadow_phase_q;
  logic         [PulsePeriodW-1:0] shadow_pulse_period_q;
  logic         [            31:0] next_label_q;
  logic                            next_label_valid_q;
  logic         [            31:0] window_q;
  logic         [             7:0] miss_limit_q;
  capture_cfg_t                    capture_q;

  // half a period after each edge, so pad and clock-to-output delays of a few ns still land in the right period
  localparam logic [PhaseW-1:0] DefaultCapture = PhaseW'(100);
  inst_cfg_t                                 inst_q;
  pair_cfg_t                                 pair_q;
  logic                   [     StreamW-1:0] reset_stream_q;
  logic                                      reset_pulse_valid_q;
  btm_pair_pkg::lms_cfg_t                    lms_q;
  logic                                      pair_read_q;
  logic                                      pair_read_valid_q;
  logic                   [             6:0] pair_read_channel_q;
  logic                   [             1:0] pair_read_select_q;
  logic                   [            31:0] cycle_hi_q;
  logic                   [      CycleW-1:0] timestamp_q;
  logic                   [      LabelW-1:0] last_label_q;
  logic                   [     StreamW-1:0] instability_last_q;

  servo_cfg_t                                servo_q;

  // submodule outputs
  logic                                      armed;
  logic                                      apply_done;
  logic                                      apply_refused;
  logic                   [             4:0] apply_reasons;
  logic                                      in_transition;
  bank_cfg_t                                 bank_cfg            [2];
  logic                   [             1:0] coef_select;
  logic                   [            13:0] coef_addr;
  logic                   [            31:0] coef_crc;
  logic                   [            31:0] coef_crc_actual;
  logic                   [             2:0] coef_valid;
  logic                   [             1:0] bank_valid_next;
  logic                   [             2:0] coef_protected;
  logic                                      crc_error;
  logic                   [    IrqCount-1:0] irq_status;
  logic                   [    IrqCount-1:0] irq_enable;
  logic                   [OverrunCount-1:0] error_info;
  logic                   [            31:0] glitch_count;
  logic                   [            31:0] missed_count;
  logic                   [            31:0] instability_count;
  logic                   [            31:0] gap_count;
  logic                   [            31:0] config_error_count;
  logic                   [            31:0] record_count;

  // register words as read
  logic                   [            31:0] word_build;
  logic                   [            31:0] word_active0;
  logic                   [            31:0] word_active1;
  logic                   [            31:0] word_status;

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
    11'd0,
    apply_reasons,
    6'd0,
    framer_generation_i,
    group_delay_init,
    coef_protected,
    coef_valid,
    in_transition,
    armed
  };


  logic [31:0] word_time_status;

  assign word_time_status = {
    26'd0,
    servo_status_i.mode,
    servo_status_i.slewing,
    servo_status_i.locked,
    holdover_i,
    tracking_i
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
    register_word[IdxCycleLo] = cycle_i[31:0];
    register_word[IdxCycleHi] = cycle_hi_q;
    register_word[IdxTimestampLo] = timestamp_q[31:0];
    register_word[IdxTimestampHi] = timestamp_q[63:32];
    register_word[IdxLastLabel] = last_label_q;
    register_word[IdxNextLabel] = next_label_q;
    register_word[IdxWindow] = window_q;
    register_word[IdxMissLimit] = {24'd0, miss_limit_q};
    register_word[IdxGlitchCount] = glitch_count;
    register_word[IdxMissedCount] = missed_count;
    register_word[IdxTimeStatus] = word_time_status;
    register_word[IdxLocalStart] = local_start_i;
    register_word[IdxPhaseError] = servo_status_i.phase_error;
    register_word[IdxFreqError] = servo_status_i.freq_error;
    register_word[IdxDrift] = servo_status_i.drift;
    register_word[IdxSlewRemaining] = servo_status_i.slew_remaining;
    register_word[IdxCapture] = {7'd0, capture_q.capture_b, 7'd0, capture_q.capture_a};
    register_word[IdxInstRunLimit] = {16'd0, inst_q.run_limit};
    register_word[IdxInstDensityWindow] = {24'd0, inst_q.density_window};
    register_word[IdxInstDensityLimits] = {4'd0, inst_q.density_high, 4'd0, inst_q.density_low};
    register_word[IdxResetWidth] = {16'd0, inst_q.reset_width};
    register_word[IdxBlanking] = {16'd0, inst_q.blanking};
    register_word[IdxResetCtrl] = {31'd0, inst_q.auto_reset};
    register_word[IdxInstabilityCount] = instability_count;
    register_word[IdxInstabilityLast] = {24'd0, instability_last_q};
    register_word[IdxPairCrossfade] = {16'd0, pair_q.crossfade_length};
    register_word[IdxPairDisagreeLimit] = {8'd0, pair_q.disagree_limit};
    register_word[IdxPairDisagreeTime] = {16'd0, pair_q.disagree_time};
    register_word[IdxPairLmsStep] = {
      16'd0, lms_q.metric_shift, lms_q.energy_shift, lms_q.mu_delay, lms_q.mu_gain
    };
    register_word[IdxPairLmsEnergy] = {1'b0, lms_q.energy_threshold};
    register_word[IdxPairLmsSlope] = {1'b0, lms_q.slope_threshold};
    register_word[IdxPairLmsUpdateLimit] = {1'b0, lms_q.update_limit};
    register_word[IdxPairLmsResidualLimit] = {1'b0, lms_q.residual_limit};
    register_word[IdxPairLmsCount] = {16'd0, lms_q.converge_count};
    register_word[IdxPairRead] = {
      pair_read_q, 21'd0, pair_read_select_q, 1'b0, pair_read_channel_q
    };
    register_word[IdxPairReadData] = pair_read_valid_q ? pair_read_data_i : '0;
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
    register_word[IdxGainTrackPhase] = 32'(servo_q.track_phase);
    register_word[IdxGainTrackFreq] = 32'(servo_q.track_freq);
    register_word[IdxGainTrackDrift] = 32'(servo_q.track_drift);
    register_word[IdxGainAcqPhase] = 32'(servo_q.acq_phase);
    register_word[IdxGainAcqFreq] = 32'(servo_q.acq_freq);
    register_word[IdxGainAcqDrift] = 32'(servo_q.acq_drift);
    register_word[IdxSettleLimit] = servo_q.settle_limit;
    register_word[IdxSettleCount] = {24'd0, servo_q.settle_count};
    register_word[IdxStepThreshold] = servo_q.step_threshold;
    register_word[IdxSlewRate] = servo_q.slew_rate;
    register_word[IdxSlewLimit] = {10'd0, servo_q.slew_limit};
    register_word[IdxBiasLimit] = servo_q.bias_limit;
  end

  assign read_data = register_word[read_index];

  // writes to stored registers keep the bytes whose strobe is low. Write-only registers
  // read as zero, so the same merge gives them zero in those bytes.
  logic [31:0] merged;

  assign merged = merge(register_word[cmd_index_q], cmd_wdata, byte_mask);

  // registers with a range check or feeding an apply merge directly, off the read mux, to keep
  // the path into the apply short
  logic      [      LabelW-1:0] merged_apply_label;
  logic                         merged_shadow_run;
  logic      [       RateW-1:0] merged_shadow_rate;
  logic                         merged_shadow_bank;
  logic      [      PhaseW-1:0] merged_shadow_phase;
  logic      [PulsePeriodW-1:0] merged_shadow_pulse_period;
  logic      [      PhaseW-1:0] merged_capture_a;
  logic      [      PhaseW-1:0] merged_capture_b;
  logic      [             7:0] merged_density_window;
  logic      [  SlewLimitW-1:0] merged_slew_limit;
  logic      [             1:0] merged_coef_select;
  logic                         cmd_bank;
  bank_cfg_t                    merged_bank_cfg;

  assign merged_apply_label = merge(apply_label_q, cmd_wdata, byte_mask);
  assign merged_shadow_run = 1'(merge(32'(shadow_run_q), cmd_wdata, byte_mask));
  assign merged_shadow_rate = RateW'(merge(32'(shadow_rate_q), cmd_wdata, byte_mask));
  assign merged_shadow_bank = 1'(merge(32'(shadow_bank_q), cmd_wdata, byte_mask));
  assign merged_shadow_phase = PhaseW'(merge(32'(shadow_phase_q), cmd_wdata, byte_mask));
  assign merged_shadow_pulse_period = PulsePeriodW'(merge(
      32'(shadow_pulse_period_q), cmd_wdata, byte_mask
  ));
  assign merged_capture_a = PhaseW'(merge(32'(capture_q.capture_a), cmd_wdata, byte_mask));
  assign merged_capture_b = PhaseW'(merge(
      32'(capture_q.capture_b), cmd_wdata >> 16, byte_mask >> 16
  ));
  assign merged_density_window = 8'(merge(32'(inst_q.density_window), cmd_wdata, byte_mask));
  assign merged_coef_select = 2'(merge(32'(coef_select), cmd_wdata, byte_mask));
  assign merged_slew_limit = SlewLimitW'(merge(32'(servo_q.slew_limit), cmd_wdata, byte_mask));

  assign cmd_bank = (cmd_index_q == IdxBank1Cfg) || (cmd_index_q == IdxBank1Delay);

  always_comb begin
    merged_bank_cfg.mode =
        fir_mode_e'(1'(merge(32'(bank_cfg[cmd_bank].mode), cmd_wdata >> 16, byte_mask >> 16)));
    merged_bank_cfg.length = TapsW'(merge(32'(bank_cfg[cmd_bank].length), cmd_wdata, byte_mask));
    merged_bank_cfg.delay = BankDelayW'(merge(32'(bank_cfg[cmd_bank].delay), cmd_wdata, byte_mask));
  end

  // write requests
  logic req_ctrl;
  logic req_apply_label;
  logic req_shadow_run;
  logic req_shadow_rate;
  logic req_shadow_bank;
  logic req_shadow_phase;
  logic req_shadow_pulse_period;
  logic req_irq_status;
  logic req_irq_enable;
  logic req_error_info;
  logic req_next_label;
  logic req_window;
  logic req_miss_limit;
  logic req_capture;
  logic req_run_limit;
  logic req_density_window;
  logic req_density_limits;
  logic req_reset_width;
  logic req_blanking;
  logic req_reset_ctrl;
  logic req_reset_pulse;
  logic req_crossfade;
  logic req_disagree_limit;
  logic req_disagree_time;
  logic req_lms_step;
  logic req_lms_energy;
  logic req_lms_slope;
  logic req_lms_update_limit;
  logic req_lms_residual_limit;
  logic req_lms_count;
  logic req_pair_read;
  logic [1:0] req_bank_cfg;
  logic [1:0] req_bank_delay;
  logic req_coef_select;
  logic req_coef_data;
  logic req_coef_crc;
  logic req_coef_check;
  logic req_counter_clear;
  logic req_group_delay;
  logic [5:0] req_gain;
  logic req_settle_limit;
  logic req_settle_count;
  logic req_step_threshold;
  logic req_slew_rate;
  logic req_slew_limit;
  logic req_bias_limit;

  assign req_ctrl = is_write(cmd_index_q, IdxCtrl, write_req);
  assign req_apply_label = is_write(cmd_index_q, IdxApplyLabel, write_req);
  assign req_shadow_run = is_write(cmd_index_q, IdxShRun, write_req);
  assign req_shadow_rate = is_write(cmd_index_q, IdxShRate, write_req);
  assign req_shadow_bank = is_write(cmd_index_q, IdxShBank, write_req);
  assign req_shadow_phase = is_write(cmd_index_q, IdxShPhase, write_req);
  assign req_shadow_pulse_period = is_write(cmd_index_q, IdxShPulsePeriod, write_req);
  assign req_irq_status = is_write(cmd_index_q, IdxIrqStatus, write_req);
  assign req_irq_enable = is_write(cmd_index_q, IdxIrqEnable, write_req);
  assign req_error_info = is_write(cmd_index_q, IdxErrorInfo, write_req);
  assign req_next_label = is_write(cmd_index_q, IdxNextLabel, write_req);
  assign req_window = is_write(cmd_index_q, IdxWindow, write_req);
  assign req_miss_limit = is_write(cmd_index_q, IdxMissLimit, write_req);
  assign req_capture = is_write(cmd_index_q, IdxCapture, write_req);
  assign req_run_limit = is_write(cmd_index_q, IdxInstRunLimit, write_req);
  assign req_density_window = is_write(cmd_index_q, IdxInstDensityWindow, write_req);
  assign req_density_limits = is_write(cmd_index_q, IdxInstDensityLimits, write_req);
  assign req_reset_width = is_write(cmd_index_q, IdxResetWidth, write_req);
  assign req_blanking = is_write(cmd_index_q, IdxBlanking, write_req);
  assign req_reset_ctrl = is_write(cmd_index_q, IdxResetCtrl, write_req);
  assign req_reset_pulse = is_write(cmd_index_q, IdxResetPulse, write_req & cmd_strb[0]);
  assign req_crossfade = is_write(cmd_index_q, IdxPairCrossfade, write_req);
  assign req_disagree_limit = is_write(cmd_index_q, IdxPairDisagreeLimit, write_req);
  assign req_disagree_time = is_write(cmd_index_q, IdxPairDisagreeTime, write_req);
  assign req_lms_step = is_write(cmd_index_q, IdxPairLmsStep, write_req);
  assign req_lms_energy = is_write(cmd_index_q, IdxPairLmsEnergy, write_req);
  assign req_lms_slope = is_write(cmd_index_q, IdxPairLmsSlope, write_req);
  assign req_lms_update_limit = is_write(cmd_index_q, IdxPairLmsUpdateLimit, write_req);
  assign req_lms_residual_limit = is_write(cmd_index_q, IdxPairLmsResidualLimit, write_req);
  assign req_lms_count = is_write(cmd_index_q, IdxPairLmsCount, write_req);
  assign req_pair_read = is_write(cmd_index_q, IdxPairRead, write_req);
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
  assign req_gain[0] = is_write(cmd_index_q, IdxGainTrackPhase, write_req);
  assign req_gain[1] = is_write(cmd_index_q, IdxGainTrackFreq, write_req);
  assign req_gain[2] = is_write(cmd_index_q, IdxGainTrackDrift, write_req);
  assign req_gain[3] = is_write(cmd_index_q, IdxGainAcqPhase, write_req);
  assign req_gain[4] = is_write(cmd_index_q, IdxGainAcqFreq, write_req);
  assign req_gain[5] = is_write(cmd_index_q, IdxGainAcqDrift, write_req);
  assign req_settle_limit = is_write(cmd_index_q, IdxSettleLimit, write_req);
  assign req_settle_count = is_write(cmd_index_q, IdxSettleCount, write_req);
  assign req_step_threshold = is_write(cmd_index_q, IdxStepThreshold, write_req);
  assign req_slew_rate = is_write(cmd_index_q, IdxSlewRate, write_req);
  assign req_slew_limit = is_write(cmd_index_q, IdxSlewLimit, write_req);
  assign req_bias_limit = is_write(cmd_index_q, IdxBiasLimit, write_req);

  // refused writes held here; the coefficient port refuses its own
  logic phase_refuse;
  logic pulse_period_refuse;
  logic capture_refuse;
  logic density_window_refuse;
  logic reset_pulse_refuse;
  logic group_delay_refuse;
  logic slew_limit_refuse;

  assign phase_refuse = merged_shadow_phase > LastPhase;
  assign pulse_period_refuse = (merged_shadow_pulse_period == '0) ||
                               (merged_shadow_pulse_period > LongestPulsePeriod);
  assign capture_refuse = cfg_o.run || (merged_capture_a > LastPhase) ||
                          (merged_capture_b > LastPhase);
  assign density_window_refuse = merged_density_window == '0;
  assign reset_pulse_refuse = 32'(cmd_wdata[StreamW-1:0]) >= NumStreams;
  assign slew_limit_refuse = merged_slew_limit > MaxSlewLimit;

  // old-generation ticks read the previous group delays until the transition ends
  assign group_delay_refuse = (cmd_strb[2:0] != 3'b111) ||
                              (cmd_wdata[GroupDelayW-1:0] > MaxGroupDelay) || in_transition;

  assign local_refuse = (req_shadow_phase & phase_refuse) |
                        (req_shadow_pulse_period & pulse_period_refuse) |
                        (req_capture & capture_refuse) |
                        (req_density_window & density_window_refuse) |
                        (req_reset_pulse & reset_pulse_refuse) |
                        (req_group_delay & group_delay_refuse) |
                        (req_slew_limit & slew_limit_refuse);

  assign write_error = (cmd_index_q == IdxNone) | read_only(
      cmd_index_q
  ) | local_refuse | coef_refuse;

  // shadow configuration as it stands after this cycle's write, so an apply in the same cycle
  // sees the write
  logic [      LabelW-1:0] apply_label_next;
  logic                    shadow_run_next;
  logic [       RateW-1:0] shadow_rate_next;
  logic                    shadow_bank_next;
  logic [      PhaseW-1:0] shadow_phase_next;
  logic [PulsePeriodW-1:0] shadow_pulse_period_next;

  always_comb begin
    apply_label_next         = apply_label_q;
    shadow_run_next          = shadow_run_q;
    shadow_rate_next         = shadow_rate_q;
    shadow_bank_next         = shadow_bank_q;
    shadow_phase_next        = shadow_phase_q;
    shadow_pulse_period_next = shadow_pulse_period_q;
    if (write_done) begin
      if (req_apply_label) apply_label_next = merged_apply_label;
      if (req_shadow_run) shadow_run_next = merged_shadow_run;
      if (req_shadow_rate) shadow_rate_next = merged_shadow_rate;
      if (req_shadow_bank) shadow_bank_next = merged_shadow_bank;
      if (req_shadow_phase && !phase_refuse) shadow_phase_next = merged_shadow_phase;
      if (req_shadow_pulse_period && !pulse_period_refuse) begin
        shadow_pulse_period_next = merged_shadow_pulse_period;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_label_q         <= '0;
      shadow_run_q          <= 1'b0;
      shadow_rate_q         <= '0;
      shadow_bank_q         <= 1'b0;
      shadow_phase_q        <= DefaultPhaseOffset;
      shadow_pulse_period_q <= DefaultPulsePeriodMs;
    end else if (write_done) begin
      apply_label_q         <= apply_label_next;
      shadow_run_q          <= shadow_run_next;
      shadow_rate_q         <= shadow_rate_next;
      shadow_bank_q         <= shadow_bank_next;
      shadow_phase_q        <= shadow_phase_next;
      shadow_pulse_period_q <= shadow_pulse_period_next;
    end
  end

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
      .pulse_valid_i        (pulse_valid_i),
      .pulse_label_i        (pulse_i.label),
      .armed_o              (armed),
      .transition_o         (in_transition),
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
      .local_run_i       (local_run_i),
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
  assign ram_read_channel = access ? cmd_channel_q : paddr_i[8:2];

  btm_regs_group_delay #(
      .NumChannels(NumChannels)
  ) u_group_delay (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .init_busy_o         (group_delay_init),
      .apply_i             (apply_done),
      .generation_i        (cfg_o.generation),
      .host_read_req_i     (ram_read_req),
      .host_read_channel_i (ram_read_channel),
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
      .irq_o(irq_o)
  );

  // time base settings and captures
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q     <= DefaultWindow;
      miss_limit_q <= DefaultMissLimit;
      next_label_q <= '0;
    end else if (write_done) begin
      if (req_window) window_q <= merged;
      if (req_miss_limit) miss_limit_q <= merged[7:0];
      if (req_next_label) next_label_q <= merged;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      next_label_valid_q  <= 1'b0;
      reset_pulse_valid_q <= 1'b0;
    end else begin
      next_label_valid_q  <= write_done & req_next_label;
      reset_pulse_valid_q <= write_done & req_reset_pulse & ~reset_pulse_refuse;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_hi_q <= '0;
    end else if (start && !pwrite_i && read_index == IdxCycleLo) begin
      cycle_hi_q <= cycle_i[63:32];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      timestamp_q  <= '0;
      last_label_q <= '0;
    end else if (pulse_valid_i) begin
      timestamp_q  <= pulse_i.timestamp;
      last_label_q <= pulse_i.label;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      instability_last_q <= '0;
    end else if (instability_i) begin
      instability_last_q <= instability_stream_i;
    end
  end

  // servo settings
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      servo_q <= servo_cfg_t'{
          track_phase: DefaultTrackPhase,
          track_freq: DefaultTrackFreq,
          track_drift: DefaultTrackDrift,
          acq_phase: DefaultAcqPhase,
          acq_freq: DefaultAcqFreq,
          acq_drift: DefaultAcqDrift,
          settle_limit: DefaultSettleLimit,
          settle_count: DefaultSettleCount,
          step_threshold: DefaultStepThreshold,
          slew_rate: DefaultSlewRate,
          slew_limit: DefaultSlewLimit,
          bias_limit: DefaultBiasLimit
      };
    end else if (write_done) begin
      if (req_gain[0]) servo_q.track_phase <= servo_gain_t'(merged[21:0]);
      if (req_gain[1]) servo_q.track_freq <= servo_gain_t'(merged[21:0]);
      if (req_gain[2]) servo_q.track_drift <= servo_gain_t'(merged[21:0]);
      if (req_gain[3]) servo_q.acq_phase <= servo_gain_t'(merged[21:0]);
      if (req_gain[4]) servo_q.acq_freq <= servo_gain_t'(merged[21:0]);
      if (req_gain[5]) servo_q.acq_drift <= servo_gain_t'(merged[21:0]);
      if (req_settle_limit) servo_q.settle_limit <= merged;
      if (req_settle_count) servo_q.settle_count <= merged[7:0];
      if (req_step_threshold) servo_q.step_threshold <= merged;
      if (req_slew_rate) servo_q.slew_rate <= merged;
      if (req_slew_limit && !slew_limit_refuse) servo_q.slew_limit <= merged_slew_limit;
      if (req_bias_limit) servo_q.bias_limit <= merged;
    end
  end

  assign servo_cfg_o = servo_q;

  // modulator interface and combiner settings
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= '{capture_a: DefaultCapture, capture_b: DefaultCapture};
      reset_stream_q <= '0;
      inst_q <= inst_cfg_t'{
          run_limit: 16'd64,
          density_window: 8'd16,
          density_low: 12'd12,
          density_high: 12'd244,
          reset_width: 16'd100,
          blanking: 16'd64,
          auto_reset: 1'b0
      };
      pair_q <= pair_cfg_t'{
          crossfade_length: 16'd64,
          disagree_limit: 24'h08_0000,
          disagree_time: 16'd256
      };
    end else if (write_done) begin
      if (req_capture && !capture_refuse) begin
        capture_q.capture_a <= merged_capture_a;
        capture_q.capture_b <= merged_capture_b;
      end
      if (req_reset_pulse && !reset_pulse_refuse) reset_stream_q <= cmd_wdata[StreamW-1:0];
      if (req_run_limit) inst_q.run_limit <= merged[15:0];
      if (req_density_window && !density_window_refuse)
        inst_q.density_window <= merged_density_window;
      if (req_density_limits) begin
        inst_q.density_low  <= merged[11:0];
        inst_q.density_high <= merged[27:16];
      end
      if (req_reset_width) inst_q.reset_width <= merged[15:0];
      if (req_blanking) inst_q.blanking <= merged[15:0];
      if (req_reset_ctrl) inst_q.auto_reset <= merged[0];
      if (req_crossfade) pair_q.crossfade_length <= merged[15:0];
      if (req_disagree_limit) pair_q.disagree_limit <= merged[23:0];
      if (req_disagree_time) pair_q.disagree_time <= merged[15:0];
    end
  end

  // pair estimator settings, direct like the combiner's
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lms_q               <= btm_pair_pkg::DefaultLmsCfg;
      pair_read_channel_q <= '0;
      pair_read_select_q  <= '0;
    end else if (write_done) begin
      if (req_lms_step) begin
        lms_q.mu_gain      <= merged[3:0];
        lms_q.mu_delay     <= merged[7:4];
        lms_q.energy_shift <= merged[11:8];
        lms_q.metric_shift <= merged[15:12];
      end
      if (req_lms_energy) lms_q.energy_threshold <= merged[30:0];
      if (req_lms_slope) lms_q.slope_threshold <= merged[30:0];
      if (req_lms_update_limit) lms_q.update_limit <= merged[30:0];
      if (req_lms_residual_limit) lms_q.residual_limit <= merged[30:0];
      if (req_lms_count) lms_q.converge_count <= merged[15:0];
      if (req_pair_read) begin
        pair_read_channel_q <= merged[6:0];
        pair_read_select_q  <= merged[9:8];
      end
    end
  end

  // a PAIR_READ write reads the estimator in its own access cycle, so the answer is there for
  // a read access that starts two cycles later
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_read_q       <= 1'b0;
      pair_read_valid_q <= 1'b0;
    end else begin
      pair_read_q <= pair_read_en_o;
      if (pair_read_q) pair_read_valid_q <= 1'b1;
    end
  end

  assign lms_cfg_o            = lms_q;
  assign pair_read_en_o       = write_done & req_pair_read;
  assign pair_read_channel_o  = cmd_wdata[6:0];
  assign pair_read_select_o   = cmd_wdata[9:8];

  assign window_o             = window_q;
  assign miss_limit_o         = miss_limit_q;
  assign next_label_valid_o   = next_label_valid_q;
  assign next_label_o         = next_label_q;
  assign capture_cfg_o        = capture_q;
  assign inst_cfg_o           = inst_q;
  assign pair_cfg_o           = pair_q;
  assign reset_pulse_valid_o  = reset_pulse_valid_q;
  assign reset_pulse_stream_o = reset_stream_q;

  // pprot is accepted and ignored, and a predicted pulse counts as a pulse
  logic unused_inputs;
  assign unused_inputs = ^{penable_i, pprot_i, paddr_i[1:0], pulse_i.predicted, pulse_i.period, pulse_i.phase};

endmodule
