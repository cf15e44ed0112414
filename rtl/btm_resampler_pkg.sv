package btm_resampler_pkg;

  import btm_pkg::*;

  localparam int unsigned Taps = 16;
  localparam int unsigned TapW = 4;
  localparam int unsigned ProtoAddrW = 13;
  localparam int unsigned ProtoBankAddrW = ProtoAddrW - 1;
  localparam int unsigned LambdaW = 18;
  localparam int unsigned InterpW = 28;
  localparam int unsigned AccW = 56;
  localparam int unsigned OutShift = 26;

  // history of 32 inputs per stream in four banks by index modulo 4
  localparam int unsigned HistoryDepth = 32;
  localparam int unsigned SlotW = 5;
  localparam int unsigned HistoryBanks = 4;
  localparam int unsigned BankW = 2;
  localparam int unsigned RowW = SlotW - BankW;
  localparam int unsigned BankFifoDepth = 4;

  // a window is held when its oldest input is at most this many inputs older than the newest
  localparam int unsigned HeldAge = 30;
  localparam int unsigned MatureCount = 64;
  localparam int unsigned PaceRecords = 4;

  // input counts are kept modulo 2^26, the range of n at r = 0
  localparam int unsigned CountW = 26;
  localparam int unsigned PosW = 64;
  localparam int unsigned NShift = 38;

  localparam int unsigned OutFifoDepth = 4;

  typedef struct packed {
    sample_flags_t   flags;
    sample_t sample;
  } entry_t;

  typedef struct packed {
    logic              generation;
    logic              mature;
    logic [CountW-1:0] count;
  } count_t;

  // per stream result of a check pass, read back by the datapath
  typedef struct packed {
    logic [SlotW-1:0]   slot;
    logic [SlotW-1:0]   last_tap;
    logic               invalid;
    logic [PhaseW-1:0]  phase;
    logic [LambdaW-1:0] lambda;
  } setup_t;

endpackage
