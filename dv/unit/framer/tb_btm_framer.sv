module tb_btm_framer;
  import btm_pkg::*;
  import btm_framer_model_pkg::*;

  parameter int unsigned NumChannels = 8;

  localparam int unsigned Beats = record_beats(NumChannels);
  localparam int unsigned RingBeats = RecordsInFifo * Beats;
  // beats the read side may hold ahead of the stream (output buffer and reads in flight)
  localparam int unsigned ReadAhead = 4;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  cfg_t                   cfg;
  cfg_t                   cfg_gen                                                     [2];
  logic            [ 8:0] grid_span                                                   [2];
  int                     grid_span_model                                             [2];
  logic                   in_valid = 1'b0;
  channel_sample_t        in_data = '0;
  logic                   in_ready;
  logic            [63:0] tdata;
  logic            [ 7:0] tkeep;
  logic                   tlast;
  logic                   tvalid;
  logic                   tready = 1'b0;
  logic                   gap;
  logic                   record;
  logic                   generation_out;
  logic            [ 5:0] free_records;
  logic                   overrun;

  int unsigned            seed = 1;
  longint                 max_cycles = 1_000_000;
  int unsigned            ready_pct = 70;
  int unsigned            gap_pct = 20;
  bit                     saturate = 1'b0;
  int                     errors = 0;
  longint                 cycles = 0;

  framer_model            model;
  record_t                expected                                                    [$];
  beat_t                  received                                                    [$];
  logic                   generation = 1'b0;
  int unsigned            record_number = 0;

  // monitor state
  int                     rec_state = 0;  // 0 idle, 1 fate pending, 2 kept, 3 dropped
  bit                     rec_complete = 1'b0;
  bit                     started_generation;
  int                     kept_beats = 0;
  int                     sent_beats = 0;
  int                     start_outstanding = 0;
  bit                     run_seen = 1'b0;
  int                     records_done = 0;
  int                     records_checked = 0;
  int                     record_strobes = 0;
  int                     gaps_seen = 0;
  int                     epochs_seen = 0;
  int                     gap_flags_seen = 0;
  int                     max_gap_seen = 0;
  int                     abandoned = 0;
  int                     settling_seen = 0;
  int                     invalid_settled_seen = 0;
  int                     free_checks = 0;
  int                     free_low = 32;

  // tags as the grid would send them: label and index within the pulse interval
  int unsigned            tag_label = 0;
  int unsigned            tag_index = 0;
  int unsigned            tag_records = 8;
  bit                     tag_epoch = 1'b0;
  int unsigned            settle_left = 0;
  int unsigned            burst_left = 0;

  always #1.2207 clk = ~clk;

  btm_framer #(
      .NumChannels(NumChannels)
  ) dut (
      .clk           (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .cfg_gen_i     (cfg_gen),
      .grid_span_i   (grid_span),
      .in_valid_i    (in_valid),
      .in_i          (in_data),
      .in_ready_o    (in_ready),
      .tdata_o       (tdata),
      .tkeep_o       (tkeep),
      .tlast_o       (tlast),
      .tvalid_o      (tvalid),
      .tready_i      (tready),
      .gap_o         (gap),
      .record_o      (record),
      .generation_o  (generation_out),
      .free_records_o(free_records),
      .overrun_o     (overrun)
  );

  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  always @(negedge clk) tready = ($urandom_range(99) < ready_pct);

  function automatic void error(input string text);
    if (errors < 20) $display("ERROR: %s", text);
    errors++;
  endfunction

  function automatic void compare_record();
    record_t want;
    if (expected.size() == 0) begin
      error($sformatf("record of %0d beats with none expected", received.size()));
      return;
    end
    want = expected.pop_front();
    records_checked++;
    if (received.size() != want.beats.size()) begin
      error($sformatf(
            "record %0d has %0d beats, expected %0d",
            records_checked,
            received.size(),
            want.beats.size()
            ));
      return;
    end
    foreach (received[i]) begin
      if (received[i] !== want.beats[i]) begin
        error($sformatf(
              "record %0d (label %0d index %0d) beat %0d: %h, expected %h",
              records_checked,
              want.label,
              want.index,
              i,
              received[i],
              want.beats[i]
              ));
      end
    end
    if (received[0][2]) epochs_seen++;
    if (received[0][1]) settling_seen++;
    if (received[0][7] && !received[0][1]) invalid_settled_seen++;
    if (received[0][0]) begin
      gap_flags_seen++;
      $display("gap of %0d before label %0d index %0d generation %0d flags %b", received[0][31:16],
               want.label, want.index, want.generation, received[0][7:0]);
    end
    if (32'(received[0][31:16]) > max_gap_seen) max_gap_seen = 32'(received[0][31:16]);
  endfunction

  // every transfer, the drop decision and the model's view of the FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      model.reset();
      expected.delete();
      received.delete();
      rec_state = 0;
      kept_beats = 0;
      sent_beats = 0;
      run_seen = 1'b0;
      records_done = 0;
      record_strobes = 0;
    end else begin
      // fate of the record started in the previous cycle
      if (rec_state == 1) begin
        if (generation_out !== started_generation) error("generation_o does not follow the record");
        if (gap) begin
          gaps_seen++;
          model.dropped();
          rec_state = 3;
          if (rec_complete) begin
            model.end_dropped();
            rec_state = 0;
          end
          if (start_outstanding <= int'(RingBeats - Beats)) begin
            error($sformatf("record dropped with %0d beats outstanding", start_outstanding));
          end
        end else begin
          rec_state = 2;
          kept_beats += Beats;
          if (start_outstanding > int'(RingBeats - Beats + ReadAhead)) begin
            error($sformatf("record kept with %0d beats outstanding", start_outstanding));
          end
          if (rec_complete) begin
            expected.push_back(model.finish());
            records_done++;
            rec_state = 0;
          end
        end
      end else if (gap) begin
        error("gap strobe without a record start");
      end

      // slots held, within the read-ahead of the stream side
      if ((rec_state != 1) && !(run_seen && !cfg.run)) begin
        int outstanding;
        int low;
        int high;
        int held;
        outstanding = kept_beats - sent_beats;
        low = (outstanding > int'(ReadAhead)) ? (outstanding - int'(ReadAhead) + Beats - 1) / Beats : 0;
        high = (outstanding + Beats - 1) / Beats;
        held = RecordsInFifo - int'(free_records);
        if (held < low || held > high) begin
          error($sformatf("free_records_o %0d with %0d beats outstanding", free_records, outstanding
                ));
        end
        free_checks++;
        if (free_records < free_low) free_low = free_records;
      end

      // run falling abandons the record in progress
      if (run_seen && !cfg.run) begin
        if (rec_state == 2) begin
          kept_beats -= Beats;
          abandoned++;
        end
        rec_state = 0;
        model.stop();
      end
      if (!cfg.run) model.stop();
      run_seen = cfg.run;

      if (in_valid && in_ready && cfg.run) begin
        if (in_data.channel == 0) begin
          if (rec_state == 2) error("record started before the last one ended");
          model.start(in_data, cfg_gen, grid_span_model);
          started_generation = in_data.generation;
          start_outstanding = kept_beats - sent_beats;
          rec_state = 1;
          rec_complete = 1'b0;
        end
        model.add(in_data);
        if (32'(in_data.channel) == NumChannels - 1) begin
          rec_complete = 1'b1;
          if (rec_state == 2) begin
            expected.push_back(model.finish());
            records_done++;
            rec_state = 0;
          end else if (rec_state == 3) begin
            model.end_dropped();
            rec_state = 0;
          end
        end
      end

      if (tvalid && tready) begin
        sent_beats++;
        received.push_back(tdata);
        if (tlast) begin
          compare_record();
          received.delete();
        end
      end

      if (record) record_strobes++;
      if (overrun) error("overrun strobe");
    end
  end

  // sends one sample, holding it until the handshake
  task automatic send(input channel_sample_t sample);
    while ($urandom_range(99) < gap_pct) @(negedge clk);
    in_valid = 1'b1;
    in_data  = sample;
    while (!in_ready) @(negedge clk);
    @(negedge clk);
    in_valid = 1'b0;
    in_data  = '0;
  endtask

  task automatic send_record(input int upto);
    tick_tag_t tag;
    bit settling_record;
    int unsigned bad_channel;
    tag = '0;
    tag.label = tag_label;
    tag.index = tag_index;
    tag.epoch = tag_epoch;
    tag.locked = $urandom_range(1);
    tag.holdover = ($urandom_range(99) < 20);
    tag.slewing = ($urandom_range(99) < 20);
    tag.step = ($urandom_range(99) < 10);
    tag_epoch = 1'b0;
    if (tag_index + 1 >= tag_records) begin
      tag_index = 0;
      tag_label++;
    end else begin
      tag_index++;
    end
    // the first records of a generation are invalid on some channel, later ones rarely
    // after settling, runs of invalid records must not set the flag again
    if ((settle_left == 0) && (burst_left == 0) && ($urandom_range(99) < 3)) burst_left = 3;
    settling_record = (settle_left != 0) || (burst_left != 0);
    if (settle_left != 0) settle_left--;
    else if (burst_left != 0) burst_left--;
    bad_channel = $urandom_range(upto - 1);
    for (int c = 0; c < upto; c++) begin
      channel_sample_t s;
      s = '0;
      s.channel = ChannelW'(c);
      s.sample = sample_t'($urandom);
      s.flags = sample_flags_t'($urandom_range(15));
      s.flags.invalid = ($urandom_range(999) < 2) || (settling_record && (c == bad_channel));
      s.pair = pair_status_t'($urandom_range(7));
      s.generation = generation;
      s.tag = tag;
      send(s);
    end
    record_number++;
  endtask

  task automatic send_records(input int count);
    repeat (count) send_record(NumChannels);
  endtask

  // a new configuration takes effect with the next record of the other generation
  task automatic apply(input int rate, input int period_ms, input int label);
    cfg_t next;
    next = cfg;
    next.rate = RateW'(rate);
    next.pulse_period_ms = PulsePeriodW'(period_ms);
    next.epoch_label = LabelW'(label);
    next.generation = ~generation;
    cfg_gen[~generation] = next;
    grid_span_model[~generation] = $urandom_range(8);
    grid_span[~generation] = 9'(grid_span_model[~generation]);
    cfg = next;
    generation = ~generation;
    tag_label = label;
    tag_index = 0;
    tag_records = (period_ms * 4) >> rate;
    tag_epoch = 1'b1;
    settle_left = $urandom_range(6);
  endtask

  task automatic set_run(input bit value);
    if (value && !cfg.run) begin
      settle_left = $urandom_range(6);
      grid_span_model[generation] = $urandom_range(8);
      grid_span[generation] = 9'(grid_span_model[generation]);
      tag_epoch = 1'b1;
    end
    cfg.run = value;
    cfg_gen[0].run = value;
    cfg_gen[1].run = value;
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    ready_pct = 100;
    while (expected.size() != 0 || tvalid) begin
      @(negedge clk);
      guard++;
      if (guard > 200000) $fatal(1, "drain stuck with %0d records expected", expected.size());
    end
    repeat (8) @(negedge clk);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("saturate=%d", saturate));
    void'($urandom(seed));
    model = new(NumChannels);

    cfg = '0;
    cfg.rate = 3'd0;
    cfg.pulse_period_ms = 10'd2;
    cfg.epoch_label = 32'd1000;
    cfg_gen[0] = cfg;
    cfg_gen[1] = cfg;
    grid_span_model = '{0, 0};
    grid_span = '{9'd0, 9'd0};

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // stopped: samples accepted and discarded
    send_records(2);
    set_run(1'b1);

    // streaming under random backpressure, past the end of settling for small records
    begin
      int ready_keep;
      ready_keep = ready_pct;
      send_records((NumChannels > 16) ? 160 : 400);
      ready_pct = ready_keep;
    end

    // the FIFO fills, then an epoch arrives while it is full
    ready_pct = 0;
    send_records(36);
    apply(2, 3, 5000);
    send_records(6);
    ready_pct = 60;
    send_records(40);

    // epochs with short pulse intervals, bursts of backpressure
    for (int round = 0; round < 6; round++) begin
      ready_pct = (round % 3 == 0) ? 0 : 20 + 30 * (round % 3);
      begin
        int rate;
        rate = $urandom_range(4);
        // a whole number of records per pulse, one to twelve
        apply(rate, $urandom_range(1, 3) * ((rate < 2) ? 1 : (1 << rate) / 4), $urandom);
      end
      send_records((NumChannels > 16) ? 12 : 40);
    end
    ready_pct = 70;
    send_records(10);

    // run falls in the middle of a record while whole records wait in the FIFO
    ready_pct = 0;
    send_records(5);
    send_record((NumChannels + 1) / 2);
    @(negedge clk);
    set_run(1'b0);
    repeat (3) send_record(NumChannels);
    ready_pct = 50;
    repeat (20) @(negedge clk);
    set_run(1'b1);
    send_records(12);
    // fill again, so a reservation left behind by the stop would show
    ready_pct = 0;
    send_records(34);
    ready_pct = 60;
    send_records(10);
    drain();

    // reset with records in the FIFO and one on the stream
    ready_pct = 0;
    send_records(6);
    ready_pct = 100;
    repeat (Beats / 2 + 1) @(negedge clk);
    rst_n = 1'b0;
    ready_pct = 40;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    send_records(20);
    drain();

    // gap count saturation: more than 65535 records lost in a row
    if (saturate) begin
      ready_pct = 0;
      gap_pct   = 0;
      send_records(32 + 65540);
      ready_pct = 100;
      repeat (RingBeats + 16) @(negedge clk);
      send_records(2);
      drain();
      if (max_gap_seen != 65535) error($sformatf("largest gap count %0d", max_gap_seen));
    end

    drain();
    if (record_strobes != records_done) begin
      error($sformatf("%0d record strobes for %0d records", record_strobes, records_done));
    end
    if (NumChannels > 1 && abandoned == 0) error("no record was abandoned by a stop");
    if (gaps_seen == 0 || gap_flags_seen == 0 || epochs_seen < 3) begin
      error($sformatf("gaps %0d, gap flags %0d, epochs %0d", gaps_seen, gap_flags_seen, epochs_seen
            ));
    end
    if (settling_seen < 3 || free_low != 0) begin
      error($sformatf("settling records %0d, fewest free records %0d", settling_seen, free_low));
    end
    $display("%0d settling records, %0d invalid records after settling, %0d free_records_o checks",
             settling_seen, invalid_settled_seen, free_checks);
    $display("checked %0d records, %0d dropped, %0d with the gap flag, %0d epochs, %0d cycles",
             records_checked, gaps_seen, gap_flags_seen, epochs_seen, cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
