module tb_btm_test;
  import btm_pkg::*;

  parameter int unsigned NumChannels = 3;
  parameter int unsigned NumModulators = 2;

  localparam int unsigned NumStreams = NumChannels * NumModulators;
  localparam int unsigned Period = CyclesPerPeriod;

  // register word indices, from the register map
  localparam int unsigned TestCtrl = 0;
  localparam int unsigned TestAmplitude = 1;
  localparam int unsigned TestPeriod = 2;
  localparam int unsigned TestFreq = 3;
  localparam int unsigned TestStart = 4;
  localparam int unsigned TestStatus = 5;
  localparam int unsigned TestMask0 = 8;
  localparam int unsigned DacCtrl = 16;
  localparam int unsigned CountSelect = 20;
  localparam int unsigned ClipCount = 21;
  localparam int unsigned InstabilityCount = 22;
  localparam int unsigned CountClear = 23;
  localparam int unsigned CountStatus = 24;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  logic [31:0] mod_period = '0;
  logic [PhaseW-1:0] mod_phase = '0;
  logic req = 1'b0;
  logic write = 1'b0;
  logic [5:0] addr = '0;
  logic [31:0] wdata = '0;
  logic [3:0] strb = '0;
  logic [31:0] rdata;
  logic error;
  logic [1:0] inject_enable;
  logic [1:0][MaxStreams-1:0] inject_mask;
  sample_t [1:0] inject_sample;
  logic test_dac;
  logic clip_valid = 1'b0;
  logic [StreamW-1:0] clip_stream = '0;
  logic instability = 1'b0;
  logic [StreamW-1:0] instability_stream = '0;

  always #1.2207 clk = ~clk;

  btm_test #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_dut (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .mod_period_i        (mod_period),
      .mod_phase_i         (mod_phase),
      .req_i               (req),
      .write_i             (write),
      .addr_i              (addr),
      .wdata_i             (wdata),
      .strb_i              (strb),
      .rdata_o             (rdata),
      .error_o             (error),
      .inject_enable_o     (inject_enable),
      .inject_mask_o       (inject_mask),
      .inject_sample_o     (inject_sample),
      .test_dac_o          (test_dac),
      .clip_valid_i        (clip_valid),
      .clip_stream_i       (clip_stream),
      .instability_i       (instability),
      .instability_stream_i(instability_stream)
  );

  // time base model: the phase counts 0 to 399 and the period counter steps when it wraps
  always_ff @(posedge clk) begin
    if (mod_phase == PhaseW'(Period - 1)) begin
      mod_phase  <= '0;
      mod_period <= mod_period + 1;
    end else begin
      mod_phase <= mod_phase + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // reference model, written from the test unit specification

  longint table_value[257];
  longint table_slope[257];
  longint table_curve[257];

  function automatic void make_table();
    real step = 3.14159265358979323846 / 512.0;
    for (int i = 0; i < 257; i++) begin
      table_value[i] = longint'($floor($sin(step * i) * 67108864.0 + 0.5));
    end
    for (int i = 0; i < 256; i++) begin
      table_slope[i] = table_value[i+1] - table_value[i];
      table_curve[i] =
          longint'($floor(step * step / 2.0 * $sin(step * (i + 0.5)) * 1073741824.0 + 0.5));
    end
    table_slope[256] = 0;
    table_curve[256] = 0;
  endfunction

  function automatic longint model_sine(longint unsigned phase, longint amplitude);
    longint quadrant = longint'(phase >> 30);
    longint x = longint'(phase & 64'h3FFF_FFFF);
    longint index;
    longint frac;
    longint linear;
    longint top;
    longint curve;
    longint magnitude;
    longint high;
    longint low;
    longint result;
    if (quadrant % 2 == 1) x = (longint'(1) << 30) - x;
    index = x >> 22;
    frac = x & 64'h3F_FFFF;
    linear = ((frac >> 11) * table_slope[index] + (((frac & 64'h7FF) * table_slope[index]) >> 11)) >> 11;
    top = frac >> 10;
    curve = (table_curve[index] * (top * (4096 - top))) >> 28;
    magnitude = table_value[index] + linear + curve;
    high = amplitude * (magnitude >> 14);
    low = (amplitude * (magnitude & 64'h3FFF)) >> 14;
    result = (high + low + 2048) >> 12;
    return (quadrant >= 2) ? -result : result;
  endfunction

  // registers
  bit [1:0] m_mode;
  bit m_enable;
  bit [22:0] m_amplitude;
  bit [23:0] m_period_words;
  bit [31:0] m_freq;
  bit [255:0] m_mask;
  bit m_dac_enable;
  bit [7:0] m_select;

  // injection sequence
  bit m_restart_pending;
  longint m_count;
  bit m_negative;
  bit [31:0] m_phase;
  bit [27:0] m_start;
  bit m_word_enable;
  bit [255:0] m_word_mask;
  longint m_word_value;
  bit exp_inject_enable[2];
  bit [255:0] exp_inject_mask[2];
  longint exp_inject_sample[2];
  bit m_injecting;

  // dac
  bit m_dac_restart_pending;
  bit m_dac_on;
  bit [35:0] m_dac_acc;
  longint m_v1;
  longint m_v2;
  bit m_dac_bit;
  bit exp_dac;
  longint m_dac_input;

  // counters
  int unsigned m_clip[MaxStreams];
  int unsigned m_inst[MaxStreams];
  int unsigned m_snap_clip;
  int unsigned m_snap_inst;
  longint m_clearing_until;
  bit m_lost;

  // register port
  bit apply_pending;
  int unsigned apply_index;
  bit [31:0] apply_value;
  bit exp_resp_valid;
  bit [31:0] exp_rdata;
  bit exp_error;
  bit resp_check;

  // a write requested in cycle t is applied at the end of t + 1
  bit apply_armed = 0;
  int unsigned armed_index;
  bit [31:0] armed_value;

  longint cycle = 0;
  longint cycle_limit;
  int errors = 0;
  int unsigned checked_words = 0;
  int unsigned checked_pulses = 0;
  int unsigned checked_dac_bits = 0;
  int unsigned checked_reads = 0;
  int unsigned checked_counts = 0;
  int unsigned events = 0;
  int unsigned resets = 0;
  int unsigned rounds = 6;
  int unsigned dac_limits = 0;
  int unsigned select_in_flight = 0;
  int unsigned clear_in_flight = 0;
  int unsigned write_held = 0;

  // dac bit and sine record for the density check
  bit density_on = 1'b0;
  int unsigned density_n = 0;
  real density_bit_re, density_bit_im, density_sine_re, density_sine_im;
  real density_bit_sum, density_sine_sum;
  real density_omega;
  real density_last_sine;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // sinc takes: with a stall of up to `stall` cycles in its round, the sinc takes word k of stream s
  // between the word's load edge and 1,220 + C + 2S + stall cycles after it (latest round start at
  // phase offset 399, capture cycle 399 for B and a skipped edge)
  localparam int unsigned RoundStartLatest = 1220;

  typedef struct {
    longint due;
    longint word;
    longint delay;
    int unsigned stream;
    bit injected;
    longint value;
  } take_t;

  take_t takes[$];
  int stall = -1;
  int unsigned checked_takes = 0;

  function automatic void add_take(longint word, int unsigned stream, longint delay);
    take_t take;
    take.due = cycle + delay;
    take.word = word;
    take.delay = delay;
    take.stream = stream;
    take.injected = m_word_enable && m_word_mask[stream];
    take.value = m_word_value;
    takes.push_back(take);
  endfunction

  function automatic void schedule_takes(longint word);
    longint latest = RoundStartLatest + NumChannels + 2 * NumStreams + stall;
    add_take(word, $urandom % NumStreams, 1);
    add_take(word, $urandom % NumStreams, 1 + $urandom % latest);
    add_take(word, NumStreams - 1, latest);
  endfunction

  // the sinc selects the slot by the parity of the word it takes
  task automatic check_takes();
    for (int i = takes.size() - 1; i >= 0; i--) begin
      if (takes[i].due == cycle) begin
        int unsigned slot = takes[i].word[0];
        bit injected = inject_enable[slot] && inject_mask[slot][takes[i].stream];
        if (injected != takes[i].injected ||
            (injected && longint'(inject_sample[slot]) != takes[i].value)) begin
          fail($sformatf(
               "word %0d stream %0d taken %0d cycles after its load: injected %0d value %0d, expected %0d %0d",
               takes[i].word,
               takes[i].stream,
               takes[i].delay,
               injected,
               longint'(inject_sample[slot]),
               takes[i].injected,
               takes[i].value
               ));
        end
        checked_takes++;
        takes.delete(i);
      end
    end
  endtask

  function automatic longint sat_add16(longint a, longint b);
    return (a + b > 65535) ? 65535 : a + b;
  endfunction

  function automatic longint sat(longint v, longint limit);
    if (v > limit) return limit;
    if (v < -limit) return -limit;
    return v;
  endfunction

  function automatic void model_reset();
    m_mode = 0;
    m_enable = 0;
    m_amplitude = 0;
    m_period_words = 64;
    m_freq = 32'h0400_0000;
    m_mask = '0;
    m_dac_enable = 0;
    m_select = 0;
    m_restart_pending = 0;
    m_count = 0;
    m_negative = 0;
    m_phase = 0;
    m_start = 0;
    m_word_enable = 0;
    m_word_mask = '0;
    m_word_value = 0;
    exp_inject_enable = '{0, 0};
    exp_inject_mask = '{'0, '0};
    exp_inject_sample = '{0, 0};
    m_injecting = 0;
    takes.delete();
    m_dac_restart_pending = 0;
    m_dac_on = 0;
    m_dac_acc = 0;
    m_v1 = 0;
    m_v2 = 0;
    m_dac_bit = 0;
    exp_dac = 0;
    foreach (m_clip[s]) begin
      m_clip[s] = 0;
      m_inst[s] = 0;
    end
    m_snap_clip = 0;
    m_snap_inst = 0;
    m_clearing_until = cycle + 1 + NumStreams;
    m_lost = 0;
    apply_pending = 0;
    exp_resp_valid = 0;
  endfunction

  function automatic bit [31:0] model_read(int unsigned index, longint now);
    case (index)
      TestCtrl: return {27'd0, m_enable, 2'd0, m_mode};
      TestAmplitude: return 32'(m_amplitude);
      TestPeriod: return 32'(m_period_words);
      TestFreq: return m_freq;
      TestStart: return 32'(m_start);
      TestStatus: return {28'd0, m_dac_on, m_injecting, m_dac_restart_pending, m_restart_pending};
      DacCtrl: return 32'(m_dac_enable);
      CountSelect: return 32'(m_select);
      ClipCount: return m_snap_clip;
      InstabilityCount: return m_snap_inst;
      CountClear: return 0;
      CountStatus: return {30'd0, m_lost, now < m_clearing_until};
      default: begin
        if (index >= TestMask0 && index < TestMask0 + 8) return m_mask[32*(index-TestMask0)+:32];
        return 0;
      end
    endcase
  endfunction

  function automatic bit model_mapped(int unsigned index);
    return index <= TestStatus || (index >= TestMask0 && index < TestMask0 + 8) || index == DacCtrl ||
        (index >= CountSelect && index <= CountStatus);
  endfunction

  function automatic bit model_writable(int unsigned index);
    return model_mapped(index) && index != TestStart && index != TestStatus && index != ClipCount &&
        index != InstabilityCount && index != CountStatus;
  endfunction

  // the edge that ends sample cycles and applied writes, in the order the specification gives
  task automatic model_edge();
    bit [3:0] low = mod_period[3:0];
    // injection sample cycle of word k, in period 16k + 14
    if (low == 4'd14 && mod_phase == 9'd200) begin
      if (m_restart_pending) begin
        m_count = 0;
        m_negative = 0;
        m_phase = 0;
        m_start = 28'(mod_period[31:4]);
        m_restart_pending = 0;
      end else begin
        if (m_count + 1 >= m_period_words) begin
          m_count = 0;
          m_negative = !m_negative;
        end else begin
          m_count++;
        end
        m_phase = m_phase + m_freq;
      end
      m_word_enable = m_enable;
      m_word_mask   = m_mask;
      case (m_mode)
        0: m_word_value = (m_count == 0) ? longint'(m_amplitude) : 0;
        1: m_word_value = m_negative ? -longint'(m_amplitude) : longint'(m_amplitude);
        default: m_word_value = model_sine(m_phase, m_amplitude);
      endcase
    end
    // word k goes to slot k mod 2 and stays there for two words
    if (low == 4'd14 && mod_phase == 9'(Period - 1)) begin
      int unsigned slot = mod_period[4];
      exp_inject_enable[slot] = m_word_enable;
      exp_inject_mask[slot] = m_word_enable ? m_word_mask : '0;
      exp_inject_sample[slot] = m_word_enable ? m_word_value : 0;
      m_injecting = m_word_enable;
      if (stall >= 0) schedule_takes(mod_period[31:4]);
      checked_words++;
      if (m_word_enable && m_mode == 0 && m_word_value != 0) checked_pulses++;
    end

    // dac sample cycle of period p, in period p - 1
    if (mod_phase == 0) begin
      bit restart = m_dac_restart_pending && low == 4'd15;
      longint x;
      longint y;
      if (restart) begin
        m_dac_on = m_dac_enable;
        m_dac_acc = 0;
        m_v1 = 0;
        m_v2 = 0;
        m_dac_restart_pending = 0;
      end
      if (m_dac_on) begin
        m_dac_bit = (m_v2 >= 0);
        x = model_sine(longint'(m_dac_acc >> 4), m_amplitude);
        m_dac_input = x;
        y = m_dac_bit ? (longint'(1) << 23) : -(longint'(1) << 23);
        m_v1 = sat(m_v1 + x - y, (longint'(1) << 27) - 1);
        if (m_v2 + m_v1 - y >= (longint'(1) << 31) || m_v2 + m_v1 - y <= -(longint'(1) << 31)) begin
          dac_limits++;
        end
        m_v2 = sat(m_v2 + m_v1 - y, (longint'(1) << 31) - 1);
        m_dac_acc = m_dac_acc + 36'(m_freq);
      end else begin
        m_dac_bit = 0;
      end
    end
    if (mod_phase == 9'(Period - 1)) begin
      exp_dac = m_dac_bit;
      if (density_on && m_dac_on) begin
        // bit of period n against the sine input of period n - 1
        real b = m_dac_bit ? 1.0 : -1.0;
        density_bit_re += b * $cos(density_omega * density_n);
        density_bit_im += b * $sin(density_omega * density_n);
        density_sine_re += density_last_sine * $cos(density_omega * density_n);
        density_sine_im += density_last_sine * $sin(density_omega * density_n);
        density_bit_sum += b;
        density_sine_sum += density_last_sine;
        density_n++;
      end
      density_last_sine = real'(m_dac_input) / 8388608.0;
    end

    // writes applied at the end of the cycle after their request
    if (apply_pending) begin
      apply_pending = 0;
      case (apply_index)
        TestCtrl: begin
          m_mode = apply_value[1:0];
          m_enable = apply_value[4];
          m_restart_pending = 1;
        end
        TestAmplitude: m_amplitude = apply_value[22:0];
        TestPeriod: m_period_words = apply_value[23:0];
        TestFreq: m_freq = apply_value;
        DacCtrl: begin
          m_dac_enable = apply_value[0];
          m_dac_restart_pending = 1;
        end
        CountSelect: begin
          m_select = apply_value[7:0];
          m_snap_clip = m_clip[m_select];
          m_snap_inst = m_inst[m_select];
          checked_counts++;
        end
        CountClear: begin
          if (apply_value[1]) begin
            foreach (m_clip[s]) begin
              m_clip[s] = 0;
              m_inst[s] = 0;
            end
            m_lost = 0;
            m_clearing_until = cycle + 1 + NumStreams;
          end else if (apply_value[0]) begin
            m_clip[m_select] = 0;
            m_inst[m_select] = 0;
          end
          if (apply_value[1:0] != 0) begin
            m_snap_clip = 0;
            m_snap_inst = 0;
          end
        end
        default: begin
          if (apply_index >= TestMask0 && apply_index < TestMask0 + 8) begin
            for (int b = 0; b < 32; b++) begin
              if (32 * (apply_index - TestMask0) + b < NumStreams) begin
                m_mask[32*(apply_index-TestMask0)+b] = apply_value[b];
              end
            end
          end
        end
      endcase
    end

    // events counted after any write of the same cycle
    if (clip_valid) m_clip[clip_stream] = 32'(sat_add16(m_clip[clip_stream], 1));
    if (instability) m_inst[instability_stream] = 32'(sat_add16(m_inst[instability_stream], 1));
  endtask

  task automatic model_request();
    int unsigned index = addr;
    bit [31:0] current = model_read(index, cycle);
    bit [31:0] merged;
    bit refused = 0;
    bit [31:0] mask32;
    for (int b = 0; b < 4; b++) mask32[8*b+:8] = {8{strb[b]}};
    merged = (index == CountClear) ? (wdata & mask32) : ((current & ~mask32) | (wdata & mask32));
    if (index == TestCtrl && merged[1:0] == 3) refused = 1;
    if (index == TestPeriod && merged[23:0] == 0) refused = 1;
    if (index == CountSelect && merged[7:0] >= NumStreams) refused = 1;
    resp_check = 1;
    exp_resp_valid = 1;
    exp_rdata = (!write && model_mapped(index)) ? current : 0;
    exp_error = !model_mapped(index) || (write && (!model_writable(index) || refused));
    if (write && model_writable(index) && !refused && strb != 0) begin
      apply_pending = 1;
      apply_index   = index;
      apply_value   = merged;
    end
  endtask

  // every cycle: compare the outputs, then take the inputs of this cycle into the model
  always @(negedge clk) begin
    cycle++;
    if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_ni) begin
      model_reset();
      apply_armed = 0;
      resp_check  = 0;
      if (inject_enable != '0 || inject_mask != '0 || inject_sample != '0 || test_dac || rdata != '0 ||
          error) begin
        fail("outputs active in reset");
      end
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (inject_enable[slot] !== exp_inject_enable[slot] ||
            inject_mask[slot] !== MaxStreams'(exp_inject_mask[slot]) ||
            longint'(inject_sample[slot]) != exp_inject_sample[slot]) begin
          fail($sformatf(
               "injection slot %0d (phase %h amplitude %h): enable %0d mask %h sample %0d, expected %0d %h %0d",
               slot,
               m_phase,
               m_amplitude,
               inject_enable[slot],
               inject_mask[slot][31:0],
               inject_sample[slot],
               exp_inject_enable[slot],
               exp_inject_mask[slot][31:0],
               exp_inject_sample[slot]
               ));
        end
      end
      check_takes();
      if (test_dac !== exp_dac) fail($sformatf("test_dac_o %0d, expected %0d", test_dac, exp_dac));
      else if (mod_phase == 0 && m_dac_on) checked_dac_bits++;
      if (resp_check) begin
        if (exp_resp_valid && (rdata !== exp_rdata || error !== exp_error)) begin
          fail($sformatf(
               "response %h error %0d, expected %h error %0d", rdata, error, exp_rdata, exp_error));
        end
        checked_reads++;
      end else if (rdata != '0 || error) begin
        fail("response without a request");
      end
      resp_check = 0;
      if (req) model_request();
      if (clip_valid || instability) events++;
      if (u_dut.u_count.in_flight && u_dut.u_count.visit_stream_q == u_dut.u_count.select_stream_i) begin
        if (u_dut.u_count.select_i) select_in_flight++;
        if (u_dut.u_count.clear_selected_i) clear_in_flight++;
      end
      if (u_dut.u_count.visit_q == 2'd3 && u_dut.u_count.host_port) write_held++;
      model_edge_delayed();
    end
  end

  task automatic model_edge_delayed();
    bit now_pending = apply_armed;
    int unsigned now_index = armed_index;
    bit [31:0] now_value = armed_value;
    apply_armed   = apply_pending;
    armed_index   = apply_index;
    armed_value   = apply_value;
    apply_pending = now_pending;
    apply_index   = now_index;
    apply_value   = now_value;
    model_edge();
  endtask

  // ---------------------------------------------------------------------------------------------
  // drivers

  task automatic step_cycle();
    @(posedge clk);
    #0.2;
  endtask

  task automatic access (bit is_write, int unsigned index, bit [31:0] data, bit [3:0] strobes);
    req   <= 1'b1;
    write <= is_write;
    addr  <= 6'(index);
    wdata <= data;
    strb  <= is_write ? strobes : 4'd0;
    step_cycle();
    req   <= 1'b0;
    write <= 1'b0;
    wdata <= '0;
    strb  <= '0;
    step_cycle();
    step_cycle();
  endtask

  task automatic reg_write(int unsigned index, bit [31:0] data);
    access (1'b1, index, data, 4'hF);
  endtask

  task automatic reg_read(int unsigned index);
    access (1'b0, index, '0, 4'h0);
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) step_cycle();
  endtask

  task automatic wait_words(int unsigned n);
    wait_cycles(n * 16 * Period);
  endtask

  // random events: each source strobes with the given percentage, at most every second cycle
  int unsigned clip_pct = 0;
  int unsigned instability_pct = 0;
  int unsigned event_streams = NumStreams;
  bit events_on = 1'b0;

  initial begin
    forever begin
      step_cycle();
      clip_valid  <= 1'b0;
      instability <= 1'b0;
      if (events_on && rst_ni) begin
        if (!clip_valid && ($urandom % 100) < clip_pct) begin
          clip_valid  <= 1'b1;
          clip_stream <= StreamW'($urandom % event_streams);
        end
        if (!instability && ($urandom % 100) < instability_pct) begin
          instability <= 1'b1;
          instability_stream <= StreamW'($urandom % event_streams);
        end
      end
    end
  end

  task automatic check_counts_all();
    for (int s = 0; s < NumStreams; s++) begin
      reg_write(CountSelect, s);
      reg_read(ClipCount);
      reg_read(InstabilityCount);
    end
  endtask

  task automatic random_mask();
    for (int m = 0; m < 8; m++) reg_write(TestMask0 + m, $urandom);
  endtask

  task automatic start_reset(int unsigned low_cycles);
    #0.7;
    rst_ni = 1'b0;
    resets++;
    wait_cycles(low_cycles);
    rst_ni <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // tests

  task automatic run_pulse();
    reg_write(TestAmplitude, 23'h12_3456);
    random_mask();
    for (int round = 0; round < rounds; round++) begin
      reg_write(TestPeriod, 1 + $urandom % 5);
      reg_write(TestCtrl, 32'h10);
      wait_words(8 + $urandom % 4);
      if (round == 3) reg_write(TestPeriod, 2);
      if (round == 4) reg_write(TestAmplitude, $urandom);
      reg_read(TestStart);
      reg_read(TestStatus);
    end
    reg_write(TestCtrl, 32'h00);
    wait_words(3);
  endtask

  task automatic run_step();
    reg_write(TestAmplitude, 23'h7F_FFFF);
    random_mask();
    reg_write(TestPeriod, 3);
    reg_write(TestCtrl, 32'h11);
    wait_words(14);
    reg_write(TestPeriod, 1);
    wait_words(5);
    reg_write(TestAmplitude, $urandom);
    reg_write(TestPeriod, 4);
    reg_write(TestCtrl, 32'h11);
    wait_words(12);
    reg_write(TestCtrl, 32'h01);
    wait_words(3);
  endtask

  task automatic run_sine();
    random_mask();
    for (int round = 0; round < 4; round++) begin
      reg_write(TestAmplitude, (round == 0) ? 32'h7F_FFFF : $urandom);
      reg_write(TestFreq, $urandom);
      reg_write(TestCtrl, 32'h12);
      wait_words(6);
      reg_write(TestFreq, $urandom);
      wait_words(6);
    end
  endtask

  // second-order sigma-delta: bit-exact, and the tone in the bitstream matches the sine
  task automatic measure_density(bit [31:0] freq, bit [22:0] amplitude, int unsigned periods);
    real turns;
    real bit_amp, sine_amp, diff_re, diff_im;
    reg_write(TestAmplitude, amplitude);
    reg_write(TestFreq, freq);
    reg_write(DacCtrl, 1);
    wait_cycles(40 * Period);
    turns = real'(freq) / 68719476736.0;
    density_omega = 2.0 * 3.14159265358979323846 * turns;
    density_bit_re = 0;
    density_bit_im = 0;
    density_sine_re = 0;
    density_sine_im = 0;
    density_bit_sum = 0;
    density_sine_sum = 0;
    density_n = 0;
    density_on = 1;
    wait_cycles(periods * Period);
    density_on = 0;
    bit_amp = 2.0 * $sqrt(density_bit_re ** 2 + density_bit_im ** 2) / density_n;
    sine_amp = 2.0 * $sqrt(density_sine_re ** 2 + density_sine_im ** 2) / density_n;
    diff_re = density_bit_re - density_sine_re;
    diff_im = density_bit_im - density_sine_im;
    $display(
        "dac density: tone %.6f of full scale in the bitstream, %.6f in the sine, difference %.2e, mean %.2e",
        bit_amp, sine_amp, 2.0 * $sqrt(diff_re ** 2 + diff_im ** 2) / density_n,
        (density_bit_sum - density_sine_sum) / density_n);
    $display("dac density: %0d periods, ones minus zeros %0.1f, sine sum %0.3f", density_n,
             density_bit_sum, density_sine_sum);
    if (2.0 * $sqrt(diff_re ** 2 + diff_im ** 2) / density_n > 0.002)
      fail("dac tone differs from the sine");
    if ((density_bit_sum - density_sine_sum) / density_n > 12.0 / density_n ||
        (density_sine_sum - density_bit_sum) / density_n > 12.0 / density_n) begin
      fail("dac ones density differs from the sine");
    end
  endtask

  task automatic run_dac();
    measure_density(32'h0400_0000, 23'h40_0000, 4096);
    measure_density(32'h1000_0000, 23'h73_3333, 2048);
    measure_density(32'h0123_4567, 23'h60_0000, 4096);
    reg_write(DacCtrl, 0);
    wait_words(2);
    reg_write(TestAmplitude, 23'h7F_FFFF);
    // a quarter turn in 64 periods, then held at the peak: a constant input of 1 - 2^-23 of
    // full scale drives the second integrator into its limit
    reg_write(TestFreq, 32'h1000_0000);
    reg_write(DacCtrl, 1);
    wait (m_dac_on && m_dac_acc == 36'h4_0000_0000);
    step_cycle();
    reg_write(TestFreq, 0);
    wait_words(40);
    if (dac_limits == 0) fail("second integrator limit not reached");
    reg_write(TestFreq, $urandom);
    reg_write(DacCtrl, 1);
    wait_words(3);
    reg_write(DacCtrl, 0);
    wait_words(2);
  endtask

  task automatic run_count();
    events_on = 1;
    clip_pct = 30;
    instability_pct = 20;
    for (int round = 0; round < rounds; round++) begin
      event_streams = (round % 2 == 0) ? NumStreams : ((NumStreams > 2) ? 2 : 1);
      // a hot stream waits up to about S cycles for its visit, so keep it within 7 events
      clip_pct = (event_streams < NumStreams && NumStreams > 16) ? 1 : 30;
      instability_pct = (event_streams < NumStreams && NumStreams > 16) ? 1 : 20;
      for (int i = 0; i < 40; i++) begin
        int unsigned pick = $urandom % 11;
        int unsigned s = $urandom % NumStreams;
        // aim at the stream whose visit is under way, to meet it in flight
        if (pick >= 9) begin
          s = u_dut.u_count.visit_stream_q;
          pick = (pick == 9) ? 0 : 5;
        end
        if (pick < 5) begin
          reg_write(CountSelect, s);
          reg_read(ClipCount);
          reg_read(InstabilityCount);
        end else if (pick < 7) begin
          reg_write(CountSelect, s);
          reg_write(CountClear, 1);
          reg_read(ClipCount);
        end else if (pick == 7) begin
          reg_write(CountClear, 2);
          reg_read(CountStatus);
        end else begin
          wait_cycles($urandom % 40);
          reg_read(CountStatus);
        end
      end
    end
    // saturation of both counters of one stream, at small S where one hot stream is visited often
    if (NumStreams <= 16) run_saturation();
    events_on = 0;
    wait_cycles(20);
    check_counts_all();
  endtask

  task automatic run_saturation();
    clip_pct = 50;
    instability_pct = 50;
    event_streams = 1;
    reg_write(CountClear, 2);
    wait_cycles(300_000);
    reg_write(CountSelect, 0);
    reg_read(ClipCount);
    reg_read(InstabilityCount);
    if (m_snap_clip != 65535 || m_snap_inst != 65535) fail("saturation not reached");
    reg_write(CountClear, 1);
    reg_read(ClipCount);
  endtask

  task automatic run_regs();
    for (int index = 0; index < 64; index++) reg_read(index);
    for (int index = 0; index < 64; index++) begin
      if (index != CountClear) access (1'b1, index, $urandom, 4'($urandom));
      reg_read(index);
    end
    reg_write(TestCtrl, 32'h13);
    reg_write(TestPeriod, 0);
    reg_write(CountSelect, NumStreams);
    access (1'b1, TestPeriod, 0, 4'h0);
    access (1'b1, TestPeriod, 32'h00FF_0000, 4'h4);
    for (int index = 0; index < 32; index++) reg_read(index);
  endtask

  // sine words, then pulses on alternate words with a new mask for every word
  task automatic run_stall();
    reg_write(TestAmplitude, 23'h7F_FFFF);
    for (int m = 0; m < 8; m++) reg_write(TestMask0 + m, 32'hFFFF_FFFF);
    reg_write(TestFreq, $urandom);
    reg_write(TestCtrl, 32'h12);
    wait_words(8);
    reg_write(TestPeriod, 2);
    reg_write(TestCtrl, 32'h10);
    for (int i = 0; i < 8; i++) begin
      random_mask();
      wait_words(1);
    end
    reg_write(TestCtrl, 32'h00);
    wait_words(3);
    if (checked_takes == 0) fail("no sinc take checked");
  endtask

  task automatic run_reset();
    events_on = 1;
    clip_pct = 20;
    instability_pct = 20;
    for (int round = 0; round < 4; round++) begin
      random_mask();
      reg_write(TestAmplitude, $urandom);
      reg_write(TestFreq, $urandom);
      reg_write(TestCtrl, 32'h10 | ($urandom % 3));
      reg_write(DacCtrl, 1);
      wait_cycles($urandom % (40 * Period));
      start_reset(3 + $urandom % 5);
      // access in the first cycle after reset
      reg_write(CountSelect, NumStreams - 1);
      reg_read(ClipCount);
      reg_read(CountStatus);
      wait_cycles(NumStreams + 10);
      check_counts_all();
    end
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "pulse";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 10_000_000;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    if (!$value$plusargs("stall=%d", stall)) stall = -1;
    void'($urandom(seed));
    make_table();
    model_reset();
    mod_period = (test == "reset") ? 32'hFFFF_FF00 : $urandom;
    mod_phase  = PhaseW'($urandom % Period);
    // a falling edge, so the asynchronous reset acts on the random power-up state
    #0.5 rst_ni = 1'b0;
    wait_cycles(3);
    rst_ni <= 1'b1;
    wait_cycles(NumStreams + 2);
    case (test)
      "pulse": run_pulse();
      "step":  run_step();
      "sine":  run_sine();
      "dac":   run_dac();
      "count": run_count();
      "regs":  run_regs();
      "reset": run_reset();
      "stall": run_stall();
      default: $fatal(1, "unknown test %s", test);
    endcase
    events_on = 0;
    wait_cycles(20);
    $display(
        "%s: %0d words, %0d pulses, %0d dac bits, %0d responses, %0d count selects, %0d events, %0d resets, %0d cycles",
        test, checked_words, checked_pulses, checked_dac_bits, checked_reads, checked_counts,
        events, resets, cycle);
    $display("dac: second integrator limited in %0d periods", dac_limits);
    if (stall >= 0)
      $display("sinc takes: %0d checked with a stall of %0d cycles", checked_takes, stall);
    $display("collisions: %0d selects and %0d clears of a stream in flight, %0d visit writes held",
             select_in_flight, clear_in_flight, write_held);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
