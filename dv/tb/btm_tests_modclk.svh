// offset changes of mod_clk_b_o at a start and while running, and a reset while both clocks are
// high. the clock monitor checks every edge, and the test checks that it saw these changes.
task automatic wait_clock_offset(input int unsigned offset);
  int unsigned periods;
  periods = 0;
  while (clock_offset != offset) begin
    @(posedge mod_clk_b);
    periods++;
    if (periods > 40_000) begin
      fail($sformatf("mod_clk_b_o has not moved to offset %0d within %0d periods", offset, periods));
      return;
    end
  end
endtask

task automatic test_modclk();
  int unsigned expected_old[3] = '{200, 399, 200};
  int unsigned expected_new[3] = '{399, 1, 0};
  set_tones(0.25);
  bring_up(1e-3);
  prepare_bank(0, 64, 0);

  // 200 to 399 at the start, then 399 to 1 while running, which leaves one period without an edge
  // of B
  start_first(0, 0, 399, 1);
  run_records(4);
  apply_next(0, 0, 1, 1);
  wait_clock_offset(1);
  run_records(4);

  // reset about 100 cycles into the span in which A and B are both high
  polling = 0;
  while (host.busy) @(posedge clk);
  do @(posedge clk); while (!(mod_clk_a && mod_clk_b));
  repeat (99) @(posedge clk);
  #(PeriodNs * 0.37);
  disable_pulses();
  reset_dut();
  if (clock_resets_high != 1) fail($sformatf("%0d resets met both clocks high", clock_resets_high));

  // restart at offset 0
  load_prototype();
  program_servo(1);
  prepare_bank(0, 64, 0);
  start_first(0, 0, 0, 1);
  wait_clock_offset(0);
  run_records(4);

  // each change lengthens only the low time before the first edge at the new offset
  if (clock_changes.size() != 3)
    fail($sformatf("%0d offset changes of mod_clk_b_o seen, expected 3", clock_changes.size()));
  foreach (clock_changes[k]) begin
    longint low;
    if (k >= 3) break;
    low = 200 + (longint'(expected_new[k]) - longint'(expected_old[k]) + 400) % 400;
    $display("offset change %0d to %0d, low for %0d cycles", clock_changes[k].old_offset,
             clock_changes[k].new_offset, clock_changes[k].low_cycles);
    if (clock_changes[k].old_offset != expected_old[k] ||
        clock_changes[k].new_offset != expected_new[k] || clock_changes[k].low_cycles != low)
      fail($sformatf(
           "offset change %0d to %0d with a low time of %0d cycles, expected %0d to %0d with %0d",
           clock_changes[k].old_offset,
           clock_changes[k].new_offset,
           clock_changes[k].low_cycles,
           expected_old[k],
           expected_new[k],
           low
           ));
  end
endtask
