module btm_regs_decode
  import btm_pkg::*;
  import btm_regs_pkg::*;
#(
    parameter int unsigned NumChannels = 128
) (
    input  logic       [AddrW-1:2] word_addr_i,
    output reg_index_e             index_o,
    output logic                   read_only_o
);

  // an assignment per case item, not a return, so line coverage counts every item
  logic       [AddrW-1:0] word;
  reg_index_e             index;

  assign word = {word_addr_i, 2'b00};

  always_comb begin
    if (word[AddrW-1:9] == RegGroupDelayBase[AddrW-1:9]) begin
      index = (32'(word[8:2]) < NumChannels) ? IdxGroupDelay : IdxNone;
    end else if (word[AddrW-1:8] == RegTestBase[AddrW-1:8]) begin
      index = IdxTest;
    end else begin
      case (word)
        RegId:                   index = IdxId;
        RegBuild:                index = IdxBuild;
        RegCtrl:                 index = IdxCtrl;
        RegApplyLabel:           index = IdxApplyLabel;
        RegShRun:                index = IdxShRun;
        RegShRate:               index = IdxShRate;
        RegShBank:               index = IdxShBank;
        RegShPhase:              index = IdxShPhase;
        RegShPulsePeriod:        index = IdxShPulsePeriod;
        RegActive0:              index = IdxActive0;
        RegActive1:              index = IdxActive1;
        RegStatus:               index = IdxStatus;
        RegIrqStatus:            index = IdxIrqStatus;
        RegIrqEnable:            index = IdxIrqEnable;
        RegErrorInfo:            index = IdxErrorInfo;
        RegCycleLo:              index = IdxCycleLo;
        RegCycleHi:              index = IdxCycleHi;
        RegTimestampLo:          index = IdxTimestampLo;
        RegTimestampHi:          index = IdxTimestampHi;
        RegLastLabel:            index = IdxLastLabel;
        RegNextLabel:            index = IdxNextLabel;
        RegWindow:               index = IdxWindow;
        RegMissLimit:            index = IdxMissLimit;
        RegGlitchCount:          index = IdxGlitchCount;
        RegMissedCount:          index = IdxMissedCount;
        RegTimeStatus:           index = IdxTimeStatus;
        RegLocalStart:           index = IdxLocalStart;
        RegPhaseError:           index = IdxPhaseError;
        RegFreqError:            index = IdxFreqError;
        RegDrift:                index = IdxDrift;
        RegSlewRemaining:        index = IdxSlewRemaining;
        RegCapture:              index = IdxCapture;
        RegInstRunLimit:         index = IdxInstRunLimit;
        RegInstDensityWindow:    index = IdxInstDensityWindow;
        RegInstDensityLimits:    index = IdxInstDensityLimits;
        RegResetWidth:           index = IdxResetWidth;
        RegBlanking:             index = IdxBlanking;
        RegResetCtrl:            index = IdxResetCtrl;
        RegResetPulse:           index = IdxResetPulse;
        RegInstabilityCount:     index = IdxInstabilityCount;
        RegInstabilityLast:      index = IdxInstabilityLast;
        RegPairCrossfade:        index = IdxPairCrossfade;
        RegPairDisagreeLimit:    index = IdxPairDisagreeLimit;
        RegPairDisagreeTime:     index = IdxPairDisagreeTime;
        RegPairLmsStep:          index = IdxPairLmsStep;
        RegPairLmsEnergy:        index = IdxPairLmsEnergy;
        RegPairLmsSlope:         index = IdxPairLmsSlope;
        RegPairLmsUpdateLimit:   index = IdxPairLmsUpdateLimit;
        RegPairLmsResidualLimit: index = IdxPairLmsResidualLimit;
        RegPairLmsCount:         index = IdxPairLmsCount;
        RegPairRead:             index = IdxPairRead;
        RegPairReadData:         index = IdxPairReadData;
        RegBank0Cfg:             index = IdxBank0Cfg;
        RegBank0Delay:           index = IdxBank0Delay;
        RegBank1Cfg:             index = IdxBank1Cfg;
        RegBank1Delay:           index = IdxBank1Delay;
        RegCoefSelect:           index = IdxCoefSelect;
        RegCoefData:             index = IdxCoefData;
        RegCoefAddr:             index = IdxCoefAddr;
        RegCoefCrc:              index = IdxCoefCrc;
        RegCoefCheck:            index = IdxCoefCheck;
        RegCoefCrcActual:        index = IdxCoefCrcActual;
        RegGapCount:             index = IdxGapCount;
        RegConfigErrorCount:     index = IdxConfigErrorCount;
        RegRecordCount:          index = IdxRecordCount;
        RegCounterClear:         index = IdxCounterClear;
        RegGainTrackPhase:       index = IdxGainTrackPhase;
        RegGainTrackFreq:        index = IdxGainTrackFreq;
        RegGainTrackDrift:       index = IdxGainTrackDrift;
        RegGainAcqPhase:         index = IdxGainAcqPhase;
        RegGainAcqFreq:          index = IdxGainAcqFreq;
        RegGainAcqDrift:         index = IdxGainAcqDrift;
        RegSettleLimit:          index = IdxSettleLimit;
        RegSettleCount:          index = IdxSettleCount;
        RegStepThreshold:        index = IdxStepThreshold;
        RegSlewRate:             index = IdxSlewRate;
        RegSlewLimit:            index = IdxSlewLimit;
        RegBiasLimit:            index = IdxBiasLimit;
        RegLockCount:            index = IdxLockCount;
        RegPtpTimeNs:            index = IdxPtpTimeNs;
        RegPtpTimeSecLo:         index = IdxPtpTimeSecLo;
        RegPtpTimeSecHi:         index = IdxPtpTimeSecHi;
        RegPtpTimeFrac:          index = IdxPtpTimeFrac;
        RegPtpSetNs:             index = IdxPtpSetNs;
        RegPtpSetSecLo:          index = IdxPtpSetSecLo;
        RegPtpSetSecHi:          index = IdxPtpSetSecHi;
        RegPtpCommand:           index = IdxPtpCommand;
        RegPtpStep:              index = IdxPtpStep;
        RegPtpAddend:            index = IdxPtpAddend;
        RegPtpSync:              index = IdxPtpSync;
        RegPtpStatus:            index = IdxPtpStatus;
        RegPtpAddendActive:      index = IdxPtpAddendActive;
        RegPtpEventEnable:       index = IdxPtpEventEnable;
        RegPtpCaptureInfo:       index = IdxPtpCaptureInfo;
        RegPtpCaptureFrac:       index = IdxPtpCaptureFrac;
        RegPtpCaptureNs:         index = IdxPtpCaptureNs;
        RegPtpCaptureSecLo:      index = IdxPtpCaptureSecLo;
        RegPtpCaptureSecHi:      index = IdxPtpCaptureSecHi;
        RegPtpLost0:             index = IdxPtpLost0;
        RegPtpLost1:             index = IdxPtpLost1;
        RegTimeSource:           index = IdxTimeSource;
        default:                 index = IdxNone;
      endcase
    end
  end

  always_comb begin
    case (index)
      IdxId, IdxBuild, IdxActive0, IdxActive1, IdxStatus, IdxCycleLo, IdxCycleHi, IdxTimestampLo,
      IdxTimestampHi, IdxLastLabel, IdxGlitchCount, IdxMissedCount, IdxTimeStatus, IdxLocalStart,
      IdxPhaseError, IdxFreqError, IdxDrift, IdxSlewRemaining,
      IdxInstabilityCount, IdxInstabilityLast, IdxCoefAddr, IdxCoefCrcActual, IdxGapCount,
      IdxConfigErrorCount, IdxRecordCount, IdxPairReadData, IdxPtpTimeNs, IdxPtpTimeSecLo,
      IdxPtpTimeSecHi, IdxPtpTimeFrac, IdxPtpStatus, IdxPtpAddendActive, IdxPtpCaptureInfo,
      IdxPtpCaptureFrac, IdxPtpCaptureNs, IdxPtpCaptureSecLo, IdxPtpCaptureSecHi, IdxPtpLost0,
      IdxPtpLost1: begin
        read_only_o = 1'b1;
      end
      default: read_only_o = 1'b0;
    endcase
  end

  assign index_o = index;

endmodule
