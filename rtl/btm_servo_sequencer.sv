module btm_servo_sequencer
  import btm_pkg::*;
  import btm_servo_pkg::*;
(
    input  logic        clk,
    input  logic        rst_ni,
    input  logic        take_i,
    input  logic        late_i,
    input  logic        predicted_i,
    input  servo_mode_e mode_i,
    input  logic        spacing_wanted_i,
    input  logic        rescale_i,
    input  logic        ptp_i,
    input  logic        recip_needed_i,
    input  logic        divide_done_i,
    input  logic        result_negative_i,
    input  logic        alu_done_i,
    output step_e       step_o,
    output logic        alu_start_o,
    output logic        divide_start_o,
    output logic        recip_start_o,
    output logic        step_done_o
);

  step_e step_state_q;
  step_e step_next;
  step_e after_slew;
  logic  issued_q;
  logic  alu_start;
  logic  divide_start;
  logic  recip_start;
  logic  step_done;

  assign after_slew = spacing_wanted_i ? StepSpacingPhase : StepIdle;

  // the drift per tick and the reciprocal run on the divider, every other step but the first pulse
  // on the alu
  assign alu_start = !issued_q &&
      !(step_state_q inside {StepIdle, StepInit, StepDriftTick, StepPtpRecip});
  assign divide_start = !issued_q && (step_state_q == StepDriftTick);
  assign recip_start = !issued_q && (step_state_q == StepPtpRecip);
  assign step_done = alu_done_i || (step_state_q == StepInit) ||
      ((step_state_q inside {StepDriftTick, StepPtpRecip}) && divide_done_i);

  // step order
  always_comb begin
    step_next = step_state_q;
    unique case (step_state_q)
      StepIdle: step_next = take_i ? StepStamp : StepIdle;
      StepStamp: step_next = ptp_i ? StepPtpDelta : StepSlot;
      StepSlot: begin
        if (late_i) step_next = (mode_i == ServoHoldover) ? StepLateError : StepIdle;
        else if (mode_i == ServoIdle) step_next = StepInit;
        else if (predicted_i) step_next = StepStandIn;
        else step_next = StepError;
      end
      StepInit: step_next = StepMean;
      StepStandIn: step_next = StepDriftTick;
      StepError, StepLateError: step_next = StepMagnitude;
      StepMagnitude: begin
        if (late_i) step_next = StepThreshold;
        else if (mode_i == ServoHoldover) step_next = StepReturn;
        else step_next = StepPhaseProduct;
      end
      StepPhaseProduct: step_next = StepPhase;
      StepPhase: step_next = StepFreqProduct;
      StepFreqProduct: step_next = StepFreqBase;
      StepFreqBase: step_next = StepFreq;
      StepFreq: step_next = StepDriftProduct;
      StepDriftProduct: step_next = StepDrift;
      StepDrift: step_next = (mode_i == ServoTrack) ? StepBiasDiff : StepSettle;
      StepSettle: step_next = StepDriftTick;
      StepBiasDiff: step_next = StepBias;
      StepBias: step_next = StepBiasMagnitude;
      StepBiasMagnitude: step_next = StepBiasCheck;
      StepBiasCheck: step_next = StepDriftTick;
      StepReturn: step_next = StepThreshold;
      StepThreshold: begin
        if (!result_negative_i) step_next = StepSlewIn;
        else if (late_i) step_next = StepPredictProduct;
        else step_next = StepDriftTick;
      end
      StepSlewIn: step_next = late_i ? StepPredictProduct : StepDriftTick;
      StepDriftTick: step_next = rescale_i ? StepRescale : StepMean;
      StepRescale: step_next = StepMean;
      StepMean: step_next = StepSlewMagnitude;
      StepSlewMagnitude: step_next = StepLock;
      StepLock: step_next = StepFreqError;
      StepFreqError: step_next = StepPredictProduct;
      StepPredictProduct: step_next = StepPredict;
      StepPredict: step_next = late_i ? StepIdle : StepSlewProduct;
      StepSlewProduct: step_next = StepSlewRemain;
      StepSlewRemain: step_next = result_negative_i ? after_slew : StepSlewSign;
      StepSlewSign: step_next = after_slew;
      StepSpacingPhase: step_next = StepSpacingCycles;
      StepSpacingCycles: step_next = StepSpacingSum;
      StepSpacingSum: step_next = StepIdle;

      // ptp context, the reciprocal only for a new addend
      StepPtpDelta: step_next = StepPtpSlot;
      StepPtpSlot: step_next = recip_needed_i ? StepPtpDivisor : StepPtpMagnitude;
      StepPtpDivisor: step_next = StepPtpRecip;
      StepPtpRecip: step_next = StepPtpTick;
      StepPtpTick: step_next = StepPtpTickRound;
      StepPtpTickRound: step_next = StepPtpMagnitude;
      StepPtpMagnitude: step_next = StepPtpProduct;
      StepPtpProduct: step_next = StepPtpRemainder;
      StepPtpRemainder: step_next = StepPtpPosition;
      StepPtpPosition: step_next = StepPtpFreqError;
      StepPtpFreqError: step_next = StepIdle;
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
    end else if (alu_start || divide_start || recip_start) begin
      issued_q <= 1'b1;
    end
  end

  assign step_o = step_state_q;
  assign alu_start_o = alu_start;
  assign divide_start_o = divide_start;
  assign recip_start_o = recip_start;
  assign step_done_o = step_done;

endmodule
