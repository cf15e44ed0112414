module tb_btm_timebase_ptp_drop;
  import btm_pkg::*;
  import btm_ptp_pkg::*;

  localparam longint Second = 64'd1_800_000_000;
  localparam longint BoundaryNs = 64'd1_000_000;
  localparam int unsigned PeriodMs = 1;
  localparam int Rounds = 40;
  localparam int PushBound = 2000;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock edge, so the asynchronous reset acts on the power-up state
  initial #0.1 rst_ni = 1'b0;
  always #1.221 clk = ~clk;

  logic set_valid = 1'b0;
  ptp_set_t set_time = '0;
  logic addend_valid = 1'b0;
  logic [PtpAddendW-1:0] addend_value = PtpAddendNominal;

  ptp_time_t ptp_time;
  ptp_capture_t capture;
  logic [PtpFifoCountW-1:0] capture_count;
  logic captured;
  logic [1:0] lost;
  logic [2:0] pending;
  logic [PtpAddendW-1:0] addend_active;
  logic synchronized;
  logic ptp_pulse_valid;
  ptp_pulse_t ptp_pulse;
  logic applied;

  cfg_t cfg;
  servo_cfg_t servo_cfg;
  logic [CycleW-1:0] cycle;
  logic [PhaseW-1:0] mod_phase;
  logic [31:0] mod_period;
  logic pulse_valid;
  pulse_t pulse;
  logic pulse_ptp;
  logic glitch;
  logic missed;
  logic holdover;
  logic tracking;
  logic holdover_enter;
  logic ctx_valid;
  interval_ctx_t ctx;
  servo_status_t servo_status;
  logic lock_lost;
  logic step_strobe;

  btm_ptp ptp (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .ptp_event_i       (2'b00),
      .cycle_i           (cycle),
      .mod_period_i      (mod_period),
      .mod_phase_i       (mod_phase),
      .period_ms_i       (10'(PeriodMs)),
      .shadow_period_ms_i(10'(PeriodMs)),
      .set_valid_i       (set_valid),
      .set_time_i        (set_time),
      .step_valid_i      (1'b0),
      .step_i            ('0),
      .addend_valid_i    (addend_valid),
      .addend_i          (addend_value),
      .sync_valid_i      (1'b0),
      .sync_i            (1'b0),
      .event_enable_i    (2'b00),
      .latch_i           (1'b0),
      .pop_i             (1'b0),
      .time_o            (ptp_time),
      .capture_o         (capture),
      .capture_count_o   (capture_count),
      .captured_o        (captured),
      .lost_o            (lost),
      .pending_o         (pending),
      .addend_o          (addend_active),
      .synchronized_o    (synchronized),
      .pulse_valid_o     (ptp_pulse_valid),
      .pulse_o           (ptp_pulse),
      .applied_o         (applied)
  );

  btm_timebase timebase (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .timepulse_i       (1'b0),
      .cfg_i             (cfg),
      .window_i          (DefaultWindow),
      .miss_limit_i      (DefaultMissLimit),
      .next_label_valid_i(1'b0),
      .next_label_i      ('0),
      .epoch_i           (1'b0),
      .servo_cfg_i       (servo_cfg),
      .time_source_i     (1'b1),
      .ptp_pulse_valid_i (ptp_pulse_valid),
      .ptp_pulse_i       (ptp_pulse),
      .cycle_o           (cycle),
      .mod_phase_o       (mod_phase),
      .mod_period_o      (mod_period),
      .pulse_valid_o     (pulse_valid),
      .pulse_o           (pulse),
      .pulse_ptp_o       (pulse_ptp),
      .glitch_o          (glitch),
      .missed_o          (missed),
      .holdover_o        (holdover),
      .tracking_o        (tracking),
      .holdover_enter_o  (holdover_enter),
      .ctx_valid_o       (ctx_valid),
      .ctx_o             (ctx),
      .servo_status_o    (servo_status),
      .lock_lost_o       (lock_lost),
      .step_o            (step_strobe)
  );

  int errors = 0;
  longint sim_cycle = 0;

  // generator pulses in order, and the labels the registers were shown that still owe a context
  logic [LabelW-1:0] generator_labels[$];
  logic [LabelW-1:0] shown_labels[$];
  longint shown_cycles[$];
  int generator_count = 0;
  int shown_count = 0;
  int context_count = 0;
  int withheld_count = 0;
  int rounds_with_drop = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 40) $display("error at cycle %0d: %s", sim_cycle, message);
  endtask

  // The registers' view: a shown pulse is the generator pulse of the cycle before, and every shown
  // pulse gets exactly one context with its label, in order. A generator pulse not shown gets none.
  always @(posedge clk) begin
    if (rst_ni) begin
      sim_cycle <= sim_cycle + 1;
      if (pulse_valid) begin
        if (generator_labels.size() == 0) fail("time base pulse with no generator pulse");
        else if (pulse.label !== generator_labels[$])
          fail($sformatf(
               "time base pulse label %0d, generator %0d", pulse.label, generator_labels[$]));
        if (pulse_ptp !== 1'b1) fail("generator pulse shown without pulse_ptp_o");
        shown_labels.push_back(pulse.label);
        shown_cycles.push_back(sim_cycle);
        shown_count++;
      end
      if (ctx_valid) begin
        context_count++;
        if (shown_labels.size() == 0) fail($sformatf("context %0d with no shown pulse", ctx.label));
        else begin
          if (ctx.label !== shown_labels[0])
            fail($sformatf("context label %0d, oldest shown pulse %0d", ctx.label, shown_labels[0]
                 ));
          if (sim_cycle - shown_cycles[0] > PushBound)
            fail($sformatf("context %0d cycles after its pulse", sim_cycle - shown_cycles[0]));
          void'(shown_labels.pop_front());
          void'(shown_cycles.pop_front());
        end
      end
      if (ptp_pulse_valid) begin
        generator_labels.push_back(ptp_pulse.label);
        generator_count++;
      end
    end
  end

  task automatic set_clock(input longint sec, input longint ns);
    @(negedge clk);
    set_time.sec = 48'(sec);
    set_time.ns = 30'(ns);
    set_valid = 1'b1;
    @(negedge clk);
    set_valid = 1'b0;
  endtask

  task automatic wait_generator_pulse();
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (ptp_pulse_valid !== 1'b1 && waited < 10_000);
    if (waited >= 10_000) fail("no generator pulse after a set");
  endtask

  // Sets land the clock 181 ns before three boundaries in a row, each as soon as the pulse of the one
  // before is out. A new addend applied at the first pulse makes the servo form its reciprocal, so the
  // third pulse arrives while the first context is still formed and the second waits in the inbox.
  task automatic round(input int r);
    longint b;
    int shown_before;
    int generator_before;
    b = 64'd10 + 64'(r) * 8;
    shown_before = shown_count;
    generator_before = generator_count;
    @(negedge clk);
    addend_valid = 1'b1;
    addend_value = (r % 2 == 0) ? PtpAddendNominal + 32'd5_243 : PtpAddendNominal;
    @(negedge clk);
    addend_valid = 1'b0;
    set_clock(Second, b * BoundaryNs - 181);
    wait_generator_pulse();
    set_clock(Second, (b + 1) * BoundaryNs - 181);
    wait_generator_pulse();
    set_clock(Second, (b + 2) * BoundaryNs - 181);
    wait_generator_pulse();
    repeat (PushBound + 100) @(negedge clk);
    if (generator_count - generator_before != 3)
      fail($sformatf(
           "round %0d: %0d generator pulses, 3 expected", r, generator_count - generator_before));
    if (shown_count - shown_before < 3) rounds_with_drop++;
    withheld_count += (generator_count - generator_before) - (shown_count - shown_before);
  endtask

  initial begin
    cfg = '0;
    cfg.pulse_period_ms = 10'(PeriodMs);
    servo_cfg = '0;
    servo_cfg.slew_rate = DefaultSlewRate;
    servo_cfg.slew_limit = DefaultSlewLimit;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    repeat (20) @(negedge clk);
    for (int r = 0; r < Rounds; r++) round(r);
    if (shown_labels.size() != 0)
      fail($sformatf("%0d shown pulses left without a context", shown_labels.size()));
    if (context_count != shown_count)
      fail($sformatf("%0d contexts for %0d shown pulses", context_count, shown_count));
    if (rounds_with_drop == 0) fail("no generator pulse was dropped");
    $display(
        "RESULT ptp_drop %0d rounds of three close pulses, %0d generator pulses, %0d shown to the registers, %0d contexts, %0d withheld in %0d rounds",
        Rounds, generator_count, shown_count, context_count, withheld_count, rounds_with_drop);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("RESULT ptp_drop %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
