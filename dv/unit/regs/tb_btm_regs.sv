module tb_btm_regs;
  import btm_pkg::*;

  parameter int unsigned NumChannels = 4;
  parameter int unsigned NumModulators = 2;
  parameter int unsigned MaxTaps = 256;

  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam logic [1:0] TargetNone = 2'd3;

  // status bits
  localparam int unsigned StatusArmed = 0;
  localparam int unsigned StatusTransition = 1;
  localparam int unsigned StatusValid = 2;
  localparam int unsigned StatusProtected = 5;
  localparam int unsigned StatusPrototypeProtected = 7;
  localparam int unsigned StatusGroupDelayInit = 8;
  localparam int unsigned StatusReasons = 16;

  // apply refusal reasons as in STATUS 20:16
  localparam logic [4:0] ReasonNotWhole = 5'b00001;
  localparam logic [4:0] ReasonRate = 5'b00010;
  localparam logic [4:0] ReasonBank = 5'b00100;
  localparam logic [4:0] ReasonTransition = 5'b01000;
  localparam logic [4:0] ReasonLate = 5'b10000;

  logic clk = 1'b0;
  logic rst_ni;

  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  logic [63:0] cycle;
  logic pulse_valid;
  pulse_t pulse;
  logic pulse_ptp;
  logic glitch;
  logic missed;
  logic holdover;
  logic tracking;
  logic holdover_enter;
  logic [31:0] window;
  logic [7:0] miss_limit;
  logic next_label_valid;
  logic [31:0] next_label;
  cfg_t cfg;
  cfg_t cfg_gen[2];
  logic epoch;
  bank_cfg_t bank_cfg[2];
  capture_cfg_t capture_cfg;
  inst_cfg_t inst_cfg;
  pair_cfg_t pair_cfg;
  btm_pair_pkg::lms_cfg_t lms_cfg;
  logic pair_read_en;
  logic [6:0] pair_read_channel;
  logic [1:0] pair_read_select;
  logic reset_pulse_valid;
  logic [7:0] reset_pulse_stream;
  logic coef_write_valid;
  coef_write_t coef_write;
  logic instability;
  logic [7:0] instability_stream;
  logic pair_fallback;
  logic gap;
  logic record;
  logic framer_generation;
  logic [OverrunCount-1:0] overrun;
  logic group_delay_rd_en;
  logic [6:0] group_delay_rd_channel;
  logic group_delay_rd_generation;
  logic [23:0] group_delay_rd_data;
  servo_status_t servo_status;
  logic step;
  logic lock_lost;
  logic [31:0] local_start;
  logic local_run;
  servo_cfg_t servo_cfg;

  // PTP side: the outputs as seen, and a stand-in for btm_ptp that tests may drive (a clock at
  // zero, an empty capture FIFO, the nominal addend, no pulse)
  logic time_source;
  logic [PulsePeriodW-1:0] shadow_pulse_period;
  logic ptp_set_valid;
  btm_ptp_pkg::ptp_set_t ptp_set_time;
  logic ptp_step_valid;
  logic [31:0] ptp_step_value;
  logic ptp_addend_valid;
  logic [31:0] ptp_addend_value;
  logic ptp_sync_valid;
  logic ptp_sync_value;
  logic [1:0] ptp_event_enable;
  logic ptp_latch;
  logic ptp_pop;
  btm_ptp_pkg::ptp_time_t ptp_time = '0;
  btm_ptp_pkg::ptp_capture_t ptp_capture = '0;
  logic [4:0] ptp_capture_count = '0;
  logic ptp_captured = 1'b0;
  logic [1:0] ptp_lost = '0;
  logic [2:0] ptp_pending = '0;
  logic [31:0] ptp_addend_active = 32'h7100_0000;
  logic ptp_synchronized = 1'b0;
  logic ptp_applied = 1'b0;
  btm_ptp_pkg::ptp_pulse_t ptp_pulse = '0;

  always #1.2207 clk = ~clk;

  btm_regs #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators),
      .MaxTaps      (MaxTaps)
  ) u_dut (
      .clk                        (clk),
      .rst_ni                     (rst_ni),
      .paddr_i                    (paddr),
      .psel_i                     (psel),
      .penable_i                  (penable),
      .pwrite_i                   (pwrite),
      .pwdata_i                   (pwdata),
      .pstrb_i                    (pstrb),
      .pprot_i                    (pprot),
      .pready_o                   (pready),
      .prdata_o                   (prdata),
      .pslverr_o                  (pslverr),
      .irq_o                      (irq),
      .cycle_i                    (cycle),
      .pulse_valid_i              (pulse_valid),
      .pulse_i                    (pulse),
      .pulse_ptp_i                (pulse_ptp),
      .glitch_i                   (glitch),
      .missed_i                   (missed),
      .holdover_i                 (holdover),
      .tracking_i                 (tracking),
      .holdover_enter_i           (holdover_enter),
      .servo_status_i             (servo_status),
      .step_i                     (step),
      .lock_lost_i                (lock_lost),
      .local_start_i              (local_start),
      .local_run_i                (local_run),
      .local_generation_i         (cfg.generation),
      .window_o                   (window),
      .miss_limit_o               (miss_limit),
      .next_label_valid_o         (next_label_valid),
      .next_label_o               (next_label),
      .servo_cfg_o                (servo_cfg),
      .cfg_o                      (cfg),
      .cfg_gen_o                  (cfg_gen),
      .epoch_o                    (epoch),
      .bank_cfg_o                 (bank_cfg),
      .capture_cfg_o              (capture_cfg),
      .inst_cfg_o                 (inst_cfg),
      .pair_cfg_o                 (pair_cfg),
      .lms_cfg_o                  (lms_cfg),
      .pair_read_en_o             (pair_read_en),
      .pair_read_channel_o        (pair_read_channel),
      .pair_read_select_o         (pair_read_select),
      .pair_read_data_i           ({22'h2a_5a5a, pair_read_select, 1'b0, pair_read_channel}),
      .reset_pulse_valid_o        (reset_pulse_valid),
      .reset_pulse_stream_o       (reset_pulse_stream),
      .coef_write_valid_o         (coef_write_valid),
      .coef_write_o               (coef_write),
      .instability_i              (instability),
      .instability_stream_i       (instability_stream),
      .pair_fallback_i            (pair_fallback),
      .gap_i                      (gap),
      .record_i                   (record),
      .framer_generation_i        (framer_generation),
      .overrun_i                  (overrun),
      .group_delay_rd_en_i        (group_delay_rd_en),
      .group_delay_rd_channel_i   (group_delay_rd_channel),
      .group_delay_rd_generation_i(group_delay_rd_generation),
      .group_delay_rd_data_o      (group_delay_rd_data),
      // the test unit's window is answered by a stub that refuses every access
      .test_req_o                 (),
      .test_addr_o                (),
      .test_write_o               (),
      .test_wdata_o               (),
      .test_strb_o                (),
      .test_rdata_i               ('0),
      .test_error_i               (1'b1),
      .time_source_o              (time_source),
      .shadow_pulse_period_o      (shadow_pulse_period),
      .ptp_set_valid_o            (ptp_set_valid),
      .ptp_set_time_o             (ptp_set_time),
      .ptp_step_valid_o           (ptp_step_valid),
      .ptp_step_o                 (ptp_step_value),
      .ptp_addend_valid_o         (ptp_addend_valid),
      .ptp_addend_o               (ptp_addend_value),
      .ptp_sync_valid_o           (ptp_sync_valid),
      .ptp_sync_o                 (ptp_sync_value),
      .ptp_event_enable_o         (ptp_event_enable),
      .ptp_latch_o                (ptp_latch),
      .ptp_pop_o                  (ptp_pop),
      .ptp_time_i                 (ptp_time),
      .ptp_capture_i              (ptp_capture),
      .ptp_capture_count_i        (ptp_capture_count),
      .ptp_captured_i             (ptp_captured),
      .ptp_lost_i                 (ptp_lost),
      .ptp_pending_i              (ptp_pending),
      .ptp_addend_i               (ptp_addend_active),
      .ptp_synchronized_i         (ptp_synchronized),
      .ptp_applied_i              (ptp_applied),
      .ptp_pulse_i                (ptp_pulse)
  );

  int errors = 0;
  int cycles = 0;
  int watchdog_cycles = 100_000;
  string test_name;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycles, message);
    end
  endtask

  // free-running inputs and the watchdog
  logic [63:0] cycle_load_value;
  bit cycle_load = 1'b0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    cycle  <= cycle_load ? cycle_load_value : cycle + 64'd1;
    if (cycles > watchdog_cycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // The time base registers TIME_SOURCE and then each pulse, so a pulse carries the source of two
  // cycles before. A test may force the source of its pulses.
  logic [1:0] source_delay = '0;
  bit source_forced = 1'b0;
  logic source_force_value = 1'b0;

  always @(posedge clk) begin
    if (!rst_ni) source_delay <= '0;
    else source_delay <= {source_delay[0], time_source};
  end

  assign pulse_ptp = source_forced ? source_force_value : source_delay[1];

  always @(negedge clk) begin
    if (!rst_ni) begin
      check(!pready && !pslverr && prdata == '0 && !irq, "APB or irq active in reset");
      check(!next_label_valid && !reset_pulse_valid && !coef_write_valid && !epoch,
            "strobe in reset");
    end
  end

  // APB master

  bit abort_on_reset = 1'b0;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                     output int waits, output bit aborted);
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? data : $urandom;
    pstrb   = write ? strb : 4'd0;
    pprot   = 3'($urandom);
    waits   = 0;
    aborted = 1'b0;
    rdata   = '0;
    error   = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      if (!rst_ni) begin
        aborted = 1'b1;
        break;
      end
      if (pready) begin
        rdata = prdata;
        error = pslverr;
        break;
      end
      waits++;
      @(negedge clk);
    end
    // a reset before the completing edge abandons the transfer
    if (!aborted) begin
      @(posedge clk);
      aborted = !rst_ni;
      @(negedge clk);
    end
    if (aborted) begin
      psel    = 1'b0;
      penable = 1'b0;
      check(abort_on_reset, "transfer abandoned unexpectedly");
    end else begin
      psel    = 1'b0;
      penable = 1'b0;
      paddr   = 12'($urandom);
      pwrite  = 1'($urandom);
      pwdata  = $urandom;
      pstrb   = 4'($urandom);
    end
  endtask

  task automatic write_status(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output bit error);
    logic [31:0] rdata;
    int waits;
    bit aborted;
    apb(1'b1, addr, data, strb, rdata, error, waits, aborted);
    check(rdata == '0, $sformatf("write to %03h returned data %08h", addr, rdata));
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hf);
    bit error;
    write_status(addr, data, strb, error);
    check(!error, $sformatf("write %08h to %03h got PSLVERR", data, addr));
  endtask

  task automatic wr_refused(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hf);
    bit error;
    write_status(addr, data, strb, error);
    check(error, $sformatf("write %08h to %03h should get PSLVERR", data, addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    int waits;
    bit aborted;
    apb(1'b0, addr, '0, '0, data, error, waits, aborted);
    check(!error, $sformatf("read of %03h got PSLVERR", addr));
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] expected,
                           input string what = "");
    logic [31:0] data;
    rd(addr, data);
    check(data == expected, $sformatf(
          "read %03h %s: %08h, expected %08h", addr, what, data, expected));
  endtask

  task automatic idle(input int count);
    repeat (count) @(negedge clk);
  endtask

  // time base, data path and engine side

  task automatic send_pulse(input logic [31:0] label, input bit predicted = 1'b0);
    pulse_valid     = 1'b1;
    pulse.label     = label;
    pulse.timestamp = cycle;
    pulse.predicted = predicted;
    @(negedge clk);
    pulse_valid = 1'b0;
  endtask

  // the framer starts a record of the active generation
  task automatic framer_follow();
    framer_generation = cfg.generation;
    record            = 1'b1;
    @(negedge clk);
    record = 1'b0;
  endtask

  // a write whose access phase meets one cycle of a pulse
  task automatic wr_with_pulse(input logic [11:0] addr, input logic [31:0] data,
                               input logic [31:0] label, input bit expect_error = 1'b0);
    bit error;
    fork
      write_status(addr, data, 4'hf, error);
      begin
        @(negedge clk);
        send_pulse(label);
      end
    join
    check(error == expect_error, $sformatf("write to %03h with pulse: PSLVERR %0d", addr, error));
  endtask

  // one cycle of the input behind an interrupt source, overrun input unit for INTERNAL_ERROR
  task automatic raise_source(input int unsigned source, input int unsigned unit = 0);
    case (source)
      IrqPulse: begin
        pulse_valid     = 1'b1;
        pulse.label     = 32'h66;
        pulse.timestamp = cycle;
        pulse.predicted = 1'b0;
      end
      IrqGlitch: glitch = 1'b1;
      IrqMissedPulse: missed = 1'b1;
      IrqHoldover: holdover_enter = 1'b1;
      IrqStep: step = 1'b1;
      IrqInstability: instability = 1'b1;
      IrqPairFallback: pair_fallback = 1'b1;
      IrqGap: gap = 1'b1;
      IrqInternalError: overrun[unit] = 1'b1;
      IrqLockLost: lock_lost = 1'b1;
      default: $fatal(1, "interrupt %0d has no input", source);
    endcase
    @(negedge clk);
    pulse_valid    = 1'b0;
    glitch         = 1'b0;
    missed         = 1'b0;
    holdover_enter = 1'b0;
    step           = 1'b0;
    instability    = 1'b0;
    pair_fallback  = 1'b0;
    gap            = 1'b0;
    overrun        = '0;
    lock_lost      = 1'b0;
  endtask

  // one cycle of every counted event, with a pulse past the armed label that refuses the apply
  task automatic count_every(input logic [31:0] label, input bit arm = 1'b1);
    if (arm) begin
      wr(RegApplyLabel, label - 32'd1);
      wr(RegCtrl, 32'h1);
    end
    glitch          = 1'b1;
    missed          = 1'b1;
    instability     = 1'b1;
    gap             = 1'b1;
    record          = 1'b1;
    pulse_valid     = 1'b1;
    pulse.label     = label;
    pulse.timestamp = cycle;
    pulse.predicted = 1'b0;
    @(negedge clk);
    glitch      = 1'b0;
    missed      = 1'b0;
    instability = 1'b0;
    gap         = 1'b0;
    record      = 1'b0;
    pulse_valid = 1'b0;
  endtask

  task automatic expect_counts(input logic [31:0] saturating, input logic [31:0] records,
                               input string what);
    rd_expect(RegGlitchCount, saturating, {"GLITCH_COUNT ", what});
    rd_expect(RegMissedCount, saturating, {"MISSED_COUNT ", what});
    rd_expect(RegInstabilityCount, saturating, {"INSTABILITY_COUNT ", what});
    rd_expect(RegGapCount, saturating, {"GAP_COUNT ", what});
    rd_expect(RegConfigErrorCount, saturating, {"CONFIG_ERROR_COUNT ", what});
    rd_expect(RegRecordCount, records, {"RECORD_COUNT ", what});
  endtask

  // monitors

  typedef struct packed {
    logic [1:0]  target;
    logic [12:0] addr;
    logic [23:0] data;
  } coef_seen_t;

  coef_seen_t coef_seen[$];
  int next_label_strobes = 0;
  int reset_pulse_strobes = 0;
  int epochs = 0;
  int pulse_cycle = -10;
  logic [31:0] pulse_label_seen;
  logic [31:0] pulse_epoch_label;
  int apply_pulses = 0;

  // the apply logic takes only pulses of the source in force, and generator pulses stamped no
  // earlier than the strobe of the latest set
  logic [63:0] set_strobe_cycle = '0;
  logic pulse_for_apply;
  assign pulse_for_apply = pulse_valid && pulse_ptp == time_source &&
      !(pulse_ptp && ptp_pulse.timestamp < set_strobe_cycle);

  // in PTP mode an apply that changes the period takes the pulse's label in the new numbering
  always @(negedge clk) begin
    if (pulse_valid) begin
      pulse_epoch_label = (time_source && shadow_pulse_period != cfg.pulse_period_ms) ?
          ptp_pulse.grid_label : pulse.label;
    end
  end

  // an apply takes effect at the edge that ends its pulse cycle
  always @(posedge clk) begin
    if (rst_ni) begin
      if (epoch) begin
        check(pulse_cycle == cycles - 1 && cfg.epoch_label == pulse_label_seen, $sformatf(
              "epoch_o not in the cycle after its pulse, or label %08h, expected %08h",
              cfg.epoch_label,
              pulse_label_seen
              ));
      end
      if (pulse_for_apply) begin
        pulse_cycle = cycles;
        pulse_label_seen = pulse_epoch_label;
      end
    end
  end

  // A pulse in the strobe cycle of a set cannot meet an armed apply, because the set is refused
  // while armed. The unit's internal apply strobe is counted so that tests can see such a pulse.
  always @(posedge clk) begin
    if (rst_ni && u_dut.apply_pulse) apply_pulses++;
  end

  always @(negedge clk) begin
    if (rst_ni) begin
      if (coef_write_valid) coef_seen.push_back(coef_write);
      if (next_label_valid) next_label_strobes++;
      if (reset_pulse_valid) reset_pulse_strobes++;
      if (epoch) epochs++;
    end
  end

  // independent models

  // CRC-32 as in zlib, bytes of each word least significant first
  function automatic logic [31:0] crc32(input logic [31:0] words[$]);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    foreach (words[i]) begin
      for (int b = 0; b < 4; b++) begin
        crc = crc ^ {24'd0, words[i][8*b+:8]};
        for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hedb8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  typedef struct {
    bit          mapped;
    bit          read_only;
    bit          stored;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_info_t;

  function automatic reg_info_t info(input logic [11:0] addr);
    reg_info_t r;
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    r = '{mapped: 1'b1, read_only: 1'b0, stored: 1'b1, mask: 32'hffff_ffff, reset: '0};
    if (word >= RegGroupDelayBase && word < RegGroupDelayBase + 12'(4 * NumChannels)) begin
      r.mask = 32'h00ff_ffff;
      return r;
    end
    // servo settings: gains are shift in 21:16 and mantissa in 15:0
    case (word)
      RegGainTrackPhase: return '{1, 0, 1, 32'h3f_ffff, (19 << 16) | 37749};
      RegGainTrackFreq: return '{1, 0, 1, 32'h3f_ffff, (38 << 16) | 41232};
      RegGainTrackDrift: return '{1, 0, 1, 32'h3f_ffff, (43 << 16) | 35184};
      RegGainAcqPhase: return '{1, 0, 1, 32'h3f_ffff, (18 << 16) | 52429};
      RegGainAcqFreq: return '{1, 0, 1, 32'h3f_ffff, (35 << 16) | 42950};
      RegGainAcqDrift: return '{1, 0, 1, 32'h3f_ffff, (39 << 16) | 34360};
      RegSettleLimit: return '{1, 0, 1, 32'hffff_ffff, 263_882_791};
      RegSettleCount: return '{1, 0, 1, 32'hff, 32};
      RegStepThreshold: return '{1, 0, 1, 32'hffff_ffff, 671_089};
      RegSlewRate: return '{1, 0, 1, 32'hffff_ffff, 7_036_874};
      RegSlewLimit: return '{1, 0, 1, 32'h3f_ffff, 3_518_437};
      RegBiasLimit: return '{1, 0, 1, 32'hffff_ffff, 13_194_140};
      RegLockCount: return '{1, 0, 1, 32'hffff, 256};
      RegLocalStart, RegPhaseError, RegFreqError, RegDrift, RegSlewRemaining:
      return '{1, 1, 0, 0, 0};
      default: ;
    endcase
    case (word)
      RegId: r = '{1, 1, 0, 0, 32'h4254_4d01};
      RegBuild: r = '{1, 1, 0, 0, (MaxTaps << 16) | (NumModulators << 8) | NumChannels};
      RegCtrl: r = '{1, 0, 0, 0, 0};
      RegApplyLabel: r = '{1, 0, 1, 32'hffff_ffff, 0};
      RegShRun: r = '{1, 0, 1, 32'h1, 0};
      RegShRate: r = '{1, 0, 1, 32'h7, 0};
      RegShBank: r = '{1, 0, 1, 32'h1, 0};
      RegShPhase: r = '{1, 0, 1, 32'h1ff, 200};
      RegShPulsePeriod: r = '{1, 0, 1, 32'h3ff, 1000};
      RegActive0: r = '{1, 1, 0, 0, 1000 << 16};
      RegActive1: r = '{1, 1, 0, 0, 200};
      RegStatus: r = '{1, 1, 0, 0, 0};
      RegIrqStatus: r = '{1, 0, 0, 0, 0};
      RegIrqEnable: r = '{1, 0, 1, 32'hffff, 0};
      RegErrorInfo: r = '{1, 0, 0, 0, 0};
      RegCycleLo: r = '{1, 1, 0, 0, 0};
      RegCycleHi: r = '{1, 1, 0, 0, 0};
      RegTimestampLo: r = '{1, 1, 0, 0, 0};
      RegTimestampHi: r = '{1, 1, 0, 0, 0};
      RegLastLabel: r = '{1, 1, 0, 0, 0};
      RegNextLabel: r = '{1, 0, 1, 32'hffff_ffff, 0};
      RegWindow: r = '{1, 0, 1, 32'hffff_ffff, 40960};
      RegMissLimit: r = '{1, 0, 1, 32'hff, 3};
      RegGlitchCount: r = '{1, 1, 0, 0, 0};
      RegMissedCount: r = '{1, 1, 0, 0, 0};
      RegTimeStatus: r = '{1, 1, 0, 0, 0};
      RegCapture: r = '{1, 0, 1, 32'h01ff_01ff, (100 << 16) | 100};
      RegInstRunLimit: r = '{1, 0, 1, 32'hffff, 64};
      RegInstDensityWindow: r = '{1, 0, 1, 32'hff, 16};
      RegInstDensityLimits: r = '{1, 0, 1, 32'h0fff_0fff, (244 << 16) | 12};
      RegResetWidth: r = '{1, 0, 1, 32'hffff, 100};
      RegBlanking: r = '{1, 0, 1, 32'hffff, 64};
      RegResetCtrl: r = '{1, 0, 1, 32'h1, 0};
      RegResetPulse: r = '{1, 0, 0, 0, 0};
      RegInstabilityCount: r = '{1, 1, 0, 0, 0};
      RegInstabilityLast: r = '{1, 1, 0, 0, 0};
      RegPairCrossfade: r = '{1, 0, 1, 32'hffff, 64};
      RegPairDisagreeLimit: r = '{1, 0, 1, 32'hff_ffff, 32'h8_0000};
      RegPairDisagreeTime: r = '{1, 0, 1, 32'hffff, 256};
      RegPairLmsStep: r = '{1, 0, 1, 32'hffff, 32'h6686};
      RegPairLmsEnergy: r = '{1, 0, 1, 32'h7fff_ffff, 2048};
      RegPairLmsSlope: r = '{1, 0, 1, 32'h7fff_ffff, 256};
      RegPairLmsUpdateLimit: r = '{1, 0, 1, 32'h7fff_ffff, 8192};
      RegPairLmsResidualLimit: r = '{1, 0, 1, 32'h7fff_ffff, 16384};
      RegPairLmsCount: r = '{1, 0, 1, 32'hffff, 1024};
      RegPairRead: r = '{1, 0, 0, 0, 0};
      RegPairReadData: r = '{1, 1, 0, 0, 0};
      RegBank0Cfg: r = '{1, 0, 1, 32'h1_01ff, 64};
      RegBank0Delay: r = '{1, 0, 1, 32'hff_ffff, 0};
      RegBank1Cfg: r = '{1, 0, 1, 32'h1_01ff, 64};
      RegBank1Delay: r = '{1, 0, 1, 32'hff_ffff, 0};
      RegCoefSelect: r = '{1, 0, 0, 0, 3};
      RegCoefData: r = '{1, 0, 0, 0, 0};
      RegCoefAddr: r = '{1, 1, 0, 0, 0};
      RegCoefCrc: r = '{1, 0, 1, 32'hffff_ffff, 0};
      RegCoefCheck: r = '{1, 0, 0, 0, 0};
      RegCoefCrcActual: r = '{1, 1, 0, 0, 0};
      RegGapCount: r = '{1, 1, 0, 0, 0};
      RegConfigErrorCount: r = '{1, 1, 0, 0, 0};
      RegRecordCount: r = '{1, 1, 0, 0, 0};
      RegCounterClear: r = '{1, 0, 0, 0, 0};
      // PTP group; registers that strobe the clock or change the mode are left to directed tests
      RegPtpTimeNs, RegPtpTimeSecLo, RegPtpTimeSecHi, RegPtpTimeFrac: r = '{1, 1, 0, 0, 0};
      RegPtpSetNs: r = '{1, 0, 1, 32'hffff_ffff, 0};
      RegPtpSetSecLo: r = '{1, 0, 1, 32'hffff_ffff, 0};
      RegPtpSetSecHi: r = '{1, 0, 1, 32'hffff, 0};
      RegPtpCommand: r = '{1, 0, 0, 0, 0};
      RegPtpStep: r = '{1, 0, 0, 0, 0};
      RegPtpAddend: r = '{1, 0, 0, 0, 32'h7100_0000};
      RegPtpSync: r = '{1, 0, 0, 0, 0};
      RegPtpStatus: r = '{1, 1, 0, 0, 0};
      RegPtpAddendActive: r = '{1, 1, 0, 0, 32'h7100_0000};
      RegPtpEventEnable: r = '{1, 0, 1, 32'h3, 0};
      RegPtpCaptureInfo, RegPtpCaptureFrac, RegPtpCaptureNs, RegPtpCaptureSecLo,
      RegPtpCaptureSecHi, RegPtpLost0, RegPtpLost1:
      r = '{1, 1, 0, 0, 0};
      RegTimeSource: r = '{1, 0, 0, 0, 0};
      default: r = '{0, 0, 0, 0, 0};
    endcase
    return r;
  endfunction

  // refusal rules of the stored registers that need no other state (RUN clear)
  function automatic bit refused_value(input logic [11:0] word, input logic [31:0] value,
                                       input logic [3:0] strb);
    case (word)
      RegShPhase: return value[8:0] > 399;
      RegShPulsePeriod: return value[9:0] == 0 || value[9:0] > 1000;
      RegCapture: return value[8:0] > 399 || value[24:16] > 399;
      RegInstDensityWindow: return value[7:0] == 0;
      RegBank0Cfg, RegBank1Cfg: return value[0] || value[8:0] < 64 || value[8:0] > MaxTaps;
      RegSlewLimit: return value[21:0] > 3_518_437;
      RegWindow: return value > 131_071;
      RegPtpSetNs: return value > 999_999_999;
      default: begin
        if (word >= RegGroupDelayBase) return strb[2:0] != 3'b111 || value[23:0] > 24'h07_ffff;
        return 1'b0;
      end
    endcase
  endfunction

  logic [31:0] model[logic [11:0]];

  task automatic model_reset();
    model.delete();
    for (int a = 0; a < 4096; a += 4) begin
      reg_info_t r;
      r = info(12'(a));
      if (r.mapped && r.stored) model[12'(a)] = r.reset;
    end
  endtask

  // reset

  task automatic apply_reset();
    #0.4 rst_ni = 1'b0;
    psel              = 1'b0;
    penable           = 1'b0;
    pulse_valid       = 1'b0;
    glitch            = 1'b0;
    missed            = 1'b0;
    holdover_enter    = 1'b0;
    instability       = 1'b0;
    pair_fallback     = 1'b0;
    gap               = 1'b0;
    record            = 1'b0;
    overrun           = '0;
    gd_manual_en      = 1'b0;
    framer_generation = 1'b0;
    step              = 1'b0;
    lock_lost         = 1'b0;
    local_run         = 1'b0;
    ptp_captured      = 1'b0;
    ptp_lost          = '0;
    ptp_applied       = 1'b0;
    ptp_pending       = '0;
    ptp_synchronized  = 1'b0;
    ptp_addend_active = btm_ptp_pkg::PtpAddendNominal;
    ptp_pulse         = '0;
    source_forced     = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      gd_shadow[c]   = '0;
      gd_active[c]   = '0;
      gd_previous[c] = '0;
    end
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
  endtask

  task automatic wait_group_delay_init();
    logic [31:0] status;
    do rd(RegStatus, status); while (status[StatusGroupDelayInit]);
  endtask

  // every word address: mapped registers return their reset value, others PSLVERR and zero
  task automatic check_reset_values();
    logic [31:0] data;
    bit error;
    int waits;
    bit aborted;
    logic [63:0] setup_count;
    logic [31:0] cycle_high;

    // CYCLE_HI reads zero until a CYCLE_LO read latches the count of its setup cycle
    rd_expect(RegCycleHi, 0, "CYCLE_HI reset value");
    cycle_high = '0;

    for (int a = 0; a < 4096; a += 4) begin
      reg_info_t r;
      logic [11:0] addr;
      addr = 12'(a) | 12'($urandom_range(0, 3));
      r = info(12'(a));
      setup_count = cycle;
      apb(1'b0, addr, '0, '0, data, error, waits, aborted);
      if (!r.mapped) begin
        check(error && data == '0, $sformatf("unmapped read %03h: err %0d data %08h", a, error, data
              ));
      end else if (12'(a) == RegCycleLo) begin
        check(!error && data == setup_count[31:0], $sformatf(
              "CYCLE_LO %08h, count of the setup cycle %016h", data, setup_count));
        cycle_high = setup_count[63:32];
      end else if (12'(a) == RegCycleHi) begin
        check(!error && data == cycle_high, $sformatf(
              "CYCLE_HI %08h, expected %08h from the CYCLE_LO read", data, cycle_high));
      end else begin
        check(!error && data == r.reset, $sformatf(
              "reset value of %03h: %08h, expected %08h", a, data, r.reset));
      end
    end
    check(
        cfg == cfg_gen[0] && cfg.run == 1'b0 && cfg.phase_offset == 200 &&
          cfg.pulse_period_ms == 1000 && cfg.generation == 1'b0,
        "cfg_o after reset");
    check(cfg_gen[1].generation == 1'b1 && cfg_gen[1].run == 1'b0, "cfg_gen_o[1] after reset");
    check(window == 40960 && miss_limit == 3, "time base settings after reset");
    check(
        capture_cfg.capture_a == 100 && capture_cfg.capture_b == 100 && inst_cfg.run_limit == 64 && inst_cfg.density_window == 16 &&
          inst_cfg.density_low == 12 && inst_cfg.density_high == 244 &&
          inst_cfg.reset_width == 100 && inst_cfg.blanking == 64 && !inst_cfg.auto_reset,
        "modulator settings after reset");
    check(
        pair_cfg.crossfade_length == 64 && pair_cfg.disagree_limit == 24'h08_0000 &&
          pair_cfg.disagree_time == 256,
        "pair settings after reset");
    for (int b = 0; b < 2; b++) begin
      check(bank_cfg[b].mode == ModeLinear && bank_cfg[b].length == 64 && bank_cfg[b].delay == 0,
            "bank settings after reset");
    end
    check(!irq, "irq after reset");
  endtask

  // coefficient loading

  function automatic int unsigned bank_words(input bit minimum, input int unsigned length);
    return minimum ? length : length / 2;
  endfunction

  task automatic load(input logic [1:0] target, input logic [31:0] words[$], input bit good,
                      input bit expect_valid);
    logic [31:0] status;
    logic [31:0] irq_before;
    logic [31:0] crc;
    int first;
    crc = crc32(words);
    rd(RegIrqStatus, irq_before);
    wr(RegIrqStatus, 32'hfff);
    wr(RegCoefSelect, 32'(target));
    rd_expect(RegCoefAddr, 0, "after select");
    rd_expect(RegCoefCrcActual, 0, "after select");
    first = coef_seen.size();
    foreach (words[i]) wr(RegCoefData, words[i]);
    idle(1);
    check(coef_seen.size() == first + words.size(), "coefficient writes seen");
    for (int i = 0; i < words.size() && first + i < coef_seen.size(); i++) begin
      check(coef_seen[first+i] == {target, 13'(i), words[i][23:0]}, $sformatf(
            "coefficient write %0d: %h", i, coef_seen[first+i]));
    end
    rd_expect(RegCoefAddr, words.size(), "after load");
    rd_expect(RegCoefCrcActual, crc, "running CRC");
    wr(RegCoefCrc, good ? crc : crc ^ 32'h0000_0100);
    wr(RegCoefCheck, 32'h1);
    rd(RegStatus, status);
    check(status[StatusValid+target] == expect_valid, $sformatf(
          "target %0d valid %0d after check", target, status[StatusValid+target]));
    rd(RegIrqStatus, status);
    check(status[IrqCrcError] == !expect_valid, "CRC_ERROR interrupt after check");
  endtask

  function automatic void random_words(ref logic [31:0] words[$], input int unsigned count);
    words.delete();
    for (int i = 0; i < count; i++) words.push_back($urandom);
  endfunction

  task automatic load_bank(input bit bank, input bit minimum, input int unsigned length);
    logic [31:0] words[$];
    wr(bank ? RegBank1Cfg : RegBank0Cfg, {15'd0, minimum, 7'd0, 9'(length)});
    random_words(words, bank_words(minimum, length));
    load({1'b0, bank}, words, 1'b1, 1'b1);
  endtask

  // configuration model

  cfg_t expected_cfg;
  cfg_t expected_gen [2];

  task automatic model_cfg_reset();
    expected_cfg = cfg_t'{
        run: 1'b0,
        rate: '0,
        bank: 1'b0,
        phase_offset: 9'd200,
        pulse_period_ms: 10'd1000,
        epoch_label: '0,
        generation: 1'b0
    };
    expected_gen[0] = expected_cfg;
    expected_gen[1] = expected_cfg;
    expected_gen[1].generation = 1'b1;
  endtask

  task automatic model_apply(input logic run, input logic [2:0] rate, input logic bank,
                             input logic [8:0] phase, input logic [9:0] period,
                             input logic [31:0] label);
    expected_cfg = cfg_t'{
        run: run,
        rate: rate,
        bank: bank,
        phase_offset: phase,
        pulse_period_ms: period,
        epoch_label: label,
        generation: ~expected_cfg.generation
    };
    expected_gen[expected_cfg.generation] = expected_cfg;
  endtask

  task automatic check_cfg(input string what);
    check(cfg == expected_cfg, $sformatf("%s: cfg_o %p expected %p", what, cfg, expected_cfg));
    check(cfg_gen[0] == expected_gen[0] && cfg_gen[1] == expected_gen[1], $sformatf(
          "%s: cfg_gen_o", what));
    rd_expect(RegActive0, {
              6'd0,
              expected_cfg.pulse_period_ms,
              3'd0,
              expected_cfg.generation,
              3'd0,
              expected_cfg.bank,
              1'b0,
              expected_cfg.rate,
              3'd0,
              expected_cfg.run
              }, what);
    rd_expect(RegActive1, 32'(expected_cfg.phase_offset), what);
  endtask

  task automatic write_shadow(input logic run, input logic [2:0] rate, input logic bank,
                              input logic [8:0] phase, input logic [9:0] period);
    wr(RegShRun, 32'(run));
    wr(RegShRate, 32'(rate));
    wr(RegShBank, 32'(bank));
    wr(RegShPhase, 32'(phase));
    wr(RegShPulsePeriod, 32'(period));
  endtask

  // arm for a label, send pulses up to it, and check the outcome
  task automatic apply_at(input logic [31:0] label, input bit expect_done,
                          input logic [4:0] expect_reasons = '0);
    logic [31:0] status;
    logic [31:0] errors_before;
    int epochs_before;
    rd(RegConfigErrorCount, errors_before);
    wr(RegIrqStatus, 32'hfff);
    wr(RegApplyLabel, label);
    wr(RegCtrl, 32'h1);
    rd_expect(RegCtrl, 32'h1, "armed");
    epochs_before = epochs;
    send_pulse(label - 2);
    idle(2);
    send_pulse(label - 1);
    idle(2);
    check(epochs == epochs_before, "apply before its label");
    send_pulse(label, 1'($urandom));
    idle(2);
    check(epochs == epochs_before + int'(expect_done), $sformatf(
          "apply at %0d: %0d epochs", label, epochs - epochs_before));
    rd(RegIrqStatus, status);
    check(status[IrqApplyDone] == expect_done && status[IrqConfigError] == !expect_done, $sformatf(
          "apply interrupts %03h", status));
    rd(RegStatus, status);
    check(!status[StatusArmed], "arm cleared by the apply");
    check(status[StatusReasons+:5] == expect_reasons, $sformatf(
          "refusal reasons %05b, expected %05b", status[StatusReasons+:5], expect_reasons));
    rd_expect(RegConfigErrorCount, errors_before + 32'(!expect_done), "refused applies");
  endtask

  // group delay engine port model

  logic [23:0] gd_shadow[NumChannels];
  logic [23:0] gd_active[NumChannels];
  logic [23:0] gd_previous[NumChannels];
  logic [23:0] gd_expected_s1;
  logic [23:0] gd_expected_s2;
  logic gd_valid_s1 = 1'b0;
  logic gd_valid_s2 = 1'b0;
  bit gd_random_reads = 1'b0;
  int gd_engine_reads = 0;

  int gd_other_reads = 0;
  int gd_other_differs = 0;

  // the apply is seen through epoch_o, high in the first cycle of the new configuration; a read
  // of the other generation returns the value active before the last apply, or the active value
  // once the channel has been written since
  always @(posedge clk) begin
    if (!rst_ni) begin
      gd_valid_s1 <= 1'b0;
      gd_valid_s2 <= 1'b0;
    end else begin
      if (epoch) begin
        gd_previous = gd_active;
        gd_active   = gd_shadow;
      end
      if (gd_valid_s2) begin
        check(group_delay_rd_data == gd_expected_s2, $sformatf(
              "group delay engine read %06h, expected %06h", group_delay_rd_data, gd_expected_s2));
        gd_engine_reads++;
      end
      gd_valid_s2 = gd_valid_s1;
      gd_expected_s2 = gd_expected_s1;
      gd_valid_s1 = group_delay_rd_en;
      if (group_delay_rd_generation == cfg.generation) begin
        gd_expected_s1 = gd_active[group_delay_rd_channel];
      end else begin
        gd_expected_s1 = gd_previous[group_delay_rd_channel];
        if (group_delay_rd_en) begin
          gd_other_reads++;
          if (gd_previous[group_delay_rd_channel] != gd_active[group_delay_rd_channel]) begin
            gd_other_differs++;
          end
        end
      end
      if (psel && penable && pready && pwrite && !pslverr &&
          paddr >= RegGroupDelayBase && paddr < RegGroupDelayBase + 12'(4 * NumChannels)) begin
        gd_shadow[paddr[8:2]]   = pwdata[23:0];
        gd_previous[paddr[8:2]] = gd_active[paddr[8:2]];
      end
    end
  end

  logic gd_manual_en = 1'b0;
  logic [6:0] gd_manual_channel = '0;
  logic gd_manual_generation = 1'b0;
  logic gd_random_en = 1'b0;
  logic [6:0] gd_random_channel = '0;
  logic gd_random_generation = 1'b0;

  always @(posedge clk) begin
    gd_random_en         <= 1'($urandom);
    gd_random_channel    <= 7'($urandom_range(0, NumChannels - 1));
    gd_random_generation <= 1'($urandom);
  end

  assign group_delay_rd_en = gd_random_reads ? gd_random_en : gd_manual_en;
  assign group_delay_rd_channel = gd_random_reads ? gd_random_channel : gd_manual_channel;
  assign group_delay_rd_generation = gd_random_reads ? gd_random_generation : gd_manual_generation;

  task automatic gd_write(input int unsigned channel, input logic [23:0] value);
    wr(RegGroupDelayBase + 12'(4 * channel), {8'($urandom), value});
    gd_shadow[channel] = value;
  endtask

  // tests

  // reset values of every address, then an access in the first cycle after reset
  task automatic test_reset_values();
    logic [31:0] data;
    wait_group_delay_init();
    check_reset_values();
    apply_reset();
    rd_expect(RegId, BlockId, "first cycle after reset");
    apply_reset();
    wr(RegWindow, 32'h0001_5678);
    rd_expect(RegWindow, 32'h0001_5678, "write in the first cycle after reset");
    check(window == 32'h0001_5678, "window_o");
    apply_reset();
    rd(RegStatus, data);
    check(data[StatusGroupDelayInit], "group delay clear sweep after reset");
    rd_expect(RegGroupDelayBase, 0, "group delay read waits for the sweep");
    rd(RegStatus, data);
    check(!data[StatusGroupDelayInit], "group delay sweep done");
  endtask

  // random traffic on the stored registers against the model, with strobes, back-to-back and
  // idle gaps, waits on the group delay RAM, and reads of read-only and unmapped addresses
  task automatic test_apb_random();
    logic [11:0] stored_addrs[$];
    logic [31:0] data;
    bit error;
    int waits;
    bit aborted;
    int max_waits = 0;
    int back_to_back = 0;
    int strobe_zero = 0;
    int refused = 0;
    model_reset();
    foreach (model[a]) stored_addrs.push_back(a);
    wait_group_delay_init();
    gd_random_reads = 1'b1;
    repeat (6000) begin
      logic [11:0] addr;
      logic [31:0] value;
      logic [3:0] strb;
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 80) addr = stored_addrs[$urandom_range(0, stored_addrs.size()-1)];
      else addr = 12'($urandom_range(0, 1023) * 4);
      addr = addr | 12'($urandom_range(0, 3));
      if ($urandom_range(0, 1) == 0) begin
        reg_info_t r;
        logic [31:0] merged;
        logic [31:0] mask;
        logic [11:0] word;
        word = {addr[11:2], 2'b00};
        r = info(word);
        // writes with side effects are left to the directed tests
        if (r.mapped && !r.read_only && !r.stored) continue;
        value = $urandom;
        // keep half of the group delays and slew limits in range, so both outcomes are frequent
        if ((word >= RegGroupDelayBase || word == RegSlewLimit) && $urandom_range(0, 1) == 0) begin
          value = value & 32'hff07_ffff & ((word == RegSlewLimit) ? 32'hffdf_ffff : 32'hffff_ffff);
        end
        strb = ($urandom_range(0, 3) == 0) ? 4'hf : 4'($urandom);
        if (strb == 0) strobe_zero++;
        apb(1'b1, addr, value, strb, data, error, waits, aborted);
        if (!r.mapped || r.read_only) begin
          check(error, $sformatf("write to %03h should fail", word));
        end else if (strb == 0) begin
          check(!error, "write with no strobes");
        end else begin
          mask   = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
          merged = ((model[word] & ~mask) | (value & mask)) & r.mask;
          if (refused_value(word, merged, strb)) begin
            check(error, $sformatf("write %08h/%h to %03h should be refused", value, strb, word));
            refused++;
          end else begin
            check(!error, $sformatf("write %08h/%h to %03h refused", value, strb, word));
            model[word] = (word >= RegGroupDelayBase) ? (value & r.mask) : merged;
          end
        end
      end else begin
        reg_info_t r;
        logic [11:0] word;
        word = {addr[11:2], 2'b00};
        r = info(word);
        apb(1'b0, addr, '0, '0, data, error, waits, aborted);
        if (waits > max_waits) max_waits = waits;
        if (!r.mapped) check(error && data == 0, $sformatf("unmapped read %03h", word));
        else check(!error, $sformatf("read %03h got PSLVERR", word));
        if (r.mapped && r.stored) begin
          check(data == model[word], $sformatf(
                "read %03h: %08h, model %08h", word, data, model[word]));
        end
      end
      if ($urandom_range(0, 2) == 0) idle($urandom_range(1, 3));
      else back_to_back++;
    end
    gd_random_reads = 1'b0;
    gd_manual_en = 1'b0;
    check(window == model[RegWindow] && miss_limit == model[RegMissLimit][7:0],
          "time base outputs");
    check(
        capture_cfg.capture_a == model[RegCapture][8:0] &&
          capture_cfg.capture_b == model[RegCapture][24:16],
        "capture_cfg_o");
    check(
        inst_cfg.run_limit == model[RegInstRunLimit][15:0] &&
          inst_cfg.density_window == model[RegInstDensityWindow][7:0] &&
          inst_cfg.density_low == model[RegInstDensityLimits][11:0] &&
          inst_cfg.density_high == model[RegInstDensityLimits][27:16] &&
          inst_cfg.reset_width == model[RegResetWidth][15:0] &&
          inst_cfg.blanking == model[RegBlanking][15:0] &&
          inst_cfg.auto_reset == model[RegResetCtrl][0],
        "inst_cfg_o");
    check(
        pair_cfg.crossfade_length == model[RegPairCrossfade][15:0] &&
          pair_cfg.disagree_limit == model[RegPairDisagreeLimit][23:0] &&
          pair_cfg.disagree_time == model[RegPairDisagreeTime][15:0],
        "pair_cfg_o");
    check(
        lms_cfg.mu_gain == model[RegPairLmsStep][3:0] &&
          lms_cfg.mu_delay == model[RegPairLmsStep][7:4] &&
          lms_cfg.energy_shift == model[RegPairLmsStep][11:8] &&
          lms_cfg.metric_shift == model[RegPairLmsStep][15:12] &&
          lms_cfg.energy_threshold == model[RegPairLmsEnergy][30:0] &&
          lms_cfg.slope_threshold == model[RegPairLmsSlope][30:0] &&
          lms_cfg.update_limit == model[RegPairLmsUpdateLimit][30:0] &&
          lms_cfg.residual_limit == model[RegPairLmsResidualLimit][30:0] &&
          lms_cfg.converge_count == model[RegPairLmsCount][15:0],
        "lms_cfg_o");
    for (int b = 0; b < 2; b++) begin
      logic [31:0] bank_word;
      logic [31:0] delay_word;
      bank_word  = model[b?RegBank1Cfg : RegBank0Cfg];
      delay_word = model[b?RegBank1Delay : RegBank0Delay];
      check(
          bank_cfg[b].length == bank_word[8:0] && bank_cfg[b].mode == fir_mode_e'(bank_word[16]) &&
            bank_cfg[b].delay == delay_word[23:0],
          "bank_cfg_o");
    end
    check(next_label == model[RegNextLabel], "next_label_o");
    $display("random APB: %0d back-to-back, %0d without strobes, %0d refused, longest wait %0d",
             back_to_back, strobe_zero, refused, max_waits);
    check(back_to_back > 1000 && strobe_zero > 50 && refused > 50, "random traffic coverage");
  endtask

  // back-to-back transfers, waits, strobes and strobed side effects
  task automatic test_apb_protocol();
    logic [31:0] data;
    bit error;
    int waits;
    bit aborted;
    int strobes_before;
    wait_group_delay_init();

    // back-to-back write then read, a write without wait states and a read with one
    apb(1'b1, RegWindow, 32'h0001_f00d, 4'hf, data, error, waits, aborted);
    check(waits == 0 && !error, "write without wait");
    apb(1'b0, RegWindow, '0, '0, data, error, waits, aborted);
    check(waits == 1 && data == 32'h0001_f00d, $sformatf("back-to-back read: %0d waits", waits));
    apb(1'b0, RegGroupDelayBase + 12'(4 * NumChannels), '0, '0, data, error, waits, aborted);
    check(waits == 1 && error && data == 0, $sformatf("unmapped read: %0d waits", waits));

    // strobes merge bytes, none leaves the register
    wr(RegWindow, 32'h1100_2222, 4'b0101);
    rd_expect(RegWindow, 32'h0000_f022, "byte strobes");
    wr(RegWindow, 32'h0, 4'b0000);
    rd_expect(RegWindow, 32'h0000_f022, "no strobes");
    strobes_before = next_label_strobes;
    wr(RegNextLabel, 32'h0000_0077, 4'b0000);
    idle(2);
    check(next_label_strobes == strobes_before, "NEXT_LABEL without strobes");
    wr(RegNextLabel, 32'h0000_0077, 4'b0001);
    idle(2);
    check(next_label_strobes == strobes_before + 1 && next_label == 32'h77, "NEXT_LABEL strobe");
    strobes_before = reset_pulse_strobes;
    wr(RegResetPulse, 32'h0000_0300, 4'b0010);
    idle(2);
    check(reset_pulse_strobes == strobes_before, "RESET_PULSE needs byte lane 0");
    wr(RegResetPulse, 32'(NumStreams - 1));
    idle(2);
    check(reset_pulse_strobes == strobes_before + 1 && reset_pulse_stream == 8'(NumStreams - 1),
          "RESET_PULSE strobe");
    rd_expect(RegResetPulse, 0, "write-only reads zero");

    // a group delay read waits for the address register and the RAM latency, and longer while
    // the engine reads the half that holds the host's entry
    gd_write(1, 24'h00_abcd);
    apb(1'b0, RegGroupDelayBase + 12'd4, '0, '0, data, error, waits, aborted);
    check(waits == 2 && data == 32'h00_abcd, $sformatf("group delay read: %0d waits", waits));
    gd_write(2, 24'h00_0042);
    wr(RegApplyLabel, 32'd10);
    wr(RegCtrl, 32'h1);
    send_pulse(32'd10);
    gd_write(0, 24'h00_0001);
    gd_manual_generation = cfg.generation;
    fork
      apb(1'b0, RegGroupDelayBase + 12'd8, '0, '0, data, error, waits, aborted);
      begin
        gd_manual_en = 1'b1;
        gd_manual_channel = 7'd3;
        idle(5);
        gd_manual_en = 1'b0;
      end
    join
    check(waits == 2 && data == 32'h00_0042, $sformatf("engine on the other half: %0d waits", waits
          ));
    fork
      apb(1'b0, RegGroupDelayBase + 12'd8, '0, '0, data, error, waits, aborted);
      begin
        gd_manual_en = 1'b1;
        gd_manual_channel = 7'd2;
        idle(5);
        gd_manual_en = 1'b0;
      end
    join
    check(waits == 6 && data == 32'h00_0042, $sformatf("blocked group delay read: %0d waits", waits
          ));
    fork
      apb(1'b0, RegGroupDelayBase, '0, '0, data, error, waits, aborted);
      begin
        gd_manual_en = 1'b1;
        gd_manual_channel = 7'd1;
        idle(5);
        gd_manual_en = 1'b0;
      end
    join
    check(waits == 6 && data == 32'h00_0001, $sformatf("shadow half read by the engine: %0d", waits
          ));
    idle(3);
  endtask

  // every refused write, and that it had no effect
  task automatic test_pslverr();
    logic [31:0] data;
    logic [31:0] words[$];
    wait_group_delay_init();

    // unmapped and read-only
    wr_refused(12'h02c, 32'h1);
    wr_refused(12'h0fc, 32'h1);
    wr_refused(12'h3fc, 32'h1);
    wr_refused(RegGroupDelayBase + 12'(4 * NumChannels), 32'h1);
    for (int i = 0; i < 20; i++) begin
      logic [11:0] ro[20];
      ro = '{
          RegId,
          RegBuild,
          RegActive0,
          RegActive1,
          RegStatus,
          RegCycleLo,
          RegCycleHi,
          RegTimestampLo,
          RegTimestampHi,
          RegLastLabel,
          RegGlitchCount,
          RegMissedCount,
          RegTimeStatus,
          RegInstabilityCount,
          RegInstabilityLast,
          RegCoefAddr,
          RegCoefCrcActual,
          RegGapCount,
          RegConfigErrorCount,
          RegRecordCount
      };
      wr_refused(ro[i], 32'hffff_ffff);
      wr_refused(ro[i], 32'hffff_ffff, 4'h0);
    end
    rd_expect(RegId, BlockId, "after refused write");

    // range checks
    wr_refused(RegShPhase, 32'd400);
    wr(RegShPhase, 32'd399);
    rd_expect(RegShPhase, 399, "phase kept");
    wr_refused(RegShPulsePeriod, 32'd0);
    wr_refused(RegShPulsePeriod, 32'd1001);
    wr_refused(RegShPulsePeriod, 32'h400);
    rd_expect(RegShPulsePeriod, 1000, "period kept");
    wr_refused(RegCapture, 32'h0000_0190);
    wr_refused(RegCapture, 32'h0190_0000);
    wr(RegCapture, 32'h018f_018f);
    rd_expect(RegCapture, 32'h018f_018f, "capture kept");
    wr_refused(RegInstDensityWindow, 32'h100);
    rd_expect(RegInstDensityWindow, 16, "density window kept");
    wr_refused(RegResetPulse, 32'(NumStreams));
    wr_refused(RegResetPulse, 32'hff);
    idle(2);
    check(reset_pulse_strobes == 0, "refused reset pulse strobed");
    wr_refused(RegBank0Cfg, 32'd65);
    wr_refused(RegBank0Cfg, 32'd62);
    wr_refused(RegBank1Cfg, 32'(MaxTaps + 2));
    wr(RegBank1Cfg, 32'(MaxTaps) | 32'h1_0000);
    rd_expect(RegBank0Cfg, 64, "bank 0 kept");
    rd_expect(RegBank1Cfg, 32'(MaxTaps) | 32'h1_0000, "bank 1 written");
    wr_refused(RegGroupDelayBase, 32'h00ff_ffff, 4'b0011);
    wr_refused(RegGroupDelayBase, 32'h0008_0000);
    wr_refused(RegGroupDelayBase, 32'h00ff_ffff);
    wr(RegGroupDelayBase, 32'hff07_3456, 4'b0111);
    rd_expect(RegGroupDelayBase, 32'h0007_3456, "group delay");
    wr(RegGroupDelayBase, 32'h0007_ffff);
    rd_expect(RegGroupDelayBase, 32'h0007_ffff, "largest group delay");

    // servo settings
    wr_refused(RegSlewLimit, 32'd3_518_438);
    wr_refused(RegSlewLimit, 32'h003f_ffff);
    wr_refused(RegSlewLimit, 32'h0036_0000, 4'b0100);
    rd_expect(RegSlewLimit, 3_518_437, "slew limit kept");
    wr(RegSlewLimit, 32'hffc0_0000);
    rd_expect(RegSlewLimit, 0, "slew limit above its field");
    wr(RegSlewLimit, 32'd3_518_437);
    check(servo_cfg.slew_limit == 22'd3_518_437, "servo_cfg_o slew limit");

    // coefficient port
    wr_refused(RegCoefData, 32'h1);
    wr_refused(RegCoefCheck, 32'h1);
    wr(RegCoefCheck, 32'h0);
    wr(RegBank0Cfg, 32'd64);
    wr(RegCoefSelect, 32'd0);
    wr_refused(RegCoefData, 32'h1, 4'b0111);
    for (int i = 0; i < 32; i++) wr(RegCoefData, 32'(i));
    wr_refused(RegCoefData, 32'h1);
    rd_expect(RegCoefAddr, 32, "linear bank holds L/2 words");
    wr(RegCoefSelect, 32'd1);
    for (int i = 0; i < MaxTaps; i++) wr(RegCoefData, 32'(i));
    wr_refused(RegCoefData, 32'h1);
    rd_expect(RegCoefAddr, MaxTaps, "minimum phase bank holds L words");
    idle(2);
    check(coef_seen.size() == 32 + MaxTaps, "refused coefficient writes reached the port");
    wr(RegCoefSelect, 32'd2);
    for (int i = 0; i < 8192; i++) wr(RegCoefData, 32'(i));
    wr_refused(RegCoefData, 32'h1);
    rd_expect(RegCoefAddr, 8192, "prototype holds 8,192 words");
    wr(RegCoefSelect, 32'd3);
    wr_refused(RegCoefData, 32'h1);
    rd_expect(RegCoefSelect, 3, "deselected");

    // protection: RUN with bank 0, then CAPTURE, bank 0 and the prototype are refused
    load_bank(1'b0, 1'b0, 64);
    write_shadow(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd100, 1'b1);
    framer_follow();
    idle(2);
    wr_refused(RegCapture, 32'h0);
    wr_refused(RegBank0Cfg, 32'd128);
    wr_refused(RegBank0Delay, 32'd5);
    wr_refused(RegCoefSelect, 32'd0);
    wr_refused(RegCoefSelect, 32'd2);
    wr(RegBank1Delay, 32'd7);
    wr(RegCoefSelect, 32'd1);
    rd_expect(RegBank0Cfg, 64, "protected bank settings kept");
    rd_expect(RegBank0Delay, 0, "protected bank delay kept");

    // a selected target that becomes protected refuses data and checks
    wr(RegCoefSelect, 32'd3);
    write_shadow(1'b0, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd200, 1'b1);
    wr(RegCoefSelect, 32'd2);
    write_shadow(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd300, 1'b1);
    wr_refused(RegCoefData, 32'h1);
    wr_refused(RegCoefCheck, 32'h1);
    rd_expect(RegCoefAddr, 0, "prototype load held");
    idle(2);
  endtask

  task automatic test_coef();
    logic [31:0] words  [$];
    logic [31:0] status;
    // the testbench CRC against known zlib values
    words = '{32'h3433_3231, 32'h3837_3635};
    check(crc32(words) == 32'h9ae0_daaf, "testbench CRC of 12345678");
    words = '{32'h0000_0001, 32'hdead_beef, 32'hffff_ffff, 32'h0080_0000};
    check(crc32(words) == 32'h5412_b0cf, "testbench CRC of four words");
    words.delete();
    check(crc32(words) == 32'h0, "testbench CRC of nothing");
    wait_group_delay_init();

    // linear bank 0, minimum phase bank 1, and a failed check
    wr(RegBank0Cfg, 32'd64);
    random_words(words, 32);
    load(2'd0, words, 1'b1, 1'b1);
    wr(RegBank1Cfg, 32'h1_0000 | 32'(MaxTaps));
    random_words(words, MaxTaps);
    load(2'd1, words, 1'b0, 1'b0);
    load(2'd1, words, 1'b1, 1'b1);

    // a load short of the bank's word count fails its check even with the right CRC
    words.pop_back();
    load(2'd1, words, 1'b1, 1'b0);

    // validity ends at the next select, data write or bank setting
    load(2'd0, '{32'h1, 32'h2, 32'h3}, 1'b1, 1'b0);
    random_words(words, 32);
    load(2'd0, words, 1'b1, 1'b1);
    wr(RegCoefSelect, 32'd0);
    rd(RegStatus, status);
    check(!status[StatusValid], "select invalidates");
    random_words(words, 32);
    load(2'd0, words, 1'b1, 1'b1);
    wr_refused(RegCoefData, 32'h5);
    rd(RegStatus, status);
    check(status[StatusValid], "a coefficient beyond the load is refused and keeps the bank");
    random_words(words, 32);
    load(2'd0, words, 1'b1, 1'b1);
    wr(RegBank0Cfg, 32'd64);
    rd(RegStatus, status);
    check(!status[StatusValid], "bank setting invalidates");
    random_words(words, 32);
    load(2'd0, words, 1'b1, 1'b1);
    wr(RegBank0Delay, 32'd3);
    rd(RegStatus, status);
    check(status[StatusValid], "bank delay keeps the bank valid");

    // resampler prototype
    random_words(words, 8192);
    load(2'd2, words, 1'b1, 1'b1);
    rd(RegStatus, status);
    check(status[StatusValid+:3] == 3'b101, $sformatf("valid bits %03b", status[StatusValid+:3]));

    // COEF_CHECK takes unstrobed bytes as zero, also in its refusal without a target
    wr(RegCoefSelect, 32'd3);
    wr(RegCoefCheck, 32'h1, 4'b1110);
    wr(RegCoefCheck, 32'h1, 4'b0000);
    wr_refused(RegCoefCheck, 32'h1, 4'b0001);

    // a whole load of bank 0 checked only by bit 0 in byte lane 0
    wr(RegBank0Cfg, 32'd64);
    wr(RegCoefSelect, 32'd0);
    random_words(words, 32);
    foreach (words[i]) wr(RegCoefData, words[i]);
    rd_expect(RegCoefData, 0, "write-only reads zero");
    rd_expect(RegCoefAddr, 32, "COEF_DATA read has no effect");
    wr(RegIrqStatus, 32'h1fff);
    wr(RegCoefCrc, crc32(words) ^ 32'h0000_0001);
    wr(RegCoefCheck, 32'h1, 4'b1110);
    wr(RegCoefCheck, 32'h1, 4'b0000);
    wr(RegCoefCheck, 32'hffff_fffe);
    rd(RegIrqStatus, status);
    check(!status[IrqCrcError], "failing CRC checked without bit 0");
    wr(RegCoefCheck, 32'h0000_0001, 4'b0001);
    rd(RegIrqStatus, status);
    check(status[IrqCrcError], "failing CRC checked through byte lane 0");
    rd_expect(RegCoefCheck, 0, "write-only reads zero");
    wr(RegCoefCrc, crc32(words));
    wr(RegCoefCheck, 32'h1, 4'b1110);
    rd(RegStatus, status);
    check(!status[StatusValid], "passing CRC checked without bit 0");
    wr(RegCoefCheck, 32'hffff_ff01, 4'b0001);
    rd(RegStatus, status);
    check(status[StatusValid], "passing CRC checked through byte lane 0");
  endtask

  task automatic test_apply();
    logic [31:0] data;
    logic [31:0] status;
    wait_group_delay_init();
    model_cfg_reset();
    for (int c = 0; c < NumChannels; c++) begin
      gd_shadow[c]   = '0;
      gd_active[c]   = '0;
      gd_previous[c] = '0;
    end
    gd_random_reads = 1'b1;

    // stop-state apply needs no valid bank
    write_shadow(1'b0, 3'd2, 1'b1, 9'd17, 10'd5);
    apply_at(32'd50, 1'b1);
    model_apply(1'b0, 3'd2, 1'b1, 9'd17, 10'd5, 32'd50);
    check_cfg("apply without RUN");

    // each refusal reason, with the old configuration kept
    write_shadow(1'b0, 3'd3, 1'b1, 9'd17, 10'd5);
    apply_at(32'd60, 1'b0, ReasonNotWhole);
    write_shadow(1'b0, 3'd4, 1'b1, 9'd17, 10'd2);
    apply_at(32'd61, 1'b0, ReasonNotWhole);
    write_shadow(1'b0, 3'd5, 1'b1, 9'd17, 10'd64);
    apply_at(32'd62, 1'b0, ReasonRate);
    write_shadow(1'b1, 3'd4, 1'b1, 9'd17, 10'd8);
    apply_at(32'd63, 1'b0, ReasonBank);
    check_cfg("after refusals");
    wr(RegApplyLabel, 32'd70);
    wr(RegCtrl, 32'h1);
    send_pulse(32'd71);
    idle(2);
    rd(RegStatus, status);
    check(status[StatusReasons+:5] == ReasonLate && !status[StatusArmed], "late pulse refuses");
    rd_expect(RegConfigErrorCount, 5, "refused applies counted");
    wr(RegApplyLabel, 32'h0000_0010);
    wr(RegCtrl, 32'h1);
    send_pulse(32'hffff_fff0);
    idle(2);
    rd(RegStatus, status);
    check(status[StatusArmed], "a label before APPLY_LABEL waits");
    wr(RegCtrl, 32'h2);
    rd_expect(RegCtrl, 0, "cancel");
    send_pulse(32'h0000_0010);
    idle(2);
    check_cfg("after cancel");

    // CTRL takes unstrobed bytes as zero, and CANCEL wins over ARM in one write
    wr(RegIrqStatus, 32'h1fff);
    wr(RegApplyLabel, 32'd75);
    wr(RegCtrl, 32'h1, 4'b1110);
    rd_expect(RegCtrl, 0, "APPLY_ARM without byte lane 0");
    wr(RegCtrl, 32'h1, 4'b0000);
    rd_expect(RegCtrl, 0, "APPLY_ARM without strobes");
    wr(RegCtrl, 32'h3);
    rd_expect(RegCtrl, 0, "APPLY_CANCEL with APPLY_ARM");
    send_pulse(32'd75);
    idle(2);
    rd(RegIrqStatus, status);
    check(status[IrqApplyDone+:2] == 2'b00, "a pulse without an arm neither applies nor refuses");
    rd(RegStatus, status);
    check(status[StatusReasons+:5] == ReasonLate, "reasons kept without an apply outcome");
    rd_expect(RegConfigErrorCount, 5, "nothing refused without an arm");
    check_cfg("pulse without an arm");
    wr(RegCtrl, 32'hffff_ff01, 4'b0001);
    rd_expect(RegCtrl, 1, "APPLY_ARM in byte lane 0");
    wr(RegCtrl, 32'h2, 4'b0000);
    rd_expect(RegCtrl, 1, "APPLY_CANCEL without strobes");
    wr(RegCtrl, 32'hffff_ff02, 4'b0001);
    rd_expect(RegCtrl, 0, "APPLY_CANCEL in byte lane 0");

    // a refused apply sets every reason it fails
    write_shadow(1'b1, 3'd3, 1'b0, 9'd17, 10'd5);
    apply_at(32'd76, 1'b0, ReasonNotWhole | ReasonBank);
    write_shadow(1'b1, 3'd6, 1'b1, 9'd17, 10'd16);
    apply_at(32'd77, 1'b0, ReasonRate | ReasonBank);
    write_shadow(1'b0, 3'd7, 1'b0, 9'd17, 10'd1);
    apply_at(32'd78, 1'b0, ReasonNotWhole | ReasonRate);
    check_cfg("after refusals for several reasons");

    // start with bank 0, then the transition refuses another apply
    load_bank(1'b0, 1'b0, 64);
    load_bank(1'b1, 1'b1, MaxTaps);
    gd_write(0, 24'h01_0000);
    gd_write(NumChannels - 1, 24'h02_0000);
    write_shadow(1'b1, 3'd1, 1'b0, 9'd100, 10'd10);
    apply_at(32'd80, 1'b1);
    model_apply(1'b1, 3'd1, 1'b0, 9'd100, 10'd10, 32'd80);
    check_cfg("start");
    // the framer still shows generation 0 from before the stop, which is the new generation,
    // so the transition waits for a record; bank 1 belongs to the previous generation
    check(framer_generation == cfg.generation, "start lands on the framer's old generation");
    rd(RegStatus, status);
    check(status[StatusTransition] && status[StatusProtected+:3] == 3'b111, $sformatf(
          "start transition, status %08h", status));
    write_shadow(1'b1, 3'd5, 1'b1, 9'd100, 10'd5);
    apply_at(32'd85, 1'b0, ReasonNotWhole | ReasonRate | ReasonTransition);
    write_shadow(1'b1, 3'd0, 1'b1, 9'd100, 10'd10);
    apply_at(32'd90, 1'b0, ReasonTransition);
    framer_follow();
    idle(2);
    rd(RegStatus, status);
    check(!status[StatusTransition] && status[StatusProtected+:3] == 3'b101,
          "transition over: bank 0 and prototype protected");

    // change to bank 1: both banks protected until the framer follows
    gd_write(0, 24'h03_0000);
    apply_at(32'd100, 1'b1);
    model_apply(1'b1, 3'd0, 1'b1, 9'd100, 10'd10, 32'd100);
    check_cfg("bank change");
    rd(RegStatus, status);
    check(status[StatusTransition] && status[StatusProtected+:3] == 3'b111, $sformatf(
          "bank change transition, status %08h", status));
    wr_refused(RegCoefSelect, 32'd0);
    wr_refused(RegCoefSelect, 32'd1);
    wr_refused(RegBank0Cfg, 32'd64);
    wr_refused(RegBank1Delay, 32'd1);
    framer_follow();
    idle(2);
    rd(RegStatus, status);
    check(status[StatusProtected+:3] == 3'b110, "bank 0 free after the transition");
    wr(RegBank0Delay, 32'd9);
    wr_refused(RegBank1Delay, 32'd1);

    // a write to a shadow register in the cycle of the apply is part of it
    wr(RegApplyLabel, 32'd110);
    wr(RegCtrl, 32'h1);
    wr_with_pulse(RegShPhase, 32'd333, 32'd110);
    idle(2);
    model_apply(1'b1, 3'd0, 1'b1, 9'd333, 10'd10, 32'd110);
    check_cfg("shadow write with the apply");
    framer_follow();

    // a write in the cycle after the pulse waits for the next apply
    wr(RegApplyLabel, 32'd120);
    wr(RegCtrl, 32'h1);
    fork
      send_pulse(32'd120);
      wr(RegShPhase, 32'd44);
    join
    idle(2);
    model_apply(1'b1, 3'd0, 1'b1, 9'd333, 10'd10, 32'd120);
    check_cfg("shadow write after the apply");
    rd_expect(RegShPhase, 44, "shadow keeps the late write");
    framer_follow();

    // APPLY_ARM in the cycle of the matching pulse arms in time
    wr(RegApplyLabel, 32'd130);
    wr_with_pulse(RegCtrl, 32'h1, 32'd130);
    idle(2);
    model_apply(1'b1, 3'd0, 1'b1, 9'd44, 10'd10, 32'd130);
    check_cfg("arm with the pulse");
    framer_follow();

    // APPLY_CANCEL in the cycle of the matching pulse wins
    wr(RegIrqStatus, 32'hfff);
    wr(RegApplyLabel, 32'd140);
    wr(RegCtrl, 32'h1);
    wr_with_pulse(RegCtrl, 32'h2, 32'd140);
    idle(2);
    check_cfg("cancel with the pulse");
    rd(RegIrqStatus, status);
    check(status[IrqApplyDone+:2] == 2'b00, "cancel with the pulse neither applies nor refuses");

    // a group delay write with the apply is part of it
    wr(RegApplyLabel, 32'd150);
    wr(RegCtrl, 32'h1);
    gd_shadow[1] = 24'h04_4444;
    wr_with_pulse(RegGroupDelayBase + 12'd4, 32'h0004_4444, 32'd150);
    idle(2);
    model_apply(1'b1, 3'd0, 1'b1, 9'd44, 10'd10, 32'd150);
    check_cfg("group delay write with the apply");
    for (int c = 0; c < NumChannels; c++) begin
      rd_expect(RegGroupDelayBase + 12'(4 * c), 32'(gd_shadow[c]), "group delay shadow");
    end
    framer_follow();

    // a coefficient load of the bank being applied makes the apply refuse it
    wr(RegShBank, 32'd0);
    wr(RegApplyLabel, 32'd160);
    wr(RegCtrl, 32'h1);
    wr_with_pulse(RegCoefSelect, 32'd0, 32'd160);
    idle(2);
    rd(RegStatus, status);
    check(status[StatusReasons+:5] == ReasonBank, "select with the apply invalidates first");
    check_cfg("select with the apply");

    // a check that passes in the cycle of the apply validates first
    begin
      logic [31:0] words[$];
      random_words(words, 32);
      foreach (words[i]) wr(RegCoefData, words[i]);
      wr(RegCoefCrc, crc32(words));
      wr(RegApplyLabel, 32'd170);
      wr(RegCtrl, 32'h1);
      wr_with_pulse(RegCoefCheck, 32'h1, 32'd170);
      idle(2);
      model_apply(1'b1, 3'd0, 1'b0, 9'd44, 10'd10, 32'd170);
      check_cfg("check with the apply");
    end

    // stop: nothing protected
    framer_follow();
    write_shadow(1'b0, 3'd0, 1'b0, 9'd44, 10'd10);
    apply_at(32'd180, 1'b1);
    model_apply(1'b0, 3'd0, 1'b0, 9'd44, 10'd10, 32'd180);
    check_cfg("stop");
    rd(RegStatus, status);
    check(status[StatusProtected+:3] == 3'b000 && !status[StatusTransition], "stopped");
    gd_random_reads = 1'b0;
    gd_manual_en = 1'b0;
    idle(4);
    check(gd_engine_reads > 200, $sformatf("engine reads checked: %0d", gd_engine_reads));
  endtask

  // one interrupt source alone, then a clear of its bit that meets a new event
  task automatic check_source(input int unsigned source, input int unsigned unit = 0);
    logic [31:0] irq_bit;
    logic [31:0] error_bit;
    string name;
    irq_bit   = 32'd1 << source;
    error_bit = (source == IrqInternalError) ? 32'd1 << unit : 32'd0;
    name      = $sformatf("interrupt %0d (unit %0d)", source, unit);

    // its bit in the cycle after the event, the line one cycle later
    wr(RegIrqEnable, irq_bit);
    raise_source(source, unit);
    check(!irq, {name, ": irq_o before its status bit"});
    idle(1);
    check(irq, {name, ": irq_o"});
    rd_expect(RegIrqStatus, irq_bit, name);
    rd_expect(RegErrorInfo, error_bit, name);

    // every other source enabled
    wr(RegIrqEnable, 32'h1fff & ~irq_bit);
    idle(1);
    check(!irq, {name, ": irq_o with the source masked"});

    // write one to clear in the cycle of a new event
    fork
      wr(RegIrqStatus, irq_bit);
      begin
        idle(1);
        #0.1 check(psel && penable && pready, {name, ": event outside the access cycle"});
        raise_source(source, unit);
      end
    join
    rd_expect(RegIrqStatus, irq_bit, {name, " kept through its clear"});
    if (error_bit != 0) begin
      fork
        wr(RegErrorInfo, error_bit);
        begin
          idle(1);
          #0.1 check(psel && penable && pready, {name, ": event outside the access cycle"});
          raise_source(source, unit);
        end
      join
      rd_expect(RegErrorInfo, error_bit, {name, " kept through the ERROR_INFO clear"});
    end

    wr(RegIrqStatus, irq_bit);
    wr(RegErrorInfo, error_bit);
    rd_expect(RegIrqStatus, 0, {name, " cleared"});
    rd_expect(RegErrorInfo, 0, {name, " cleared"});
  endtask

  task automatic test_irq();
    logic [31:0] data;
    logic [31:0] status;
    int unsigned event_sources[9];
    event_sources = '{
        IrqPulse,
        IrqGlitch,
        IrqMissedPulse,
        IrqHoldover,
        IrqStep,
        IrqInstability,
        IrqPairFallback,
        IrqGap,
        IrqLockLost
    };
    wait_group_delay_init();
    wr(RegIrqEnable, 32'h1fff);

    // every source sets its bit and the line follows
    glitch = 1'b1;
    idle(1);
    glitch = 1'b0;
    idle(1);
    check(irq, "irq_o one cycle after the status bit");
    fork
      begin
        missed             = 1'b1;
        holdover_enter     = 1'b1;
        instability        = 1'b1;
        instability_stream = 8'(NumStreams - 1);
        pair_fallback      = 1'b1;
        gap                = 1'b1;
        record             = 1'b1;
        step               = 1'b1;
        lock_lost          = 1'b1;
        overrun            = 9'b1_0000_0001;
        idle(1);
        step           = 1'b0;
        lock_lost      = 1'b0;
        missed         = 1'b0;
        holdover_enter = 1'b0;
        instability    = 1'b0;
        pair_fallback  = 1'b0;
        gap            = 1'b0;
        record         = 1'b0;
        overrun        = '0;
      end
      send_pulse(32'h55);
    join
    rd_expect(RegIrqStatus, 32'h0000_1ff1, "every source");
    rd_expect(RegErrorInfo, 32'h0000_0101, "sticky overrun bits");
    rd_expect(RegInstabilityLast, NumStreams - 1, "instability stream");
    rd_expect(RegLastLabel, 32'h55, "last label");
    rd_expect(RegGlitchCount, 1, "glitches");
    rd_expect(RegMissedCount, 1, "missed");
    rd_expect(RegInstabilityCount, 1, "instabilities");
    rd_expect(RegGapCount, 1, "gaps");
    rd_expect(RegRecordCount, 1, "records");

    // write one to clear, with a new event in the same cycle keeping its bit
    wr(RegIrqStatus, 32'h0000_0001, 4'b0010);
    rd_expect(RegIrqStatus, 32'h0000_1ff1, "clear needs its byte strobe");
    wr(RegErrorInfo, 32'h1);
    rd_expect(RegErrorInfo, 32'h0000_0100, "overrun bit cleared");
    wr(RegErrorInfo, 32'h100, 4'b0001);
    rd_expect(RegErrorInfo, 32'h0000_0100, "bit 8 needs byte lane 1");
    wr(RegErrorInfo, 32'h100);
    rd_expect(RegErrorInfo, 32'h0, "bit 8 cleared");
    wr(RegIrqStatus, 32'h1080);
    rd_expect(RegIrqStatus, 32'h0000_0f71, "STEP and LOCK_LOST cleared");

    // each new source alone, with the line
    wr(RegIrqStatus, 32'h1fff);
    wr(RegIrqEnable, 32'h1000);
    step = 1'b1;
    idle(1);
    step = 1'b0;
    idle(2);
    check(!irq, "STEP masked");
    rd_expect(RegIrqStatus, 32'h0000_0080, "STEP alone");
    lock_lost = 1'b1;
    idle(1);
    lock_lost = 1'b0;
    idle(1);
    check(irq, "LOCK_LOST raises the line");
    rd_expect(RegIrqStatus, 32'h0000_1080, "LOCK_LOST alone");
    wr(RegIrqEnable, 32'h1fff);
    fork
      wr(RegIrqStatus, 32'h1fff);
      begin
        idle(1);
        glitch = 1'b1;
        idle(1);
        glitch = 1'b0;
      end
    join
    rd_expect(RegIrqStatus, 32'h0000_0010, "event kept through the clear");
    fork
      wr(RegIrqStatus, 32'h1fff);
      begin
        idle(1);
        lock_lost = 1'b1;
        idle(1);
        lock_lost = 1'b0;
      end
    join
    rd_expect(RegIrqStatus, 32'h0000_1000, "LOCK_LOST kept through the clear");
    wr(RegIrqStatus, 32'h1fff);
    idle(1);
    check(!irq, "irq_o after clear");

    // enable masks the line, not the status
    wr(RegIrqEnable, 32'h0);
    fork
      send_pulse(32'h56);
    join
    idle(2);
    check(!irq, "masked source");
    rd_expect(RegIrqStatus, 32'h1, "status set while masked");
    wr(RegIrqEnable, 32'h1);
    idle(1);
    check(irq, "enable raises the line");
    wr(RegIrqStatus, 32'h1);

    // every source alone
    foreach (event_sources[i]) check_source(event_sources[i]);
    for (int unit = 0; unit < OverrunCount; unit++) check_source(IrqInternalError, unit);
    wr(RegIrqEnable, 32'h1fff);

    // counter clear with an event in the same cycle counts the event
    fork
      wr(RegCounterClear, 32'h1);
      begin
        idle(1);
        gap = 1'b1;
        idle(1);
        gap = 1'b0;
      end
    join
    rd_expect(RegGapCount, 1, "event with the clear");
    rd_expect(RegGlitchCount, 0, "cleared");
    rd_expect(RegRecordCount, 0, "cleared");
    wr(RegCounterClear, 32'h0);

    // every count: bit 0 alone clears all six, and unstrobed bytes are taken as zero
    wr(RegCounterClear, 32'h1);
    rd_expect(RegCounterClear, 0, "write-only reads zero");
    expect_counts(0, 0, "after a clear");
    repeat (2) count_every(32'd200);
    expect_counts(2, 2, "after two events");
    wr(RegCounterClear, 32'hffff_fffe);
    wr(RegCounterClear, 32'h1, 4'b1110);
    wr(RegCounterClear, 32'h1, 4'b0000);
    expect_counts(2, 2, "after writes without bit 0");
    wr(RegCounterClear, 32'hffff_ff01, 4'b0001);
    expect_counts(0, 0, "after a clear in byte lane 0");

    // an event of every count in the clear's access cycle
    repeat (2) count_every(32'd210);
    wr(RegApplyLabel, 32'd219);
    wr(RegCtrl, 32'h1);
    fork
      wr(RegCounterClear, 32'h1);
      begin
        idle(1);
        #0.1 check(psel && penable && pready, "counted events outside the access cycle");
        count_every(32'd220, 1'b0);
      end
    join
    expect_counts(1, 1, "with an event in the clear's cycle");

    // saturation and the wrap of RECORD_COUNT, from values set up through the hierarchy
    u_dut.u_events.u_glitch.count_q = 32'hffff_fffe;
    u_dut.u_events.u_missed.count_q = 32'hffff_fffe;
    u_dut.u_events.u_instability.count_q = 32'hffff_fffe;
    u_dut.u_events.u_gap.count_q = 32'hffff_fffe;
    u_dut.u_events.u_config_error.count_q = 32'hffff_fffe;
    u_dut.u_events.u_record.count_q = 32'hffff_fffe;
    repeat (3) count_every(32'd230);
    expect_counts(32'hffff_ffff, 1, "saturated");
    wr(RegCounterClear, 32'h1);
    expect_counts(0, 0, "cleared from saturation");

    // timestamp, and cycle counter reads across a carry into the high half
    cycle_load_value = 64'h0000_0007_ffff_ffe8;
    cycle_load = 1'b1;
    idle(1);
    cycle_load = 1'b0;
    idle(1);
    send_pulse(32'h99);
    rd_expect(RegTimestampLo, pulse.timestamp[31:0], "timestamp low");
    rd_expect(RegTimestampHi, pulse.timestamp[63:32], "timestamp high");
    repeat (12) begin
      logic [63:0] cycle_before;
      logic [63:0] cycle_after;
      logic [31:0] high;
      cycle_before = cycle;
      rd(RegCycleLo, data);
      cycle_after = cycle;
      rd(RegCycleHi, high);
      check({high, data} >= cycle_before && {high, data} <= cycle_after, $sformatf(
            "cycle %08h_%08h outside %h..%h", high, data, cycle_before, cycle_after));
    end
    check(cycle[63:32] == 32'h8, "cycle reads crossed the carry");

    // time base and status inputs
    tracking = 1'b1;
    holdover = 1'b1;
    rd_expect(RegTimeStatus, 32'h3, "time status");
    servo_status.mode   = ServoHoldover;
    servo_status.locked = 1'b1;
    rd_expect(RegTimeStatus, 32'h37, "time status with the servo");
    servo_status = '0;
    framer_generation = 1'b1;
    rd(RegStatus, status);
    check(status[9], "framer generation in STATUS");
    framer_generation = 1'b0;
    tracking = 1'b0;
    holdover = 1'b0;
  endtask

  // reset asserted in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_traffic();
    logic [31:0] data;
    logic [31:0] words[$];
    bit error;
    int waits;
    bit aborted;
    wait_group_delay_init();
    model_cfg_reset();
    abort_on_reset = 1'b1;

    // during a register write's access phase
    wr(RegWindow, 32'h1);
    fork
      apb(1'b1, RegMissLimit, 32'h9, 4'hf, data, error, waits, aborted);
      begin
        @(negedge clk);
        apply_reset();
      end
    join
    check(aborted, "write abandoned by reset");
    check_reset_values();

    // during a waited group delay read, with the engine on the same half
    wr(RegGroupDelayBase, 32'h0002_0000);
    fork
      apb(1'b0, RegGroupDelayBase + 12'd4, '0, '0, data, error, waits, aborted);
      begin
        gd_manual_en = 1'b1;
        gd_manual_channel = 7'd0;
        idle(3);
        apply_reset();
      end
    join
    check(aborted, "group delay read abandoned by reset");
    rd_expect(RegId, BlockId, "first cycle after reset");
    wait_group_delay_init();
    check_reset_values();

    // in the middle of a coefficient load and an armed apply
    load_bank(1'b0, 1'b0, 64);
    write_shadow(1'b1, 3'd0, 1'b0, 9'd12, 10'd4);
    apply_at(32'd5, 1'b1);
    wr(RegCoefSelect, 32'd1);
    wr(RegCoefData, 32'h7);
    wr(RegApplyLabel, 32'd9);
    wr(RegCtrl, 32'h1);
    fork
      apb(1'b1, RegCoefData, 32'h8, 4'hf, data, error, waits, aborted);
      begin
        @(negedge clk);
        #0.7;
        apply_reset();
      end
    join
    rd_expect(RegCoefAddr, 0, "first cycle after reset");
    rd_expect(RegCoefSelect, 3, "target after reset");
    check_cfg("configuration after reset");
    wait_group_delay_init();
    check_reset_values();
    send_pulse(32'd9);
    idle(2);
    check(epochs == 1, "apply disarmed by reset");
    abort_on_reset = 1'b0;
  endtask


  // servo settings and readouts
  task automatic test_servo();
    logic [31:0] data;
    logic [11:0] settings[12];
    int refused_count = 0;
    wait_group_delay_init();
    settings = '{
        RegGainTrackPhase,
        RegGainTrackFreq,
        RegGainTrackDrift,
        RegGainAcqPhase,
        RegGainAcqFreq,
        RegGainAcqDrift,
        RegSettleLimit,
        RegSettleCount,
        RegStepThreshold,
        RegSlewRate,
        RegSlewLimit,
        RegBiasLimit
    };

    // defaults on the port, as given in ns and ns/s by the register map
    check(
        servo_cfg.track_phase == {6'd19, 16'd37749} &&
          servo_cfg.track_freq == {6'd38, 16'd41232} &&
          servo_cfg.track_drift == {6'd43, 16'd35184} &&
          servo_cfg.acq_phase == {6'd18, 16'd52429} &&
          servo_cfg.acq_freq == {6'd35, 16'd42950} &&
          servo_cfg.acq_drift == {6'd39, 16'd34360},
        "servo gains after reset");
    check(
        servo_cfg.settle_limit == 32'd263_882_791 && servo_cfg.settle_count == 8'd32 &&
          servo_cfg.step_threshold == 32'd671_089 && servo_cfg.slew_rate == 32'd7_036_874 &&
          servo_cfg.slew_limit == 22'd3_518_437 && servo_cfg.bias_limit == 32'd13_194_140,
        "servo limits after reset");

    // every register reaches its field of the port in the cycle after the access
    repeat (200) begin
      int unsigned pick;
      logic [31:0] value;
      logic [31:0] expected;
      logic [3:0] strb;
      logic [31:0] mask;
      reg_info_t r;
      bit error;
      bit refused;
      pick  = $urandom_range(0, 11);
      value = $urandom;
      strb  = ($urandom_range(0, 1) == 0) ? 4'hf : 4'($urandom);
      r     = info(settings[pick]);
      rd(settings[pick], data);
      mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      expected = ((data & ~mask) | (value & mask)) & r.mask;
      refused = (strb != 0) && refused_value(settings[pick], expected, strb);
      write_status(settings[pick], value, strb, error);
      check(error == refused, $sformatf("servo write %03h error %0d", settings[pick], error));
      if (refused) refused_count++;
      if (refused || strb == 0) expected = data;
      case (settings[pick])
        RegGainTrackPhase: check(32'(servo_cfg.track_phase) == expected, "track phase gain");
        RegGainTrackFreq: check(32'(servo_cfg.track_freq) == expected, "track frequency gain");
        RegGainTrackDrift: check(32'(servo_cfg.track_drift) == expected, "track drift gain");
        RegGainAcqPhase: check(32'(servo_cfg.acq_phase) == expected, "acquire phase gain");
        RegGainAcqFreq: check(32'(servo_cfg.acq_freq) == expected, "acquire frequency gain");
        RegGainAcqDrift: check(32'(servo_cfg.acq_drift) == expected, "acquire drift gain");
        RegSettleLimit: check(servo_cfg.settle_limit == expected, "settle limit");
        RegSettleCount: check(32'(servo_cfg.settle_count) == expected, "settle count");
        RegStepThreshold: check(servo_cfg.step_threshold == expected, "step threshold");
        RegSlewRate: check(servo_cfg.slew_rate == expected, "slew rate");
        RegSlewLimit: check(32'(servo_cfg.slew_limit) == expected, "slew limit");
        default: check(servo_cfg.bias_limit == expected, "bias limit");
      endcase
      rd_expect(settings[pick], expected, "servo register");
    end

    check(refused_count > 0, "random servo writes include refused slew limits");

    // a slew limit just above and at the largest value
    wr_refused(RegSlewLimit, 32'd3_518_438);
    wr(RegSlewLimit, 32'd3_518_437);
    check(servo_cfg.slew_limit == 22'd3_518_437, "largest slew limit");

    // readouts follow the servo's status in the cycle they are read
    repeat (50) begin
      servo_status.phase_error    = $urandom;
      servo_status.freq_error     = $urandom;
      servo_status.drift          = $urandom;
      servo_status.slew_remaining = $urandom;
      servo_status.mode           = servo_mode_e'($urandom_range(0, 3));
      servo_status.locked         = 1'($urandom);
      servo_status.slewing        = 1'($urandom);
      tracking                    = 1'($urandom);
      holdover                    = 1'($urandom);
      local_start                 = $urandom;
      rd_expect(RegPhaseError, servo_status.phase_error, "PHASE_ERROR");
      rd_expect(RegFreqError, servo_status.freq_error, "FREQ_ERROR");
      rd_expect(RegDrift, servo_status.drift, "DRIFT");
      rd_expect(RegSlewRemaining, servo_status.slew_remaining, "SLEW_REMAINING");
      rd_expect(RegLocalStart, local_start, "LOCAL_START");
      rd_expect(RegTimeStatus, {
                26'd0,
                2'(servo_status.mode),
                servo_status.slewing,
                servo_status.locked,
                holdover,
                tracking
                }, "TIME_STATUS");
    end
    wr_refused(RegPhaseError, 32'h1);
    wr_refused(RegLocalStart, 32'h1);
    wr_refused(RegSlewRemaining, 32'h1);
    servo_status = '0;
    tracking     = 1'b0;
    holdover     = 1'b0;
    local_start  = '0;
  endtask

  // engine reads of both generations around applies, writes and refusals
  task automatic test_group_delay();
    logic [31:0] status;
    wait_group_delay_init();
    gd_random_reads = 1'b1;

    // first apply while stopped: the old generation reads the cleared table
    for (int c = 0; c < NumChannels; c++) gd_write(c, 24'h01_0000 + 24'(c));
    write_shadow(1'b0, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd20, 1'b1);
    idle(20);

    // change the odd channels only: the even ones read the same in both generations
    for (int c = 1; c < NumChannels; c += 2) gd_write(c, 24'h02_0000 + 24'(c));
    apply_at(32'd30, 1'b1);
    idle(20);

    // a write after the apply: both generations read the active value of that channel
    gd_write(0, 24'h03_0000);
    idle(10);
    gd_write(0, 24'h07_ffff);
    idle(10);

    // largest value and refusals
    wr_refused(RegGroupDelayBase + 12'(4 * (NumChannels - 1)), 32'h0008_0000);
    rd_expect(RegGroupDelayBase + 12'(4 * (NumChannels - 1)), 32'(gd_shadow[NumChannels-1]),
              "refused value kept");

    // start: the transition refuses writes until the framer follows
    load_bank(1'b0, 1'b0, 64);
    for (int c = 0; c < NumChannels; c++) gd_write(c, 24'h04_0000 + 24'(c));
    write_shadow(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd40, 1'b1);
    local_run = 1'b1;
    rd(RegStatus, status);
    check(status[StatusTransition], "transition after the start");
    wr_refused(RegGroupDelayBase, 32'h0000_0005);
    rd_expect(RegGroupDelayBase, 32'h0004_0000, "write in transition refused");
    idle(20);
    framer_follow();
    gd_write(0, 24'h05_0000);
    idle(10);

    // a running change of channel 1, and the old generation still reading during the transition
    gd_write(1, 24'h06_0001);
    apply_at(32'd50, 1'b1);
    wr_refused(RegGroupDelayBase + 12'd4, 32'h0000_0007);
    idle(30);
    framer_follow();

    // stop: the old generation runs on while the local stages run
    write_shadow(1'b0, 3'd0, 1'b0, 9'd200, 10'd1000);
    gd_write(1, 24'h06_1111);
    apply_at(32'd60, 1'b1);
    rd(RegStatus, status);
    check(
        status[StatusTransition] && status[StatusPrototypeProtected] &&
          status[StatusProtected+:2] == 2'b01,
        $sformatf("stop tail status %08h", status));
    wr_refused(RegGroupDelayBase + 12'd4, 32'h0000_0008);
    apply_at(32'd61, 1'b0, ReasonTransition);
    idle(20);
    local_run = 1'b0;
    idle(1);
    rd(RegStatus, status);
    check(!status[StatusTransition] && status[StatusProtected+:3] == 3'b000, $sformatf(
          "after the stop tail, status %08h", status));
    gd_write(1, 24'h00_0009);
    idle(20);

    gd_random_reads = 1'b0;
    gd_manual_en = 1'b0;
    idle(4);
    $display(
        "group delay: %0d engine reads, %0d of the other generation, %0d with a previous value",
        gd_engine_reads, gd_other_reads, gd_other_differs);
    check(gd_other_reads > 100 && gd_other_differs > 20, "other generation reads covered");
  endtask

  // the prototype stays protected while the local stages run after a stop
  task automatic test_prototype();
    logic [31:0] words  [$];
    logic [31:0] status;
    wait_group_delay_init();

    // prototype load through the whole 13-bit index
    random_words(words, 8192);
    load(2'd2, words, 1'b1, 1'b1);
    check(coef_seen[coef_seen.size()-1].addr == 13'd8191, "last prototype index");

    // RUN active
    load_bank(1'b1, 1'b1, 64);
    write_shadow(1'b1, 3'd0, 1'b1, 9'd200, 10'd1000);
    apply_at(32'd10, 1'b1);
    local_run = 1'b1;
    framer_follow();
    rd(RegStatus, status);
    check(status[StatusPrototypeProtected], "prototype protected while running");
    wr_refused(RegCoefSelect, 32'd2);

    // stop: still protected until the local stages halt
    write_shadow(1'b0, 3'd0, 1'b1, 9'd200, 10'd1000);
    apply_at(32'd11, 1'b1);
    rd(RegStatus, status);
    check(status[StatusPrototypeProtected] && status[StatusTransition], $sformatf(
          "prototype protected in the stop tail, status %08h", status));
    wr_refused(RegCoefSelect, 32'd2);
    wr_refused(RegCoefData, 32'h1);
    wr_refused(RegCoefCheck, 32'h1);
    local_run = 1'b0;
    idle(1);
    rd(RegStatus, status);
    check(!status[StatusPrototypeProtected], "prototype free after the stop tail");
    wr(RegCoefSelect, 32'd2);
    wr(RegCoefData, 32'h1);

    // a selected prototype load is refused once the local stages run without RUN
    local_run = 1'b1;
    idle(1);
    wr_refused(RegCoefData, 32'h2);
    wr_refused(RegCoefCheck, 32'h1);
    rd_expect(RegCoefAddr, 1, "prototype load held");
    local_run = 1'b0;
    idle(1);
    wr(RegCoefData, 32'h2);
    rd_expect(RegCoefAddr, 2, "prototype load continues");
  endtask


  // a stop keeps the stopped bank protected until the local stages halt
  task automatic test_stop_bank();
    logic [31:0] status;
    logic [31:0] bank_word;
    int seen_before;
    wait_group_delay_init();
    load_bank(1'b0, 1'b0, 64);
    load_bank(1'b1, 1'b1, 64);
    wr(RegBank0Delay, 32'h0000_1234);

    // run on bank 0
    write_shadow(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd10, 1'b1);
    local_run = 1'b1;
    framer_follow();
    rd(RegStatus, status);
    check(status[StatusProtected] && !status[StatusProtected+1] && !status[StatusTransition],
          $sformatf("running on bank 0, status %08h", status));

    // stop: bank 0 stays protected in the tail, bank 1 is free
    write_shadow(1'b0, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd11, 1'b1);
    rd(RegStatus, status);
    check(
        status[StatusTransition] && status[StatusProtected] && !status[StatusProtected+1] &&
          status[StatusPrototypeProtected] && status[StatusValid],
        $sformatf("stop tail, status %08h", status));
    rd(RegBank0Cfg, bank_word);
    seen_before = coef_seen.size();
    wr_refused(RegBank0Cfg, 32'h0001_0080);
    wr_refused(RegBank0Delay, 32'h0000_0042);
    wr_refused(RegCoefSelect, 32'd0);
    idle(2);
    check(coef_seen.size() == seen_before, "coefficient write in the stop tail");
    rd_expect(RegBank0Cfg, bank_word, "refused BANK0_CFG");
    rd_expect(RegBank0Delay, 32'h0000_1234, "refused BANK0_DELAY");
    rd_expect(RegCoefSelect, 32'd1, "refused COEF_SELECT");
    rd(RegStatus, status);
    check(status[StatusValid], "bank 0 still valid after the refused writes");

    // a bank select is a shadow write, and an apply is refused
    wr(RegShBank, 32'd1);
    rd_expect(RegShBank, 32'd1, "SH_BANK in the stop tail");
    write_shadow(1'b1, 3'd0, 1'b1, 9'd200, 10'd1000);
    apply_at(32'd12, 1'b0, ReasonTransition);
    wr(RegBank1Delay, 32'h0000_0077);
    rd_expect(RegBank1Delay, 32'h0000_0077, "other bank in the stop tail");

    // the other bank's setting invalidates it, so an apply can fail every rule at once
    wr(RegBank1Cfg, 32'h0001_0040);
    rd(RegStatus, status);
    check(!status[StatusValid+1], "bank 1 invalid after its setting in the stop tail");
    write_shadow(1'b1, 3'd5, 1'b1, 9'd200, 10'd5);
    apply_at(32'd13, 1'b0, ReasonNotWhole | ReasonRate | ReasonBank | ReasonTransition);

    // the window ends with the local stages
    local_run = 1'b0;
    idle(1);
    rd(RegStatus, status);
    check(
        !status[StatusTransition] && !status[StatusProtected] && !status[StatusPrototypeProtected],
        $sformatf("after the tail, status %08h", status));
    wr(RegBank0Delay, 32'h0000_0042);
    rd_expect(RegBank0Delay, 32'h0000_0042, "BANK0_DELAY after the tail");
    load_bank(1'b0, 1'b1, 128);
    write_shadow(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd14, 1'b1);
  endtask

  // timestamp and cycle pairs latched by their low half, and the window limit
  task automatic test_time();
    logic [31:0] data;
    logic [31:0] high;
    logic [63:0] first_stamp;
    logic [63:0] cycle_before;
    logic [63:0] cycle_after;

    // the upper half is latched by the low read, not by the pulse
    cycle_load_value = 64'h0000_0003_ffff_fff0;
    cycle_load = 1'b1;
    idle(1);
    cycle_load = 1'b0;
    send_pulse(32'h21);
    first_stamp = pulse.timestamp;
    rd_expect(RegTimestampHi, 0, "timestamp high before a low read");
    rd_expect(RegTimestampLo, first_stamp[31:0], "timestamp low");
    idle(20);
    check(cycle[63:32] == 32'h4, "counter carried before the second pulse");
    send_pulse(32'h22);
    check(pulse.timestamp[63:32] != first_stamp[63:32], "pulses on both sides of the carry");
    rd_expect(RegTimestampHi, first_stamp[63:32], "timestamp high of the first pulse");
    rd_expect(RegLastLabel, 32'h22, "last label");
    rd_expect(RegTimestampLo, pulse.timestamp[31:0], "timestamp low of the second pulse");
    rd_expect(RegTimestampHi, pulse.timestamp[63:32], "timestamp high of the second pulse");

    // a pulse between the two reads of a pair
    first_stamp = pulse.timestamp;
    rd_expect(RegTimestampLo, first_stamp[31:0], "timestamp low before a pulse");
    cycle_load_value = 64'h0000_0009_0000_0100;
    cycle_load = 1'b1;
    idle(1);
    cycle_load = 1'b0;
    send_pulse(32'h23);
    rd_expect(RegTimestampHi, first_stamp[63:32], "timestamp high across a pulse");

    // the counter's low half wraps between the two reads
    cycle_load_value = 64'h0000_0005_ffff_fff4;
    cycle_load = 1'b1;
    idle(1);
    cycle_load   = 1'b0;
    cycle_before = cycle;
    rd(RegCycleLo, data);
    cycle_after = cycle;
    idle(16);
    check(cycle[63:32] == 32'h6, "counter carried between the reads");
    rd(RegCycleHi, high);
    check(high == 32'h5 && {high, data} >= cycle_before && {high, data} <= cycle_after, $sformatf(
          "cycle %08h_%08h outside %h..%h", high, data, cycle_before, cycle_after));
    rd(RegCycleLo, data);
    rd(RegCycleHi, high);
    check(high == 32'h6, "cycle high after the carry");

    // window limit
    wr(RegWindow, 32'd131_071);
    idle(1);
    check(window == 32'd131_071, "largest window");
    wr_refused(RegWindow, 32'd131_072);
    wr_refused(RegWindow, 32'hffff_ffff);
    wr_refused(RegWindow, 32'h0002_0000, 4'b0100);
    rd_expect(RegWindow, 32'd131_071, "refused windows");
    check(window == 32'd131_071, "window_o after refused writes");
    wr(RegWindow, 32'h0000_0000, 4'b0100);
    rd_expect(RegWindow, 32'h0000_ffff, "window lowered by one byte");
    wr(RegWindow, 32'd0);
    rd_expect(RegWindow, 32'd0, "zero window");
  endtask

  // PTP group

  localparam logic [6:0] ReasonPtpPeriod = 7'b010_0000;
  localparam logic [6:0] ReasonPtpGrid = 7'b100_0000;
  localparam logic [6:0] ReasonLatePtp = 7'b001_0000;

  // btm_ptp stand-in: the latch register shows noise for two cycles after latch_o and the chosen
  // time from the third, and the capture FIFO pops at the edge that ends the pop cycle
  btm_ptp_pkg::ptp_time_t ptp_time_next = '0;
  btm_ptp_pkg::ptp_capture_t ptp_fifo[$];
  int ptp_latch_cycle = -100;
  int ptp_pop_cycle = -100;
  int ptp_latches = 0;
  int ptp_pops = 0;
  int ptp_sets = 0;
  int ptp_steps = 0;
  int ptp_addends = 0;
  int ptp_syncs = 0;

  always @(negedge clk) begin
    if (rst_ni && ptp_latch) begin
      ptp_latch_cycle = cycles;
      ptp_latches++;
    end
    if (rst_ni && ptp_pop) begin
      ptp_pop_cycle = cycles;
      ptp_pops++;
    end
  end

  always @(posedge clk) begin
    #0.1;
    if (!rst_ni) begin
      ptp_time = '0;
      ptp_fifo.delete();
      ptp_latch_cycle = -100;
      ptp_pop_cycle   = -100;
    end else begin
      if (cycles - ptp_latch_cycle == 3) ptp_time = ptp_time_next;
      else if (cycles - ptp_latch_cycle inside {1, 2}) begin
        ptp_time = 110'({$urandom, $urandom, $urandom, $urandom});
      end
      if (cycles - ptp_pop_cycle == 1 && ptp_fifo.size() > 0) void'(ptp_fifo.pop_front());
    end
    ptp_capture = (ptp_fifo.size() > 0) ? ptp_fifo[0] : '0;
    ptp_capture_count = 5'(ptp_fifo.size());
  end

  // the stored PTP registers as written on APB, and the strobes and outputs they must give; the
  // monitor samples just after the falling edge, when the bench's inputs of the cycle are set
  logic [31:0] ptp_reg[logic [11:0]];
  bit apb_setup_q = 1'b0;
  bit apb_done_q = 1'b0;
  bit apb_write_q = 1'b0;
  bit apb_error_q = 1'b0;
  logic [11:0] apb_word_q = '0;
  logic [31:0] apb_wdata_q = '0;
  logic [3:0] apb_strb_q = '0;

  function automatic logic [31:0] ptp_field_mask(input logic [11:0] word);
    case (word)
      RegPtpSetNs: return 32'h3fff_ffff;
      RegPtpSetSecHi: return 32'h0000_ffff;
      RegPtpSync, RegTimeSource: return 32'h1;
      RegPtpEventEnable: return 32'h3;
      RegShPulsePeriod: return 32'h3ff;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // refusal of a merged value, judged before the field mask
  function automatic bit ptp_value_refused(input logic [11:0] word, input logic [31:0] value);
    case (word)
      RegPtpSetNs: return value > 32'd999_999_999;
      RegPtpStep:
      return $signed(value) > 32'sd1_000_000_000 || $signed(value) < -32'sd1_000_000_000;
      RegPtpAddend: return value < 32'h70b0_0000 || value > 32'h7150_0000;
      default: return 1'b0;
    endcase
  endfunction

  task automatic ptp_model_reset();
    ptp_reg.delete();
    ptp_reg[RegPtpSetNs] = '0;
    ptp_reg[RegPtpSetSecLo] = '0;
    ptp_reg[RegPtpSetSecHi] = '0;
    ptp_reg[RegPtpStep] = '0;
    ptp_reg[RegPtpAddend] = 32'h7100_0000;
    ptp_reg[RegPtpSync] = '0;
    ptp_reg[RegPtpEventEnable] = '0;
    ptp_reg[RegTimeSource] = '0;
    ptp_reg[RegShPulsePeriod] = 32'd1000;
  endtask

  function automatic bit accepted_q(input logic [11:0] word);
    return apb_done_q && apb_write_q && !apb_error_q && apb_word_q == word && apb_strb_q != 0;
  endfunction

  always @(negedge clk) begin
    #0.2;
    if (!rst_ni) begin
      ptp_model_reset();
      apb_setup_q      = 1'b0;
      apb_done_q       = 1'b0;
      set_strobe_cycle = '0;
    end else begin
      logic [11:0] word;
      bit done;
      bit set_strobe;
      word = {paddr[11:2], 2'b00};
      done = psel && penable && pready;

      // strobes in the cycle after the access cycle
      set_strobe = accepted_q(RegPtpCommand) && apb_strb_q[0] && apb_wdata_q[0];
      if (set_strobe) set_strobe_cycle = cycle;
      check(ptp_set_valid == set_strobe, $sformatf("ptp_set_valid_o %0d", ptp_set_valid));
      if (ptp_set_valid) begin
        ptp_sets++;
        check(
            ptp_set_time == {ptp_reg[RegPtpSetSecHi][15:0], ptp_reg[RegPtpSetSecLo],
                               ptp_reg[RegPtpSetNs][29:0]},
            $sformatf("ptp_set_time_o %h", ptp_set_time));
      end
      check(ptp_step_valid == accepted_q(RegPtpStep), $sformatf(
            "ptp_step_valid_o %0d", ptp_step_valid));
      if (ptp_step_valid) begin
        ptp_steps++;
        check(ptp_step_value == ptp_reg[RegPtpStep], $sformatf("ptp_step_o %08h", ptp_step_value));
      end
      check(ptp_addend_valid == accepted_q(RegPtpAddend), $sformatf(
            "ptp_addend_valid_o %0d", ptp_addend_valid));
      if (ptp_addend_valid) begin
        ptp_addends++;
        check(ptp_addend_value == ptp_reg[RegPtpAddend], $sformatf(
              "ptp_addend_o %08h", ptp_addend_value));
      end
      check(ptp_sync_valid == accepted_q(RegPtpSync), $sformatf(
            "ptp_sync_valid_o %0d", ptp_sync_valid));
      if (ptp_sync_valid) begin
        ptp_syncs++;
        check(ptp_sync_value == ptp_reg[RegPtpSync][0], "ptp_sync_o");
      end

      // latch in the cycle after the setup cycle, pop in the last access cycle
      check(ptp_latch == (apb_setup_q && !apb_write_q && apb_word_q == RegPtpTimeNs), $sformatf(
            "ptp_latch_o %0d", ptp_latch));
      check(ptp_pop == (done && !pwrite && word == RegPtpCaptureSecHi), $sformatf(
            "ptp_pop_o %0d", ptp_pop));

      // outputs driven by the registers
      check(time_source == ptp_reg[RegTimeSource][0], "time_source_o");
      check(ptp_event_enable == ptp_reg[RegPtpEventEnable][1:0], "ptp_event_enable_o");
      check(shadow_pulse_period == ptp_reg[RegShPulsePeriod][9:0], "shadow_pulse_period_o");

      if (done && pwrite && !pslverr && pstrb != 0 && ptp_reg.exists(word)) begin
        ptp_reg[word] = ((ptp_reg[word] & ~byte_mask(pstrb)) | (pwdata & byte_mask(pstrb))) &
            ptp_field_mask(word);
      end
      apb_setup_q = psel && !penable;
      apb_done_q  = done;
      apb_write_q = pwrite;
      apb_error_q = pslverr;
      apb_word_q  = word;
      apb_wdata_q = pwdata;
      apb_strb_q  = pstrb;
    end
  end

  // one cycle of the unit's event strobes
  task automatic ptp_strobe(input bit captured, input logic [1:0] lost, input bit applied);
    ptp_captured = captured;
    ptp_lost     = lost;
    ptp_applied  = applied;
    @(negedge clk);
    ptp_captured = 1'b0;
    ptp_lost     = '0;
    ptp_applied  = 1'b0;
  endtask

  // crossing to pulse_valid_i through the generator, the servo's inbox and the time base
  localparam int unsigned PtpPulseDelay = 11;

  // the generator's pulse as the time base holds it, from the cycle before its pulse_valid_i
  task automatic show_ptp_pulse(input logic [31:0] label, input bit grid_ok,
                                input logic [31:0] grid_label, input logic [9:0] grid_period,
                                input bit stepped, input bit synchronized,
                                input logic [63:0] crossing);
    ptp_pulse.label        = label;
    ptp_pulse.grid_ok      = grid_ok;
    ptp_pulse.grid_label   = grid_label;
    ptp_pulse.grid_period  = grid_period;
    ptp_pulse.timestamp    = crossing;
    ptp_pulse.step         = stepped;
    ptp_pulse.synchronized = synchronized;
    ptp_pulse.addend       = ptp_addend_active;
  endtask

  // a generator pulse as the time base passes it on, in the cycle after the call
  task automatic send_ptp_pulse(input logic [31:0] label, input bit grid_ok,
                                input logic [31:0] grid_label, input logic [9:0] grid_period,
                                input bit stepped = 1'b0, input bit synchronized = 1'b0);
    show_ptp_pulse(label, grid_ok, grid_label, grid_period, stepped, synchronized,
                   cycle + 64'd1 - 64'(PtpPulseDelay));
    @(negedge clk);
    send_pulse(label);
  endtask

  function automatic logic [31:0] capture_info(input btm_ptp_pkg::ptp_capture_t entry,
                                               input bit valid);
    return valid ? {8'd0, entry.lost1, entry.lost0, 5'd0, entry.lost, entry.event_index, 1'b1} : '0;
  endfunction

  function automatic btm_ptp_pkg::ptp_capture_t random_capture();
    btm_ptp_pkg::ptp_capture_t entry;
    entry = 112'({$urandom, $urandom, $urandom, $urandom});
    entry.lost = entry.lost0 != 0 || entry.lost1 != 0;
    return entry;
  endfunction

  // reset values, access types, field masks and merged byte strobes, with the strobes to btm_ptp
  task automatic test_ptp_access();
    logic [11:0] read_only[12];
    logic [11:0] writable[8];
    logic [31:0] expected[logic [11:0]];
    int accepted = 0;
    int refused = 0;
    int partial = 0;
    int sets_expected = 0;
    int sets_before;
    wait_group_delay_init();
    read_only = '{
        RegPtpTimeNs,
        RegPtpTimeSecLo,
        RegPtpTimeSecHi,
        RegPtpTimeFrac,
        RegPtpStatus,
        RegPtpAddendActive,
        RegPtpCaptureInfo,
        RegPtpCaptureFrac,
        RegPtpCaptureNs,
        RegPtpCaptureSecLo,
        RegPtpCaptureSecHi,
        RegPtpLost0
    };
    writable = '{
        RegPtpSetNs,
        RegPtpSetSecLo,
        RegPtpSetSecHi,
        RegPtpStep,
        RegPtpAddend,
        RegPtpSync,
        RegPtpEventEnable,
        RegTimeSource
    };

    // reset values of the group
    for (logic [11:0] a = RegPtpTimeNs; a <= RegTimeSource; a += 4) begin
      logic [31:0] reset_value;
      reset_value = (a == RegPtpAddend || a == RegPtpAddendActive) ? 32'h7100_0000 : '0;
      rd_expect(a, reset_value, "PTP reset value");
    end
    check(ptp_latches == 1 && ptp_pops == 1, "one latch and one pop from the reads");

    // read-only words refuse writes, also without strobes, and keep their value
    foreach (read_only[i]) begin
      wr_refused(read_only[i], 32'hffff_ffff);
      wr_refused(read_only[i], 32'hffff_ffff, 4'h0);
    end
    wr_refused(RegPtpLost1, 32'h1);
    rd_expect(RegPtpAddendActive, 32'h7100_0000, "after refused writes");
    rd_expect(RegPtpLost1, 0, "after refused writes");
    check(ptp_latches == 1 && ptp_pops == 1, "writes neither latch nor pop");

    // field masks
    wr(RegPtpSetSecLo, 32'hffff_ffff);
    rd_expect(RegPtpSetSecLo, 32'hffff_ffff, "PTP_SET_SEC_LO mask");
    wr(RegPtpSetSecHi, 32'hffff_ffff);
    rd_expect(RegPtpSetSecHi, 32'h0000_ffff, "PTP_SET_SEC_HI mask");
    wr(RegPtpSetNs, 32'd999_999_999);
    rd_expect(RegPtpSetNs, 32'd999_999_999, "PTP_SET_NS largest");
    wr(RegPtpSync, 32'hffff_ffff);
    rd_expect(RegPtpSync, 32'h1, "PTP_SYNC mask");
    wr(RegPtpEventEnable, 32'hffff_ffff);
    rd_expect(RegPtpEventEnable, 32'h3, "PTP_EVENT_ENABLE mask");
    wr(RegTimeSource, 32'hffff_fffe);
    rd_expect(RegTimeSource, 32'h0, "TIME_SOURCE mask");
    wr(RegTimeSource, 32'hffff_ffff);
    rd_expect(RegTimeSource, 32'h1, "TIME_SOURCE mask");
    wr(RegTimeSource, 32'h0);
    wr(RegPtpStep, 32'hc465_3600);
    rd_expect(RegPtpStep, 32'hc465_3600, "PTP_STEP -1e9");
    wr(RegPtpAddend, 32'h7150_0000);
    rd_expect(RegPtpAddend, 32'h7150_0000, "PTP_ADDEND largest");
    idle(2);
    check(ptp_steps == 1 && ptp_addends == 1 && ptp_syncs == 1, "one strobe per accepted write");

    // PTP_COMMAND: write only, and lanes without a strobe taken as zero
    sets_before = ptp_sets;
    wr(RegPtpCommand, 32'h1);
    rd_expect(RegPtpCommand, 0, "PTP_COMMAND reads zero");
    wr(RegPtpCommand, 32'hffff_ffff, 4'b1110);
    wr(RegPtpCommand, 32'h1, 4'b0000);
    wr(RegPtpCommand, 32'hffff_fffe);
    wr(RegPtpCommand, 32'hffff_ffff);
    idle(2);
    check(ptp_sets == sets_before + 2, $sformatf("sets %0d", ptp_sets - sets_before));

    // random writes with strobes against the merged value and the limits
    foreach (writable[i]) begin
      logic [31:0] data;
      rd(writable[i], data);
      expected[writable[i]] = data;
    end
    repeat (400) begin
      logic [11:0] word;
      logic [31:0] value;
      logic [31:0] merged;
      logic [3:0] strb;
      bit error;
      bit refuse;
      if ($urandom_range(0, 9) == 0) begin
        value = $urandom;
        strb  = 4'($urandom);
        wr(RegPtpCommand, value, strb);
        if (value[0] && strb[0]) sets_expected++;
        continue;
      end
      word  = writable[$urandom_range(0, 7)];
      value = $urandom;
      case (word)
        RegPtpSetNs: if ($urandom_range(0, 1) == 0) value = $urandom_range(0, 1_100_000_000);
        RegPtpStep:
        if ($urandom_range(0, 1) == 0)
          value = 32'($urandom_range(0, 2_400_000_000) - 1_200_000_000);
        RegPtpAddend:
        if ($urandom_range(0, 1) == 0) value = 32'h70a0_0000 + $urandom_range(0, 32'hc0_0000);
        default: ;
      endcase
      strb   = ($urandom_range(0, 2) == 0) ? 4'hf : 4'($urandom);
      merged = (expected[word] & ~byte_mask(strb)) | (value & byte_mask(strb));
      refuse = strb != 0 && ptp_value_refused(word, merged);
      write_status(word, value, strb, error);
      check(error == refuse, $sformatf(
            "write %08h/%h to %03h: PSLVERR %0d", value, strb, word, error));
      if (refuse) refused++;
      else if (strb != 0) begin
        expected[word] = merged & ptp_field_mask(word);
        accepted++;
        if (strb != 4'hf) partial++;
      end
      rd_expect(word, expected[word], "after a random write");
    end
    idle(2);
    $display("random PTP writes: %0d accepted (%0d with partial strobes), %0d refused", accepted,
             partial, refused);
    check(accepted > 150 && partial > 60 && refused > 40, "random PTP writes coverage");
    check(ptp_sets == sets_before + 2 + sets_expected, "sets from random commands");

    // a reset returns the group and its outputs to their reset values
    apply_reset();
    wait_group_delay_init();
    foreach (writable[i]) begin
      rd_expect(writable[i], (writable[i] == RegPtpAddend) ? 32'h7100_0000 : 32'h0, "after reset");
    end
    check(time_source == 1'b0 && ptp_event_enable == '0, "outputs after reset");
  endtask

  // each refused write completes with PSLVERR and changes nothing
  task automatic test_ptp_refused();
    logic [31:0] status;
    int strobes_before;
    wait_group_delay_init();

    // PTP_SET_NS above 999,999,999, also by a merge
    wr(RegPtpSetNs, 32'd999_999_999);
    wr_refused(RegPtpSetNs, 32'd1_000_000_000);
    wr_refused(RegPtpSetNs, 32'h4000_0000);
    wr_refused(RegPtpSetNs, 32'h8000_0001);
    wr_refused(RegPtpSetNs, 32'h3c00_0000, 4'b1000);
    wr_refused(RegPtpSetNs, 32'hc000_0000, 4'b1000);
    rd_expect(RegPtpSetNs, 32'd999_999_999, "refused PTP_SET_NS kept");
    wr(RegPtpSetNs, 32'h0000_0000, 4'b0001);
    rd_expect(RegPtpSetNs, 32'h3b9a_c900, "PTP_SET_NS merged");

    // PTP_STEP at and beyond +/-1e9
    wr(RegPtpStep, 32'd1_000_000_000);
    rd_expect(RegPtpStep, 32'd1_000_000_000, "step +1e9");
    wr_refused(RegPtpStep, 32'd1_000_000_001);
    wr_refused(RegPtpStep, 32'h8000_0000);
    wr_refused(RegPtpStep, 32'h7fff_ffff);
    rd_expect(RegPtpStep, 32'd1_000_000_000, "refused step kept");
    wr(RegPtpStep, -32'sd1_000_000_000);
    rd_expect(RegPtpStep, -32'sd1_000_000_000, "step -1e9");
    wr_refused(RegPtpStep, -32'sd1_000_000_001);
    wr_refused(RegPtpStep, 32'h0000_0000, 4'b0111);
    rd_expect(RegPtpStep, -32'sd1_000_000_000, "refused step kept");
    wr(RegPtpStep, 32'h0, 4'b1111);
    wr_refused(RegPtpStep, 32'h3c00_0000, 4'b1000);
    wr(RegPtpStep, 32'h3b00_0000, 4'b1000);
    rd_expect(RegPtpStep, 32'h3b00_0000, "step merged");

    // PTP_ADDEND at and beyond +/-500 ppm
    wr(RegPtpAddend, 32'h70b0_0000);
    rd_expect(RegPtpAddend, 32'h70b0_0000, "lowest addend");
    wr_refused(RegPtpAddend, 32'h70af_ffff);
    wr(RegPtpAddend, 32'h7150_0000);
    rd_expect(RegPtpAddend, 32'h7150_0000, "highest addend");
    wr_refused(RegPtpAddend, 32'h7150_0001);
    wr_refused(RegPtpAddend, 32'h0000_0000);
    wr_refused(RegPtpAddend, 32'h0000_0001, 4'b0001);
    wr_refused(RegPtpAddend, 32'h7200_0000, 4'b1000);
    rd_expect(RegPtpAddend, 32'h7150_0000, "refused addend kept");
    wr(RegPtpAddend, 32'h0010_0000, 4'b0100);
    rd_expect(RegPtpAddend, 32'h7110_0000, "addend merged");
    idle(2);

    // NEXT_LABEL only in GPS mode
    wr(RegNextLabel, 32'h0000_0042);
    wr(RegTimeSource, 32'h1);
    strobes_before = next_label_strobes;
    wr_refused(RegNextLabel, 32'h0000_0099);
    wr_refused(RegNextLabel, 32'h0000_0099, 4'b0001);
    idle(2);
    check(next_label_strobes == strobes_before && next_label == 32'h42, "NEXT_LABEL in PTP mode");
    rd_expect(RegNextLabel, 32'h42, "refused NEXT_LABEL kept");
    wr(RegTimeSource, 32'h0);
    wr(RegNextLabel, 32'h0000_0099);
    idle(2);
    check(next_label_strobes == strobes_before + 1 && next_label == 32'h99,
          "NEXT_LABEL in GPS mode");

    // TIME_SOURCE and PTP_COMMAND while an apply is armed
    strobes_before = ptp_sets;
    wr(RegApplyLabel, 32'd50);
    wr(RegCtrl, 32'h1);
    wr_refused(RegTimeSource, 32'h1);
    wr_refused(RegTimeSource, 32'h0);
    wr_refused(RegTimeSource, 32'h0, 4'b0010);
    wr(RegTimeSource, 32'h1, 4'b0000);
    rd_expect(RegTimeSource, 0, "TIME_SOURCE kept while armed");
    wr_refused(RegPtpCommand, 32'h1);
    wr(RegPtpCommand, 32'h1, 4'b0000);
    wr(RegCtrl, 32'h2);
    wr(RegTimeSource, 32'h1);
    rd_expect(RegTimeSource, 1, "TIME_SOURCE after the cancel");
    wr(RegTimeSource, 32'h0);
    wr(RegPtpCommand, 32'h1);
    idle(2);
    check(ptp_sets == strobes_before + 1, "set refused while armed, accepted after the cancel");

    // RUN active, first in the start's transition, then with the framer caught up
    load_bank(1'b0, 1'b0, 64);
    write_shadow(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000);
    apply_at(32'd60, 1'b1);
    strobes_before = ptp_sets;
    rd(RegStatus, status);
    check(status[StatusTransition], "start transition");
    wr_refused(RegPtpCommand, 32'h1);
    wr_refused(RegTimeSource, 32'h1);
    framer_follow();
    idle(2);
    rd(RegStatus, status);
    check(!status[StatusTransition], "running");
    wr_refused(RegPtpCommand, 32'h1);
    wr_refused(RegPtpCommand, 32'hffff_ffff, 4'b0001);
    wr(RegPtpCommand, 32'h0);
    wr(RegPtpCommand, 32'h1, 4'b1110);
    wr_refused(RegTimeSource, 32'h1);
    wr_refused(RegTimeSource, 32'h0);
    wr(RegTimeSource, 32'h1, 4'b0000);
    rd_expect(RegTimeSource, 0, "TIME_SOURCE kept while running");

    // the other PTP registers are not protected by RUN
    wr(RegPtpStep, 32'd5);
    wr(RegPtpAddend, 32'h7100_0010);
    wr(RegPtpSync, 32'h1);
    wr(RegPtpEventEnable, 32'h3);
    wr(RegPtpSetNs, 32'd7);
    wr(RegPtpSetSecLo, 32'd8);
    rd_expect(RegPtpAddend, 32'h7100_0010, "PTP_ADDEND while running");

    // stop with the local stages still running
    local_run = 1'b1;
    idle(2);
    write_shadow(1'b0, 3'd0, 1'b0, 9'd200, 10'd1000);

    // a set in the cycle of the stop's pulse is judged on the running state before it
    wr(RegApplyLabel, 32'd61);
    wr(RegCtrl, 32'h1);
    wr_with_pulse(RegPtpCommand, 32'h1, 32'd61, 1'b1);
    idle(2);
    check(!cfg.run, "stop with the set");
    rd(RegStatus, status);
    check(status[StatusTransition] && !status[StatusArmed], "stop tail");
    wr_refused(RegPtpCommand, 32'h1);
    wr_refused(RegTimeSource, 32'h1);

    // local_run_i falls in the access cycle: still judged as a transition
    fork
      wr_refused(RegPtpCommand, 32'h1);
      begin
        idle(1);
        local_run = 1'b0;
        #0.1 check(psel && penable && pready, "local_run_i fall outside the access cycle");
      end
    join
    local_run = 1'b1;
    idle(3);
    fork
      wr_refused(RegTimeSource, 32'h1);
      begin
        idle(1);
        local_run = 1'b0;
      end
    join
    local_run = 1'b1;
    idle(3);

    // local_run_i falls in the setup cycle: the access cycle is the second with it low
    fork
      wr(RegPtpCommand, 32'h1);
      local_run = 1'b0;
    join
    idle(2);
    check(ptp_sets == strobes_before + 1, $sformatf(
          "sets while not stopped: %0d", ptp_sets - strobes_before - 1));
    wr(RegTimeSource, 32'h1);
    rd_expect(RegTimeSource, 1, "TIME_SOURCE once stopped");
    wr(RegTimeSource, 32'h0);

    // a set in the cycle of a start's pulse finds the start still armed
    strobes_before = ptp_sets;
    write_shadow(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000);
    wr(RegApplyLabel, 32'd62);
    wr(RegCtrl, 32'h1);
    wr_with_pulse(RegPtpCommand, 32'h1, 32'd62, 1'b1);
    idle(2);
    check(cfg.run && ptp_sets == strobes_before, "set with the start's pulse");
  endtask

  // PTP_TIME_NS latches the time, with three wait states; the other words return the latched parts
  task automatic test_ptp_time();
    logic [31:0] data;
    bit error;
    int waits;
    bit aborted;
    int latches_before;
    int pick;
    wait_group_delay_init();
    rd_expect(RegPtpTimeSecLo, 0, "latched seconds before the first read");
    rd_expect(RegPtpTimeSecHi, 0, "latched seconds before the first read");
    rd_expect(RegPtpTimeFrac, 0, "latched fraction before the first read");
    check(ptp_latches == 0, "latch without a PTP_TIME_NS read");

    repeat (40) begin
      btm_ptp_pkg::ptp_time_t value;
      value.sec = {$urandom, $urandom};
      value.ns = 30'($urandom_range(0, 999_999_999));
      value.frac = $urandom;
      ptp_time_next = value;
      latches_before = ptp_latches;
      apb(1'b0, RegPtpTimeNs | 12'($urandom_range(0, 3)), '0, '0, data, error, waits, aborted);
      check(!error && waits == 3, $sformatf("PTP_TIME_NS read: %0d waits", waits));
      check(data == {2'b00, value.ns}, $sformatf("PTP_TIME_NS %08h, expected %08h", data, value.ns
            ));
      check(ptp_latches == latches_before + 1, "one latch per read");

      // a time chosen for the next latch is not seen before it
      ptp_time_next = '0;
      repeat (4) begin
        pick = $urandom_range(0, 3);
        case (pick)
          0: rd_expect(RegPtpTimeSecLo, value.sec[31:0], "latched seconds");
          1: rd_expect(RegPtpTimeSecHi, 32'(value.sec[47:32]), "latched upper seconds");
          2: rd_expect(RegPtpTimeFrac, value.frac, "latched fraction");
          default: rd_expect(RegPtpStatus, 0, "another register between the reads");
        endcase
        if ($urandom_range(0, 1) == 0) idle($urandom_range(1, 3));
      end
      rd_expect(RegPtpTimeSecLo, value.sec[31:0], "latched seconds");
      rd_expect(RegPtpTimeSecHi, 32'(value.sec[47:32]), "latched upper seconds");
      rd_expect(RegPtpTimeFrac, value.frac, "latched fraction");
    end

    // back to back, and ordinary reads keep one wait state
    for (int i = 0; i < 3; i++) begin
      ptp_time_next.ns = 30'(i + 7);
      apb(1'b0, RegPtpTimeNs, '0, '0, data, error, waits, aborted);
      check(waits == 3 && data == 32'(i + 7), $sformatf("back-to-back PTP_TIME_NS: %0d waits", waits
            ));
    end
    apb(1'b0, RegPtpTimeFrac, '0, '0, data, error, waits, aborted);
    check(waits == 1 && !error, "PTP_TIME_FRAC has one wait state");

    // a write to PTP_TIME_NS is refused without waits and latches nothing
    latches_before = ptp_latches;
    apb(1'b1, RegPtpTimeNs, 32'h1, 4'hf, data, error, waits, aborted);
    check(error && waits == 0, $sformatf("write to PTP_TIME_NS: error %0d, %0d waits", error, waits
          ));
    idle(4);
    check(ptp_latches == latches_before, "latch from a write");
  endtask

  // capture words of the head entry, the pop on PTP_CAPTURE_SEC_HI only, an empty FIFO
  task automatic test_ptp_capture();
    btm_ptp_pkg::ptp_capture_t entries[$];
    logic [11:0] words[4];
    int pops_before;
    int pick;
    wait_group_delay_init();
    words = '{RegPtpCaptureInfo, RegPtpCaptureFrac, RegPtpCaptureNs, RegPtpCaptureSecLo};

    // empty: every word zero, the pop strobed and harmless
    foreach (words[i]) rd_expect(words[i], 0, "empty FIFO");
    rd_expect(RegPtpCaptureSecHi, 0, "empty FIFO");
    rd_expect(RegPtpStatus, 0, "empty FIFO");
    check(ptp_pops == 1, "pop of the empty FIFO");

    // three entries, then a full FIFO
    for (int round = 0; round < 2; round++) begin
      int count;
      count = (round == 0) ? 3 : 16;
      entries.delete();
      for (int i = 0; i < count; i++) begin
        btm_ptp_pkg::ptp_capture_t entry;
        entry = random_capture();
        if (i == 1) begin
          entry.lost0 = 8'd255;
          entry.lost1 = 8'd0;
          entry.lost  = 1'b1;
        end
        if (i == 2) begin
          entry.lost0 = 8'd0;
          entry.lost1 = 8'd0;
          entry.lost  = 1'b0;
        end
        entries.push_back(entry);
        ptp_fifo.push_back(entry);
      end
      idle(2);
      while (entries.size() > 0) begin
        btm_ptp_pkg::ptp_capture_t head;
        head = entries[0];
        rd_expect(RegPtpStatus, {19'd0, 5'(entries.size()), 8'd0}, "entries held");
        pops_before = ptp_pops;
        repeat (6) begin
          pick = $urandom_range(0, 3);
          case (pick)
            0: rd_expect(RegPtpCaptureInfo, capture_info(head, 1'b1), "PTP_CAPTURE_INFO");
            1: rd_expect(RegPtpCaptureFrac, 32'(head.frac), "PTP_CAPTURE_FRAC");
            2: rd_expect(RegPtpCaptureNs, 32'(head.ns), "PTP_CAPTURE_NS");
            default: rd_expect(RegPtpCaptureSecLo, head.sec[31:0], "PTP_CAPTURE_SEC_LO");
          endcase
        end
        wr_refused(RegPtpCaptureSecHi, 32'h1);
        check(ptp_pops == pops_before, "pop from another word or a write");
        rd_expect(RegPtpCaptureSecHi, 32'(head.sec[47:32]), "PTP_CAPTURE_SEC_HI");
        check(ptp_pops == pops_before + 1, "pop from PTP_CAPTURE_SEC_HI");
        void'(entries.pop_front());
      end
      foreach (words[i]) rd_expect(words[i], 0, "FIFO emptied");
      rd_expect(RegPtpStatus, 0, "FIFO emptied");
    end

    // an entry written in the cycle of a pop goes behind the popped one
    begin
      btm_ptp_pkg::ptp_capture_t first;
      btm_ptp_pkg::ptp_capture_t second;
      first  = random_capture();
      second = random_capture();
      ptp_fifo.push_back(first);
      idle(2);
      fork
        rd_expect(RegPtpCaptureSecHi, 32'(first.sec[47:32]), "pop that meets a write");
        begin
          idle(2);
          #0.1 check(ptp_pop, "entry written outside the pop cycle");
          ptp_fifo.push_back(second);
          ptp_strobe(1'b1, 2'b00, 1'b0);
        end
      join
      idle(1);
      rd_expect(RegPtpStatus, 32'h100, "one entry after the pop");
      rd_expect(RegPtpCaptureNs, 32'(second.ns), "entry written with the pop");
      rd_expect(RegPtpCaptureSecHi, 32'(second.sec[47:32]), "entry written with the pop");
    end
  endtask

  // one interrupt source of the PTP unit alone, then a clear of its bit that meets a new event
  task automatic check_ptp_source(input int unsigned source, input bit captured,
                                  input logic [1:0] lost, input bit applied);
    logic [31:0] irq_bit;
    string name;
    irq_bit = 32'd1 << source;
    name = $sformatf("interrupt %0d", source);
    wr(RegIrqStatus, 32'hffff);
    wr(RegIrqEnable, irq_bit);
    ptp_strobe(captured, lost, applied);
    check(!irq, {name, ": irq_o before its status bit"});
    idle(1);
    check(irq, {name, ": irq_o"});
    rd_expect(RegIrqStatus, irq_bit, name);
    wr(RegIrqEnable, 32'hffff & ~irq_bit);
    idle(1);
    check(!irq, {name, ": irq_o with the source masked"});
    fork
      wr(RegIrqStatus, irq_bit);
      begin
        idle(1);
        #0.1 check(psel && penable && pready, {name, ": event outside the access cycle"});
        ptp_strobe(captured, lost, applied);
      end
    join
    rd_expect(RegIrqStatus, irq_bit, {name, " kept through its clear"});
    wr(RegIrqStatus, irq_bit);
    rd_expect(RegIrqStatus, 0, {name, " cleared"});
  endtask

  // PTP_LOST0/1, COUNTER_CLEAR and the three PTP interrupts
  task automatic test_ptp_events();
    wait_group_delay_init();

    // a loss counts per input and cycle
    repeat (3) ptp_strobe(1'b0, 2'b01, 1'b0);
    repeat (2) ptp_strobe(1'b0, 2'b10, 1'b0);
    ptp_strobe(1'b0, 2'b11, 1'b0);
    idle(1);
    rd_expect(RegPtpLost0, 4, "input 0 losses");
    rd_expect(RegPtpLost1, 3, "input 1 losses");
    expect_counts(0, 0, "PTP losses count nowhere else");
    rd_expect(RegIrqStatus, 32'h4000, "PTP_LOST alone");

    // a read returns the count before an event in its first access cycle
    fork
      rd_expect(RegPtpLost0, 4, "loss in the first access cycle");
      begin
        idle(1);
        ptp_strobe(1'b0, 2'b01, 1'b0);
      end
    join
    rd_expect(RegPtpLost0, 5, "after the loss");

    // COUNTER_CLEAR clears both, and a loss in its access cycle counts
    wr(RegCounterClear, 32'h1, 4'b1110);
    rd_expect(RegPtpLost0, 5, "clear needs byte lane 0");
    fork
      wr(RegCounterClear, 32'h1);
      begin
        idle(1);
        #0.1 check(psel && penable && pready, "loss outside the clear's access cycle");
        ptp_strobe(1'b0, 2'b11, 1'b0);
      end
    join
    rd_expect(RegPtpLost0, 1, "loss with the clear");
    rd_expect(RegPtpLost1, 1, "loss with the clear");
    wr(RegCounterClear, 32'h1);
    rd_expect(RegPtpLost0, 0, "cleared");
    rd_expect(RegPtpLost1, 0, "cleared");

    // saturation, from values set up through the hierarchy
    u_dut.u_events.u_ptp_lost0.count_q = 32'hffff_fffd;
    u_dut.u_events.u_ptp_lost1.count_q = 32'hffff_fffe;
    repeat (3) ptp_strobe(1'b0, 2'b11, 1'b0);
    rd_expect(RegPtpLost0, 32'hffff_ffff, "input 0 saturated");
    rd_expect(RegPtpLost1, 32'hffff_ffff, "input 1 saturated");
    wr(RegCounterClear, 32'h1);
    rd_expect(RegPtpLost0, 0, "cleared from saturation");
    rd_expect(RegPtpLost1, 0, "cleared from saturation");

    // interrupts 13 to 15
    check_ptp_source(IrqPtpCapture, 1'b1, 2'b00, 1'b0);
    check_ptp_source(IrqPtpLost, 1'b0, 2'b01, 1'b0);
    check_ptp_source(IrqPtpLost, 1'b0, 2'b10, 1'b0);
    check_ptp_source(IrqPtpApplied, 1'b0, 2'b00, 1'b1);
    wr(RegCounterClear, 32'h1);
    wr(RegIrqEnable, 32'hffff);
    ptp_strobe(1'b1, 2'b11, 1'b1);
    idle(1);
    check(irq, "irq_o from the PTP sources");
    rd_expect(RegIrqStatus, 32'he000, "every PTP source");
    rd_expect(RegPtpLost0, 1, "loss with the other events");
    rd_expect(RegPtpLost1, 1, "loss with the other events");
    wr(RegIrqStatus, 32'h0000_e000, 4'b1101);
    rd_expect(RegIrqStatus, 32'he000, "clear needs byte lane 1");
    wr(RegIrqStatus, 32'h0000_e000);
    rd_expect(RegIrqStatus, 0, "cleared");
    idle(1);
    check(!irq, "irq_o after the clear");
  endtask

  // PTP_STATUS, PTP_ADDEND_ACTIVE, and TIME_STATUS with the readouts in PTP mode
  task automatic test_ptp_status();
    logic source = 1'b0;
    logic [31:0] freq;
    wait_group_delay_init();
    repeat (40) begin
      int count;
      ptp_pending       = 3'($urandom);
      ptp_synchronized  = 1'($urandom);
      ptp_addend_active = $urandom;
      count             = $urandom_range(0, 16);
      ptp_fifo.delete();
      repeat (count) ptp_fifo.push_back(random_capture());
      if ($urandom_range(0, 1) == 0) begin
        source = 1'($urandom);
        wr(RegTimeSource, 32'(source));
      end
      idle(2);
      rd_expect(RegPtpStatus, {19'd0, 5'(count), 3'd0, source, ptp_synchronized, ptp_pending},
                "PTP_STATUS");
      rd_expect(RegPtpAddendActive, ptp_addend_active, "PTP_ADDEND_ACTIVE");
      rd_expect(RegPtpCaptureInfo, (count != 0) ? capture_info(ptp_fifo[0], 1'b1) : 32'h0,
                "PTP_CAPTURE_INFO.VALID");
    end
    ptp_fifo.delete();
    wr(RegTimeSource, 32'h0);

    // PTP mode with the status the time base gives: servo idle, the last context's lock
    freq = 32'h0123_4567;
    servo_status = '0;
    servo_status.mode = ServoIdle;
    servo_status.locked = 1'b1;
    servo_status.freq_error = freq;
    tracking = 1'b0;
    holdover = 1'b0;
    send_ptp_pulse(32'd5, 1'b1, 32'd5, 10'd1000, 1'b0, 1'b1);
    wr(RegTimeSource, 32'h1);
    rd_expect(RegTimeStatus, 32'h0, "LOCKED before the first pulse in PTP mode");
    send_ptp_pulse(32'd6, 1'b1, 32'd6, 10'd1000, 1'b0, 1'b1);
    servo_status.locked = 1'b0;
    rd_expect(RegTimeStatus, 32'h4, "LOCKED from the pulse's synchronized bit");
    ptp_pulse.synchronized = 1'b0;
    rd_expect(RegTimeStatus, 32'h4, "LOCKED taken only at a pulse");
    send_ptp_pulse(32'd7, 1'b1, 32'd7, 10'd1000, 1'b0, 1'b0);
    servo_status.locked = 1'b1;
    rd_expect(RegTimeStatus, 32'h0, "LOCKED cleared by a pulse");
    rd_expect(RegFreqError, freq, "FREQ_ERROR in PTP mode");
    rd_expect(RegPhaseError, 0, "PHASE_ERROR in PTP mode");
    rd_expect(RegDrift, 0, "DRIFT in PTP mode");
    rd_expect(RegSlewRemaining, 0, "SLEW_REMAINING in PTP mode");
    send_ptp_pulse(32'd8, 1'b1, 32'd8, 10'd1000, 1'b0, 1'b1);
    rd_expect(RegLastLabel, 32'd8, "LAST_LABEL from the generator's pulse");

    // inputs the time base does not give in PTP mode are not shown either
    tracking                    = 1'b1;
    holdover                    = 1'b1;
    servo_status.mode           = ServoTrack;
    servo_status.slewing        = 1'b1;
    servo_status.locked         = 1'b0;
    servo_status.phase_error    = 32'h1111_1111;
    servo_status.drift          = 32'h2222_2222;
    servo_status.slew_remaining = 32'h3333_3333;
    rd_expect(RegTimeStatus, 32'h4, "TIME_STATUS in PTP mode, other inputs active");
    rd_expect(RegPhaseError, 0, "PHASE_ERROR in PTP mode, servo input active");
    rd_expect(RegDrift, 0, "DRIFT in PTP mode, servo input active");
    rd_expect(RegSlewRemaining, 0, "SLEW_REMAINING in PTP mode, servo input active");

    // back in GPS mode every input is shown again
    wr(RegTimeSource, 32'h0);
    rd_expect(RegTimeStatus, 32'h2b, "TIME_STATUS in GPS mode");
    rd_expect(RegPhaseError, 32'h1111_1111, "PHASE_ERROR in GPS mode");
    rd_expect(RegDrift, 32'h2222_2222, "DRIFT in GPS mode");
    rd_expect(RegSlewRemaining, 32'h3333_3333, "SLEW_REMAINING in GPS mode");

    // a pulse before the source changes does not count for the new PTP mode
    servo_status = '0;
    tracking     = 1'b0;
    holdover     = 1'b0;
    send_ptp_pulse(32'd9, 1'b1, 32'd9, 10'd1000, 1'b0, 1'b1);
    wr(RegTimeSource, 32'h1);
    rd_expect(RegTimeStatus, 32'h0, "LOCKED after the source is set again");
    wr(RegTimeSource, 32'h0);

    // a pulse in the setup or the access cycle of the TIME_SOURCE write belongs to the old source
    show_ptp_pulse(32'd10, 1'b1, 32'd10, 10'd1000, 1'b0, 1'b1, cycle + 64'd1 - 64'(PtpPulseDelay));
    idle(1);
    fork
      wr(RegTimeSource, 32'h1);
      send_pulse(32'd10);
    join
    rd_expect(RegTimeStatus, 32'h0, "pulse in the setup cycle of the TIME_SOURCE write");
    wr(RegTimeSource, 32'h0);
    fork
      wr(RegTimeSource, 32'h1);
      begin
        show_ptp_pulse(32'd11, 1'b1, 32'd11, 10'd1000, 1'b0, 1'b1,
                       cycle + 64'd1 - 64'(PtpPulseDelay));
        idle(1);
        #0.1 check(psel && penable && pready, "pulse outside the access cycle");
        send_pulse(32'd11);
      end
    join
    rd_expect(RegTimeStatus, 32'h0, "pulse in the access cycle of the TIME_SOURCE write");
    wr(RegTimeSource, 32'h0);

    // a read returns the inputs of its first access cycle
    fork
      rd_expect(RegPtpAddendActive, 32'h7100_0001, "input of the first access cycle");
      begin
        ptp_addend_active = 32'h7100_0000;
        idle(1);
        ptp_addend_active = 32'h7100_0001;
        idle(1);
        ptp_addend_active = 32'h7100_0002;
      end
    join
    fork
      rd_expect(RegPtpStatus, 32'h0000_000a, "input of the first access cycle");
      begin
        ptp_pending      = 3'd1;
        ptp_synchronized = 1'b0;
        idle(1);
        ptp_pending      = 3'd2;
        ptp_synchronized = 1'b1;
        idle(1);
        ptp_pending      = 3'd4;
        ptp_synchronized = 1'b0;
      end
    join
  endtask

  // an apply at its pulse in PTP mode, with the grid fields of that pulse
  task automatic ptp_apply_at(input logic [31:0] label, input bit grid_ok,
                              input logic [31:0] grid_label, input logic [9:0] grid_period,
                              input bit expect_done, input logic [6:0] expect_reasons,
                              input bit stepped = 1'b0);
    logic [31:0] status;
    logic [31:0] errors_before;
    int epochs_before;
    rd(RegConfigErrorCount, errors_before);
    wr(RegIrqStatus, 32'hffff);
    wr(RegApplyLabel, label);
    wr(RegCtrl, 32'h1);
    epochs_before = epochs;
    send_ptp_pulse(label - 1, grid_ok, grid_label - 1, grid_period);
    idle(2);
    rd(RegStatus, status);
    check(status[StatusArmed] && epochs == epochs_before, "a pulse before the label waits");
    send_ptp_pulse(label, grid_ok, grid_label, grid_period, stepped);
    idle(2);
    check(epochs == epochs_before + int'(expect_done), $sformatf(
          "apply at %0d: %0d epochs", label, epochs - epochs_before));
    rd(RegIrqStatus, status);
    check(status[IrqApplyDone] == expect_done && status[IrqConfigError] == !expect_done, $sformatf(
          "apply interrupts %04h", status));
    rd(RegStatus, status);
    check(!status[StatusArmed], "arm cleared by the apply");
    check(status[StatusReasons+:7] == expect_reasons, $sformatf(
          "refusal reasons %07b, expected %07b", status[StatusReasons+:7], expect_reasons));
    rd_expect(RegConfigErrorCount, errors_before + 32'(!expect_done), "refused applies");
  endtask

  // applies in PTP mode: the period rules, the epoch label of a new period, a skipped label
  task automatic test_ptp_apply();
    logic [31:0] status;
    logic [31:0] errors_before;
    wait_group_delay_init();
    model_cfg_reset();

    // GPS mode ignores the grid fields and takes any legal period
    write_shadow(1'b0, 3'd0, 1'b0, 9'd200, 10'd3);
    ptp_apply_at(32'd10, 1'b0, 32'd0, 10'd0, 1'b1, '0);
    model_apply(1'b0, 3'd0, 1'b0, 9'd200, 10'd3, 32'd10);
    check_cfg("GPS apply of 3 ms off the grid");

    // PTP mode: the period in force does not divide 1000 ms
    wr(RegTimeSource, 32'h1);
    ptp_apply_at(32'd20, 1'b0, 32'd0, 10'd0, 1'b0, ReasonPtpPeriod);
    wr(RegShPhase, 32'd11);
    ptp_apply_at(32'd21, 1'b0, 32'd0, 10'd0, 1'b0, ReasonPtpPeriod);

    // a new period that does not divide 1000 ms is off its grid as well
    wr(RegShPulsePeriod, 32'd7);
    ptp_apply_at(32'd30, 1'b0, 32'd0, 10'd0, 1'b0, ReasonPtpPeriod | ReasonPtpGrid);

    // a new period at a pulse off its grid, and at a pulse that applies a step
    wr(RegShPulsePeriod, 32'd500);
    ptp_apply_at(32'd40, 1'b0, 32'd0, 10'd500, 1'b0, ReasonPtpGrid);
    ptp_apply_at(32'd41, 1'b0, 32'd0, 10'd500, 1'b0, ReasonPtpGrid, 1'b1);

    // grid fields formed for another shadow period
    ptp_apply_at(32'd42, 1'b1, 32'd84, 10'd250, 1'b0, ReasonPtpGrid);

    // SH_PULSE_PERIOD written between a crossing and its pulse: the grid is the old shadow's
    rd(RegConfigErrorCount, errors_before);
    wr(RegApplyLabel, 32'd50);
    wr(RegCtrl, 32'h1);
    send_ptp_pulse(32'd49, 1'b1, 32'd98, 10'd500);
    idle(2);
    ptp_pulse.grid_label  = 32'd100;
    ptp_pulse.grid_period = 10'd500;
    ptp_pulse.grid_ok     = 1'b1;
    wr(RegShPulsePeriod, 32'd250);
    send_ptp_pulse(32'd50, 1'b1, 32'd100, 10'd500);
    idle(2);
    rd(RegStatus, status);
    check(!status[StatusArmed] && status[StatusReasons+:7] == ReasonPtpGrid, $sformatf(
          "period written before its pulse: status %08h", status));
    rd_expect(RegConfigErrorCount, errors_before + 1, "refused applies");
    check_cfg("refusals in PTP mode");

    // accepted at a boundary of the new period, with the label in its numbering
    ptp_apply_at(32'd60, 1'b1, 32'h0001_2345, 10'd250, 1'b1, '0);
    model_apply(1'b0, 3'd0, 1'b0, 9'd11, 10'd250, 32'h0001_2345);
    check_cfg("new period in PTP mode");

    // the period kept: a stepped pulse is accepted and keeps its own label
    wr(RegShPhase, 32'd12);
    wr(RegShRate, 32'd2);
    ptp_apply_at(32'd70, 1'b0, 32'd0, 10'd250, 1'b1, '0, 1'b1);
    model_apply(1'b0, 3'd2, 1'b0, 9'd12, 10'd250, 32'd70);
    check_cfg("same period at a stepped pulse");

    // a PTP refusal together with the rules of every mode
    wr(RegShPulsePeriod, 32'd125);
    wr(RegShRate, 32'd5);
    ptp_apply_at(32'd75, 1'b1, 32'd300, 10'd250, 1'b0,
                 ReasonPtpGrid | 7'(ReasonNotWhole) | 7'(ReasonRate));
    wr(RegShRate, 32'd3);
    ptp_apply_at(32'd76, 1'b1, 32'd304, 10'd125, 1'b0, 7'(ReasonNotWhole));
    wr(RegShRate, 32'd2);
    wr(RegShPulsePeriod, 32'd250);

    // SH_PULSE_PERIOD written in the pulse cycle is judged against the grid of the old shadow
    rd(RegConfigErrorCount, errors_before);
    wr(RegApplyLabel, 32'd78);
    wr(RegCtrl, 32'h1);
    fork
      wr(RegShPulsePeriod, 32'd125);
      begin
        show_ptp_pulse(32'd78, 1'b1, 32'd156, 10'd250, 1'b0, 1'b0,
                       cycle + 64'd1 - 64'(PtpPulseDelay));
        idle(1);
        #0.1 check(psel && penable && pready, "pulse outside the access cycle");
        send_pulse(32'd78);
      end
    join
    idle(2);
    rd(RegStatus, status);
    check(!status[StatusArmed] && status[StatusReasons+:7] == ReasonPtpGrid, $sformatf(
          "period written in the pulse cycle: status %08h", status));
    rd_expect(RegConfigErrorCount, errors_before + 1, "refused applies");
    wr(RegShPulsePeriod, 32'd250);

    // an armed label skipped by a step is refused as late, also with a new period
    for (int round = 0; round < 2; round++) begin
      int epochs_before;
      if (round == 1) wr(RegShPulsePeriod, 32'd500);
      rd(RegConfigErrorCount, errors_before);
      wr(RegIrqStatus, 32'hffff);
      wr(RegApplyLabel, 32'd80 + 32'(round * 10));
      wr(RegCtrl, 32'h1);
      epochs_before = epochs;
      send_ptp_pulse(32'd79 + 32'(round * 10), 1'b1, 32'd79, 10'(round ? 500 : 250));
      idle(2);
      rd_expect(RegCtrl, 32'h1, "armed before the step");
      send_ptp_pulse(32'd83 + 32'(round * 10), 1'b0, 32'd0, 10'(round ? 500 : 250), 1'b1);
      idle(2);
      rd(RegStatus, status);
      check(!status[StatusArmed] && status[StatusReasons+:7] == ReasonLatePtp, $sformatf(
            "label skipped by a step: status %08h", status));
      rd(RegIrqStatus, status);
      check(status[IrqConfigError] && !status[IrqApplyDone], "CONFIG_ERROR for a skipped label");
      rd_expect(RegConfigErrorCount, errors_before + 1, "skipped label counted");
      send_ptp_pulse(32'd80 + 32'(round * 10), 1'b1, 32'd80, 10'(round ? 500 : 250));
      idle(2);
      rd_expect(RegConfigErrorCount, errors_before + 1, "never left armed");
      check(epochs == epochs_before, "no epoch after a skipped label");
    end
    check_cfg("after skipped labels");

    // back to GPS: a new period is taken with the pulse's label whatever the grid fields
    wr(RegShPulsePeriod, 32'd100);
    wr(RegTimeSource, 32'h0);
    ptp_apply_at(32'd100, 1'b1, 32'd555, 10'd250, 1'b1, '0);
    model_apply(1'b0, 3'd2, 1'b0, 9'd12, 10'd100, 32'd100);
    check_cfg("GPS apply after PTP mode");
  endtask

  // what an apply leaves behind, to tell an ignored pulse from one the apply logic took
  typedef struct {
    logic [31:0] active0;
    logic [31:0] active1;
    logic [31:0] status;
    logic [31:0] ctrl;
    logic [31:0] errors;
    int epochs;
    int apply_pulses;
  } apply_view_t;

  task automatic apply_view(output apply_view_t view);
    rd(RegActive0, view.active0);
    rd(RegActive1, view.active1);
    rd(RegStatus, view.status);
    rd(RegCtrl, view.ctrl);
    rd(RegConfigErrorCount, view.errors);
    view.epochs = epochs;
    view.apply_pulses = apply_pulses;
  endtask

  // a generator pulse with the crossing cycle given, or a pulse of the source given
  task automatic send_stamped_pulse(input logic [31:0] label, input logic [63:0] crossing,
                                    input bit synchronized = 1'b0);
    show_ptp_pulse(label, 1'b1, label, 10'd1000, 1'b0, synchronized, crossing);
    @(negedge clk);
    send_pulse(label);
  endtask

  task automatic send_pulse_from(input bit source, input logic [31:0] label,
                                 input bit synchronized = 1'b0);
    show_ptp_pulse(label, 1'b1, label, 10'd1000, 1'b0, synchronized,
                   cycle + 64'd1 - 64'(PtpPulseDelay));
    @(negedge clk);
    source_forced      = 1'b1;
    source_force_value = source;
    send_pulse(label);
    source_forced = 1'b0;
  endtask

  // the last pulse was a pulse event, and the apply logic did not see it
  task automatic expect_ignored(input apply_view_t earlier, input logic [31:0] label,
                                input string what);
    apply_view_t later;
    logic [31:0] irq_status;
    apply_view(later);
    check(later.apply_pulses == earlier.apply_pulses, {what, ": pulse taken by the apply logic"});
    check(later.epochs == earlier.epochs, {what, ": epoch_o at an ignored pulse"});
    check(later.active0 == earlier.active0 && later.active1 == earlier.active1, $sformatf(
          "%s: ACTIVE0/1 %08h/%08h, expected %08h/%08h unchanged",
          what,
          later.active0,
          later.active1,
          earlier.active0,
          earlier.active1
          ));
    check(later.status == earlier.status, $sformatf(
          "%s: STATUS %08h, expected %08h unchanged", what, later.status, earlier.status));
    check(later.ctrl == earlier.ctrl, $sformatf(
          "%s: CTRL %08h, expected %08h unchanged", what, later.ctrl, earlier.ctrl));
    check(later.errors == earlier.errors, $sformatf(
          "%s: CONFIG_ERROR_COUNT %0d, expected %0d", what, later.errors, earlier.errors));
    rd(RegIrqStatus, irq_status);
    check(irq_status[IrqPulse] && !irq_status[IrqApplyDone] && !irq_status[IrqConfigError],
          $sformatf("%s: IRQ_STATUS %04h, expected PULSE alone", what, irq_status));
    rd_expect(RegLastLabel, label, {what, ": LAST_LABEL of the ignored pulse"});
    rd_expect(RegTimestampLo, pulse.timestamp[31:0], {what, ": TIMESTAMP_LO of the ignored pulse"});
  endtask

  // the last pulse met the armed label and the apply took effect as modelled
  task automatic expect_taken(input apply_view_t earlier, input string what);
    apply_view_t later;
    logic [31:0] irq_status;
    apply_view(later);
    check(later.apply_pulses == earlier.apply_pulses + 1, {
          what, ": pulse not taken by the apply logic"});
    check(later.epochs == earlier.epochs + 1, $sformatf(
          "%s: %0d epochs, expected one", what, later.epochs - earlier.epochs));
    check(!later.ctrl[0] && !later.status[StatusArmed], $sformatf(
          "%s: still armed, CTRL %08h", what, later.ctrl));
    check(later.status[StatusReasons+:7] == '0, $sformatf(
          "%s: refusal reasons %07b", what, later.status[StatusReasons+:7]));
    check(later.errors == earlier.errors, $sformatf(
          "%s: CONFIG_ERROR_COUNT %0d, expected %0d", what, later.errors, earlier.errors));
    rd(RegIrqStatus, irq_status);
    check(irq_status[IrqApplyDone] && !irq_status[IrqConfigError], $sformatf(
          "%s: IRQ_STATUS %04h, expected APPLY_DONE", what, irq_status));
    check_cfg(what);
  endtask

  // the last pulse was past the armed label and the apply was refused as late
  task automatic expect_late(input apply_view_t earlier, input string what);
    apply_view_t later;
    logic [31:0] irq_status;
    apply_view(later);
    check(later.apply_pulses == earlier.apply_pulses + 1, {
          what, ": pulse not taken by the apply logic"});
    check(later.epochs == earlier.epochs, {what, ": epoch_o at a late pulse"});
    check(later.active0 == earlier.active0 && later.active1 == earlier.active1, $sformatf(
          "%s: ACTIVE0/1 %08h/%08h, expected %08h/%08h unchanged",
          what,
          later.active0,
          later.active1,
          earlier.active0,
          earlier.active1
          ));
    check(!later.ctrl[0] && later.status[StatusReasons+:7] == ReasonLatePtp, $sformatf(
          "%s: CTRL %08h, STATUS %08h, expected disarmed with REFUSED_LATE",
          what,
          later.ctrl,
          later.status
          ));
    check(later.errors == earlier.errors + 1, $sformatf(
          "%s: CONFIG_ERROR_COUNT %0d, expected %0d", what, later.errors, earlier.errors + 1));
    rd(RegIrqStatus, irq_status);
    check(irq_status[IrqConfigError] && !irq_status[IrqApplyDone], $sformatf(
          "%s: IRQ_STATUS %04h, expected CONFIG_ERROR", what, irq_status));
  endtask

  // an accepted set, returning the cycle of its strobe
  task automatic ptp_set(output logic [63:0] strobe);
    int sets_before;
    sets_before = ptp_sets;
    wr(RegPtpCommand, 32'h1);
    idle(1);
    check(ptp_sets == sets_before + 1, "set refused");
    strobe = set_strobe_cycle;
  endtask

  task automatic arm(input logic [31:0] label);
    wr(RegApplyLabel, label);
    wr(RegCtrl, 32'h1);
    wr(RegIrqStatus, 32'hffff);
  endtask

  // generator pulses stamped before the strobe of the latest set, in PTP mode
  task automatic test_ptp_stale();
    apply_view_t view;
    logic [63:0] strobe;
    logic [63:0] first_strobe;
    logic [31:0] label;
    wait_group_delay_init();
    model_cfg_reset();
    wr(RegTimeSource, 32'h1);
    wr(RegPtpSetSecLo, 32'd8);
    idle(4);

    // stale pulses with the armed label and a later one, then a current pulse with the label
    label = 32'd8_151;
    wr(RegPtpSetNs, 32'd150_999_863);
    ptp_set(strobe);
    write_shadow(1'b0, 3'd0, 1'b0, 9'd21, 10'd1000);
    arm(label);
    apply_view(view);
    send_stamped_pulse(label, strobe - 64'd1);
    expect_ignored(view, label, "armed label stamped a cycle before the set's strobe");
    wr(RegIrqStatus, 32'hffff);
    send_stamped_pulse(label + 32'd1, strobe - 64'd1);
    expect_ignored(view, label + 32'd1, "later label stamped before the set's strobe");
    wr(RegIrqStatus, 32'hffff);
    send_stamped_pulse(label, strobe);
    model_apply(1'b0, 3'd0, 1'b0, 9'd21, 10'd1000, label);
    expect_taken(view, "armed label stamped in the set's strobe cycle");

    // the set's strobe in the cycle before the pulse, with the apply armed in the pulse cycle
    label = 32'd8_153;
    write_shadow(1'b0, 3'd0, 1'b0, 9'd22, 10'd1000);
    wr(RegApplyLabel, label);
    wr(RegIrqStatus, 32'hffff);
    idle(PtpPulseDelay + 4);
    apply_view(view);
    first_strobe = set_strobe_cycle;
    fork
      begin
        wr(RegPtpCommand, 32'h1);
        wr(RegCtrl, 32'h1);
      end
      begin
        idle(2);
        show_ptp_pulse(label, 1'b1, label, 10'd1000, 1'b0, 1'b0,
                       cycle + 64'd1 - 64'(PtpPulseDelay));
        idle(1);
        #0.1 check(psel && penable && pready && paddr == RegCtrl, "pulse outside the arm");
        send_pulse(label);
      end
    join
    check(set_strobe_cycle == pulse.timestamp - 64'd1, $sformatf(
          "set's strobe at %0d, pulse at %0d", set_strobe_cycle, pulse.timestamp));
    check(ptp_pulse.timestamp > first_strobe, "pulse not stamped after the earlier set");
    view.ctrl = 32'h1;
    view.status[StatusArmed] = 1'b1;
    expect_ignored(view, label, "set's strobe in the cycle before the pulse, arm in its cycle");
    wr(RegIrqStatus, 32'hffff);
    send_stamped_pulse(label, set_strobe_cycle + 64'd1);
    model_apply(1'b0, 3'd0, 1'b0, 9'd22, 10'd1000, label);
    expect_taken(view, "current pulse after the set in the cycle before");

    // the set's strobe in the pulse's own cycle; nothing can be armed yet, so only the unit's
    // apply strobe shows the pulse ignored
    label = 32'd8_155;
    idle(PtpPulseDelay + 4);
    wr(RegIrqStatus, 32'hffff);
    apply_view(view);
    first_strobe = set_strobe_cycle;
    fork
      wr(RegPtpCommand, 32'h1);
      begin
        idle(1);
        show_ptp_pulse(label, 1'b1, label, 10'd1000, 1'b0, 1'b0,
                       cycle + 64'd1 - 64'(PtpPulseDelay));
        idle(1);
        send_pulse(label);
      end
    join
    check(set_strobe_cycle == pulse.timestamp, $sformatf(
          "set's strobe at %0d, pulse at %0d", set_strobe_cycle, pulse.timestamp));
    check(ptp_pulse.timestamp > first_strobe, "pulse not stamped after the earlier set");
    expect_ignored(view, label, "set's strobe in the pulse's own cycle");
    write_shadow(1'b0, 3'd0, 1'b0, 9'd23, 10'd1000);
    arm(label);
    apply_view(view);
    send_stamped_pulse(label, set_strobe_cycle + 64'd1);
    model_apply(1'b0, 3'd0, 1'b0, 9'd23, 10'd1000, label);
    expect_taken(view, "current pulse after the set in the pulse cycle");

    // two sets in a row: a pulse stamped between their strobes is stale after the second
    label = 32'd8_157;
    write_shadow(1'b0, 3'd0, 1'b0, 9'd24, 10'd1000);
    idle(4);
    ptp_set(first_strobe);
    ptp_set(strobe);
    check(strobe == first_strobe + 64'd3, $sformatf(
          "strobes of the two sets %0d cycles apart", strobe - first_strobe));
    arm(label);
    apply_view(view);
    send_stamped_pulse(label, first_strobe + 64'd1);
    expect_ignored(view, label, "stamped between two sets");
    wr(RegIrqStatus, 32'hffff);
    send_stamped_pulse(label, strobe + 64'd1);
    model_apply(1'b0, 3'd0, 1'b0, 9'd24, 10'd1000, label);
    expect_taken(view, "stamped after the second of two sets");

    // A start armed two cycles after the access cycle of a set that falls in the crossing cycle of
    // the start's pulse. The start waits, and the next pulse, stamped after the set, is past the
    // label and refuses it.
    label = 32'd8_251;
    load_bank(1'b0, 1'b0, 64);
    write_shadow(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000);
    wr(RegPtpSetNs, 32'd251_999_863);
    wr(RegApplyLabel, label);
    wr(RegIrqStatus, 32'hffff);
    idle(PtpPulseDelay + 4);
    apply_view(view);
    fork
      begin
        wr(RegPtpCommand, 32'h1);
        wr(RegCtrl, 32'h1);
      end
      begin
        logic [63:0] crossing;
        idle(1);
        crossing = cycle;
        idle(PtpPulseDelay - 1);
        show_ptp_pulse(label, 1'b1, label, 10'd1000, 1'b0, 1'b1, crossing);
        idle(1);
        send_pulse(label);
      end
    join
    check(set_strobe_cycle == ptp_pulse.timestamp + 64'd1, $sformatf(
          "set's access cycle %0d, crossing %0d", set_strobe_cycle - 64'd1, ptp_pulse.timestamp));
    view.ctrl = 32'h1;
    view.status[StatusArmed] = 1'b1;
    expect_ignored(view, label, "start's pulse stamped in the set's access cycle");
    wr(RegIrqStatus, 32'hffff);
    send_stamped_pulse(label + 32'd1, cycle + 64'd1 - 64'(PtpPulseDelay), 1'b1);
    check(ptp_pulse.timestamp > set_strobe_cycle, "next pulse stamped before the set");
    expect_late(view, "first pulse after the set, past the start's label");
    check(!cfg.run, "data path started at a refused apply");

    // a start armed for a label ahead of the set's time takes effect
    wr(RegIrqStatus, 32'hffff);
    arm(label + 32'd2);
    apply_view(view);
    send_stamped_pulse(label + 32'd2, cycle + 64'd1 - 64'(PtpPulseDelay), 1'b1);
    model_apply(1'b1, 3'd0, 1'b0, 9'd200, 10'd1000, label + 32'd2);
    expect_taken(view, "start after the set");
  endtask

  // pulses of the other source meet an armed apply with its label and past it, then a pulse of the
  // source in force applies
  task automatic other_source_round(input bit ptp_mode, input logic [31:0] label,
                                    input logic [8:0] phase);
    apply_view_t view;
    string mode;
    string own;
    string other;
    mode  = ptp_mode ? "PTP" : "GPS";
    own   = ptp_mode ? "generator pulse" : "GPS pulse";
    other = ptp_mode ? "GPS pulse" : "generator pulse";
    wr(RegTimeSource, {31'h0, ptp_mode});
    write_shadow(1'b0, 3'd0, 1'b0, phase, 10'd1000);
    arm(label);
    apply_view(view);
    send_pulse_from(!ptp_mode, label);
    expect_ignored(view, label, $sformatf("%s with the armed label in %s mode", other, mode));
    wr(RegIrqStatus, 32'hffff);
    send_pulse_from(!ptp_mode, label + 32'd1);
    expect_ignored(view, label + 32'd1, $sformatf("%s past the armed label in %s mode", other, mode
                   ));
    wr(RegIrqStatus, 32'hffff);
    send_pulse_from(ptp_mode, label);
    model_apply(1'b0, 3'd0, 1'b0, phase, 10'd1000, label);
    expect_taken(view, $sformatf("%s with the armed label in %s mode", own, mode));
  endtask

  // pulses of the other source at the apply logic and at LOCKED
  task automatic test_ptp_source();
    apply_view_t view;
    logic [31:0] time_status;
    wait_group_delay_init();
    model_cfg_reset();

    other_source_round(1'b1, 32'd40, 9'd31);
    other_source_round(1'b0, 32'd50, 9'd32);

    // LOCKED is taken only from a generator pulse
    wr(RegTimeSource, 32'h1);
    send_pulse_from(1'b0, 32'd60, 1'b1);
    rd(RegTimeStatus, time_status);
    check(!time_status[2], $sformatf("TIME_STATUS %08h: LOCKED from a GPS pulse", time_status));
    send_pulse_from(1'b1, 32'd61, 1'b1);
    rd(RegTimeStatus, time_status);
    check(time_status[2], $sformatf(
          "TIME_STATUS %08h: no LOCKED from a synchronized generator pulse", time_status));
    send_pulse_from(1'b0, 32'd62, 1'b0);
    rd(RegTimeStatus, time_status);
    check(time_status[2], $sformatf("TIME_STATUS %08h: LOCKED cleared by a GPS pulse", time_status
          ));
    send_pulse_from(1'b1, 32'd63, 1'b0);
    rd(RegTimeStatus, time_status);
    check(!time_status[2], $sformatf(
          "TIME_STATUS %08h: LOCKED kept at an unsynchronized generator pulse", time_status));

    // pulses on their way at a TIME_SOURCE write keep the old source in the access cycle and the
    // two cycles after it
    for (int offset = 0; offset < 4; offset++) begin
      bit source;
      wr(RegTimeSource, 32'h0);
      idle(3);
      fork
        wr(RegTimeSource, 32'h1);
        begin
          idle(offset);
          show_ptp_pulse(32'd70 + 32'(offset), 1'b1, 32'd70 + 32'(offset), 10'd1000, 1'b0, 1'b1,
                         cycle + 64'd1 - 64'(PtpPulseDelay));
          idle(1);
          source = pulse_ptp;
          send_pulse(32'd70 + 32'(offset));
        end
      join
      check(source == (offset == 3), $sformatf(
            "time base model: source %0d of the pulse %0d cycles after the access cycle",
            source,
            offset
            ));
      rd(RegTimeStatus, time_status);
      check(time_status[2] == (offset == 3), $sformatf(
            "TIME_STATUS %08h after a synchronized pulse %0d cycles after the TIME_SOURCE access",
            time_status,
            offset
            ));
    end

    // an apply armed right behind the TIME_SOURCE write meets a pulse of the old source in its
    // access cycle, in both directions
    for (int direction = 0; direction < 2; direction++) begin
      logic [31:0] label;
      bit source;
      string what;
      label = 32'd80 + 32'(direction * 10);
      wr(RegTimeSource, 32'(direction));
      write_shadow(1'b0, 3'd0, 1'b0, 9'(33 + direction), 10'd1000);
      wr(RegApplyLabel, label);
      wr(RegIrqStatus, 32'hffff);
      idle(3);
      apply_view(view);
      fork
        begin
          wr(RegTimeSource, 32'(!direction));
          wr(RegCtrl, 32'h1);
        end
        begin
          idle(2);
          show_ptp_pulse(label, 1'b1, label, 10'd1000, 1'b0, 1'b0,
                         cycle + 64'd1 - 64'(PtpPulseDelay));
          idle(1);
          #0.1 check(psel && penable && pready && paddr == RegCtrl, "pulse outside the arm");
          source = pulse_ptp;
          send_pulse(label);
        end
      join
      check(source == 1'(direction), $sformatf("time base model: source %0d", source));
      view.ctrl = 32'h1;
      view.status[StatusArmed] = 1'b1;
      what = $sformatf("pulse of the old source (%0d) two cycles after the write", direction);
      expect_ignored(view, label, what);
      wr(RegIrqStatus, 32'hffff);
      send_pulse(label);
      model_apply(1'b0, 3'd0, 1'b0, 9'(33 + direction), 10'd1000, label);
      expect_taken(view, $sformatf("pulse of the new source (%0d)", !direction));
    end
  endtask

  initial begin
    rst_ni             = 1'b0;
    psel               = 1'b0;
    penable            = 1'b0;
    paddr              = '0;
    pwrite             = 1'b0;
    pwdata             = '0;
    pstrb              = '0;
    pprot              = '0;
    cycle_load_value   = 64'h0000_0001_ffff_ff00;
    cycle_load         = 1'b1;
    pulse_valid        = 1'b0;
    pulse              = '0;
    glitch             = 1'b0;
    missed             = 1'b0;
    holdover           = 1'b0;
    tracking           = 1'b0;
    holdover_enter     = 1'b0;
    instability        = 1'b0;
    instability_stream = '0;
    pair_fallback      = 1'b0;
    gap                = 1'b0;
    record             = 1'b0;
    framer_generation  = 1'b0;
    overrun            = '0;
    servo_status       = '0;
    step               = 1'b0;
    lock_lost          = 1'b0;
    local_start        = '0;
    local_run          = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    void'($value$plusargs("cycles=%d", watchdog_cycles));
    void'($urandom(32'd1));
    apply_reset();
    cycle_load = 1'b0;
    case (test_name)
      "reset_values": test_reset_values();
      "apb_random": test_apb_random();
      "apb_protocol": test_apb_protocol();
      "pslverr": test_pslverr();
      "coef": test_coef();
      "apply": test_apply();
      "irq": test_irq();
      "reset_traffic": test_reset_traffic();
      "servo": test_servo();
      "group_delay": test_group_delay();
      "prototype": test_prototype();
      "stop_bank": test_stop_bank();
      "time": test_time();
      "ptp_access": test_ptp_access();
      "ptp_refused": test_ptp_refused();
      "ptp_time": test_ptp_time();
      "ptp_capture": test_ptp_capture();
      "ptp_events": test_ptp_events();
      "ptp_status": test_ptp_status();
      "ptp_apply": test_ptp_apply();
      "ptp_stale": test_ptp_stale();
      "ptp_source": test_ptp_source();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    idle(4);
    $display("%s: %0d cycles", test_name, cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
