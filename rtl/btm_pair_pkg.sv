package btm_pair_pkg;

  import btm_pkg::*;

  localparam int unsigned ShiftW = 4;
  localparam int unsigned EnergyW = 31;
  localparam int unsigned ConvergeCountW = 16;
  localparam int unsigned GainStateW = 32;
  localparam int unsigned TrimStateW = 32;
  localparam int unsigned GainW = 24;
  localparam int unsigned GainFracW = 22;
  localparam int unsigned ReadoutW = 32;
  localparam int unsigned ReadoutSelectW = 2;
  localparam int unsigned FillW = 3;
  localparam int unsigned HistoryDepth = 4;

  // the trim is published for the resampler once per block of 2^PairBlockLog pair ticks
  localparam int unsigned PairBlockLog = 4;
  localparam int unsigned PairBlock = 1 << PairBlockLog;

  // gain state Q2.30, trim state in 2^-28 modulator periods
  localparam logic signed [GainStateW-1:0] GainOne = 32'sh4000_0000;
  localparam logic signed [GainStateW-1:0] GainMin = 32'sh3000_0000;
  localparam logic signed [GainStateW-1:0] GainMax = 32'sh5000_0000;
  localparam longint GainStepMax = 64'd1 << 20;
  localparam longint TrimStepMax = 64'd1 << 24;
  localparam logic [EnergyW-1:0] EnergyMax = '1;

  // estimator settings
  typedef struct packed {
    logic [ShiftW-1:0] mu_gain;
    logic [ShiftW-1:0] mu_delay;
    logic [ShiftW-1:0] energy_shift;
    logic [ShiftW-1:0] metric_shift;
    logic [EnergyW-1:0] energy_threshold;
    logic [EnergyW-1:0] slope_threshold;
    logic [EnergyW-1:0] update_limit;
    logic [EnergyW-1:0] residual_limit;
    logic [ConvergeCountW-1:0] converge_count;
  } lms_cfg_t;

  localparam lms_cfg_t DefaultLmsCfg = '{
      mu_gain: 4'd6,
      mu_delay: 4'd8,
      energy_shift: 4'd6,
      metric_shift: 4'd6,
      energy_threshold: 31'd2048,
      slope_threshold: 31'd256,
      update_limit: 31'd8192,
      residual_limit: 31'd16384,
      converge_count: 16'd1024
  };

  typedef enum logic [ReadoutSelectW-1:0] {
    ReadTrim   = 2'd0,
    ReadGain   = 2'd1,
    ReadStatus = 2'd2
  } readout_select_e;

  typedef struct packed {
    logic [3:0] reserved;
    logic       flagged;
    logic       slope_ok;
    logic       energy_ok;
    logic       converged;
  } lms_status_t;

endpackage
