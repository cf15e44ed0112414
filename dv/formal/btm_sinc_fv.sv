module btm_sinc_fv
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 2,
    // 1: sample_ready always high, for the latency and wait bounds
    parameter bit Draining = 1'b0
) (
    input logic      clk,
    input logic      rst_ni,
    input cfg_t      cfg,
    input logic      word_valid,
    input mod_word_t word,
    input logic      sample_ready
);

  localparam int unsigned Depth = 8;
  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned SeqW = IndexW + 1;
  localparam int unsigned StreamIndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned TimeW = 5;
  localparam int unsigned Latency = 8;
  localparam int unsigned WaitBound = 5;
  localparam int unsigned StartBound = NumStreams + 5;
  localparam int unsigned CountW = 6;
  localparam int unsigned QueueDepth = 8;

  logic           word_ready;
  logic           sample_valid;
  stream_sample_t sample;
  logic           overrun;

  btm_sinc #(
      .NumStreams(NumStreams)
  ) u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .word_valid_i   (word_valid),
      .word_i         (word),
      .word_ready_o   (word_ready),
      .sample_valid_o (sample_valid),
      .sample_o       (sample),
      .sample_ready_i (sample_ready),
      .inject_enable_i(1'b0),
      .inject_mask_i  ('0),
      .inject_sample_i('0),
      .overrun_o      (overrun)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // words follow the valid/ready rules and name existing streams
  logic      word_wait_q;
  mod_word_t word_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) word_wait_q <= 1'b0;
    else word_wait_q <= word_valid && !word_ready;
  end

  always_ff @(posedge clk) word_q <= word;

  env_word_held :
  assume property (@(posedge clk) !rst_ni || !word_wait_q || (word_valid && word == word_q));

  env_stream :
  assume property (@(posedge clk) 32'(word.stream) < NumStreams);

  env_draining :
  assume property (@(posedge clk) !Draining || sample_ready);

  // words processed, in the order taken: stream, generation as the tag, and the cycle taken
  logic [     StreamW-1:0] stream_q        [Depth];
  logic                    tag_q           [Depth];
  logic [       TimeW-1:0] taken_q         [Depth];
  logic [        SeqW-1:0] in_seq_q;
  logic [        SeqW-1:0] out_seq_q;
  logic [        SeqW-1:0] owed;
  logic [       TimeW-1:0] now_q;
  logic                    take;
  logic                    give;
  logic [StreamIndexW-1:0] expected_stream;
  logic                    expected_tag;
  logic [       TimeW-1:0] age;

  assign take = word_valid && word_ready && cfg.run;
  assign give = sample_valid && sample_ready;
  assign owed = in_seq_q - out_seq_q;
  assign expected_stream = stream_q[IndexW'(out_seq_q)];
  assign expected_tag = tag_q[IndexW'(out_seq_q)];
  assign age = now_q - taken_q[IndexW'(out_seq_q)];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
      now_q     <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (take) in_seq_q <= in_seq_q + 1'b1;
      if (give) out_seq_q <= out_seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      stream_q[IndexW'(in_seq_q)] <= StreamIndexW'(word.stream);
      tag_q[IndexW'(in_seq_q)]    <= word.generation;
      taken_q[IndexW'(in_seq_q)]  <= now_q;
    end
  end

  // cycles since the last word taken or sample given, cycles of run since a start, and cycles an
  // offered word has waited in steady running
  logic [CountW-1:0] quiet_q;
  logic [CountW-1:0] running_q;
  logic [CountW-1:0] wait_q;
  logic              run_q;
  logic              steady;

  assign steady = cfg.run && run_q && running_q > CountW'(StartBound);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q   <= '0;
      running_q <= '0;
      wait_q    <= '0;
      run_q     <= 1'b0;
    end else begin
      run_q <= cfg.run;
      if (take || give) quiet_q <= '0;
      else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
      if (cfg.run && !run_q) running_q <= '0;
      else if (running_q != '1) running_q <= running_q + 1'b1;
      if (word_valid && !word_ready && steady) wait_q <= wait_q + 1'b1;
      else wait_q <= '0;
    end
  end

  // every sample is owed and is the oldest word not yet given, so each stream keeps its order
  sched_owed :
  assert property (@(posedge clk) !rst_ni || !give ||
      (owed != '0 && sample.stream == StreamW'(expected_stream) &&
       sample.generation == expected_tag));

  sched_credit :
  assert property (@(posedge clk) !rst_ni || (owed <= SeqW'(QueueDepth) && !overrun));

  // nothing is lost: a word owed is offered once the pipeline has had time for it
  sched_none_lost :
  assert property (@(posedge clk) !rst_ni || owed == '0 || sample_valid ||
      quiet_q <= CountW'(Latency));

  // bounds: a word comes out 8 cycles after it was taken when the output is not held, and an
  // offered word waits at most 4 cycles beyond the read slot while running
  sched_latency :
  assert property (@(posedge clk) !(rst_ni && Draining) || !give || age <= TimeW'(Latency));

  sched_wait :
  assert property (@(posedge clk) !(rst_ni && Draining) || wait_q <= CountW'(WaitBound));

  // reachability
  cover_output_stall :
  cover property (@(posedge clk) rst_ni && sample_valid && !sample_ready && give == 1'b0 &&
      word_valid && !word_ready);

  cover_same_stream :
  cover property (@(posedge clk) rst_ni && steady && wait_q == CountW'(WaitBound));

  cover_second_stream :
  cover property (@(posedge clk) rst_ni && give && sample.stream != '0);

  cover_restart :
  cover property (@(posedge clk) rst_ni && give && running_q < CountW'(StartBound) &&
      owed > SeqW'(1));

  // invariants for the induction: every word in flight holds one credit, and the queue holds the
  // oldest words owed in order
  logic [CountW-1:0] pipe_count;
  logic [QueueDepth-1:0] queue_match;
  logic [QueueDepth-1:0] queue_timely;

  always_comb begin
    pipe_count = CountW'(u_dut.valid_s1_q) + CountW'(u_dut.valid_s2_q) +
        CountW'(u_dut.valid_s3_q) + CountW'(u_dut.valid_s4_q) + CountW'(u_dut.valid_s5_q) +
        CountW'(u_dut.valid_s6_q) + CountW'(u_dut.valid_s7_q);
    for (int i = 0; i < QueueDepth; i++) begin
      queue_match[i] = (32'(i) >= 32'(u_dut.queue_count_q)) ||
          (u_dut.queue_q[3'(u_dut.queue_rd_q + 3'(i))].stream == StreamW'(stream_q[IndexW'(out_seq_q + SeqW'(i))]) &&
           u_dut.queue_q[3'(u_dut.queue_rd_q + 3'(i))].generation == tag_q[IndexW'(out_seq_q + SeqW'(i))]);
      queue_timely[i] = !Draining || (32'(i) >= 32'(u_dut.queue_count_q)) ||
          (now_q - taken_q[IndexW'(out_seq_q + SeqW'(i))] <= TimeW'(Latency));
    end
  end

  lemma_credit :
  assert property (@(posedge clk) !rst_ni ||
      (32'(u_dut.credit_used_q) == 32'(owed) &&
       32'(u_dut.queue_count_q) + 32'(pipe_count) == 32'(owed) &&
       u_dut.queue_wr_q == 3'(u_dut.queue_rd_q + 3'(u_dut.queue_count_q))));

  lemma_queue :
  assert property (@(posedge clk) !rst_ni || (&queue_match && &queue_timely));

  lemma_drained :
  assert property (@(posedge clk) !(rst_ni && Draining) || owed <= SeqW'(5));

endmodule
