package btm_servo_pkg;

  localparam int unsigned OperandW = 96;
  localparam int unsigned MultiplierW = 32;
  localparam int unsigned CountW = 5;
  localparam int unsigned ClampW = 44;
  localparam int unsigned ReadW = 32;

  // reciprocal of the ptp addend, floor(2^94 / (25 A))
  localparam int unsigned RecipW = 57;
  localparam int unsigned RecipDivisorW = 38;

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
    StepDriftTick,
    StepRescale,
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
    StepSpacingSum,
    StepPtpDelta,
    StepPtpSlot,
    StepPtpDivisor,
    StepPtpRecip,
    StepPtpTick,
    StepPtpTickRound,
    StepPtpMagnitude,
    StepPtpProduct,
    StepPtpRemainder,
    StepPtpPosition,
    StepPtpFreqError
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

  function automatic operand_t sext40(input logic [39:0] value);
    return {{(OperandW - 40) {value[39]}}, value};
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

endpackage
