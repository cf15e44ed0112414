module tb_btm_resampler;
  import btm_pkg::*;

  parameter int unsigned NumChannels = 2;
  parameter int unsigned NumModulators = 2;

  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam int unsigned ProtoSize = 8192;
  localparam int unsigned HeldAge = 30;

  typedef struct {
    grid_token_t     token;
    logic [31:0]     start_period;
    int unsigned     start_number;
    longint          accept_count[NumStreams];
    longint          first_count[NumStreams];
    bit              started;
    longint unsigned accept_cycle;
  } token_rec_t;

  typedef struct {
    logic [31:0] start_period;
    int unsigned start_number;
    logic [RateW-1:0] rate;
    logic [PhaseW-1:0] phase_offset;
  } gen_setup_t;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  // a falling edge before the first clock edge, so the asynchronous reset acts on the power-up state
  initial #0.1 rst_ni = 1'b0;
  cfg_t cfg_gen[2];
  logic in_valid;
  stream_sample_t in_data;
  logic in_ready;
  logic token_valid;
  grid_token_t token;
  logic token_ready;
  logic [31:0] gen_start_period[2];
  logic [1:0] gen_start;
  logic gd_rd_en;
  logic [ChannelW-1:0] gd_rd_channel;
  logic gd_rd_generation;
  logic [GroupDelayW-1:0] gd_rd_data;
  logic trim_rd_en;
  logic [ChannelW-1:0] trim_rd_channel;
  logic signed [TrimW-1:0] trim_data;
  logic coef_write_valid;
  coef_write_t coef_write;
  logic [5:0] framer_free_records;
  logic out_valid;
  grid_sample_t out_data;
  logic out_ready;
  logic gen_done;
  logic overrun;

  // stimulus and model state
  logic signed [CoefW-1:0] proto[ProtoSize];
  logic [GroupDelayW-1:0] group_delay[2][NumChannels];
  logic signed [TrimW-1:0] trim[NumChannels];
  gen_setup_t gen_setup[2];
  sample_t history[NumStreams][$];
  sample_flags_t history_flags[NumStreams][$];
  logic stream_generation[NumStreams];
  int unsigned stream_start_number[NumStreams];
  int unsigned signalled[2];
  bit stream_known[NumStreams];
  token_rec_t pending[$];
  grid_token_t token_q[$];
  logic [31:0] token_start_q[$];
  int unsigned token_start_number_q[$];
  logic [31:0] token_start;
  int unsigned token_start_number;
  int unsigned out_stream = 0;
  bit expect_done = 1'b0;
  int unsigned dones_expected = 0;
  int unsigned dones_seen = 0;

  longint unsigned cycle = 0;
  longint unsigned cycle_limit;
  int unsigned seed;
  int unsigned ready_pct;
  int unsigned pace_pct;
  int unsigned outputs = 0;
  int unsigned invalid_outputs = 0;
  int unsigned ambiguous = 0;
  int unsigned consumed[3];
  int errors = 0;
  int unsigned paced_cycles = 0;
  bit tones;
  longint last_n[NumStreams];
  bit have_last_n[NumStreams];

  always #1.2207 clk = ~clk;

  btm_resampler #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_dut (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .cfg_gen_i            (cfg_gen),
      .in_valid_i           (in_valid),
      .in_i                 (in_data),
      .in_ready_o           (in_ready),
      .token_valid_i        (token_valid),
      .token_i              (token),
      .token_ready_o        (token_ready),
      .gen_start_period_i   (gen_start_period),
      .gen_start_i          (gen_start),
      .gd_rd_en_o           (gd_rd_en),
      .gd_rd_channel_o      (gd_rd_channel),
      .gd_rd_generation_o   (gd_rd_generation),
      .gd_rd_data_i         (gd_rd_data),
      .trim_rd_en_o         (trim_rd_en),
      .trim_rd_channel_o    (trim_rd_channel),
      .trim_i               (trim_data),
      .coef_write_valid_i   (coef_write_valid),
      .coef_write_i         (coef_write),
      .framer_free_records_i(framer_free_records),
      .out_valid_o          (out_valid),
      .out_o                (out_data),
      .out_ready_i          (out_ready),
      .gen_done_o           (gen_done),
      .overrun_o            (overrun)
  );

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // windows read with the oldest tap just past the held inputs (d = 16) or further
  int unsigned unheld_first = 0;
  int unsigned held_edge = 0;
  int unsigned unheld_more = 0;
  always @(posedge clk) begin
    if (rst_ni && u_dut.u_mac.valid_q[1] && u_dut.u_mac.tap_q[1] == '0) begin
      if (u_dut.u_mac.setup.last_tap == 5'd14) unheld_first++;
      if (u_dut.u_mac.setup.last_tap < 5'd14 || u_dut.u_mac.setup.last_tap == 5'h1f) unheld_more++;
    end
  end

  // cycles in which a checked token waits for the framer
  always @(posedge clk) begin
    if (rst_ni && 32'(u_dut.pass_q) == 4 && u_dut.pass_arrived_q && !u_dut.pace_ok) begin
      paced_cycles++;
    end
  end

  // group delay and trim registers, data two cycles after the request
  logic [GroupDelayW-1:0] gd_pipe[2];
  logic signed [TrimW-1:0] trim_pipe[2];
  always @(posedge clk) begin
    gd_pipe[0]   <= gd_rd_en ? group_delay[gd_rd_generation][gd_rd_channel] : 'x;
    gd_pipe[1]   <= gd_pipe[0];
    trim_pipe[0] <= trim_rd_en ? trim[trim_rd_channel] : 'x;
    trim_pipe[1] <= trim_pipe[0];
  end
  assign gd_rd_data = gd_pipe[1];
  assign trim_data  = trim_pipe[1];

  // sink and framer
  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_pct);
    if (cycle % 64 == 0) begin
      framer_free_records <= ($urandom_range(99) < pace_pct) ? 6'($urandom_range(3)) :
          6'($urandom_range(32, 4));
    end
  end

  // tokens
  always @(posedge clk) begin
    if (!rst_ni) begin
      token_valid <= 1'b0;
    end else if (!token_valid || token_ready) begin
      if (token_q.size() > 0 && $urandom_range(3) != 0) begin
        token_valid <= 1'b1;
        token       <= token_q.pop_front();
        token_start <= token_start_q.pop_front();
        token_start_number <= token_start_number_q.pop_front();
      end else begin
        token_valid <= 1'b0;
      end
    end
  end

  // inputs of the generation start numbered start_number, starts are counted at the strobes
  function automatic longint effective_count(int s, logic generation, int unsigned start_number);
    if (!stream_known[s] || stream_generation[s] != generation) return 0;
    if (stream_start_number[s] != start_number) return 0;
    return history[s].size();
  endfunction

  always @(posedge clk) begin
    if (rst_ni) begin
      if (gen_start[0]) signalled[0]++;
      if (gen_start[1]) signalled[1]++;
    end
    if (rst_ni && in_valid && in_ready) begin
      int s;
      s = int'(in_data.stream);
      if (!stream_known[s] || stream_generation[s] != in_data.generation ||
          stream_start_number[s] != signalled[in_data.generation]) begin
        history[s].delete();
        history_flags[s].delete();
      end
      stream_known[s] = 1'b1;
      stream_generation[s] = in_data.generation;
      stream_start_number[s] = signalled[in_data.generation];
      history[s].push_back(in_data.sample);
      history_flags[s].push_back(in_data.flags);
    end
  end

  always @(posedge clk) begin
    if (rst_ni && token_valid && token_ready) begin
      token_rec_t rec;
      rec.token = token;
      rec.start_period = token_start;
      rec.start_number = token_start_number;
      rec.started = 1'b0;
      rec.accept_cycle = cycle;
      for (int s = 0; s < NumStreams; s++)
      rec.accept_count[s] = effective_count(s, token.generation, token_start_number);
      pending.push_back(rec);
    end
  end

  // model of the resampler arithmetic, for one stream and one count
  function automatic void model_output(input grid_token_t tk, input logic [31:0] start_period,
                                       input int s, input longint count, output sample_t y_out,
                                       output sample_flags_t flags_out, output longint n_out);
    logic g;
    int r;
    int c;
    logic [63:0] tbase;
    logic [63:0] tgd;
    logic [63:0] lead;
    logic [63:0] u;
    longint n;
    int p;
    longint lambda;
    longint acc;
    longint y;
    sample_flags_t flags;
    g = tk.generation;
    r = int'(gen_setup[g].rate);
    c = s / NumModulators;
    tbase = {start_period + 32'd1 - (32'd512 << r), 32'h8000_0000};
    tgd = (64'(group_delay[g][c]) * 64'(tk.tick_length)) >> (16 - r);
    lead = 0;
    if (s % NumModulators == 1) begin
      lead = (64'(trim[c]) << 8) - 64'(gen_setup[g].phase_offset) * 64'(PhaseToFrac);
    end
    u = tk.position + tgd + lead - tbase;
    n = $signed(u) >>> (38 + r);
    p = int'(u[37+r-:9]);
    lambda = longint'(u[28+r-:18]);
    acc = 0;
    flags = NoFlags;
    for (int t = 0; t < 16; t++) begin
      longint index;
      longint age;
      longint x;
      longint h0;
      longint h1;
      longint coef;
      int i;
      index = n + 8 - t;
      age = count - 1 - index;
      x = 0;
      if (index >= 0 && age >= 0 && age <= HeldAge) begin
        x = history[s][index];
        flags |= history_flags[s][index];
      end
      i = 512 * t + p;
      h0 = proto[i];
      h1 = (i + 1 < ProtoSize) ? longint'(proto[i+1]) : 0;
      coef = 16 * h0 + (((h1 - h0) * lambda) >>> 14);
      acc += coef * x;
    end
    y = (acc + (64'sd1 <<< 25)) >>> 26;
    if (y > 8388607) begin
      y = 8388607;
      flags.clip = 1'b1;
    end else if (y < -8388608) begin
      y = -8388608;
      flags.clip = 1'b1;
    end
    if (count - 9 - n > 15 || n < 24) flags.invalid = 1'b1;
    y_out = sample_t'(y);
    flags_out = flags;
    n_out = n;
  endfunction

  // output monitor: order, tags, values against the model for every count the check may have seen
  always @(posedge clk) begin
    if (rst_ni && out_valid && out_ready) begin
      if (pending.size() == 0) begin
        $error("output without a pending token: stream %0d", out_data.stream);
        errors++;
      end else begin
        sample_t y;
        sample_flags_t fl;
        longint n;
        bit match;
        bit first;
        int s;
        s = out_stream;
        if (!pending[0].started) begin
          pending[0].started = 1'b1;
          for (int k = 0; k < NumStreams; k++) begin
            pending[0].first_count[k] =
                effective_count(k, pending[0].token.generation, pending[0].start_number);
          end
        end
        if (int'(out_data.stream) != s) begin
          $error("stream %0d out of order, expected %0d", out_data.stream, s);
          errors++;
        end
        if (out_data.generation != pending[0].token.generation ||
            out_data.tag != pending[0].token.tag) begin
          $error("stream %0d: generation or tag differs from its token", s);
          errors++;
        end
        match = 1'b0;
        first = 1'b1;
        for (
            longint cnt = pending[0].accept_count[s]; cnt <= pending[0].first_count[s]; cnt++
        ) begin
          model_output(pending[0].token, pending[0].start_period, s, cnt, y, fl, n);
          if (cnt - 9 - n < 0) continue;
          if (y == out_data.sample && fl == out_data.flags) match = 1'b1;
          else if (!first) ambiguous++;
          first = 1'b0;
        end
        if (pending[0].accept_count[s] == pending[0].first_count[s] &&
            pending[0].first_count[s] - 9 - n == 15) begin
          held_edge++;
        end
        if (pending[0].first_count[s] - 9 - n < 0) begin
          $error("stream %0d: token started before input %0d arrived (count %0d)", s, n + 8,
                 pending[0].first_count[s]);
          errors++;
        end
        if (!match) begin
          $error("stream %0d n %0d: sample %0d flags %b, model %0d flags %b", s, n,
                 out_data.sample, out_data.flags, y, fl);
          errors++;
        end
        if (have_last_n[s] && !fl.invalid && n - last_n[s] >= 0 && n - last_n[s] <= 2) begin
          consumed[n-last_n[s]]++;
        end
        last_n[s] = n;
        have_last_n[s] = 1'b1;
        if (out_data.flags.invalid) invalid_outputs++;
        outputs++;
        expect_done <= 1'b0;
        if (s == NumStreams - 1) begin
          expect_done <= pending[0].token.last;
          if (pending[0].token.last) dones_expected++;
          void'(pending.pop_front());
          out_stream = 0;
        end else begin
          out_stream = s + 1;
        end
      end
    end else begin
      expect_done <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_ni && gen_done) begin
      dones_seen++;
      if (!expect_done) begin
        $error("gen_done without the last output of a last token");
        errors++;
      end
    end
    if (rst_ni && overrun) begin
      $error("overrun strobe");
      errors++;
    end
  end

  // inputs: one burst of every stream per input index, at most one input every two cycles
  task automatic send_input(int s, logic generation, longint index);
    sample_t x;
    sample_flags_t fl;
    if (tones) begin
      x = sample_t'($rtoi(8000000.0 * $sin(0.05 * (s + 1) * index + s)));
    end else begin
      x = sample_t'($urandom);
    end
    fl = NoFlags;
    if ($urandom_range(99) == 0) fl = sample_flags_t'($urandom_range(15));
    in_valid <= 1'b1;
    in_data  <= '{stream: StreamW'(s), sample : x, flags: fl, generation: generation};
    @(posedge clk);
    in_valid <= 1'b0;
    repeat (1 + $urandom_range(2)) @(posedge clk);
  endtask

  task automatic send_burst(logic generation, longint index);
    for (int s = 0; s < NumStreams; s++) send_input(s, generation, index);
  endtask

  // prototype through the coefficient port
  task automatic load_prototype();
    for (int i = 0; i < ProtoSize; i++) begin
      coef_write_valid <= 1'b1;
      coef_write <= '{target: CoefTargetPrototype, addr: CoefPortAddrW'(i), data: proto[i]};
      @(posedge clk);
    end
    coef_write_valid <= 1'b0;
    @(posedge clk);
  endtask

  // a generation: tokens from a ratio and a start, with optional steps at given ticks
  task automatic make_tokens(logic generation, int count, real ratio, real start, logic last,
                             int step_at[$], real step_by[$]);
    int r;
    real n;
    logic [63:0] tbase;
    r = int'(gen_setup[generation].rate);
    tbase = {gen_setup[generation].start_period + 32'd1 - (32'd512 << r), 32'h8000_0000};
    n = start;
    for (int k = 0; k < count; k++) begin
      grid_token_t tk;
      for (int i = 0; i < step_at.size(); i++) if (step_at[i] == k) n += step_by[i];
      tk.position = tbase + 64'(longint'(n * (2.0 ** (38 + r))));
      tk.tick_length = TokenTickLenW'($rtoi(ratio * 64.0 * 1048576.0) * (longint'(1) << 12));
      tk.generation = generation;
      tk.last = last && (k == count - 1);
      tk.tag = '{
          label: 32'($urandom),
          index: 32'(k),
          epoch: k < 4,
          locked: 1'b1,
          holdover: 1'b0,
          slewing: 1'b0,
          step: 1'b0
      };
      token_q.push_back(tk);
      token_start_q.push_back(gen_setup[generation].start_period);
      token_start_number_q.push_back(gen_setup[generation].start_number);
      n += ratio;
    end
  endtask

  // run inputs until every token of the run is out, or until the abort
  task automatic run_inputs(logic generation, longint first_index, int bursts, int gap);
    for (int i = 0; i < bursts; i++) begin
      send_burst(generation, first_index + i);
      repeat (gap + $urandom_range(gap / 4)) @(posedge clk);
    end
  endtask

  task automatic wait_drain(int limit);
    for (int i = 0; i < limit; i++) begin
      if (token_q.size() == 0 && pending.size() == 0 && !token_valid) return;
      @(posedge clk);
    end
    $error("tokens still pending: %0d queued, %0d pending", token_q.size(), pending.size());
    errors++;
  endtask

  // the next start of generation g, whose tokens can be made before it is signalled
  task automatic declare_start(logic g, logic [31:0] start_period);
    gen_setup[g].start_period = start_period;
    gen_setup[g].start_number = signalled[g] + 1;
  endtask

  // The start strobe comes first and the start period follows, as at the local switch, so the
  // period can be stale for a while after the strobe.
  task automatic signal_start(logic g, int period_delay);
    if (gen_setup[g].start_number != signalled[g] + 1) begin
      $error("start of generation %0d signalled twice", g);
      errors++;
    end
    gen_start[g] <= 1'b1;
    @(posedge clk);
    gen_start[g] <= 1'b0;
    repeat (period_delay) @(posedge clk);
    gen_start_period[g] <= gen_setup[g].start_period;
    @(posedge clk);
  endtask

  task automatic set_generation(logic g, logic [31:0] start_period, int rate, int phase_offset,
                                int gd_max);
    gen_setup[g] = '{
        start_period: start_period,
        start_number: gen_setup[g].start_number,
        rate: RateW'(rate),
        phase_offset: PhaseW'(phase_offset)
    };
    cfg_gen[g] = '0;
    cfg_gen[g].run = 1'b1;
    cfg_gen[g].rate = RateW'(rate);
    cfg_gen[g].phase_offset = PhaseW'(phase_offset);
    cfg_gen[g].generation = g;
    for (int c = 0; c < NumChannels; c++) begin
      group_delay[g][c] = (c == 0 || gd_max == 0) ? '0 : (c == 1 ? GroupDelayW'(gd_max) :
          GroupDelayW'($urandom_range(gd_max)));
    end
  endtask

  task automatic reset_model();
    pending.delete();
    token_q.delete();
    token_start_q.delete();
    token_start_number_q.delete();
    out_stream = 0;
    for (int s = 0; s < NumStreams; s++) begin
      stream_known[s] = 1'b0;
      history[s].delete();
      history_flags[s].delete();
      have_last_n[s] = 1'b0;
    end
  endtask

  initial begin
    string test;
    int gap;
    int trim_max;
    int steps[$];
    real step_by[$];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "ratio";
    if (!$value$plusargs("cycle_limit=%d", cycle_limit)) cycle_limit = 5_000_000;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("pace_pct=%d", pace_pct)) pace_pct = 0;
    if (!$value$plusargs("trim_max=%d", trim_max)) trim_max = 0;
    tones = $test$plusargs("tones");
    gap   = 16 * NumStreams + 4 * NumStreams + 80;

    $readmemh("dv/tests/cases/btm_prototype.hex", proto);
    for (int c = 0; c < NumChannels; c++) begin
      trim[c] = (trim_max == 0) ? '0 : TrimW'($urandom_range(2 * trim_max) - trim_max);
    end
    consumed = '{0, 0, 0};
    reset_model();
    in_valid = 1'b0;
    gen_start = '0;
    coef_write_valid = 1'b0;
    framer_free_records = 6'd32;
    gen_setup[0].start_number = 0;
    gen_setup[1].start_number = 0;
    set_generation(0, 32'd5000, 0, 200, 0);
    set_generation(1, 32'd0, 0, 0, 0);
    gen_start_period[0] = gen_setup[0].start_period;
    gen_start_period[1] = 32'd0;
    repeat (5) @(posedge clk);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk);
    declare_start(0, gen_setup[0].start_period);
    signal_start(0, 0);
    load_prototype();

    case (test)
      // ratio 1 + 50 ppm, then 1 - 50 ppm, starting near the wrap so 0 and 2 inputs get consumed
      "ratio": begin
        make_tokens(0, 300, 1.00005, 0.9955, 1'b1, steps, step_by);
        run_inputs(0, 0, 340, gap);
        wait_drain(20000);
        set_generation(1, 32'd30000, 0, 200, 0);
        declare_start(1, gen_setup[1].start_period);
        signal_start(1, 20);
        make_tokens(1, 300, 0.99995, 40.0045, 1'b0, steps, step_by);
        run_inputs(1, 0, 360, gap);
        wait_drain(20000);
        if (consumed[0] == 0 || consumed[2] == 0) begin
          $error("consumption not covered: %0d, %0d, %0d", consumed[0], consumed[1], consumed[2]);
          errors++;
        end
      end
      // a forward step, a step back within the history and one beyond it
      "steps": begin
        steps   = '{60, 120, 180};
        step_by = '{5.3, -3.7, -25.2};
        make_tokens(0, 260, 1.00003, 30.4, 1'b0, steps, step_by);
        run_inputs(0, 0, 300, gap);
        wait_drain(20000);
      end
      // steps back that leave the window's oldest input at the edge of the held inputs
      "held": begin
        steps   = '{50, 80, 110, 140, 170, 200};
        step_by = '{-14.6, 14.6, -15.5, 15.5, -16.4, 16.4};
        make_tokens(0, 240, 1.00001, 30.3, 1'b0, steps, step_by);
        run_inputs(0, 0, 280, gap);
        wait_drain(20000);
        $display(
            "windows with the oldest input held at d = 15: %0d, unheld at d = 16: %0d, beyond: %0d",
            held_edge, unheld_first, unheld_more);
        if (held_edge == 0 || unheld_first == 0) begin
          $error("no window at the edge of the held inputs");
          errors++;
        end
      end
      // group delays up to 0x07FFFF, B phase offsets and a nonzero trim
      "delays": begin
        set_generation(0, 32'd5000, 1, 399, 24'h07_ffff);
        make_tokens(0, 200, 0.99997, 30.2, 1'b0, steps, step_by);
        run_inputs(0, 0, 250, gap);
        wait_drain(20000);
      end
      // generation change with re-base and a rate change, catch-up after the epoch
      "generation": begin
        set_generation(0, 32'd5000, 0, 100, 24'h02_0000);
        make_tokens(0, 120, 1.00002, 30.6, 1'b1, steps, step_by);
        fork
          run_inputs(0, 0, 400, gap);
        join_none
        wait (dones_seen == 1);
        disable fork;
        in_valid <= 1'b0;
        set_generation(1, 32'd5000 + 32'd64 * 200, 2, 333, 24'h05_0000);
        declare_start(1, gen_setup[1].start_period);
        signal_start(1, 30);
        make_tokens(1, 150, 0.99996, -12.3, 1'b1, steps, step_by);
        fork
          run_inputs(1, 0, 400, gap);
        join_none
        wait (dones_seen == 2);
        disable fork;
        in_valid <= 1'b0;
        set_generation(0, 32'd5000 + 32'd64 * 200 + 32'd256 * 200, 1, 7, 24'h07_ffff);
        declare_start(0, gen_setup[0].start_period);
        signal_start(0, 30);
        make_tokens(0, 100, 1.0, -20.0, 1'b0, steps, step_by);
        run_inputs(0, 0, 140, gap);
        wait_drain(20000);
        if (dones_seen != 2) begin
          $error("gen_done seen %0d times, expected 2", dones_seen);
          errors++;
        end
      end
      // a stop and a new start of generation 0: same bit, rate and delays, new start period
      "restart": begin
        // generation 1 keeps start period 0, more than 2^31 periods before these starts
        set_generation(0, 32'h9000_0000, 0, 150, 24'h01_0000);
        declare_start(0, gen_setup[0].start_period);
        signal_start(0, 0);
        make_tokens(0, 100, 1.00002, 30.6, 1'b1, steps, step_by);
        // The new start's first tokens are offered while the old start's inputs still arrive,
        // and with the old start period they would lie within those inputs.
        declare_start(0, 32'h9000_0000 + 32'd64 * 210);
        make_tokens(0, 120, 0.99998, -60.3, 1'b1, steps, step_by);
        run_inputs(0, 0, 200, gap);
        if (dones_seen != 1) begin
          $error("gen_done of the first start not seen");
          errors++;
        end
        repeat (gap) @(posedge clk);
        signal_start(0, 40 * gap);
        repeat (40 * gap) @(posedge clk);
        run_inputs(0, 0, 160, gap);
        wait_drain(20000);
        // Generation 1 follows, its tokens offered before its strobe and its start period held
        // at 0 for a while after the strobe.
        set_generation(1, gen_setup[0].start_period + 32'd64 * 200, 0, 60, 24'h03_0000);
        declare_start(1, gen_setup[1].start_period);
        make_tokens(1, 100, 1.00001, 20.2, 1'b0, steps, step_by);
        repeat (20 * gap) @(posedge clk);
        signal_start(1, 60 * gap);
        run_inputs(1, 0, 140, gap);
        wait_drain(20000);
      end
      // a stop and a new start of generation 0 whose start period equals the previous one
      // modulo 2^32, as for a start a whole multiple of 2^32 periods later
      "wrap": begin
        set_generation(0, 32'h4000_0000, 0, 150, 24'h01_0000);
        declare_start(0, gen_setup[0].start_period);
        signal_start(0, 0);
        make_tokens(0, 100, 1.00002, 30.6, 1'b1, steps, step_by);
        declare_start(0, 32'h4000_0000);
        make_tokens(0, 120, 0.99998, -60.3, 1'b1, steps, step_by);
        run_inputs(0, 0, 200, gap);
        if (dones_seen != 1) begin
          $error("gen_done of the first start not seen");
          errors++;
        end
        repeat (gap) @(posedge clk);
        signal_start(0, 0);
        repeat (20 * gap) @(posedge clk);
        run_inputs(0, 0, 160, gap);
        wait_drain(20000);
        if (dones_seen != 2) begin
          $error("gen_done of the second start not seen");
          errors++;
        end
      end
      // reset in mid-traffic, then a fresh start on the same generation
      "reset": begin
        make_tokens(0, 300, 1.00001, 25.5, 1'b0, steps, step_by);
        fork
          run_inputs(0, 0, 320, gap);
        join_none
        repeat (60 * gap) @(posedge clk);
        disable fork;
        in_valid <= 1'b0;
        rst_ni = 1'b0;
        repeat (3) @(posedge clk);
        reset_model();
        rst_ni = 1'b1;
        @(posedge clk);
        declare_start(0, gen_setup[0].start_period);
        signal_start(0, 0);
        make_tokens(0, 150, 0.99999, 2.5, 1'b0, steps, step_by);
        run_inputs(0, 0, 180, gap);
        wait_drain(20000);
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    repeat (100) @(posedge clk);
    if (dones_seen != dones_expected) begin
      $error("gen_done %0d, expected %0d", dones_seen, dones_expected);
      errors++;
    end
    $display(
        "outputs %0d, invalid %0d, consumed 0/1/2: %0d/%0d/%0d, ambiguous windows %0d, paced %0d",
        outputs, invalid_outputs, consumed[0], consumed[1], consumed[2], ambiguous, paced_cycles);
    if (outputs == 0) begin
      $error("no output");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
