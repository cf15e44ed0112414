`timescale 1ns / 1ps

module tb_btm_gate;

  parameter int NumChannels = 1;
  parameter int NumModulators = 1;
  parameter int MaxTaps = 64;
  localparam int NumStreams = NumChannels * NumModulators;

  // control outputs are checked for x from this cycle on, counted from the cycle after rst_n falls
  localparam int KnownAfterAssert = 1;
  localparam int CycleLimit = 40000;

  // register offsets
  localparam bit [11:0] RegId = 12'h000, RegBuild = 12'h004, RegCtrl = 12'h008;
  localparam bit [11:0] RegApplyLabel = 12'h00C, RegShRun = 12'h010, RegShRate = 12'h014;
  localparam bit [11:0] RegShBank = 12'h018, RegShPhase = 12'h01C, RegShPulsePeriod = 12'h020;
  localparam bit [11:0] RegActive0 = 12'h024, RegActive1 = 12'h028, RegStatus = 12'h030;
  localparam bit [11:0] RegIrqStatus = 12'h034, RegIrqEnable = 12'h038, RegErrorInfo = 12'h03C;
  localparam bit [11:0] RegCycleLo = 12'h040, RegCycleHi = 12'h044;
  localparam bit [11:0] RegWindow = 12'h058, RegResetWidth = 12'h090, RegResetCtrl = 12'h098;
  localparam bit [11:0] RegResetPulse = 12'h09C, RegBank0Cfg = 12'h100, RegCoefSelect = 12'h110;
  localparam bit [11:0] RegCoefData = 12'h114, RegCoefAddr = 12'h118, RegCoefCrc = 12'h11C;
  localparam bit [11:0] RegCoefCheck = 12'h120, RegCoefCrcActual = 12'h124;
  localparam bit [11:0] RegGainTrackPhase = 12'h180, RegSlewLimit = 12'h1A8;
  localparam bit [11:0] RegTestAmplitude = 12'h204, RegDacCtrl = 12'h240;
  localparam bit [11:0] RegPtpTimeNs = 12'h300, RegPtpTimeSecLo = 12'h304;
  localparam bit [11:0] RegPtpTimeSecHi = 12'h308, RegPtpTimeFrac = 12'h30C;
  localparam bit [11:0] RegPtpSetNs = 12'h310, RegPtpStep = 12'h320, RegPtpAddend = 12'h324;
  localparam bit [11:0] RegPtpStatus = 12'h32C, RegPtpAddendActive = 12'h330;
  localparam bit [11:0] RegPtpEventEnable = 12'h334, RegTimeSource = 12'h354;
  localparam bit [11:0] RegGroupDelay = 12'h400;

  localparam bit [31:0] PtpAddendNominal = 32'h71000000;

  localparam bit [31:0] BuildValue = {7'd0, 9'(MaxTaps), 6'd0, 2'(NumModulators), 8'(NumChannels)};

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b1;
  logic                   mod_clk_a_o;
  logic                   mod_clk_b_o;
  logic [ NumStreams-1:0] mod_rst_o;
  logic [NumChannels-1:0] mod_data_a_i = '0;
  logic [NumChannels-1:0] mod_data_b_i = '0;
  logic                   timepulse_i = 1'b0;
  logic [            1:0] ptp_event_i = '0;
  logic [           11:0] paddr = '0;
  logic                   psel = 1'b0;
  logic                   penable = 1'b0;
  logic                   pwrite = 1'b0;
  logic [           31:0] pwdata = '0;
  logic [            3:0] pstrb = '0;
  logic [            2:0] pprot = '0;
  logic                   pready;
  logic [           31:0] prdata;
  logic                   pslverr;
  logic [           63:0] tdata;
  logic [            7:0] tkeep;
  logic                   tlast;
  logic                   tvalid;
  logic                   tready = 1'b1;
  logic                   test_dac_o;
  logic                   irq_o;

  // the netlist has its parameters built in; the rtl takes them for a check of the testbench itself
`ifdef BTM_GATE_RTL
  btm_dfe #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators),
      .MaxTaps      (MaxTaps)
  ) dut (
      .*
  );
`else
  btm_dfe dut (.*);
`endif

  // 409.6 MHz
  always begin
    #1.221 clk = 1'b1;
    #1.220 clk = 1'b0;
  end

  // cycle count of the time base: zero in the cycle that begins at the second rising edge after
  // rst_n rises, negative before
  integer  edges_since_release = -1;
  integer  cycle = -1000;
  integer  cycles_run = 0;
  integer  cycles_since_assert = -1;
  integer  errors = 0;
  integer  reads = 0;
  integer  writes = 0;
  integer  known_checks = 0;
  integer  access_cycle = 0;
  realtime idle_time = -1.0;

  always @(posedge clk) begin
    cycles_run = cycles_run + 1;
    if (!rst_n) begin
      edges_since_release = -1;
      cycles_since_assert = cycles_since_assert + 1;
    end else if (edges_since_release >= 0) begin
      edges_since_release = edges_since_release + 1;
    end
    cycle = (edges_since_release >= 2) ? edges_since_release - 2 : -1000;
    if (cycles_run % 1000 == 0) begin
      $display("progress: %0d cycles", cycles_run);
      $fflush();
    end
    if (cycles_run > CycleLimit) begin
      $display("ERROR: watchdog, %0d cycles", cycles_run);
      finish_test();
    end
  end

  task automatic fail(input string message);
    errors = errors + 1;
    $display("ERROR: cycle %0d: %s", cycle, message);
    $fflush();
    if (errors > 40) finish_test();
  endtask

  task automatic finish_test();
    $display(
        "gate: %0d cycles simulated, %0d reads, %0d writes, %0d cycles of control outputs checked",
        cycles_run, reads, writes, known_checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $fflush();
    $finish;
  endtask

  // release rst_n away from a clock edge and start counting
  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    edges_since_release = 0;
  endtask

  // sample point of a cycle, shortly before the edge that ends it
  task automatic sample_point();
    @(negedge clk);
    #1.0;
  endtask

  // modulator inputs: a known pseudo-random bit per modulator period
  logic [15:0] lfsr = 16'hACE1;
  always @(negedge clk) begin
    if (cycle >= 0 && cycle % 400 == 300) begin
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      mod_data_a_i = {NumChannels{lfsr[0]}} ^ NumChannels'(lfsr[15:1]);
      mod_data_b_i = {NumChannels{lfsr[1]}} ^ NumChannels'(lfsr[14:2]);
    end
  end

  // every control output known in every cycle
  logic reset_pulse_allowed = 1'b0;
  logic dac_allowed = 1'b0;
  logic irq_allowed = 1'b0;
  always @(negedge clk) begin
    #1.0;
    if (cycles_since_assert >= KnownAfterAssert) begin
      known_checks = known_checks + 1;
      if (^{mod_clk_a_o, mod_clk_b_o, mod_rst_o, tvalid, tlast, pready, pslverr, irq_o, test_dac_o}
          === 1'bx)
        fail($sformatf(
             "control output unknown: mod_clk_a_o %b mod_clk_b_o %b mod_rst_o %b tvalid %b tlast %b pready %b pslverr %b irq_o %b test_dac_o %b",
             mod_clk_a_o,
             mod_clk_b_o,
             mod_rst_o,
             tvalid,
             tlast,
             pready,
             pslverr,
             irq_o,
             test_dac_o
             ));
      // no record without RUN
      if (tvalid !== 1'b0 || tlast !== 1'b0)
        fail("tvalid or tlast high without a running configuration");
      if (mod_rst_o !== '0 && !reset_pulse_allowed) fail("mod_rst_o high without a reset pulse");
      if (test_dac_o !== 1'b0 && !dac_allowed) fail("test_dac_o high while the dac is off");
      if (irq_o !== 1'b0 && !irq_allowed) fail("irq_o high with no enabled source");
    end
  end

  // modulator clocks: low until the first rise at the group's offset, then high exactly in the 200
  // phases from the offset (A at 0, B at the default 200)
  logic   a_started = 1'b0;
  logic   b_started = 1'b0;
  integer phase;
  always @(negedge clk) begin
    #1.0;
    if (rst_n === 1'b0) begin
      a_started = 1'b0;
      b_started = 1'b0;
    end
    if (cycle >= 0) begin
      phase = cycle % 400;
      if (!a_started && mod_clk_a_o === 1'b1) begin
        a_started = 1'b1;
        if (phase != 0) fail($sformatf("mod_clk_a_o rises at phase %0d, expected 0", phase));
      end
      if (!b_started && mod_clk_b_o === 1'b1) begin
        b_started = 1'b1;
        if (phase != 200) fail($sformatf("mod_clk_b_o rises at phase %0d, expected 200", phase));
      end
      if (a_started && mod_clk_a_o !== (phase < 200))
        fail($sformatf("mod_clk_a_o %b at phase %0d", mod_clk_a_o, phase));
      if (b_started && mod_clk_b_o !== (phase >= 200))
        fail($sformatf("mod_clk_b_o %b at phase %0d", mod_clk_b_o, phase));
      if (cycle == 1000 && !(a_started && b_started))
        fail("a modulator clock has not started by cycle 1000");
    end else if (rst_n === 1'b0 || edges_since_release >= 0) begin
      if (mod_clk_a_o !== 1'b0 || mod_clk_b_o !== 1'b0) fail("modulator clock high in reset");
    end
  end

  // one apb4 transfer, driven at falling edges; setup_cycle is the count of its setup cycle
  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          input bit [3:0] strb, output logic [31:0] rdata, output logic slverr,
                          output integer waits, output integer setup_cycle);
    // a transfer follows the previous one back to back, else it starts at the next falling edge
    if ($realtime != idle_time) @(negedge clk);
    setup_cycle = cycle;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'h0;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #1.0;
      if (pready === 1'b1) break;
      if (pready !== 1'b0) fail($sformatf("pready %b at %03h", pready, addr));
      waits = waits + 1;
      if (waits > 16) begin
        fail($sformatf("no pready within 16 cycles at %03h", addr));
        break;
      end
      @(negedge clk);
    end
    access_cycle = cycle;
    rdata = prdata;
    slverr = pslverr;
    @(negedge clk);
    idle_time = $realtime;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pstrb = 4'h0;
  endtask

  // wait states of a mapped access: three for a PTP_TIME_NS read, two for a GROUP_DELAY read, one
  // for a register read and for the test unit window
  function automatic integer access_waits(input bit write, input bit [11:0] addr);
    if (addr == RegPtpTimeNs) return write ? 0 : 3;
    if (addr >= RegGroupDelay && addr < RegGroupDelay + 12'(4 * NumChannels)) return write ? 0 : 2;
    if (addr >= 12'h200 && addr <= 12'h2FC) return 1;
    return write ? 0 : 1;
  endfunction

  task automatic read_check(input string name, input bit [11:0] addr, input bit [31:0] expected,
                            input bit expected_error = 1'b0);
    logic [31:0] data;
    logic slverr;
    integer waits;
    integer setup_cycle;
    integer expected_waits;
    expected_waits = access_waits(1'b0, addr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr, waits, setup_cycle);
    reads = reads + 1;
    if (data !== expected || slverr !== expected_error || waits != expected_waits)
      fail($sformatf(
           "read %s (%03h): %08h pslverr %b waits %0d, expected %08h pslverr %b waits %0d",
           name,
           addr,
           data,
           slverr,
           waits,
           expected,
           expected_error,
           expected_waits
           ));
  endtask

  task automatic write_check(input string name, input bit [11:0] addr, input bit [31:0] value,
                             input bit [3:0] strb = 4'hF, input bit expected_error = 1'b0);
    logic [31:0] data;
    logic slverr;
    integer waits;
    integer setup_cycle;
    integer expected_waits;
    expected_waits = access_waits(1'b1, addr);
    transfer(1'b1, addr, value, strb, data, slverr, waits, setup_cycle);
    writes = writes + 1;
    if (slverr !== expected_error || waits != expected_waits)
      fail($sformatf(
           "write %s (%03h) %08h strobes %b: pslverr %b waits %0d, expected pslverr %b waits %0d",
           name,
           addr,
           value,
           strb,
           slverr,
           waits,
           expected_error,
           expected_waits
           ));
  endtask

  // write, then read back what the field map keeps
  task automatic write_read(input string name, input bit [11:0] addr, input bit [31:0] value,
                            input bit [31:0] expected);
    write_check(name, addr, value);
    read_check(name, addr, expected);
  endtask

  // a refused write completes with pslverr and leaves the register as it was
  task automatic refused(input string name, input bit [11:0] addr, input bit [31:0] value,
                         input bit [31:0] held);
    write_check(name, addr, value, 4'hF, 1'b1);
    read_check(name, addr, held);
  endtask

  // CYCLE_LO returns the count of its setup cycle
  task automatic cycle_check();
    logic [31:0] data;
    logic slverr;
    integer waits;
    integer setup_cycle;
    transfer(1'b0, RegCycleLo, 32'h0, 4'h0, data, slverr, waits, setup_cycle);
    reads = reads + 1;
    if (data !== setup_cycle || slverr !== 1'b0)
      fail($sformatf(
           "CYCLE_LO %08h pslverr %b, expected %0d, the count of the setup cycle",
           data,
           slverr,
           setup_cycle
           ));
    read_check("CYCLE_HI", RegCycleHi, 32'h0);
  endtask

  // PTP_TIME_NS returns the clock of its setup cycle and latches the rest; the clock is zero in
  // cycle 0 and counts the nominal addend of 625 / 256 ns
  task automatic ptp_time_check();
    logic [31:0] data;
    logic slverr;
    integer waits;
    integer setup_cycle;
    bit [31:0] nanoseconds;
    bit [31:0] fraction;
    transfer(1'b0, RegPtpTimeNs, 32'h0, 4'h0, data, slverr, waits, setup_cycle);
    reads = reads + 1;
    nanoseconds = 32'((625 * setup_cycle) / 256);
    fraction = 32'((625 * setup_cycle) % 256) << 24;
    if (data !== nanoseconds || slverr !== 1'b0 || waits != 3)
      fail($sformatf(
           "PTP_TIME_NS %08h pslverr %b waits %0d, expected %08h waits 3 for setup cycle %0d",
           data,
           slverr,
           waits,
           nanoseconds,
           setup_cycle
           ));
    read_check("PTP_TIME_SEC_LO", RegPtpTimeSecLo, 32'h0);
    read_check("PTP_TIME_SEC_HI", RegPtpTimeSecHi, 32'h0);
    read_check("PTP_TIME_FRAC", RegPtpTimeFrac, fraction);
  endtask

  // zlib crc-32 of one word, bits 7:0 first
  function automatic bit [31:0] crc_word(input bit [31:0] crc, input bit [31:0] word);
    bit [31:0] value;
    value = crc ^ word;
    for (int i = 0; i < 32; i++) value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
    return value;
  endfunction

  // every register with a specified reset value, read back
  task automatic reset_values();
    read_check("ID", RegId, 32'h42544D01);
    read_check("BUILD", RegBuild, BuildValue);
    read_check("CTRL", RegCtrl, 32'h0);
    read_check("APPLY_LABEL", RegApplyLabel, 32'h0);
    read_check("SH_RUN", RegShRun, 32'h0);
    read_check("SH_RATE", RegShRate, 32'h0);
    read_check("SH_BANK", RegShBank, 32'h0);
    read_check("SH_PHASE", RegShPhase, 200);
    read_check("SH_PULSE_PERIOD", RegShPulsePeriod, 1000);
    read_check("ACTIVE0", RegActive0, 32'h03E80000);
    read_check("ACTIVE1", RegActive1, 200);
    read_check("STATUS", RegStatus, 32'h0);
    read_check("IRQ_STATUS", RegIrqStatus, 32'h0);
    read_check("IRQ_ENABLE", RegIrqEnable, 32'h0);
    read_check("ERROR_INFO", RegErrorInfo, 32'h0);
    read_check("TIMESTAMP_LO", 12'h048, 32'h0);
    read_check("TIMESTAMP_HI", 12'h04C, 32'h0);
    read_check("LAST_LABEL", 12'h050, 32'h0);
    read_check("NEXT_LABEL", 12'h054, 32'h0);
    read_check("WINDOW", RegWindow, 40960);
    read_check("MISS_LIMIT", 12'h05C, 3);
    read_check("GLITCH_COUNT", 12'h060, 32'h0);
    read_check("MISSED_COUNT", 12'h064, 32'h0);
    read_check("TIME_STATUS", 12'h068, 32'h0);
    read_check("CAPTURE", 12'h080, 32'h00640064);
    read_check("INST_RUN_LIMIT", 12'h084, 64);
    read_check("INST_DENSITY_WINDOW", 12'h088, 16);
    read_check("INST_DENSITY_LIMITS", 12'h08C, 32'h00F4000C);
    read_check("RESET_WIDTH", RegResetWidth, 100);
    read_check("BLANKING", 12'h094, 64);
    read_check("RESET_CTRL", RegResetCtrl, 32'h0);
    read_check("RESET_PULSE", RegResetPulse, 32'h0);
    read_check("INSTABILITY_COUNT", 12'h0A0, 32'h0);
    read_check("INSTABILITY_LAST", 12'h0A4, 32'h0);
    read_check("PAIR_CROSSFADE", 12'h0B0, 64);
    read_check("PAIR_DISAGREE_LIMIT", 12'h0B4, 32'h00080000);
    read_check("PAIR_DISAGREE_TIME", 12'h0B8, 256);
    read_check("PAIR_LMS_STEP", 12'h0BC, 32'h00006686);
    read_check("PAIR_LMS_ENERGY", 12'h0C0, 2048);
    read_check("PAIR_LMS_SLOPE", 12'h0C4, 256);
    read_check("PAIR_LMS_UPD_LIMIT", 12'h0C8, 8192);
    read_check("PAIR_LMS_RES_LIMIT", 12'h0CC, 16384);
    read_check("PAIR_LMS_COUNT", 12'h0D0, 1024);
    read_check("PAIR_READ", 12'h0D4, 32'h0);
    read_check("PAIR_READ_DATA", 12'h0D8, 32'h0);
    read_check("BANK0_CFG", RegBank0Cfg, 64);
    read_check("BANK0_DELAY", 12'h104, 32'h0);
    read_check("BANK1_CFG", 12'h108, 64);
    read_check("BANK1_DELAY", 12'h10C, 32'h0);
    read_check("COEF_SELECT", RegCoefSelect, 3);
    read_check("COEF_DATA", RegCoefData, 32'h0);
    read_check("COEF_ADDR", RegCoefAddr, 32'h0);
    read_check("COEF_CRC", RegCoefCrc, 32'h0);
    read_check("COEF_CHECK", RegCoefCheck, 32'h0);
    read_check("COEF_CRC_ACTUAL", RegCoefCrcActual, 32'h0);
    read_check("GAP_COUNT", 12'h140, 32'h0);
    read_check("CONFIG_ERROR_COUNT", 12'h144, 32'h0);
    read_check("RECORD_COUNT", 12'h148, 32'h0);
    read_check("COUNTER_CLEAR", 12'h14C, 32'h0);
    read_check("GAIN_TRACK_PHASE", RegGainTrackPhase, 32'h00139375);
    read_check("GAIN_TRACK_FREQ", 12'h184, 32'h0026A110);
    read_check("GAIN_TRACK_DRIFT", 12'h188, 32'h002B8970);
    read_check("GAIN_ACQ_PHASE", 12'h18C, 32'h0012CCCD);
    read_check("GAIN_ACQ_FREQ", 12'h190, 32'h0023A7C6);
    read_check("GAIN_ACQ_DRIFT", 12'h194, 32'h00278638);
    read_check("SETTLE_LIMIT", 12'h198, 263882791);
    read_check("SETTLE_COUNT", 12'h19C, 32);
    read_check("STEP_THRESHOLD", 12'h1A0, 671089);
    read_check("SLEW_RATE", 12'h1A4, 7036874);
    read_check("SLEW_LIMIT", RegSlewLimit, 3518437);
    read_check("BIAS_LIMIT", 12'h1AC, 13194140);
    read_check("LOCK_COUNT", 12'h1B0, 256);
    read_check("TEST_CTRL", 12'h200, 32'h0);
    read_check("TEST_AMPLITUDE", RegTestAmplitude, 32'h0);
    read_check("TEST_PERIOD", 12'h208, 64);
    read_check("TEST_FREQ", 12'h20C, 32'h04000000);
    read_check("TEST_START", 12'h210, 32'h0);
    read_check("TEST_STATUS", 12'h214, 32'h0);
    for (int m = 0; m < 8; m++)
      read_check($sformatf("TEST_MASK[%0d]", m), 12'h220 + 12'(4 * m), 32'h0);
    read_check("DAC_CTRL", RegDacCtrl, 32'h0);
    read_check("COUNT_SELECT", 12'h250, 32'h0);
    read_check("COUNT_CLIP", 12'h254, 32'h0);
    read_check("COUNT_INSTABILITY", 12'h258, 32'h0);
    read_check("COUNT_CLEAR", 12'h25C, 32'h0);
    read_check("COUNT_STATUS", 12'h260, 32'h0);
    read_check("PTP_TIME_SEC_LO", RegPtpTimeSecLo, 32'h0);
    read_check("PTP_TIME_SEC_HI", RegPtpTimeSecHi, 32'h0);
    read_check("PTP_TIME_FRAC", RegPtpTimeFrac, 32'h0);
    ptp_time_check();
    read_check("PTP_SET_NS", RegPtpSetNs, 32'h0);
    read_check("PTP_SET_SEC_LO", 12'h314, 32'h0);
    read_check("PTP_SET_SEC_HI", 12'h318, 32'h0);
    read_check("PTP_COMMAND", 12'h31C, 32'h0);
    read_check("PTP_STEP", RegPtpStep, 32'h0);
    read_check("PTP_ADDEND", RegPtpAddend, PtpAddendNominal);
    read_check("PTP_SYNC", 12'h328, 32'h0);
    read_check("PTP_STATUS", RegPtpStatus, 32'h0);
    read_check("PTP_ADDEND_ACTIVE", RegPtpAddendActive, PtpAddendNominal);
    read_check("PTP_EVENT_ENABLE", RegPtpEventEnable, 32'h0);
    read_check("PTP_CAPTURE_INFO", 12'h338, 32'h0);
    read_check("PTP_CAPTURE_FRAC", 12'h33C, 32'h0);
    read_check("PTP_CAPTURE_NS", 12'h340, 32'h0);
    read_check("PTP_CAPTURE_SEC_LO", 12'h344, 32'h0);
    read_check("PTP_CAPTURE_SEC_HI", 12'h348, 32'h0);
    read_check("PTP_LOST0", 12'h34C, 32'h0);
    read_check("PTP_LOST1", 12'h350, 32'h0);
    read_check("TIME_SOURCE", RegTimeSource, 32'h0);
    read_check("GROUP_DELAY[0]", RegGroupDelay, 32'h0);
  endtask

  // the registers that the test wrote, back at their reset values
  task automatic written_after_reset();
    read_check("ID", RegId, 32'h42544D01);
    read_check("BUILD", RegBuild, BuildValue);
    read_check("APPLY_LABEL", RegApplyLabel, 32'h0);
    read_check("SH_RUN", RegShRun, 32'h0);
    read_check("SH_PHASE", RegShPhase, 200);
    read_check("SH_PULSE_PERIOD", RegShPulsePeriod, 1000);
    read_check("STATUS", RegStatus, 32'h0);
    read_check("IRQ_ENABLE", RegIrqEnable, 32'h0);
    read_check("WINDOW", RegWindow, 40960);
    read_check("CAPTURE", 12'h080, 32'h00640064);
    read_check("RESET_WIDTH", RegResetWidth, 100);
    read_check("PAIR_LMS_ENERGY", 12'h0C0, 2048);
    read_check("BANK0_CFG", RegBank0Cfg, 64);
    read_check("COEF_SELECT", RegCoefSelect, 3);
    read_check("COEF_ADDR", RegCoefAddr, 32'h0);
    read_check("COEF_CRC", RegCoefCrc, 32'h0);
    read_check("COEF_CRC_ACTUAL", RegCoefCrcActual, 32'h0);
    read_check("GAIN_TRACK_PHASE", RegGainTrackPhase, 32'h00139375);
    read_check("SLEW_LIMIT", RegSlewLimit, 3518437);
    read_check("TEST_PERIOD", 12'h208, 64);
    read_check("TEST_MASK[0]", 12'h220, 32'h0);
    read_check("PTP_TIME_FRAC", RegPtpTimeFrac, 32'h0);
    ptp_time_check();
    read_check("PTP_SET_NS", RegPtpSetNs, 32'h0);
    read_check("PTP_STEP", RegPtpStep, 32'h0);
    read_check("PTP_ADDEND", RegPtpAddend, PtpAddendNominal);
    read_check("PTP_STATUS", RegPtpStatus, 32'h0);
    read_check("PTP_EVENT_ENABLE", RegPtpEventEnable, 32'h0);
    read_check("GROUP_DELAY[0]", RegGroupDelay, 32'h0);
  endtask

  // unmapped addresses complete with pslverr, read zero and have the wait states of a register read
  task automatic unmapped();
    read_check("unmapped", 12'h02C, 32'h0, 1'b1);
    read_check("unmapped", 12'h0A8, 32'h0, 1'b1);
    read_check("unmapped", 12'h0DC, 32'h0, 1'b1);
    read_check("unmapped", 12'h150, 32'h0, 1'b1);
    read_check("unmapped", 12'h1B4, 32'h0, 1'b1);
    read_check("unmapped", 12'h358, 32'h0, 1'b1);
    read_check("GROUP_DELAY[C]", RegGroupDelay + 12'(4 * NumChannels), 32'h0, 1'b1);
    write_check("ID", RegId, 32'hFFFFFFFF, 4'hF, 1'b1);
    read_check("ID", RegId, 32'h42544D01);
    write_check("ACTIVE0", RegActive0, 32'hFFFFFFFF, 4'hF, 1'b1);
    read_check("ACTIVE0", RegActive0, 32'h03E80000);
    write_check("PTP_ADDEND_ACTIVE", RegPtpAddendActive, 32'h0, 4'hF, 1'b1);
    read_check("PTP_ADDEND_ACTIVE", RegPtpAddendActive, PtpAddendNominal);
  endtask

  // writable registers read back through their field masks, refused values and byte strobes
  task automatic writable();
    write_read("APPLY_LABEL", RegApplyLabel, 32'hA5C31E0F, 32'hA5C31E0F);
    write_read("SH_RUN", RegShRun, 32'hFFFFFFFF, 32'h1);
    write_read("SH_RATE", RegShRate, 32'hFFFFFFFF, 32'h7);
    write_read("SH_BANK", RegShBank, 32'hFFFFFFFF, 32'h1);
    write_read("SH_PHASE", RegShPhase, 399, 399);
    refused("SH_PHASE", RegShPhase, 400, 399);
    write_read("SH_PULSE_PERIOD", RegShPulsePeriod, 500, 500);
    refused("SH_PULSE_PERIOD", RegShPulsePeriod, 0, 500);
    refused("SH_PULSE_PERIOD", RegShPulsePeriod, 1001, 500);
    read_check("ACTIVE0", RegActive0, 32'h03E80000);
    read_check("ACTIVE1", RegActive1, 200);
    write_read("IRQ_ENABLE", RegIrqEnable, 32'hFFFFFFFF, 32'h0000FFFF);
    write_read("IRQ_ENABLE", RegIrqEnable, 32'h0, 32'h0);
    write_read("NEXT_LABEL", 12'h054, 32'h12345678, 32'h12345678);
    write_read("WINDOW", RegWindow, 131071, 131071);
    refused("WINDOW", RegWindow, 131072, 131071);
    write_check("WINDOW", RegWindow, 32'h0, 4'b0001);
    read_check("WINDOW", RegWindow, 32'h0001FF00);
    write_check("WINDOW", RegWindow, 32'h0, 4'b0000);
    read_check("WINDOW", RegWindow, 32'h0001FF00);
    write_read("MISS_LIMIT", 12'h05C, 32'hFFFFFFFF, 32'hFF);
    write_read("CAPTURE", 12'h080, 32'h018F018F, 32'h018F018F);
    refused("CAPTURE", 12'h080, 32'h01900000, 32'h018F018F);
    write_read("INST_RUN_LIMIT", 12'h084, 32'hFFFFFFFF, 32'hFFFF);
    refused("INST_DENSITY_WINDOW", 12'h088, 32'h0, 16);
    write_read("INST_DENSITY_WINDOW", 12'h088, 32'hFFFFFFFF, 32'hFF);
    write_read("INST_DENSITY_LIMITS", 12'h08C, 32'hFFFFFFFF, 32'h0FFF0FFF);
    write_read("BLANKING", 12'h094, 32'hFFFFFFFF, 32'hFFFF);
    write_read("RESET_CTRL", RegResetCtrl, 32'hFFFFFFFF, 32'h1);
    write_read("RESET_CTRL", RegResetCtrl, 32'h0, 32'h0);
    write_read("PAIR_CROSSFADE", 12'h0B0, 32'hFFFFFFFF, 32'hFFFF);
    write_read("PAIR_DISAGREE_LIMIT", 12'h0B4, 32'hFFFFFFFF, 32'hFFFFFF);
    write_read("PAIR_DISAGREE_TIME", 12'h0B8, 32'hFFFFFFFF, 32'hFFFF);
    write_read("PAIR_LMS_STEP", 12'h0BC, 32'hFFFFFFFF, 32'hFFFF);
    write_read("PAIR_LMS_ENERGY", 12'h0C0, 32'hFFFFFFFF, 32'h7FFFFFFF);
    write_read("PAIR_LMS_SLOPE", 12'h0C4, 32'hFFFFFFFF, 32'h7FFFFFFF);
    write_read("PAIR_LMS_UPD_LIMIT", 12'h0C8, 32'hFFFFFFFF, 32'h7FFFFFFF);
    write_read("PAIR_LMS_RES_LIMIT", 12'h0CC, 32'hFFFFFFFF, 32'h7FFFFFFF);
    write_read("PAIR_LMS_COUNT", 12'h0D0, 32'hFFFFFFFF, 32'hFFFF);
    write_read("BANK0_CFG", RegBank0Cfg, 32'hFFFF0040, 32'h00010040);
    refused("BANK0_CFG", RegBank0Cfg, 63, 32'h00010040);
    refused("BANK0_CFG", RegBank0Cfg, MaxTaps + 2, 32'h00010040);
    write_read("BANK0_DELAY", 12'h104, 32'hFFFFFFFF, 32'hFFFFFF);
    write_read("BANK1_CFG", 12'h108, 32'h00010040, 32'h00010040);
    write_read("BANK1_DELAY", 12'h10C, 32'h00ABCDEF, 32'h00ABCDEF);
    write_read("COEF_CRC", RegCoefCrc, 32'hDEADBEEF, 32'hDEADBEEF);
    write_read("GAIN_TRACK_PHASE", RegGainTrackPhase, 32'hFFFFFFFF, 32'h003FFFFF);
    write_read("GAIN_ACQ_DRIFT", 12'h194, 32'h00150001, 32'h00150001);
    write_read("SETTLE_LIMIT", 12'h198, 32'hFFFFFFFF, 32'hFFFFFFFF);
    write_read("SETTLE_COUNT", 12'h19C, 32'hFFFFFFFF, 32'hFF);
    write_read("STEP_THRESHOLD", 12'h1A0, 32'h89ABCDEF, 32'h89ABCDEF);
    write_read("SLEW_RATE", 12'h1A4, 32'h76543210, 32'h76543210);
    write_read("SLEW_LIMIT", RegSlewLimit, 1000, 1000);
    refused("SLEW_LIMIT", RegSlewLimit, 3518438, 1000);
    write_read("BIAS_LIMIT", 12'h1AC, 32'hFEDCBA98, 32'hFEDCBA98);
    write_read("LOCK_COUNT", 12'h1B0, 32'hFFFFFFFF, 32'hFFFF);
    write_read("TEST_PERIOD", 12'h208, 32'h00FFFFFF, 32'h00FFFFFF);
    refused("TEST_PERIOD", 12'h208, 32'h0, 32'h00FFFFFF);
    write_read("TEST_FREQ", 12'h20C, 32'h13579BDF, 32'h13579BDF);
    write_read("TEST_MASK[0]", 12'h220, 32'hFFFFFFFF, 32'((64'd1 << NumStreams) - 1));
    write_check("GROUP_DELAY[0]", RegGroupDelay, 32'hFF07FFFF, 4'b0111);
    read_check("GROUP_DELAY[0]", RegGroupDelay, 32'h0007FFFF);
    write_check("GROUP_DELAY[0]", RegGroupDelay, 32'h00080000, 4'b0111, 1'b1);
    read_check("GROUP_DELAY[0]", RegGroupDelay, 32'h0007FFFF);
    write_check("GROUP_DELAY[0]", RegGroupDelay, 32'h00012345, 4'b0011, 1'b1);
    read_check("GROUP_DELAY[0]", RegGroupDelay, 32'h0007FFFF);

    // ptp registers; the step, addend and synchronized bit stay pending, because the first boundary
    // of the clock is 1 s after reset
    write_read("PTP_SET_NS", RegPtpSetNs, 999999999, 999999999);
    refused("PTP_SET_NS", RegPtpSetNs, 1000000000, 999999999);
    refused("PTP_SET_NS", RegPtpSetNs, 32'h40000000, 999999999);
    write_read("PTP_SET_SEC_LO", 12'h314, 32'hFFFFFFFF, 32'hFFFFFFFF);
    write_read("PTP_SET_SEC_HI", 12'h318, 32'hFFFFFFFF, 32'hFFFF);
    write_read("PTP_STEP", RegPtpStep, 1000000000, 1000000000);
    refused("PTP_STEP", RegPtpStep, 1000000001, 1000000000);
    write_read("PTP_STEP", RegPtpStep, -1000000000, -1000000000);
    refused("PTP_STEP", RegPtpStep, -1000000001, -1000000000);
    write_read("PTP_ADDEND", RegPtpAddend, 32'h70B00000, 32'h70B00000);
    refused("PTP_ADDEND", RegPtpAddend, 32'h70AFFFFF, 32'h70B00000);
    write_read("PTP_ADDEND", RegPtpAddend, 32'h71500000, 32'h71500000);
    refused("PTP_ADDEND", RegPtpAddend, 32'h71500001, 32'h71500000);
    write_check("PTP_ADDEND", RegPtpAddend, 32'h000000FF, 4'b0001, 1'b1);
    read_check("PTP_ADDEND", RegPtpAddend, 32'h71500000);
    write_read("PTP_SYNC", 12'h328, 32'hFFFFFFFF, 32'h1);
    read_check("PTP_STATUS", RegPtpStatus, 32'h7);
    read_check("PTP_ADDEND_ACTIVE", RegPtpAddendActive, PtpAddendNominal);
    write_read("PTP_EVENT_ENABLE", RegPtpEventEnable, 32'hFFFFFFFF, 32'h3);
    write_read("TIME_SOURCE", RegTimeSource, 32'hFFFFFFFF, 32'h1);
    read_check("PTP_STATUS", RegPtpStatus, 32'h17);
    write_read("TIME_SOURCE", RegTimeSource, 32'h0, 32'h0);
    read_check("PTP_STATUS", RegPtpStatus, 32'h7);

    // arm and cancel
    write_read("CTRL", RegCtrl, 32'h1, 32'h1);
    read_check("STATUS", RegStatus, 32'h1);
    refused("TIME_SOURCE", RegTimeSource, 32'h1, 32'h0);
    write_check("PTP_COMMAND", 12'h31C, 32'h1, 4'hF, 1'b1);
    write_read("CTRL", RegCtrl, 32'h2, 32'h0);
    read_check("STATUS", RegStatus, 32'h0);
    read_check("IRQ_STATUS", RegIrqStatus, 32'h0);
    read_check("CONFIG_ERROR_COUNT", 12'h144, 32'h0);
  endtask

  // a coefficient load of bank 0 with its crc, a failed check raising irq_o, then a passing one
  task automatic coefficients();
    bit [31:0] crc;
    bit [31:0] word;
    integer    words;
    words = MaxTaps / 2;
    write_read("BANK0_CFG", RegBank0Cfg, MaxTaps, MaxTaps);
    write_read("COEF_SELECT", RegCoefSelect, 0, 0);
    read_check("COEF_ADDR", RegCoefAddr, 0);
    read_check("COEF_CRC_ACTUAL", RegCoefCrcActual, 0);
    crc = 32'hFFFFFFFF;
    for (int i = 0; i < words; i++) begin
      word = {8'h00, 1'b0, 23'(32'h2F5A7 * (i + 1))};
      write_check("COEF_DATA", RegCoefData, word);
      crc = crc_word(crc, word);
    end
    crc = ~crc;
    read_check("COEF_ADDR", RegCoefAddr, words);
    read_check("COEF_CRC_ACTUAL", RegCoefCrcActual, crc);
    write_check("COEF_DATA", RegCoefData, 32'h1, 4'hF, 1'b1);
    read_check("COEF_ADDR", RegCoefAddr, words);

    write_read("IRQ_ENABLE", RegIrqEnable, 32'h8, 32'h8);
    write_read("COEF_CRC", RegCoefCrc, ~crc, ~crc);
    irq_allowed = 1'b1;
    write_check("COEF_CHECK", RegCoefCheck, 32'h1);
    read_check("IRQ_STATUS", RegIrqStatus, 32'h8);
    read_check("STATUS", RegStatus, 32'h0);
    sample_point();
    if (irq_o !== 1'b1) fail("irq_o low with CRC_ERROR enabled and set");
    write_check("IRQ_STATUS", RegIrqStatus, 32'h8);
    repeat (2) @(negedge clk);
    irq_allowed = 1'b0;
    read_check("IRQ_STATUS", RegIrqStatus, 32'h0);

    write_read("COEF_CRC", RegCoefCrc, crc, crc);
    write_check("COEF_CHECK", RegCoefCheck, 32'h1);
    read_check("STATUS", RegStatus, 32'h4);
    read_check("IRQ_STATUS", RegIrqStatus, 32'h0);
    write_read("BANK0_CFG", RegBank0Cfg, MaxTaps, MaxTaps);
    read_check("STATUS", RegStatus, 32'h0);
  endtask

  // a reset pulse of one modulator period on stream 0, changing only at phase 5
  task automatic reset_pulse();
    integer high_cycles;
    integer start;
    logic   last;
    write_read("RESET_WIDTH", RegResetWidth, 1, 1);
    write_check("RESET_PULSE", RegResetPulse, 32'(NumStreams), 4'hF, 1'b1);
    reset_pulse_allowed = 1'b1;
    write_check("RESET_PULSE", RegResetPulse, 32'h0);
    start = cycle;
    high_cycles = 0;
    last = 1'b0;
    while (cycle - start < 1000 && !(last && mod_rst_o[0] === 1'b0)) begin
      last = mod_rst_o[0];
      sample_point();
      if (mod_rst_o[0] === 1'b1) high_cycles = high_cycles + 1;
      if (mod_rst_o[0] !== last && cycle % 400 != 5)
        fail($sformatf("mod_rst_o[0] changes at phase %0d, expected 5", cycle % 400));
      if ((mod_rst_o >> 1) !== '0) fail("mod_rst_o of another stream");
    end
    reset_pulse_allowed = 1'b0;
    $display("gate: mod_rst_o[0] high for %0d cycles", high_cycles);
    if (high_cycles != 400)
      fail($sformatf("reset pulse of one period lasted %0d cycles", high_cycles));
    read_check("RESET_PULSE", RegResetPulse, 32'h0);
  endtask

  // first period 16j whose bit is computed (phase 0 of period 16j - 1) after the given cycle
  function automatic integer dac_boundary(input integer after);
    integer period;
    period = 15;
    while (period * 400 <= after) period = period + 16;
    return (period + 1) * 400;
  endfunction

  // the test dac at amplitude zero: the second-order loop from zero state gives 1, 0, 0, 1 repeated,
  // one bit per modulator period, each held from phase 0
  task automatic test_dac();
    integer v1;
    integer v2;
    integer start;
    integer periods;
    logic   expected;
    dac_allowed = 1'b1;
    write_check("DAC_CTRL", RegDacCtrl, 32'h1);
    start = dac_boundary(access_cycle);
    while (cycle < start) begin
      if (test_dac_o !== 1'b0) fail("test_dac_o high before the dac starts");
      sample_point();
    end
    v1 = 0;
    v2 = 0;
    for (periods = 0; periods < 4; periods++) begin
      expected = v2 >= 0;
      v1 = v1 - (expected ? 1 : -1);
      v2 = v2 + v1 - (expected ? 1 : -1);
      repeat (400) begin
        if (test_dac_o !== expected)
          fail($sformatf(
               "test_dac_o %b in dac period %0d, expected %b", test_dac_o, periods, expected));
        sample_point();
      end
    end
    read_check("TEST_STATUS", 12'h214, 32'h8);
    write_check("DAC_CTRL", RegDacCtrl, 32'h0);
    start = dac_boundary(access_cycle);
    while (cycle < start) sample_point();
    dac_allowed = 1'b0;
    repeat (400) sample_point();
    read_check("TEST_STATUS", 12'h214, 32'h0);
  endtask

  // outputs in reset
  task automatic reset_outputs();
    if ({pready, pslverr, tvalid, tlast, irq_o, mod_clk_a_o, mod_clk_b_o, test_dac_o} !== '0 ||
        mod_rst_o !== '0 || prdata !== '0)
      fail($sformatf(
           "in reset: pready %b pslverr %b tvalid %b tlast %b irq_o %b prdata %h mod_clk %b%b mod_rst_o %b test_dac_o %b",
           pready,
           pslverr,
           tvalid,
           tlast,
           irq_o,
           prdata,
           mod_clk_a_o,
           mod_clk_b_o,
           mod_rst_o,
           test_dac_o
           ));
  endtask

  initial begin
    $display("gate: btm_dfe netlist, NumChannels %0d NumModulators %0d MaxTaps %0d", NumChannels,
             NumModulators, MaxTaps);

    // a few cycles from power-up with rst_n high, then reset
    repeat (4) @(negedge clk);
    #1.0;
    $display(
        "gate: before reset mod_clk_a_o %b mod_clk_b_o %b mod_rst_o %b tvalid %b tlast %b pready %b pslverr %b irq_o %b test_dac_o %b",
        mod_clk_a_o, mod_clk_b_o, mod_rst_o, tvalid, tlast, pready, pslverr, irq_o, test_dac_o);
    @(negedge clk);
    rst_n = 1'b0;
    cycles_since_assert = 0;
    repeat (8) sample_point();
    reset_outputs();
    release_reset();

    // the first transfer starts in the first cycle out of reset
    @(negedge clk);
    cycle_check();
    reset_values();
    cycle_check();
    unmapped();
    writable();
    cycle_check();
    coefficients();
    reset_pulse();
    cycle_check();

    // the dac waits for period 16 after reset, so its pattern is checked only on request
    if ($test$plusargs("dac")) begin
      test_dac();
      cycle_check();
    end

    // a second reset brings back the reset values
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) sample_point();
    reset_outputs();
    release_reset();
    @(negedge clk);
    cycle_check();
    written_after_reset();
    cycle_check();

    finish_test();
  end

endmodule
