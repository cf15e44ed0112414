package btm_ptp_pkg;

  import btm_pkg::*;

  // clock value: seconds, nanoseconds within the second and a fraction of a nanosecond
  localparam int unsigned PtpSecW = 48;
  localparam int unsigned PtpNsW = 30;
  localparam int unsigned PtpFracW = 32;
  localparam logic [PtpNsW-1:0] PtpNsPerSecond = 30'd1_000_000_000;

  // addend: 2 ns plus a 32-bit fraction, the whole part is implied
  localparam int unsigned PtpAddendW = 32;
  localparam logic [1:0] PtpAddendWhole = 2'd2;
  localparam logic [PtpAddendW-1:0] PtpAddendNominal = 32'h7100_0000;
  localparam logic [PtpAddendW-1:0] PtpAddendMin = 32'h70B0_0000;
  localparam logic [PtpAddendW-1:0] PtpAddendMax = 32'h7150_0000;

  // step in signed nanoseconds, at most one second either way
  localparam int unsigned PtpStepW = 32;
  localparam logic [PtpStepW-1:0] PtpStepLimit = 32'd1_000_000_000;

  // remainder p of a step, signed nanoseconds, within half the longest period
  localparam int unsigned PtpRemW = 30;

  // crossing instant before the crossing cycle's edge, 1 integer and 24 fraction bits of a cycle
  localparam int unsigned PtpDeltaW = 25;
  localparam int unsigned PtpDeltaFracW = 24;
  localparam logic [22:0] PtpStampRecip = 23'd6_871_948;

  // a boundary closer than this to a set or a new period is not marked
  localparam logic [PtpNsW-1:0] PtpGuardNs = 30'd100;

  // capture
  localparam int unsigned PtpEvents = 2;
  localparam int unsigned PtpFifoDepth = 16;
  localparam int unsigned PtpFifoCountW = 5;
  localparam int unsigned PtpLostW = 8;
  localparam int unsigned PtpCaptureFracW = 16;

  // a set, seconds and nanoseconds
  typedef struct packed {
    logic [PtpSecW-1:0] sec;
    logic [PtpNsW-1:0]  ns;
  } ptp_set_t;

  // clock state before resolution: the seconds carry the pending delta and the carry into the upper
  // word, the nanoseconds the carry of the fraction
  localparam int unsigned PtpSecLowW = 32;
  localparam int unsigned PtpSecHighW = PtpSecW - PtpSecLowW;

  typedef struct packed {
    logic [PtpSecHighW-1:0] sec_high;
    logic signed [1:0]      sec_carry;
    logic [PtpSecLowW-1:0]  sec_low;
    logic signed [2:0]      sec_delta;
    logic [PtpNsW-1:0]      ns;
    logic                   ns_carry;
    logic [PtpFracW-1:0]    frac;
  } ptp_raw_t;

  // constants of one pulse period, from the period table
  localparam int unsigned PtpPeriodMsW = 10;
  localparam int unsigned PtpIndexW = 10;
  localparam int unsigned PtpRecipW = 21;
  localparam int unsigned PtpRecipShift = 40;
  localparam int unsigned PtpRecipMsShift = 20;
  localparam int unsigned PtpQuotientW = 13;

  typedef struct packed {
    logic                    valid;
    logic [PtpPeriodMsW-1:0] period_ms;
    logic [PtpIndexW-1:0]    per_second;
    logic [PtpNsW-1:0]       period_ns;
    logic [PtpNsW-1:0]       half_ns;
    logic [PtpStepW-1:0]     split_offset;
    logic [PtpStepW-1:0]     split_advance;
    logic [PtpRecipW-1:0]    recip_ns;
    logic [PtpRecipW-1:0]    recip_ms;
  } ptp_period_t;

  typedef struct packed {
    logic [PtpSecW-1:0]  sec;
    logic [PtpNsW-1:0]   ns;
    logic [PtpFracW-1:0] frac;
  } ptp_time_t;

  typedef struct packed {
    logic                       event_index;
    logic                       lost;
    logic [PtpLostW-1:0]        lost0;
    logic [PtpLostW-1:0]        lost1;
    logic [PtpSecW-1:0]         sec;
    logic [PtpNsW-1:0]          ns;
    logic [PtpCaptureFracW-1:0] frac;
  } ptp_capture_t;

  // one generator pulse, handed to the time base and the register unit
  typedef struct packed {
    logic [LabelW-1:0]         label;
    logic                      grid_ok;
    logic [LabelW-1:0]         grid_label;
    logic [PulsePeriodW-1:0]   grid_period;
    logic [CycleW-1:0]         timestamp;
    logic [31:0]               period;
    logic [PhaseW-1:0]         phase;
    logic [PtpDeltaW-1:0]      delta;
    logic signed [PtpRemW-1:0] remainder;
    logic [PtpAddendW-1:0]     addend;
    logic                      step;
    logic                      synchronized;
  } ptp_pulse_t;

endpackage
