module tb_btm_local_cfg;
  import btm_pkg::*;

  localparam int unsigned Period = CyclesPerPeriod;
  localparam longint SwitchCycles = 1024 * Period;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;
  cfg_t                     cfg;
  logic        [      31:0] mod_period;
  logic        [PhaseW-1:0] mod_phase;
  logic                     gen_done = 1'b0;
  cfg_t                     cfg_local;
  logic                     local_run;

  int unsigned              seed = 1;
  longint                   max_cycles = 20_000_000;
  int unsigned              period_base = 32'h0000_0c00;
  longint                   cyc = 0;
  int                       errors = 0;

  always #1.2207 clk = ~clk;

  // time base: the phase counts 0 to 399 and the period steps when it wraps
  always @(posedge clk) cyc <= cyc + 1;
  assign mod_phase  = PhaseW'(cyc % Period);
  assign mod_period = period_base + 32'(cyc / Period);

  btm_local_cfg dut (
      .clk         (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .mod_period_i(mod_period),
      .mod_phase_i (mod_phase),
      .gen_done_i  (gen_done),
      .cfg_local_o (cfg_local),
      .local_run_o (local_run)
  );

  function automatic void error(input string text);
    if (errors < 20) $display("ERROR cycle %0d: %s", cyc, text);
    errors++;
  endfunction

  function automatic cfg_t reset_cfg();
    cfg_t c;
    c = '0;
    c.phase_offset = DefaultPhaseOffset;
    c.pulse_period_ms = DefaultPulsePeriodMs;
    return c;
  endfunction

  // model: the switch rule as the specification states it
  cfg_t   model_cfg;
  bit     model_done = 1'b0;
  int     switches = 0;
  int     switches_running = 0;
  int     waits_for_done = 0;
  int     done_in_boundary = 0;
  longint last_switch_cycle = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_cfg  = reset_cfg();
      model_done = 1'b0;
    end else begin
      bit boundary;
      bit done_seen;
      boundary  = ((mod_period % 1024) == 0) && (mod_phase == 0);
      done_seen = model_done || gen_done;
      if (boundary && gen_done) done_in_boundary++;
      if (boundary && (cfg.generation != model_cfg.generation) &&
          (!model_cfg.run || done_seen)) begin
        if (model_cfg.run) switches_running++;
        model_cfg  = cfg;
        model_done = 1'b0;
        switches++;
        last_switch_cycle = cyc;
      end else begin
        if (boundary && (cfg.generation != model_cfg.generation)) waits_for_done++;
        if (gen_done) model_done = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (cyc > max_cycles) $fatal(1, "watchdog: %0d cycles", cyc);
    if (cfg_local !== model_cfg) begin
      error($sformatf("cfg_local %h, expected %h", cfg_local, model_cfg));
    end
    if (local_run !== model_cfg.run) error("local_run_o differs from the expected run bit");
  end

  // stimulus helpers, driven at the falling edge
  task automatic cycles(input longint n);
    repeat (n) @(negedge clk);
  endtask

  task automatic apply(input bit run);
    cfg_t next;
    @(negedge clk);
    next = cfg;
    next.run = run;
    next.rate = RateW'($urandom_range(4));
    next.bank = 1'($urandom_range(1));
    next.phase_offset = PhaseW'($urandom_range(399));
    next.pulse_period_ms = PulsePeriodW'($urandom_range(1, 1000));
    next.epoch_label = $urandom;
    next.generation = ~cfg.generation;
    cfg = next;
  endtask

  task automatic done_strobe();
    @(negedge clk);
    gen_done = 1'b1;
    @(negedge clk);
    gen_done = 1'b0;
  endtask

  // cycles from now until the falling edge count_before the next switch point, plus an offset
  function automatic longint to_boundary(input longint offset);
    longint now_in;
    now_in = ((longint'(mod_period) % 1024) * Period) + mod_phase;
    return SwitchCycles - now_in + offset;
  endfunction

  task automatic wait_switch(input int count);
    int target;
    target = switches + count;
    while (switches < target) @(negedge clk);
  endtask

  task automatic expect_no_switch(input longint span);
    int count_before;
    count_before = switches;
    cycles(span);
    if (switches != count_before) error("a switch happened without a done strobe");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("period_base=%h", period_base));
    void'($urandom(seed));
    cfg = reset_cfg();
    #0.5 rst_n = 1'b0;
    cycles(4);
    rst_n = 1'b1;

    // a start needs no done strobe
    cycles($urandom_range(10, 4000));
    apply(1'b1);
    wait_switch(1);

    // running: the switch waits for the done strobe, which comes long count_before the switch point
    apply(1'b1);
    expect_no_switch(to_boundary(10));
    cycles($urandom_range(100, 100000));
    done_strobe();
    wait_switch(1);

    // the strobe in the cycle of the switch point itself
    apply(1'b1);
    cycles(to_boundary(0));
    gen_done = 1'b1;
    @(negedge clk);
    gen_done = 1'b0;
    cycles(2);
    if (last_switch_cycle != cyc - 3) error("no switch with the strobe in the switch cycle");

    // the strobe one cycle after the switch point waits for the next one
    apply(1'b1);
    cycles(to_boundary(0));
    done_strobe();
    expect_no_switch(to_boundary(-10));
    wait_switch(1);

    // a stop takes effect after its done strobe, a restart without one
    apply(1'b0);
    cycles($urandom_range(100, 300000));
    done_strobe();
    wait_switch(1);
    if (local_run) error("local run still set after a stop");
    apply(1'b1);
    wait_switch(1);

    // reset with a strobe latched: cfg_local returns to the reset value and the latch is lost
    apply(1'b1);
    done_strobe();
    cycles($urandom_range(10, 1000));
    rst_n = 1'b0;
    cycles(3);
    cfg   = reset_cfg();
    rst_n = 1'b1;
    apply(1'b1);
    wait_switch(1);
    apply(1'b1);
    expect_no_switch(to_boundary(20));
    done_strobe();
    wait_switch(1);

    // random applies, strobes and stops
    for (int i = 0; i < 12; i++) begin
      apply($urandom_range(99) < 80);
      cycles($urandom_range(1, 2 * SwitchCycles));
      if ($urandom_range(99) < 70) done_strobe();
      cycles($urandom_range(1, SwitchCycles));
      if (cfg_local.generation != cfg.generation) begin
        done_strobe();
        wait_switch(1);
      end
    end
    cycles(100);

    if (switches_running < 8 || waits_for_done < 3 || done_in_boundary < 1) begin
      error($sformatf(
            "coverage: %0d switches while running, %0d waits, %0d strobes at the point",
            switches_running,
            waits_for_done,
            done_in_boundary
            ));
    end
    $display("%0d switches, %0d while running, %0d waits for a done strobe, %0d cycles", switches,
             switches_running, waits_for_done, cyc);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
