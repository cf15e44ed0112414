module btm_servo
  import btm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           pulse_valid_i,
    input  pulse_t                         pulse_i,
    input  logic                           holdover_enter_i,
    input  logic                           late_valid_i,
    input  pulse_t                         late_i,
    input  cfg_t                           cfg_i,
    input  logic                           epoch_i,
    input  servo_cfg_t                     servo_cfg_i,
    output logic                           ctx_valid_o,
    output interval_ctx_t                  ctx_o,
    output servo_status_t                  status_o,
    output logic                           lock_lost_o,
    output logic                           step_o,
    output logic                           spacing_valid_o,
    output logic          [          31:0] spacing_cycles_o,
    output logic          [          31:0] spacing_periods_o,
    output logic          [    PhaseW-1:0] spacing_phase_o,
    output logic          [BaseTicksW-1:0] spacing_ticks_o
);

  localparam int unsigned OperandW = 96;
  localparam int unsigned MultiplierW = 16;
  localparam int unsigned CountW = 5;
  localparam int unsigned ClampW = 44;
  localparam int unsigned BiasShift = 10;
  localparam int unsigned GainPreShift = 16;
  localparam int unsigned ErrorReadShift = 8;
  localparam int unsigned FreqReadShift = 12;
  localparam int unsigned SlewReadShift = 16;
  localparam int unsigned SlewScale = 8;
  localparam int unsigned ThresholdScale = 16;
  localparam int unsigned ReadW = 32;
  localparam int unsigned SettleW = 8;
  localparam int unsigned FracW = 32;
  localparam logic [CountW-1:0] StampBits = CountW'(PhaseW);
  localparam logic [CountW-1:0] GainBits = CountW'(MultiplierW);
  localparam logic [CountW-1:0] TickBits = CountW'(BaseTicksW);
  localparam logic [CountW-1:0] CycleBits = CountW'(PhaseW);
  localparam logic [MultiplierW-1:0] CycleMultiplier = MultiplierW'(CyclesPerPeriod);
  localparam logic [SettleW-1:0] SettleOne = SettleW'(1);

  typedef logic [OperandW-1:0] operand_t;

  typedef enum logic [5:0] {
    StepIdle,
    StepStamp,
    StepSlot,
    StepInit,
    StepStandIn,
    StepError,
    StepLateError,
    StepMagnitude,
    StepPhaseProduct,
    StepPhase,
    StepFreqProduct,
    StepFreqBase,
    StepFreq,
    StepDriftProduct,
    StepDrift,
    StepSettle,
    StepBiasDiff,
    StepBias,
    StepBiasMagnitude,
    StepBiasCheck,
    StepReturn,
    StepThreshold,
    StepSlewIn,
    StepMean,
    StepSlewMagnitude,
    StepLock,
    StepFreqError,
    StepPredictProduct,
    StepPredict,
    StepSlewProduct,
    StepSlewRemain,
    StepSlewSign,
    StepSpacingPhase,
    StepSpacingCycles,
    StepSpacingSum
  } step_e;

  // operand helpers
  function automatic operand_t zext(input logic [OperandW-1:0] value);
    return value;
  endfunction

  function automatic operand_t sext64(input logic [63:0] value);
    return {{(OperandW - 64) {value[63]}}, value};
  endfunction

  function automatic operand_t sext48(input logic [47:0] value);
    return {{(OperandW - 48) {value[47]}}, value};
  endfunction

  function automatic operand_t sext44(input logic [ClampW-1:0] value);
    return {{(OperandW - ClampW) {value[ClampW-1]}}, value};
  endfunction

  function automatic operand_t shift_right(input operand_t value, input logic [5:0] amount);
    return operand_t'($signed(value) >>> amount);
  endfunction

  function automatic logic [ReadW-1:0] saturate(input operand_t value);
    logic fits;
    fits = (&value[OperandW-1:ReadW-1]) || !(|value[OperandW-1:ReadW-1]);
    if (fits) return value[ReadW-1:0];
    return value[OperandW-1] ? {1'b1, {(ReadW - 1) {1'b0}}} : {1'b0, {(ReadW - 1) {1'b1}}};
  endfunction

  // event inbox
  logic inbox_valid_q;
  logic inbox_fresh_q;
  logic [LabelW-1:0] inbox_label_q;
  logic [31:0] inbox_period_q;
  logic [PhaseW-1:0] inbox_phase_q;
  logic inbox_predicted_q;
  logic inbox_enter_q;
  logic inbox_late_q;
  logic inbox_run_q;
  logic inbox_generation_q;
  logic [PulsePeriodW-1:0] inbox_period_ms_q;
  logic inbox_epoch_q;
  logic event_take;

  // working event
  logic [LabelW-1:0] event_label_q;
  logic [31:0] event_period_q;
  logic [PhaseW-1:0] event_phase_q;
  logic event_predicted_q;
  logic event_enter_q;
  logic event_late_q;
  logic event_run_q;
  logic event_generation_q;
  logic [PulsePeriodW-1:0] event_period_ms_q;
  logic event_epoch_q;
  servo_cfg_t event_servo_cfg_q;

  // servo state
  servo_mode_e mode_q;
  logic [SettleW-1:0] settle_q;
  logic [LockCountW-1:0] lock_count_q;
  logic [GridPosW-1:0] theta_q;
  logic [TickLenW-1:0] tick_q;
  logic [DriftW-1:0] drift_q;
  logic [SlewW-1:0] slew_q;
  logic [DriftW-1:0] bias_q;
  logic [GridPosW-1:0] theta_pred_q;
  logic [SlewW-1:0] slew_next_q;
  logic [BaseTicksW-1:0] ticks_q;
  logic [SlewRateW-1:0] slew_rate_q;
  logic locked_q;

  // event temporaries
  logic [GridPosW-1:0] stamp_q;
  logic [GridPosW-1:0] error_q;
  logic [ClampW-1:0] clamped_q;
  operand_t magnitude_q;
  operand_t product_q;
  operand_t scratch_q;
  logic [TickLenW-1:0] mean_q;
  logic step_q;
  logic accepted_q;

  // sequencing
  step_e step_state_q;
  step_e step_next;
  logic issued_q;
  logic alu_start;
  logic alu_multiply;
  operand_t alu_x;
  operand_t alu_y;
  logic alu_carry;
  logic [MultiplierW-1:0] alu_multiplier;
  logic [CountW-1:0] alu_count;
  logic alu_done;
  operand_t alu_result;
  logic step_done;
  logic result_negative;

  servo_gain_t gain_phase;
  servo_gain_t gain_freq;
  servo_gain_t gain_drift;
  logic error_in_range;
  logic [ClampW-1:0] error_clamped;
  logic [SettleW-1:0] settle_target;
  logic [SettleW-1:0] settle_more;
  logic lock_ready;
  logic lock_now;
  logic error_sign;
  logic bias_sign;
  logic slew_sign;
  logic slew_fits;
  logic [SlewW-1:0] slew_limited;
  operand_t gain_product;

  logic inputs_unused;
  logic ctx_valid_q;
  interval_ctx_t ctx_q;
  servo_status_t status_q;
  logic lock_lost_q;
  logic step_strobe_q;

  // pulse spacing for the tracker
  logic [GridPosW-1:0] spacing_estimate_q;
  logic [PhaseW-1:0] spacing_phase_next_q;
  logic spacing_valid_q;
  logic [31:0] spacing_cycles_q;
  logic [31:0] spacing_periods_q;
  logic [PhaseW-1:0] spacing_phase_q;
  logic [BaseTicksW-1:0] spacing_ticks_q;
  logic spacing_wanted;
  step_e after_slew;

  // only the slot, label and flag of the pulse and the run, generation and period of the
  // configuration are used
  assign inputs_unused = ^{
      pulse_i.timestamp, late_i.timestamp, late_i.label, late_i.predicted, cfg_i
  };

  // inbox
  // A stand-in and a confirming return (or a late return) can arrive a few cycles apart in holdover, so
  // one event waits here while the previous one finishes. The configuration is taken one cycle after the
  // pulse, when an apply at this pulse has taken effect.
  assign event_take = inbox_valid_q && !inbox_fresh_q && (step_state_q == StepIdle);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inbox_valid_q <= 1'b0;
      inbox_fresh_q <= 1'b0;
    end else begin
      inbox_fresh_q <= pulse_valid_i || late_valid_i;
      if (pulse_valid_i || late_valid_i) begin
        inbox_valid_q <= 1'b1;
      end else if (event_take) begin
        inbox_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inbox_label_q <= '0;
      inbox_period_q <= '0;
      inbox_phase_q <= '0;
      inbox_predicted_q <= 1'b0;
      inbox_enter_q <= 1'b0;
      inbox_late_q <= 1'b0;
    end else if (late_valid_i) begin
      inbox_period_q <= late_i.period;
      inbox_phase_q <= late_i.phase;
      inbox_predicted_q <= 1'b0;
      inbox_enter_q <= 1'b0;
      inbox_late_q <= 1'b1;
    end else if (pulse_valid_i) begin
      inbox_label_q <= pulse_i.label;
      inbox_period_q <= pulse_i.period;
      inbox_phase_q <= pulse_i.phase;
      inbox_predicted_q <= pulse_i.predicted;
      inbox_enter_q <= holdover_enter_i;
      inbox_late_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inbox_run_q <= 1'b0;
      inbox_generation_q <= 1'b0;
      inbox_period_ms_q <= '0;
      inbox_epoch_q <= 1'b0;
    end else if (inbox_fresh_q) begin
      inbox_run_q <= cfg_i.run;
      inbox_generation_q <= cfg_i.generation;
      inbox_period_ms_q <= cfg_i.pulse_period_ms;
      inbox_epoch_q <= epoch_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_label_q <= '0;
      event_period_q <= '0;
      event_phase_q <= '0;
      event_predicted_q <= 1'b0;
      event_enter_q <= 1'b0;
      event_late_q <= 1'b0;
      event_run_q <= 1'b0;
      event_generation_q <= 1'b0;
      event_period_ms_q <= '0;
      event_epoch_q <= 1'b0;
      event_servo_cfg_q <= '0;
    end else if (event_take) begin
      event_label_q <= inbox_label_q;
      event_period_q <= inbox_period_q;
      event_phase_q <= inbox_phase_q;
      event_predicted_q <= inbox_predicted_q;
      event_enter_q <= inbox_enter_q;
      event_late_q <= inbox_late_q;
      event_run_q <= inbox_run_q;
      event_generation_q <= inbox_generation_q;
      event_period_ms_q <= inbox_period_ms_q;
      event_epoch_q <= inbox_epoch_q;
      event_servo_cfg_q <= servo_cfg_i;
    end
  end

  // gains of the mode held before the pulse
  assign gain_phase = (mode_q == ServoTrack) ? event_servo_cfg_q.track_phase :
      event_servo_cfg_q.acq_phase;
  assign gain_freq = (mode_q == ServoTrack) ? event_servo_cfg_q.track_freq :
      event_servo_cfg_q.acq_freq;
  assign gain_drift = (mode_q == ServoTrack) ? event_servo_cfg_q.track_drift :
      event_servo_cfg_q.acq_drift;

  // error limit and signs
  assign error_in_range = (&error_q[GridPosW-1:ClampW-1]) || !(|error_q[GridPosW-1:ClampW-1]);
  assign error_clamped = error_in_range ? error_q[ClampW-1:0] :
      error_q[GridPosW-1] ? {1'b1, {(ClampW - 1) {1'b0}}} : {1'b0, {(ClampW - 1) {1'b1}}};
  assign error_sign = error_q[GridPosW-1];
  assign bias_sign = bias_q[DriftW-1];
  assign slew_sign = slew_q[SlewW-1];

  assign result_negative = alu_result[OperandW-1];
  assign settle_target = (event_servo_cfg_q.settle_count == '0) ? SettleOne :
      event_servo_cfg_q.settle_count;
  assign settle_more = (&settle_q) ? settle_q : settle_q + 1'b1;
  assign lock_ready = lock_count_q >= event_servo_cfg_q.lock_count;
  assign lock_now = (mode_q == ServoTrack) && lock_ready && !result_negative;

  assign slew_fits = (&alu_result[OperandW-1:SlewW-1]) || !(|alu_result[OperandW-1:SlewW-1]);
  assign slew_limited = slew_fits ? alu_result[SlewW-1:0] :
      alu_result[OperandW-1] ? {1'b1, {(SlewW - 1) {1'b0}}} : {1'b0, {(SlewW - 1) {1'b1}}};

  assign spacing_wanted = (mode_q == ServoTrack) || (mode_q == ServoHoldover);
  assign after_slew = spacing_wanted ? StepSpacingPhase : StepIdle;

  // the frequency and drift gains carry 16 more fraction bits than the phase gain
  assign gain_product = operand_t'(product_q << GainPreShift);

  // operands of each step
  always_comb begin
    alu_multiply = 1'b0;
    alu_x = '0;
    alu_y = '0;
    alu_carry = 1'b0;
    alu_multiplier = '0;
    alu_count = GainBits;
    unique case (step_state_q)
      StepStamp: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(PhaseToFrac));
        alu_multiplier = MultiplierW'(event_phase_q);
        alu_count = StampBits;
      end
      StepSlot: begin
        alu_x = zext(OperandW'(stamp_q));
        alu_y = ~zext(OperandW'(HalfCycleFrac));
        alu_carry = 1'b1;
      end
      StepStandIn, StepReturn, StepFreqBase: begin
        alu_x = zext(OperandW'(tick_q));
        alu_y = sext48(drift_q);
      end
      StepError: begin
        alu_x = zext(OperandW'(stamp_q));
        alu_y = ~zext(OperandW'(theta_pred_q));
        alu_carry = 1'b1;
      end
      StepLateError: begin
        alu_x = zext(OperandW'(stamp_q));
        alu_y = ~zext(OperandW'(theta_q));
        alu_carry = 1'b1;
      end
      StepMagnitude: begin
        alu_y = sext64(error_q) ^ {OperandW{error_sign}};
        alu_carry = error_sign;
      end
      StepPhaseProduct: begin
        alu_multiply = 1'b1;
        alu_x = sext44(clamped_q);
        alu_multiplier = gain_phase.mantissa;
      end
      StepPhase: begin
        alu_x = zext(OperandW'(theta_pred_q));
        alu_y = shift_right(product_q, gain_phase.shift);
      end
      StepFreqProduct: begin
        alu_multiply = 1'b1;
        alu_x = sext44(clamped_q);
        alu_multiplier = gain_freq.mantissa;
      end
      StepFreq: begin
        alu_x = scratch_q;
        alu_y = shift_right(gain_product, gain_freq.shift);
      end
      StepDriftProduct: begin
        alu_multiply = 1'b1;
        alu_x = sext44(clamped_q);
        alu_multiplier = gain_drift.mantissa;
      end
      StepDrift: begin
        alu_x = sext48(drift_q);
        alu_y = shift_right(gain_product, gain_drift.shift);
      end
      StepSettle: begin
        alu_x = zext(OperandW'(event_servo_cfg_q.settle_limit));
        alu_y = ~magnitude_q;
        alu_carry = 1'b1;
      end
      StepBiasDiff: begin
        alu_x = sext44(clamped_q);
        alu_y = ~sext48(bias_q);
        alu_carry = 1'b1;
      end
      StepBias: begin
        alu_x = sext48(bias_q);
        alu_y = shift_right(scratch_q, 6'(BiasShift));
      end
      StepBiasMagnitude: begin
        alu_y = sext48(bias_q) ^ {OperandW{bias_sign}};
        alu_carry = bias_sign;
      end
      StepBiasCheck: begin
        alu_x = zext(OperandW'(event_servo_cfg_q.bias_limit));
        alu_y = ~magnitude_q;
        alu_carry = 1'b1;
      end
      StepThreshold: begin
        alu_x = zext(OperandW'(event_servo_cfg_q.step_threshold)) << ThresholdScale;
        alu_y = ~magnitude_q;
        alu_carry = 1'b1;
      end
      StepSlewIn: begin
        alu_x = sext48(slew_next_q);
        alu_y = ~(sext64(error_q) << SlewScale);
        alu_carry = 1'b1;
      end
      StepMean: begin
        alu_x = zext(OperandW'(tick_q));
        alu_y = shift_right(sext48(drift_q), 6'd1);
      end
      StepSlewMagnitude: begin
        alu_y = sext48(slew_q) ^ {OperandW{slew_sign}};
        alu_carry = slew_sign;
      end
      StepLock: begin
        alu_x = zext(OperandW'(event_servo_cfg_q.slew_limit)) << SlewScale;
        alu_y = ~magnitude_q;
        alu_carry = 1'b1;
      end
      StepFreqError: begin
        alu_x = zext(OperandW'(tick_q));
        alu_y = ~zext(OperandW'(NominalTickLength));
        alu_carry = 1'b1;
      end
      StepPredictProduct: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(mean_q));
        alu_multiplier = MultiplierW'(ticks_q);
        alu_count = TickBits;
      end
      StepPredict: begin
        alu_x = zext(OperandW'(theta_q));
        alu_y = product_q >> GainPreShift;
      end
      StepSlewProduct: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(slew_rate_q));
        alu_multiplier = MultiplierW'(ticks_q);
        alu_count = TickBits;
      end
      StepSlewRemain: begin
        alu_x = magnitude_q;
        alu_y = ~product_q;
        alu_carry = 1'b1;
      end
      StepSlewSign: begin
        alu_y = scratch_q ^ {OperandW{slew_sign}};
        alu_carry = slew_sign;
      end
      StepSpacingPhase: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(spacing_estimate_q[FracW-1:0]));
        alu_multiplier = CycleMultiplier;
        alu_count = CycleBits;
      end
      StepSpacingCycles: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(spacing_estimate_q[GridPosW-1:FracW]));
        alu_multiplier = CycleMultiplier;
        alu_count = CycleBits;
      end
      StepSpacingSum: begin
        alu_x = product_q;
        alu_y = zext(OperandW'(spacing_phase_next_q));
      end
      default: begin
        alu_multiply = 1'b0;
      end
    endcase
  end

  assign alu_start = !issued_q && (step_state_q != StepIdle) && (step_state_q != StepInit);
  assign step_done = alu_done || (step_state_q == StepInit);

  btm_servo_alu #(
      .OperandW   (OperandW),
      .MultiplierW(MultiplierW),
      .CountW     (CountW)
  ) u_alu (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .start_i     (alu_start),
      .multiply_i  (alu_multiply),
      .x_i         (alu_x),
      .y_i         (alu_y),
      .carry_i     (alu_carry),
      .multiplier_i(alu_multiplier),
      .count_i     (alu_count),
      .done_o      (alu_done),
      .result_o    (alu_result)
  );

  // step order
  always_comb begin
    step_next = step_state_q;
    unique case (step_state_q)
      StepIdle: step_next = event_take ? StepStamp : StepIdle;
      StepStamp: step_next = StepSlot;
      StepSlot: begin
        if (event_late_q) step_next = (mode_q == ServoHoldover) ? StepLateError : StepIdle;
        else if (mode_q == ServoIdle) step_next = StepInit;
        else if (event_predicted_q) step_next = StepStandIn;
        else step_next = StepError;
      end
      StepInit: step_next = StepMean;
      StepStandIn: step_next = StepMean;
      StepError, StepLateError: step_next = StepMagnitude;
      StepMagnitude: begin
        if (event_late_q) step_next = StepThreshold;
        else if (mode_q == ServoHoldover) step_next = StepReturn;
        else step_next = StepPhaseProduct;
      end
      StepPhaseProduct: step_next = StepPhase;
      StepPhase: step_next = StepFreqProduct;
      StepFreqProduct: step_next = StepFreqBase;
      StepFreqBase: step_next = StepFreq;
      StepFreq: step_next = StepDriftProduct;
      StepDriftProduct: step_next = StepDrift;
      StepDrift: step_next = (mode_q == ServoTrack) ? StepBiasDiff : StepSettle;
      StepSettle: step_next = StepMean;
      StepBiasDiff: step_next = StepBias;
      StepBias: step_next = StepBiasMagnitude;
      StepBiasMagnitude: step_next = StepBiasCheck;
      StepBiasCheck: step_next = StepMean;
      StepReturn: step_next = StepThreshold;
      StepThreshold: begin
        if (!result_negative) step_next = StepSlewIn;
        else if (event_late_q) step_next = StepPredictProduct;
        else step_next = StepMean;
      end
      StepSlewIn: step_next = event_late_q ? StepPredictProduct : StepMean;
      StepMean: step_next = StepSlewMagnitude;
      StepSlewMagnitude: step_next = StepLock;
      StepLock: step_next = StepFreqError;
      StepFreqError: step_next = StepPredictProduct;
      StepPredictProduct: step_next = StepPredict;
      StepPredict: step_next = event_late_q ? StepIdle : StepSlewProduct;
      StepSlewProduct: step_next = StepSlewRemain;
      StepSlewRemain: step_next = result_negative ? after_slew : StepSlewSign;
      StepSlewSign: step_next = after_slew;
      StepSpacingPhase: step_next = StepSpacingCycles;
      StepSpacingCycles: step_next = StepSpacingSum;
      StepSpacingSum: step_next = StepIdle;
      default: step_next = StepIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      step_state_q <= StepIdle;
      issued_q <= 1'b0;
    end else if (step_state_q == StepIdle) begin
      step_state_q <= step_next;
      issued_q <= 1'b0;
    end else if (step_done) begin
      step_state_q <= step_next;
      issued_q <= 1'b0;
    end else if (alu_start) begin
      issued_q <= 1'b1;
    end
  end

  // event temporaries
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
      error_q <= '0;
      clamped_q <= '0;
      magnitude_q <= '0;
      product_q <= '0;
      scratch_q <= '0;
      mean_q <= '0;
    end else if (step_done) begin
      unique case (step_state_q)
        StepStamp: stamp_q <= {event_period_q, alu_result[FracW-1:0]};
        StepSlot: stamp_q <= alu_result[GridPosW-1:0];
        StepError, StepLateError: error_q <= alu_result[GridPosW-1:0];
        StepMagnitude, StepBiasMagnitude, StepSlewMagnitude: magnitude_q <= alu_result;
        StepPhaseProduct, StepFreqProduct, StepDriftProduct, StepPredictProduct, StepSlewProduct,
        StepSpacingCycles:
        product_q <= alu_result;
        StepFreqBase, StepBiasDiff, StepSlewRemain: scratch_q <= alu_result;
        StepMean: mean_q <= alu_result[TickLenW-1:0];
        default: stamp_q <= stamp_q;
      endcase
      if (step_state_q == StepMagnitude) clamped_q <= error_clamped;
    end
  end

  // servo state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ServoIdle;
      settle_q <= '0;
      lock_count_q <= '0;
      theta_q <= '0;
      tick_q <= '0;
      drift_q <= '0;
      slew_q <= '0;
      bias_q <= '0;
      step_q <= 1'b0;
      accepted_q <= 1'b0;
    end else if (step_done) begin
      unique case (step_state_q)
        StepStamp: accepted_q <= !event_predicted_q && (mode_q != ServoIdle);
        StepInit: begin
          theta_q  <= stamp_q;
          tick_q   <= NominalTickLength;
          drift_q  <= '0;
          slew_q   <= '0;
          bias_q   <= '0;
          settle_q <= '0;
          mode_q   <= ServoAcquire;
        end
        StepStandIn: begin
          theta_q <= theta_pred_q;
          tick_q  <= alu_result[TickLenW-1:0];
          slew_q  <= slew_next_q;
          if (mode_q == ServoAcquire) settle_q <= '0;
          if (event_enter_q) mode_q <= ServoHoldover;
        end
        StepMagnitude: begin
          if (event_late_q) begin
            theta_q <= stamp_q;
            bias_q <= '0;
            lock_count_q <= '0;
            mode_q <= ServoTrack;
          end
        end
        StepPhase: theta_q <= alu_result[GridPosW-1:0];
        StepFreq: tick_q <= alu_result[TickLenW-1:0];
        StepDrift: begin
          drift_q <= alu_result[DriftW-1:0];
          slew_q  <= slew_next_q;
          if ((mode_q == ServoTrack) && !(&lock_count_q)) lock_count_q <= lock_count_q + 1'b1;
        end
        StepSettle: begin
          if (result_negative) begin
            settle_q <= '0;
          end else begin
            settle_q <= settle_more;
            if (settle_more >= settle_target) begin
              mode_q <= ServoTrack;
              bias_q <= '0;
              lock_count_q <= '0;
            end
          end
        end
        StepBias: bias_q <= alu_result[DriftW-1:0];
        StepBiasCheck: begin
          if (result_negative) begin
            mode_q   <= ServoAcquire;
            settle_q <= '0;
          end
        end
        StepReturn: begin
          theta_q <= stamp_q;
          tick_q <= alu_result[TickLenW-1:0];
          bias_q <= '0;
          lock_count_q <= '0;
          mode_q <= ServoTrack;
        end
        StepThreshold: begin
          if (result_negative) begin
            slew_q <= '0;
            step_q <= 1'b1;
          end
        end
        StepSlewIn: slew_q <= slew_limited;
        // a late return's step waits for the next context, so the flag clears only at a push
        StepLock: step_q <= 1'b0;
        default: mode_q <= mode_q;
      endcase
    end
  end

  // prediction for the next event
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_pred_q <= '0;
      slew_next_q <= '0;
      ticks_q <= '0;
      slew_rate_q <= '0;
    end else if (step_done) begin
      unique case (step_state_q)
        StepLock: begin
          ticks_q <= BaseTicksW'(event_period_ms_q) << 4;
          slew_rate_q <= event_servo_cfg_q.slew_rate;
        end
        StepThreshold: begin
          if (event_late_q && result_negative) slew_next_q <= '0;
        end
        StepSlewIn: begin
          if (event_late_q) slew_next_q <= slew_limited;
        end
        StepPredict: theta_pred_q <= alu_result[GridPosW-1:0];
        StepSlewRemain: begin
          if (result_negative) slew_next_q <= '0;
        end
        StepSlewSign: slew_next_q <= alu_result[SlewW-1:0];
        default: theta_pred_q <= theta_pred_q;
      endcase
    end
  end

  // lock and context
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      lock_lost_q <= 1'b0;
      step_strobe_q <= 1'b0;
      ctx_valid_q <= 1'b0;
    end else begin
      lock_lost_q   <= 1'b0;
      step_strobe_q <= 1'b0;
      ctx_valid_q   <= 1'b0;
      if (step_done && (step_state_q == StepLock)) begin
        locked_q <= lock_now;
        lock_lost_q <= locked_q && !lock_now;
        step_strobe_q <= step_q;
        ctx_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else if (step_done && (step_state_q == StepLock)) begin
      ctx_q.position <= theta_q;
      ctx_q.tick_length <= mean_q;
      ctx_q.slew <= slew_q;
      ctx_q.slew_rate <= event_servo_cfg_q.slew_rate;
      ctx_q.slew_limit <= event_servo_cfg_q.slew_limit;
      ctx_q.base_ticks <= BaseTicksW'(event_period_ms_q) << 4;
      ctx_q.label <= event_label_q;
      ctx_q.generation <= event_generation_q;
      ctx_q.run <= event_run_q;
      ctx_q.epoch <= event_epoch_q;
      ctx_q.locked <= lock_now;
      ctx_q.holdover <= (mode_q == ServoHoldover);
      ctx_q.step <= step_q;
    end
  end

  // readouts
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      if (step_done && (step_state_q == StepLock)) begin
        status_q.mode <= mode_q;
        status_q.locked <= lock_now;
        status_q.slewing <= result_negative;
        if (accepted_q) begin
          status_q.phase_error <= saturate(shift_right(sext64(error_q), 6'(ErrorReadShift)));
        end
        status_q.drift <= saturate(sext48(drift_q));
        status_q.slew_remaining <= saturate(shift_right(sext48(slew_q), 6'(SlewReadShift)));
      end
      if (step_done && (step_state_q == StepFreqError)) begin
        status_q.freq_error <= saturate(shift_right(alu_result, 6'(FreqReadShift)));
      end
    end
  end

  // pulse spacing
  // The estimate is the interval-mean tick length times the base ticks of the context just pushed, the
  // same product that predicts the next pulse.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_estimate_q   <= '0;
      spacing_phase_next_q <= '0;
    end else if (step_done) begin
      if ((step_state_q == StepPredict) && !event_late_q) begin
        spacing_estimate_q <= product_q[GridPosW+GainPreShift-1:GainPreShift];
      end
      if (step_state_q == StepSpacingPhase) begin
        spacing_phase_next_q <= alu_result[FracW+PhaseW-1:FracW];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_valid_q   <= 1'b0;
      spacing_cycles_q  <= '0;
      spacing_periods_q <= '0;
      spacing_phase_q   <= '0;
      spacing_ticks_q   <= '0;
    end else if (step_done) begin
      if ((step_state_q == StepLock) && !spacing_wanted) spacing_valid_q <= 1'b0;
      if (step_state_q == StepSpacingSum) begin
        spacing_valid_q   <= 1'b1;
        spacing_cycles_q  <= alu_result[31:0];
        spacing_periods_q <= spacing_estimate_q[GridPosW-1:FracW];
        spacing_phase_q   <= spacing_phase_next_q;
        spacing_ticks_q   <= ticks_q;
      end
    end
  end

  assign spacing_valid_o = spacing_valid_q;
  assign spacing_cycles_o = spacing_cycles_q;
  assign spacing_periods_o = spacing_periods_q;
  assign spacing_phase_o = spacing_phase_q;
  assign spacing_ticks_o = spacing_ticks_q;

  assign ctx_valid_o = ctx_valid_q;
  assign ctx_o = ctx_q;
  assign status_o = status_q;
  assign lock_lost_o = lock_lost_q;
  assign step_o = step_strobe_q;

endmodule
