package btm_pkg;

  // clock and modulator timing
  localparam int unsigned CyclesPerPeriod = 400;
  localparam int unsigned HalfPeriod = CyclesPerPeriod / 2;

  // build limits
  localparam int unsigned MaxChannels = 128;
  localparam int unsigned MaxModulators = 2;
  localparam int unsigned MaxStreams = MaxChannels * MaxModulators;
  localparam int unsigned MaxTapsLimit = 256;
  localparam int unsigned MinTaps = 64;

  // widths
  localparam int unsigned ChannelW = 7;
  localparam int unsigned StreamW = 8;
  localparam int unsigned SampleW = 24;
  localparam int unsigned WordW = 16;
  localparam int unsigned RateW = 3;
  localparam int unsigned MaxRate = 4;
  localparam int unsigned PhaseW = 9;
  localparam int unsigned TapsW = 9;
  localparam int unsigned CoefW = 24;
  localparam int unsigned PulsePeriodW = 10;
  localparam int unsigned LabelW = 32;
  localparam int unsigned IndexW = 32;
  localparam int unsigned CycleW = 64;
  localparam int unsigned GroupDelayW = 24;
  localparam int unsigned BankDelayW = 24;
  localparam int unsigned HealthW = 4;

  localparam logic signed [SampleW-1:0] SampleMax = 24'sh7f_ffff;
  localparam logic signed [SampleW-1:0] SampleMin = -24'sh80_0000;

  // defaults
  localparam logic [PhaseW-1:0] DefaultPhaseOffset = 9'd200;
  localparam logic [PulsePeriodW-1:0] DefaultPulsePeriodMs = 10'd1000;
  localparam logic [31:0] DefaultWindow = 32'd40_960;
  localparam logic [7:0] DefaultMissLimit = 8'd3;

  // sample stream between engines
  typedef logic signed [SampleW-1:0] sample_t;

  typedef struct packed {
    logic invalid;
    logic test;
    logic unstable;
    logic clip;
  } sample_flags_t;

  localparam sample_flags_t NoFlags = '0;

  typedef struct packed {
    logic [StreamW-1:0] stream;
    sample_t sample;
    sample_flags_t      flags;
    logic               generation;
  } stream_sample_t;

  // packed modulator word, bit 0 is the earliest bit
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [WordW-1:0]   bits;
    logic               unstable;
    logic               generation;
    logic               word_parity;
  } mod_word_t;

  // time tag carried in-band after the resampler
  typedef struct packed {
    logic [LabelW-1:0] label;
    logic [IndexW-1:0] index;
    logic              epoch;
    logic              locked;
    logic              holdover;
    logic              slewing;
    logic              step;
  } tick_tag_t;

  // grid side stream sample (H6 output and pair input)
  typedef struct packed {
    logic [StreamW-1:0] stream;
    sample_t sample;
    sample_flags_t      flags;
    logic               generation;
    tick_tag_t          tag;
  } grid_sample_t;

  typedef enum logic [1:0] {
    SourceA         = 2'd0,
    SourceB         = 2'd1,
    SourceAverage   = 2'd2,
    SourceCrossfade = 2'd3
  } pair_source_e;

  typedef struct packed {
    logic         pair_settling;
    pair_source_e source;
  } pair_status_t;

  // per channel sample after the combiner and after the final filter
  typedef struct packed {
    logic [ChannelW-1:0] channel;
    sample_t sample;
    sample_flags_t       flags;
    pair_status_t        pair;
    logic                generation;
    tick_tag_t           tag;
  } channel_sample_t;

  // pulse event from the time base, with its slot in modulator periods and phase
  typedef struct packed {
    logic [LabelW-1:0] label;
    logic [CycleW-1:0] timestamp;
    logic [31:0]       period;
    logic [PhaseW-1:0] phase;
    logic              predicted;
  } pulse_t;

  // grid time: positions in local modulator periods, the base tick is 62.5 us (16 kHz)
  localparam int unsigned GridPosW = 64;
  localparam int unsigned TickLenW = 56;
  localparam int unsigned TickLenFracW = 48;
  localparam int unsigned TokenTickLenW = 40;
  localparam int unsigned DriftW = 48;
  localparam int unsigned DriftTickW = 40;
  localparam int unsigned SlewW = 48;
  localparam int unsigned SlewRateW = 32;
  localparam int unsigned SlewLimitW = 22;
  localparam int unsigned LockCountW = 16;
  localparam int unsigned BaseTicksW = 14;
  localparam int unsigned ContextDepth = 128;
  localparam int unsigned TrimW = 28;
  localparam int unsigned TrimTickW = 16;
  localparam logic [31:0] PhaseToFrac = 32'd10_737_418;
  localparam logic [31:0] HalfCycleFrac = 32'd5_368_709;
  localparam logic [TickLenW-1:0] NominalTickLength = TickLenW'(64) << TickLenFracW;

  // interval context, one per accepted or predicted pulse
  typedef struct packed {
    logic [GridPosW-1:0]          position;
    logic [TickLenW-1:0]          tick_length;
    logic signed [DriftTickW-1:0] drift;
    logic signed [SlewW-1:0]      slew;
    logic [SlewRateW-1:0]         slew_rate;
    logic [SlewLimitW-1:0]        slew_limit;
    logic [BaseTicksW-1:0]        base_ticks;
    logic [LabelW-1:0]            label;
    logic                         generation;
    logic                         run;
    logic                         epoch;
    logic                         locked;
    logic                         holdover;
    logic                         step;
  } interval_ctx_t;

  // grid token, one per tick at 4 fs
  typedef struct packed {
    logic [GridPosW-1:0]      position;
    logic [TokenTickLenW-1:0] tick_length;
    logic                     generation;
    logic                     last;
    tick_tag_t                tag;
  } grid_token_t;

  // servo gains: mantissa scaled by 2^-shift
  typedef struct packed {
    logic [5:0]  shift;
    logic [15:0] mantissa;
  } servo_gain_t;

  typedef struct packed {
    servo_gain_t           track_phase;
    servo_gain_t           track_freq;
    servo_gain_t           track_drift;
    servo_gain_t           acq_phase;
    servo_gain_t           acq_freq;
    servo_gain_t           acq_drift;
    logic [31:0]           settle_limit;
    logic [7:0]            settle_count;
    logic [31:0]           step_threshold;
    logic [SlewRateW-1:0]  slew_rate;
    logic [SlewLimitW-1:0] slew_limit;
    logic [31:0]           bias_limit;
    logic [LockCountW-1:0] lock_count;
  } servo_cfg_t;

  typedef enum logic [1:0] {
    ServoIdle     = 2'd0,
    ServoAcquire  = 2'd1,
    ServoTrack    = 2'd2,
    ServoHoldover = 2'd3
  } servo_mode_e;

  typedef struct packed {
    servo_mode_e mode;
    logic        locked;
    logic        slewing;
    logic [31:0] phase_error;
    logic [31:0] freq_error;
    logic [31:0] drift;
    logic [31:0] slew_remaining;
  } servo_status_t;

  // servo register defaults, for 1 s pulses
  localparam servo_gain_t DefaultTrackPhase = '{shift: 6'd19, mantissa: 16'd37749};
  localparam servo_gain_t DefaultTrackFreq = '{shift: 6'd38, mantissa: 16'd41232};
  localparam servo_gain_t DefaultTrackDrift = '{shift: 6'd43, mantissa: 16'd35184};
  localparam servo_gain_t DefaultAcqPhase = '{shift: 6'd18, mantissa: 16'd52429};
  localparam servo_gain_t DefaultAcqFreq = '{shift: 6'd35, mantissa: 16'd42950};
  localparam servo_gain_t DefaultAcqDrift = '{shift: 6'd39, mantissa: 16'd34360};
  localparam logic [31:0] DefaultSettleLimit = 32'd263_882_791;
  localparam logic [7:0] DefaultSettleCount = 8'd32;
  localparam logic [31:0] DefaultStepThreshold = 32'd671_089;
  localparam logic [SlewRateW-1:0] DefaultSlewRate = 32'd7_036_874;
  localparam logic [SlewLimitW-1:0] DefaultSlewLimit = 22'd3_518_437;
  localparam logic [SlewLimitW-1:0] MaxSlewLimit = 22'd3_518_437;
  localparam logic [31:0] DefaultBiasLimit = 32'd13_194_140;
  localparam logic [LockCountW-1:0] DefaultLockCount = 16'd256;
  localparam logic [GroupDelayW-1:0] MaxGroupDelay = 24'h07_ffff;

  // configuration applied at the epoch
  typedef struct packed {
    logic                    run;
    logic [RateW-1:0]        rate;
    logic                    bank;
    logic [PhaseW-1:0]       phase_offset;
    logic [PulsePeriodW-1:0] pulse_period_ms;
    logic [LabelW-1:0]       epoch_label;
    logic                    generation;
  } cfg_t;

  typedef enum logic {
    ModeLinear  = 1'b0,
    ModeMinimum = 1'b1
  } fir_mode_e;

  // final filter bank settings, loaded with the bank
  typedef struct packed {
    fir_mode_e             mode;
    logic [TapsW-1:0]      length;
    logic [BankDelayW-1:0] delay;
  } bank_cfg_t;

  // modulator interface static settings
  typedef struct packed {
    logic [PhaseW-1:0] capture_a;
    logic [PhaseW-1:0] capture_b;
  } capture_cfg_t;

  typedef struct packed {
    logic [15:0] run_limit;
    logic [7:0]  density_window;
    logic [11:0] density_low;
    logic [11:0] density_high;
    logic [15:0] reset_width;
    logic [15:0] blanking;
    logic        auto_reset;
  } inst_cfg_t;

  // combiner settings
  typedef struct packed {
    logic [15:0] crossfade_length;
    logic [23:0] disagree_limit;
    logic [15:0] disagree_time;
  } pair_cfg_t;

  // coefficient write port from the registers to an engine
  localparam int unsigned CoefPortAddrW = 13;

  typedef struct packed {
    logic [1:0]               target;
    logic [CoefPortAddrW-1:0] addr;
    logic [CoefW-1:0]         data;
  } coef_write_t;

  localparam logic [1:0] CoefTargetBank0 = 2'd0;
  localparam logic [1:0] CoefTargetBank1 = 2'd1;
  localparam logic [1:0] CoefTargetPrototype = 2'd2;

  // interrupt sources
  typedef enum int unsigned {
    IrqPulse         = 0,
    IrqApplyDone     = 1,
    IrqConfigError   = 2,
    IrqCrcError      = 3,
    IrqGlitch        = 4,
    IrqMissedPulse   = 5,
    IrqHoldover      = 6,
    IrqStep          = 7,
    IrqInstability   = 8,
    IrqPairFallback  = 9,
    IrqGap           = 10,
    IrqInternalError = 11,
    IrqLockLost      = 12,
    IrqPtpCapture    = 13,
    IrqPtpLost       = 14,
    IrqPtpApplied    = 15
  } irq_source_e;

  localparam int unsigned IrqCount = 16;

  // internal queue overrun sources
  typedef enum int unsigned {
    OverrunModif     = 0,
    OverrunSinc      = 1,
    OverrunDroop     = 2,
    OverrunHalfband  = 3,
    OverrunPair      = 4,
    OverrunFinal     = 5,
    OverrunFramer    = 6,
    OverrunResampler = 7,
    OverrunToken     = 8
  } overrun_source_e;

  localparam int unsigned OverrunCount = 9;

  // register map, byte addresses
  localparam int unsigned AddrW = 12;

  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegBuild = 12'h004;
  localparam logic [AddrW-1:0] RegCtrl = 12'h008;
  localparam logic [AddrW-1:0] RegApplyLabel = 12'h00c;
  localparam logic [AddrW-1:0] RegShRun = 12'h010;
  localparam logic [AddrW-1:0] RegShRate = 12'h014;
  localparam logic [AddrW-1:0] RegShBank = 12'h018;
  localparam logic [AddrW-1:0] RegShPhase = 12'h01c;
  localparam logic [AddrW-1:0] RegShPulsePeriod = 12'h020;
  localparam logic [AddrW-1:0] RegActive0 = 12'h024;
  localparam logic [AddrW-1:0] RegActive1 = 12'h028;
  localparam logic [AddrW-1:0] RegStatus = 12'h030;
  localparam logic [AddrW-1:0] RegIrqStatus = 12'h034;
  localparam logic [AddrW-1:0] RegIrqEnable = 12'h038;
  localparam logic [AddrW-1:0] RegErrorInfo = 12'h03c;
  localparam logic [AddrW-1:0] RegCycleLo = 12'h040;
  localparam logic [AddrW-1:0] RegCycleHi = 12'h044;
  localparam logic [AddrW-1:0] RegTimestampLo = 12'h048;
  localparam logic [AddrW-1:0] RegTimestampHi = 12'h04c;
  localparam logic [AddrW-1:0] RegLastLabel = 12'h050;
  localparam logic [AddrW-1:0] RegNextLabel = 12'h054;
  localparam logic [AddrW-1:0] RegWindow = 12'h058;
  localparam logic [AddrW-1:0] RegMissLimit = 12'h05c;
  localparam logic [AddrW-1:0] RegGlitchCount = 12'h060;
  localparam logic [AddrW-1:0] RegMissedCount = 12'h064;
  localparam logic [AddrW-1:0] RegTimeStatus = 12'h068;
  localparam logic [AddrW-1:0] RegLocalStart = 12'h06c;
  localparam logic [AddrW-1:0] RegPhaseError = 12'h070;
  localparam logic [AddrW-1:0] RegFreqError = 12'h074;
  localparam logic [AddrW-1:0] RegDrift = 12'h078;
  localparam logic [AddrW-1:0] RegSlewRemaining = 12'h07c;
  localparam logic [AddrW-1:0] RegCapture = 12'h080;
  localparam logic [AddrW-1:0] RegInstRunLimit = 12'h084;
  localparam logic [AddrW-1:0] RegInstDensityWindow = 12'h088;
  localparam logic [AddrW-1:0] RegInstDensityLimits = 12'h08c;
  localparam logic [AddrW-1:0] RegResetWidth = 12'h090;
  localparam logic [AddrW-1:0] RegBlanking = 12'h094;
  localparam logic [AddrW-1:0] RegResetCtrl = 12'h098;
  localparam logic [AddrW-1:0] RegResetPulse = 12'h09c;
  localparam logic [AddrW-1:0] RegInstabilityCount = 12'h0a0;
  localparam logic [AddrW-1:0] RegInstabilityLast = 12'h0a4;
  localparam logic [AddrW-1:0] RegPairCrossfade = 12'h0b0;
  localparam logic [AddrW-1:0] RegPairDisagreeLimit = 12'h0b4;
  localparam logic [AddrW-1:0] RegPairDisagreeTime = 12'h0b8;
  localparam logic [AddrW-1:0] RegPairLmsStep = 12'h0bc;
  localparam logic [AddrW-1:0] RegPairLmsEnergy = 12'h0c0;
  localparam logic [AddrW-1:0] RegPairLmsSlope = 12'h0c4;
  localparam logic [AddrW-1:0] RegPairLmsUpdateLimit = 12'h0c8;
  localparam logic [AddrW-1:0] RegPairLmsResidualLimit = 12'h0cc;
  localparam logic [AddrW-1:0] RegPairLmsCount = 12'h0d0;
  localparam logic [AddrW-1:0] RegPairRead = 12'h0d4;
  localparam logic [AddrW-1:0] RegPairReadData = 12'h0d8;
  localparam logic [AddrW-1:0] RegBank0Cfg = 12'h100;
  localparam logic [AddrW-1:0] RegBank0Delay = 12'h104;
  localparam logic [AddrW-1:0] RegBank1Cfg = 12'h108;
  localparam logic [AddrW-1:0] RegBank1Delay = 12'h10c;
  localparam logic [AddrW-1:0] RegCoefSelect = 12'h110;
  localparam logic [AddrW-1:0] RegCoefData = 12'h114;
  localparam logic [AddrW-1:0] RegCoefAddr = 12'h118;
  localparam logic [AddrW-1:0] RegCoefCrc = 12'h11c;
  localparam logic [AddrW-1:0] RegCoefCheck = 12'h120;
  localparam logic [AddrW-1:0] RegCoefCrcActual = 12'h124;
  localparam logic [AddrW-1:0] RegGapCount = 12'h140;
  localparam logic [AddrW-1:0] RegConfigErrorCount = 12'h144;
  localparam logic [AddrW-1:0] RegRecordCount = 12'h148;
  localparam logic [AddrW-1:0] RegCounterClear = 12'h14c;
  localparam logic [AddrW-1:0] RegGainTrackPhase = 12'h180;
  localparam logic [AddrW-1:0] RegGainTrackFreq = 12'h184;
  localparam logic [AddrW-1:0] RegGainTrackDrift = 12'h188;
  localparam logic [AddrW-1:0] RegGainAcqPhase = 12'h18c;
  localparam logic [AddrW-1:0] RegGainAcqFreq = 12'h190;
  localparam logic [AddrW-1:0] RegGainAcqDrift = 12'h194;
  localparam logic [AddrW-1:0] RegSettleLimit = 12'h198;
  localparam logic [AddrW-1:0] RegSettleCount = 12'h19c;
  localparam logic [AddrW-1:0] RegStepThreshold = 12'h1a0;
  localparam logic [AddrW-1:0] RegSlewRate = 12'h1a4;
  localparam logic [AddrW-1:0] RegSlewLimit = 12'h1a8;
  localparam logic [AddrW-1:0] RegBiasLimit = 12'h1ac;
  localparam logic [AddrW-1:0] RegLockCount = 12'h1b0;
  localparam logic [AddrW-1:0] RegPtpTimeNs = 12'h300;
  localparam logic [AddrW-1:0] RegPtpTimeSecLo = 12'h304;
  localparam logic [AddrW-1:0] RegPtpTimeSecHi = 12'h308;
  localparam logic [AddrW-1:0] RegPtpTimeFrac = 12'h30c;
  localparam logic [AddrW-1:0] RegPtpSetNs = 12'h310;
  localparam logic [AddrW-1:0] RegPtpSetSecLo = 12'h314;
  localparam logic [AddrW-1:0] RegPtpSetSecHi = 12'h318;
  localparam logic [AddrW-1:0] RegPtpCommand = 12'h31c;
  localparam logic [AddrW-1:0] RegPtpStep = 12'h320;
  localparam logic [AddrW-1:0] RegPtpAddend = 12'h324;
  localparam logic [AddrW-1:0] RegPtpSync = 12'h328;
  localparam logic [AddrW-1:0] RegPtpStatus = 12'h32c;
  localparam logic [AddrW-1:0] RegPtpAddendActive = 12'h330;
  localparam logic [AddrW-1:0] RegPtpEventEnable = 12'h334;
  localparam logic [AddrW-1:0] RegPtpCaptureInfo = 12'h338;
  localparam logic [AddrW-1:0] RegPtpCaptureFrac = 12'h33c;
  localparam logic [AddrW-1:0] RegPtpCaptureNs = 12'h340;
  localparam logic [AddrW-1:0] RegPtpCaptureSecLo = 12'h344;
  localparam logic [AddrW-1:0] RegPtpCaptureSecHi = 12'h348;
  localparam logic [AddrW-1:0] RegPtpLost0 = 12'h34c;
  localparam logic [AddrW-1:0] RegPtpLost1 = 12'h350;
  localparam logic [AddrW-1:0] RegTimeSource = 12'h354;
  localparam logic [AddrW-1:0] RegTestBase = 12'h200;
  localparam logic [AddrW-1:0] RegGroupDelayBase = 12'h400;

  localparam logic [31:0] BlockId = 32'h4254_4d01;

  // output record layout
  localparam logic [7:0] RecordFormat = 8'h01;
  localparam int unsigned HeaderBeats = 2;
  localparam int unsigned RecordsInFifo = 32;

  function automatic int unsigned record_beats(input int unsigned channels);
    return HeaderBeats + (channels + 7) / 8 + (channels + 1) / 2;
  endfunction

  // records per pulse interval, zero when not whole
  function automatic int unsigned records_per_pulse(input int unsigned period_ms,
                                                    input int unsigned rate);
    int unsigned quarter_ms;
    quarter_ms = period_ms * 4;
    if ((quarter_ms & ((32'd1 << rate) - 1)) != 0) return 0;
    return quarter_ms >> rate;
  endfunction

endpackage
