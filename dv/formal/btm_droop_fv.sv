module btm_droop_fv
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 2,
    // 1: out_ready always high, for the latency and wait bounds
    parameter bit Draining = 1'b0
) (
    input logic           clk,
    input logic           rst_ni,
    input cfg_t           cfg,
    input logic           word_valid,
    input stream_sample_t word,
    input logic           sample_ready
);

  localparam int unsigned Depth = 16;
  localparam int unsigned SeqW = $clog2(Depth) + 1;
  localparam int unsigned TimeW = 5;
  localparam int unsigned Latency = 8;
  localparam int unsigned WaitBound = 3;
  localparam int unsigned StartBound = NumStreams + 3;
  localparam int unsigned CountW = 6;
  localparam int unsigned StreamIndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  logic           word_ready;
  logic           sample_valid;
  stream_sample_t sample;
  logic           overrun;

  btm_droop #(
      .NumStreams(NumStreams)
  ) u_dut (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg),
      .in_valid_i (word_valid),
      .in_i       (word),
      .in_ready_o (word_ready),
      .out_valid_o(sample_valid),
      .out_o      (sample),
      .out_ready_i(sample_ready),
      .overrun_o  (overrun)
  );

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // inputs follow the valid/ready rules and name existing streams
  logic           word_wait_q;
  stream_sample_t word_q;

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

  // per stream: outputs owed, one per second input since the clear, and outputs given, with the
  // generation of the input that completes each pair as its tag and the cycle that input was taken
  logic [ SeqW-1:0] in_seq_q      [NumStreams];
  logic [ SeqW-1:0] out_seq_q     [NumStreams];
  logic             tag_q         [NumStreams] [Depth];
  logic [TimeW-1:0] taken_q       [NumStreams] [Depth];
  logic [TimeW-1:0] now_q;
  logic             take;
  logic             input_take;
  logic             run_rise;
  logic             run_q;
  logic             word_phase;
  logic             word_pair_gen;
  logic             phase_q       [NumStreams];
  logic             pair_gen_q    [NumStreams];
  logic             give;
  logic             word_stream;
  logic             sample_stream;
  logic [ SeqW-1:0] owed          [NumStreams];
  logic [ SeqW-1:0] owed_total;
  logic [ SeqW-2:0] out_slot;
  logic [TimeW-1:0] age;

  assign input_take = word_valid && word_ready && cfg.run;
  assign word_phase = phase_q[word_stream];
  assign word_pair_gen = pair_gen_q[word_stream];
  assign take = input_take && word_phase;
  assign run_rise = cfg.run && !run_q;
  assign give = sample_valid && sample_ready;
  assign word_stream = StreamIndexW'(word.stream);
  assign sample_stream = StreamIndexW'(sample.stream);
  assign out_slot = out_seq_q[sample_stream][SeqW-2:0];
  assign age = now_q - taken_q[sample_stream][out_slot];
  assign expected_tag = tag_q[sample_stream][out_slot];

  always_comb begin
    owed_total = '0;
    for (int s = 0; s < NumStreams; s++) begin
      owed[s] = in_seq_q[s] - out_seq_q[s];
      owed_total += owed[s];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        in_seq_q[s]  <= '0;
        out_seq_q[s] <= '0;
      end
      now_q <= '0;
      for (int s = 0; s < NumStreams; s++) phase_q[s] <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      if (run_rise) begin
        for (int s = 0; s < NumStreams; s++) phase_q[s] <= 1'b0;
      end else if (input_take) begin
        phase_q[word_stream] <= !phase_q[word_stream];
      end
      if (take) in_seq_q[word_stream] <= in_seq_q[word_stream] + 1'b1;
      if (give) out_seq_q[sample_stream] <= out_seq_q[sample_stream] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (input_take) pair_gen_q[word_stream] <= word.generation;
    if (take) begin
      tag_q[word_stream][in_seq_q[word_stream][SeqW-2:0]]   <= word.generation;
      taken_q[word_stream][in_seq_q[word_stream][SeqW-2:0]] <= now_q;
    end
  end

  // a generation starts on the first input of a pair, as the local switch makes it
  env_generation_on_pair :
  assume property (@(posedge clk) !rst_ni || !(word_valid && word_phase) ||
      word.generation == word_pair_gen);

  // cycles since the last word taken or sample given, cycles of run since a start, and cycles an
  // offered word has waited in steady running
  logic [CountW-1:0] quiet_q;
  logic [CountW-1:0] running_q;
  logic [CountW-1:0] wait_q;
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
      if (input_take || give) quiet_q <= '0;
      else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
      if (cfg.run && !run_q) running_q <= '0;
      else if (running_q != '1) running_q <= running_q + 1'b1;
      if (word_valid && !word_ready && steady) wait_q <= wait_q + 1'b1;
      else wait_q <= '0;
    end
  end

  // every output is owed, is the next one of its stream and carries the tag of its newest input
  sched_owed :
  assert property (@(posedge clk) !rst_ni || !give ||
      (32'(sample.stream) < NumStreams && owed[sample_stream] != '0 &&
       sample.generation == expected_tag));

  sched_credit :
  assert property (@(posedge clk) !rst_ni || (owed_total <= SeqW'(8) && !overrun));

  // nothing is lost: an output owed is offered once the pipeline has had time for it
  sched_none_lost :
  assert property (@(posedge clk) !rst_ni || owed_total == '0 || sample_valid ||
      quiet_q < CountW'(Latency + 1));

  // bounds: an output comes 8 cycles after its newest input when the output is not held, and an
  // offered input waits at most 2 cycles beyond the read slot while running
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
      owed_total > SeqW'(1));

endmodule
