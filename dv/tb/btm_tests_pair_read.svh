// the estimator's start values, as PAIR_READ_DATA gives them per select
function automatic bit [31:0] pair_start_readout(input int unsigned select);
  btm_pair_estimator start;
  start = new();
  if (M == 1) return 32'h0;
  case (select)
    PairSelectTrim: return 32'(start.trim_out());
    PairSelectGain: return 32'(start.gain_out());
    PairSelectStatus: return start.status();
    default: return 32'h0;
  endcase
endfunction

// write PAIR_READ, one idle cycle, read PAIR_READ_DATA. the write's setup phase comes in the cycle
// after the call, and the task returns in the read's last access cycle, so calls follow back to back
task automatic pair_read_early(input int unsigned c, input int unsigned select,
                               input longint unsigned release_count, output bit [31:0] value,
                               output longint unsigned setup);
  while (host.busy) @(posedge clk);
  host.busy = 1;

  @(negedge clk);
  setup = cycle - release_count;
  apb.psel = 1;
  apb.penable = 0;
  apb.pwrite = 1;
  apb.paddr = RegPairRead;
  apb.pwdata = {22'h0, 2'(select), 1'b0, 7'(c)};
  apb.pstrb = 4'hf;
  apb.pprot = 3'b000;
  @(negedge clk);
  apb.penable = 1;
  host.wait_ready(RegPairRead, 8);
  if (apb.pslverr) fail($sformatf("PAIR_READ write of channel %0d select %0d: pslverr", c, select));

  @(negedge clk);
  apb.psel = 0;
  apb.penable = 0;
  apb.pwrite = 0;
  apb.pwdata = 32'h0;
  apb.pstrb = 4'h0;

  @(negedge clk);
  apb.psel  = 1;
  apb.paddr = RegPairReadData;
  @(negedge clk);
  apb.penable = 1;
  host.wait_ready(RegPairReadData, 8);
  value = apb.prdata;
  if (apb.pslverr) fail($sformatf("PAIR_READ_DATA read for channel %0d: pslverr", c));
  host.busy = 0;
endtask

// power-up reset with random RAM contents, then PAIR_READ from the first cycle after the
// synchronizer releases, while the clearing sweep runs, and again for every channel after it
task automatic test_pair_read_reset();
  int unsigned early_channels[$];
  int unsigned early_errors, late_errors, late_reads;
  longint unsigned release_count, setup;
  bit [31:0] value, expected;

  // power-up as in reset_dut, but with no access before the pair reads
  $assertoff;
  repeat (PowerUpEdges) @(posedge clk);
  #(PeriodNs * 0.3);
  host.idle();
  rst_n = 1'b0;
  #(PeriodNs * 0.05);
  $asserton;
  repeat (16) @(negedge clk);
  model.reset();
  tracker.reset();
  rst_n = 1'b1;
  sink_live = 1;
  @(posedge clk);
  @(posedge clk);
  #(PeriodNs * 0.1);
  release_count = cycle;

  // channel 116 first, then the middle, the last and the first one, every select
  early_channels = '{116 % C, C / 2, C - 1, 0};
  early_errors = 0;
  foreach (early_channels[k]) begin
    for (int select = 0; select < 4; select++) begin
      pair_read_early(early_channels[k], select, release_count, value, setup);
      expected = pair_start_readout(select);
      $display("pair read in the sweep: setup cycle %0d, channel %0d select %0d, %08h, start value %08h",
               setup, early_channels[k], select, value, expected);
      if (k == 0 && select == 0 && setup != 0)
        fail($sformatf("first PAIR_READ write in cycle %0d after the release, expected 0", setup));
      if (value != expected) begin
        early_errors++;
        fail($sformatf(
             "PAIR_READ_DATA %08h for channel %0d select %0d written in cycle %0d after the release, start value %08h",
             value,
             early_channels[k],
             select,
             setup,
             expected
             ));
      end
    end
  end
  if (setup >= 125) fail($sformatf("the reads in the sweep ended in cycle %0d, beyond 125", setup));
  @(negedge clk);
  host.idle();

  // every channel once the sweep is over
  while (cycle < release_count + 200) @(posedge clk);
  late_errors = 0;
  late_reads  = 0;
  for (int c = 0; c < C; c++) begin
    for (int select = 0; select < 4; select++) begin
      pair_read_early(c, select, release_count, value, setup);
      expected = pair_start_readout(select);
      late_reads++;
      if (value != expected) begin
        if (late_errors < 8)
          fail($sformatf(
               "PAIR_READ_DATA %08h for channel %0d select %0d written in cycle %0d after the release, start value %08h",
               value,
               c,
               select,
               setup,
               expected
               ));
        else errors++;
        late_errors++;
      end
    end
  end
  @(negedge clk);
  host.idle();
  $display("pair read after reset: %0d reads in the sweep with %0d errors, %0d reads from cycle 200 with %0d errors",
           4 * early_channels.size(), early_errors, late_reads, late_errors);
endtask
