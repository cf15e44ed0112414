module btm_servo_operands
  import btm_pkg::*;
  import btm_servo_pkg::*;
  import btm_ptp_pkg::*;
(
    input  step_e                         step_i,
    input  servo_mode_e                   mode_i,
    input  servo_cfg_t                    servo_cfg_i,
    input  logic        [     PhaseW-1:0] event_phase_i,
    input  logic        [   GridPosW-1:0] stamp_i,
    input  logic        [   GridPosW-1:0] error_i,
    input  logic        [     ClampW-1:0] clamped_i,
    input  operand_t                      magnitude_i,
    input  operand_t                      product_i,
    input  operand_t                      scratch_i,
    input  logic        [   TickLenW-1:0] mean_i,
    input  logic        [   GridPosW-1:0] theta_i,
    input  logic        [   GridPosW-1:0] theta_pred_i,
    input  logic        [   TickLenW-1:0] tick_i,
    input  logic        [     DriftW-1:0] drift_i,
    input  logic        [ DriftTickW-1:0] drift_tick_i,
    input  logic        [ BaseTicksW-1:0] event_ticks_i,
    input  logic        [      SlewW-1:0] slew_i,
    input  logic        [     DriftW-1:0] bias_i,
    input  logic        [      SlewW-1:0] slew_next_i,
    input  logic        [ BaseTicksW-1:0] ticks_i,
    input  logic        [  SlewRateW-1:0] slew_rate_i,
    input  logic        [   GridPosW-1:0] spacing_estimate_i,
    input  logic        [     PhaseW-1:0] spacing_phase_next_i,
    input  logic        [  PtpDeltaW-1:0] ptp_delta_i,
    input  logic        [    PtpRemW-1:0] ptp_remainder_i,
    input  logic        [ PtpAddendW-1:0] ptp_addend_i,
    input  logic        [     RecipW-1:0] recip_i,
    input  logic        [   TickLenW-1:0] ptp_tick_i,
    output logic                          multiply_o,
    output operand_t                      x_o,
    output operand_t                      y_o,
    output logic                          carry_o,
    output logic        [MultiplierW-1:0] multiplier_o,
    output logic        [     CountW-1:0] count_o
);

  localparam int unsigned BiasShift = 10;
  localparam int unsigned GainPreShift = 16;
  localparam int unsigned SlewScale = 8;
  localparam int unsigned ThresholdScale = 16;
  localparam int unsigned FracW = 32;
  localparam logic [CountW-1:0] StampBits = CountW'(PhaseW);
  localparam int unsigned GainMantissaW = 16;
  localparam logic [CountW-1:0] GainBits = CountW'(GainMantissaW);
  localparam logic [CountW-1:0] TickBits = CountW'(BaseTicksW);
  localparam logic [CountW-1:0] CycleBits = CountW'(PhaseW);
  localparam logic [MultiplierW-1:0] CycleMultiplier = MultiplierW'(CyclesPerPeriod);

  // ptp context: 25 A is the divisor of the reciprocal, v = (15,625 R + 2^15) / 2^16 and
  // pc = (p R + 2^33) / 2^34
  localparam int unsigned PtpAddendFullW = PtpAddendW + 2;
  localparam int unsigned TickRoundShift = 16;
  localparam int unsigned RemainderRoundShift = 34;
  localparam logic [MultiplierW-1:0] DivisorMultiplier = MultiplierW'(25);
  localparam logic [MultiplierW-1:0] TickMultiplier = MultiplierW'(15_625);
  localparam logic [CountW-1:0] DivisorBits = CountW'(5);
  localparam logic [CountW-1:0] TickMultiplierBits = CountW'(14);
  localparam logic [CountW-1:0] DeltaBits = CountW'(PtpDeltaW);
  localparam logic [CountW-1:0] RemainderBits = CountW'(PtpRemW);
  localparam operand_t TickRound = operand_t'(1) << (TickRoundShift - 1);
  localparam operand_t RemainderRound = operand_t'(1) << (RemainderRoundShift - 1);

  servo_gain_t gain_phase;
  servo_gain_t gain_freq;
  servo_gain_t gain_drift;
  logic error_sign;
  logic bias_sign;
  logic slew_sign;
  operand_t gain_product;
  logic alu_multiply;
  operand_t alu_x;
  operand_t alu_y;
  logic alu_carry;
  logic [MultiplierW-1:0] alu_multiplier;
  logic [CountW-1:0] alu_count;
  logic remainder_sign;
  logic [PtpAddendFullW-1:0] addend_full;

  // only the gains and limits of the configuration are used
  logic unused_cfg;
  assign unused_cfg = ^servo_cfg_i;

  // gains of the mode held before the pulse
  assign gain_phase = (mode_i == ServoTrack) ? servo_cfg_i.track_phase : servo_cfg_i.acq_phase;
  assign gain_freq = (mode_i == ServoTrack) ? servo_cfg_i.track_freq : servo_cfg_i.acq_freq;
  assign gain_drift = (mode_i == ServoTrack) ? servo_cfg_i.track_drift : servo_cfg_i.acq_drift;

  // signs
  assign error_sign = error_i[GridPosW-1];
  assign bias_sign = bias_i[DriftW-1];
  assign slew_sign = slew_i[SlewW-1];
  assign remainder_sign = ptp_remainder_i[PtpRemW-1];

  assign addend_full = {PtpAddendWhole, ptp_addend_i};

  // the frequency and drift gains carry 16 more fraction bits than the phase gain
  assign gain_product = operand_t'(product_i << GainPreShift);

  // operands of each step
  always_comb begin
    alu_multiply = 1'b0;
    alu_x = '0;
    alu_y = '0;
    alu_carry = 1'b0;
    alu_multiplier = '0;
    alu_count = GainBits;
    unique case (step_i)
      StepStamp: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(PhaseToFrac));
        alu_multiplier = MultiplierW'(event_phase_i);
        alu_count = StampBits;
      end
      StepSlot: begin
        alu_x = zext(OperandW'(stamp_i));
        alu_y = ~zext(OperandW'(HalfCycleFrac));
        alu_carry = 1'b1;
      end
      StepStandIn, StepReturn, StepFreqBase: begin
        alu_x = zext(OperandW'(tick_i));
        alu_y = sext48(drift_i);
      end
      StepError: begin
        alu_x = zext(OperandW'(stamp_i));
        alu_y = ~zext(OperandW'(theta_pred_i));
        alu_carry = 1'b1;
      end
      StepLateError: begin
        alu_x = zext(OperandW'(stamp_i));
        alu_y = ~zext(OperandW'(theta_i));
        alu_carry = 1'b1;
      end
      StepMagnitude: begin
        alu_y = sext64(error_i) ^ {OperandW{error_sign}};
        alu_carry = error_sign;
      end
      StepPhaseProduct: begin
        alu_multiply = 1'b1;
        alu_x = sext44(clamped_i);
        alu_multiplier = MultiplierW'(gain_phase.mantissa);
      end
      StepPhase: begin
        alu_x = zext(OperandW'(theta_pred_i));
        alu_y = shift_right(product_i, gain_phase.shift);
      end
      StepFreqProduct: begin
        alu_multiply = 1'b1;
        alu_x = sext44(clamped_i);
        alu_multiplier = MultiplierW'(gain_freq.mantissa);
      end
      StepFreq: begin
        alu_x = scratch_i;
        alu_y = shift_right(gain_product, gain_freq.shift);
      end
      StepDriftProduct: begin
        alu_multiply = 1'b1;
        alu_x = sext44(clamped_i);
        alu_multiplier = MultiplierW'(gain_drift.mantissa);
      end
      StepDrift: begin
        alu_x = sext48(drift_i);
        alu_y = shift_right(gain_product, gain_drift.shift);
      end
      StepSettle: begin
        alu_x = zext(OperandW'(servo_cfg_i.settle_limit));
        alu_y = ~magnitude_i;
        alu_carry = 1'b1;
      end
      StepBiasDiff: begin
        alu_x = sext44(clamped_i);
        alu_y = ~sext48(bias_i);
        alu_carry = 1'b1;
      end
      StepBias: begin
        alu_x = sext48(bias_i);
        alu_y = shift_right(scratch_i, 6'(BiasShift));
      end
      StepBiasMagnitude: begin
        alu_y = sext48(bias_i) ^ {OperandW{bias_sign}};
        alu_carry = bias_sign;
      end
      StepBiasCheck: begin
        alu_x = zext(OperandW'(servo_cfg_i.bias_limit));
        alu_y = ~magnitude_i;
        alu_carry = 1'b1;
      end
      StepThreshold: begin
        alu_x = zext(OperandW'(servo_cfg_i.step_threshold)) << ThresholdScale;
        alu_y = ~magnitude_i;
        alu_carry = 1'b1;
      end
      StepSlewIn: begin
        alu_x = sext48(slew_next_i);
        alu_y = ~(sext64(error_i) << SlewScale);
        alu_carry = 1'b1;
      end
      StepMean: begin
        alu_x = zext(OperandW'(tick_i));
        alu_y = shift_right(sext48(drift_i), 6'd1);
      end
      StepSlewMagnitude: begin
        alu_y = sext48(slew_i) ^ {OperandW{slew_sign}};
        alu_carry = slew_sign;
      end
      StepLock: begin
        alu_x = zext(OperandW'(servo_cfg_i.slew_limit)) << SlewScale;
        alu_y = ~magnitude_i;
        alu_carry = 1'b1;
      end
      StepFreqError: begin
        alu_x = zext(OperandW'(tick_i));
        alu_y = ~zext(OperandW'(NominalTickLength));
        alu_carry = 1'b1;
      end
      StepPredictProduct: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(mean_i));
        alu_multiplier = MultiplierW'(ticks_i);
        alu_count = TickBits;
      end
      StepPredict: begin
        alu_x = zext(OperandW'(theta_i));
        alu_y = product_i >> GainPreShift;
      end
      StepRescale: begin
        alu_multiply = 1'b1;
        alu_x = sext40(drift_tick_i);
        alu_multiplier = MultiplierW'(event_ticks_i);
        alu_count = TickBits;
      end
      StepSlewProduct: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(slew_rate_i));
        alu_multiplier = MultiplierW'(ticks_i);
        alu_count = TickBits;
      end
      StepSlewRemain: begin
        alu_x = magnitude_i;
        alu_y = ~product_i;
        alu_carry = 1'b1;
      end
      StepSlewSign: begin
        alu_y = scratch_i ^ {OperandW{slew_sign}};
        alu_carry = slew_sign;
      end
      StepSpacingPhase: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(spacing_estimate_i[FracW-1:0]));
        alu_multiplier = CycleMultiplier;
        alu_count = CycleBits;
      end
      StepSpacingCycles: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(spacing_estimate_i[GridPosW-1:FracW]));
        alu_multiplier = CycleMultiplier;
        alu_count = CycleBits;
      end
      StepSpacingSum: begin
        alu_x = product_i;
        alu_y = zext(OperandW'(spacing_phase_next_i));
      end
      StepPtpDelta: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(PhaseToFrac));
        alu_multiplier = MultiplierW'(ptp_delta_i);
        alu_count = DeltaBits;
      end
      StepPtpSlot: begin
        alu_x = zext(OperandW'(stamp_i));
        alu_y = ~(product_i >> PtpDeltaFracW);
        alu_carry = 1'b1;
      end
      StepPtpDivisor: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(addend_full));
        alu_multiplier = DivisorMultiplier;
        alu_count = DivisorBits;
      end
      StepPtpTick: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(recip_i));
        alu_multiplier = TickMultiplier;
        alu_count = TickMultiplierBits;
      end
      StepPtpTickRound: begin
        alu_x = product_i;
        alu_y = TickRound;
      end
      StepPtpMagnitude: begin
        alu_y = {{(OperandW - PtpRemW) {remainder_sign}}, ptp_remainder_i} ^
            {OperandW{remainder_sign}};
        alu_carry = remainder_sign;
      end
      StepPtpProduct: begin
        alu_multiply = 1'b1;
        alu_x = zext(OperandW'(recip_i));
        alu_multiplier = magnitude_i[MultiplierW-1:0];
        alu_count = RemainderBits;
      end
      StepPtpRemainder: begin
        alu_x = RemainderRound;
        alu_y = product_i ^ {OperandW{remainder_sign}};
        alu_carry = remainder_sign;
      end
      StepPtpPosition: begin
        alu_x = zext(OperandW'(stamp_i));
        alu_y = ~shift_right(scratch_i, 6'(RemainderRoundShift));
        alu_carry = 1'b1;
      end
      StepPtpFreqError: begin
        alu_x = zext(OperandW'(ptp_tick_i));
        alu_y = ~zext(OperandW'(NominalTickLength));
        alu_carry = 1'b1;
      end
      default: begin
        alu_multiply = 1'b0;
      end
    endcase
  end

  assign multiply_o = alu_multiply;
  assign x_o = alu_x;
  assign y_o = alu_y;
  assign carry_o = alu_carry;
  assign multiplier_o = alu_multiplier;
  assign count_o = alu_count;

endmodule
