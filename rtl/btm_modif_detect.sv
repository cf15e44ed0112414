module btm_modif_detect
  import btm_pkg::*;
#(
    parameter int unsigned NumStreams = 2,
    localparam int unsigned SlotW = (NumStreams > 1) ? $clog2(NumStreams) : 1
) (
    input  logic                    clk,
    input  logic                    rst_ni,
    input  logic                    run_i,
    input  logic                    clear_i,
    input  logic      [  SlotW-1:0] clear_index_i,
    input  inst_cfg_t               inst_cfg_i,
    // words issued by the serializer, bank data two cycles later
    input  logic                    issue_valid_i,
    input  logic      [StreamW-1:0] issue_stream_i,
    input  logic                    issue_group_i,
    input  logic                    issue_generation_i,
    input  logic                    issue_decay_i,
    input  logic                    issue_parity_i,
    input  logic      [  WordW-1:0] bank_a_i,
    input  logic      [  WordW-1:0] bank_b_i,
    // pulsed marks
    output logic                    mark_read_o,
    output logic      [StreamW-1:0] mark_stream_o,
    output logic                    mark_parity_o,
    input  logic                    mark_i,
    // results
    output logic                    out_valid_o,
    output mod_word_t               out_word_o,
    output logic                    instability_o,
    output logic      [StreamW-1:0] instability_stream_o,
    output logic                    request_valid_o,
    output logic      [StreamW-1:0] request_stream_o,
    // health read port
    input  logic      [StreamW-1:0] health_stream_i,
    output logic      [HealthW-1:0] health_o
);

  localparam int unsigned RunW = 16;
  localparam int unsigned OnesW = 12;
  localparam int unsigned CountW = 5;
  localparam logic [RunW-1:0] RunMax = '1;
  localparam logic [OnesW-1:0] OnesMax = '1;
  localparam logic [HealthW-1:0] HealthMax = '1;
  localparam logic [HealthW-1:0] HealthStep = HealthW'(4);
  localparam logic [15:0] ResetWait = 16'd2;

  typedef enum logic [1:0] {
    ModeNormal = 2'd0,
    ModeReset  = 2'd1,
    ModeBlank  = 2'd2
  } mode_e;

  typedef struct packed {
    mode_e            mode;
    logic             seen;
    logic [15:0]      left;
    logic             last;
    logic [RunW-1:0]  run;
    logic [OnesW-1:0] ones;
    logic [7:0]       words;
  } state_t;

  localparam int unsigned StateW = $bits(state_t);

  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic               group;
    logic               generation;
    logic               decay;
    logic               parity;
  } info_t;

  // word features
  function automatic logic [CountW-1:0] lead_length(input logic [WordW-1:0] w);
    logic [CountW-1:0] n;
    n = CountW'(WordW);
    for (int i = WordW - 1; i >= 1; i--) begin
      if (w[i] != w[0]) n = CountW'(i);
    end
    return n;
  endfunction

  function automatic logic [CountW-1:0] trail_length(input logic [WordW-1:0] w);
    logic [CountW-1:0] n;
    n = CountW'(WordW);
    for (int i = 0; i < WordW - 1; i++) begin
      if (w[i] != w[WordW-1]) n = CountW'(WordW - 1 - i);
    end
    return n;
  endfunction

  function automatic logic [CountW-1:0] longest_run(input logic [WordW-1:0] w);
    logic [ WordW-1:0] equal;
    logic [ WordW-1:0] alive;
    logic [CountW-1:0] n;
    equal = {w[WordW-1:1] ~^ w[WordW-2:0], 1'b0};
    alive = '1;
    n = CountW'(1);
    for (int len = 2; len <= WordW; len++) begin
      alive = alive & (equal << (len - 2));
      if (|alive) n = CountW'(len);
    end
    return n;
  endfunction

  function automatic logic [CountW-1:0] ones_count(input logic [WordW-1:0] w);
    logic [1:0] pairs [8];
    logic [2:0] quads [4];
    logic [3:0] octets[2];
    for (int i = 0; i < 8; i++) pairs[i] = {1'b0, w[2*i]} + {1'b0, w[2*i+1]};
    for (int i = 0; i < 4; i++) quads[i] = {1'b0, pairs[2*i]} + {1'b0, pairs[2*i+1]};
    for (int i = 0; i < 2; i++) octets[i] = {1'b0, quads[2*i]} + {1'b0, quads[2*i+1]};
    return {1'b0, octets[0]} + {1'b0, octets[1]};
  endfunction

  // state RAM, read at issue and written five cycles later on the other slot parity
  logic                 p1_valid_q;
  logic                 p2_valid_q;
  logic                 p3_valid_q;
  logic                 p4_valid_q;
  logic                 p5_valid_q;
  info_t                p1_info_q;
  info_t                p2_info_q;
  info_t                p3_info_q;
  info_t                p4_info_q;
  logic                 p1_parity_q;
  logic   [ StateW-1:0] state_rdata;
  state_t               p5_state_q;
  logic   [StreamW-1:0] p5_stream_q;
  logic                 ram_en;
  logic                 ram_we;
  logic   [  SlotW-1:0] ram_addr;
  logic   [ StateW-1:0] ram_wdata;

  assign ram_en = clear_i || issue_valid_i || (p5_valid_q && run_i);
  assign ram_we = clear_i || (p5_valid_q && run_i);
  assign ram_addr = clear_i ? clear_index_i :
      (p5_valid_q ? p5_stream_q[SlotW-1:0] : issue_stream_i[SlotW-1:0]);
  assign ram_wdata = clear_i ? '0 : StateW'(p5_state_q);

  btm_ram_sp #(
      .Depth(NumStreams),
      .Width(StateW)
  ) u_state (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(state_rdata)
  );

  // p1: pulsed mark and health
  logic [HealthW-1:0] health_q    [NumStreams];
  logic               p2_mark_q;
  logic [HealthW-1:0] p2_health_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q  <= 1'b0;
      p1_info_q   <= '0;
      p1_parity_q <= 1'b0;
    end else begin
      p1_valid_q <= issue_valid_i;
      if (issue_valid_i) begin
        p1_info_q.stream     <= issue_stream_i;
        p1_info_q.group      <= issue_group_i;
        p1_info_q.generation <= issue_generation_i;
        p1_info_q.decay      <= issue_decay_i;
        p1_info_q.parity     <= issue_parity_i;
        p1_parity_q          <= issue_parity_i;
      end
    end
  end

  assign mark_read_o   = p1_valid_q;
  assign mark_stream_o = p1_info_q.stream;
  assign mark_parity_o = p1_parity_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q  <= 1'b0;
      p2_info_q   <= '0;
      p2_mark_q   <= 1'b0;
      p2_health_q <= '0;
    end else begin
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_info_q   <= p1_info_q;
        p2_mark_q   <= mark_i;
        p2_health_q <= health_q[p1_info_q.stream[SlotW-1:0]];
      end
    end
  end

  // p2: features of the word
  logic   [  WordW-1:0] p2_bits;
  state_t               p2_state;
  logic   [  WordW-1:0] p3_bits_q;
  state_t               p3_state_q;
  logic                 p3_mark_q;
  logic   [HealthW-1:0] p3_health_q;
  logic   [ CountW-1:0] p3_lead_q;
  logic   [ CountW-1:0] p3_trail_q;
  logic   [ CountW-1:0] p3_longest_q;
  logic   [ CountW-1:0] p3_ones_q;

  assign p2_bits  = p2_info_q.group ? bank_b_i : bank_a_i;
  assign p2_state = state_t'(state_rdata);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q   <= 1'b0;
      p3_info_q    <= '0;
      p3_bits_q    <= '0;
      p3_state_q   <= '0;
      p3_mark_q    <= 1'b0;
      p3_health_q  <= '0;
      p3_lead_q    <= '0;
      p3_trail_q   <= '0;
      p3_longest_q <= '0;
      p3_ones_q    <= '0;
    end else begin
      p3_valid_q <= p2_valid_q;
      if (p2_valid_q) begin
        p3_info_q    <= p2_info_q;
        p3_bits_q    <= p2_bits;
        p3_state_q   <= p2_state;
        p3_mark_q    <= p2_mark_q;
        p3_health_q  <= p2_health_q;
        p3_lead_q    <= lead_length(p2_bits);
        p3_trail_q   <= trail_length(p2_bits);
        p3_longest_q <= longest_run(p2_bits);
        p3_ones_q    <= ones_count(p2_bits);
      end
    end
  end

  // p3: run and window sums
  logic                 p3_continues;
  logic   [     RunW:0] p3_run_sum;
  logic   [   RunW-1:0] p3_first_run;
  logic   [    OnesW:0] p3_ones_sum;
  logic   [  WordW-1:0] p4_bits_q;
  state_t               p4_state_q;
  logic                 p4_mark_q;
  logic   [HealthW-1:0] p4_health_q;
  logic   [ CountW-1:0] p4_longest_q;
  logic   [   RunW-1:0] p4_first_run_q;
  logic   [   RunW-1:0] p4_run_out_q;
  logic   [  OnesW-1:0] p4_ones_q;
  logic   [        7:0] p4_words_q;
  logic   [       15:0] p4_left_less_q;

  // a cleared state has a run length of 0, so continuing it gives the new run alone
  assign p3_continues = (p3_bits_q[0] == p3_state_q.last);
  assign p3_run_sum = {1'b0, p3_state_q.run} + (RunW + 1)'(p3_lead_q);
  assign p3_first_run = !p3_continues ? RunW'(p3_lead_q) :
      (p3_run_sum[RunW] ? RunMax : p3_run_sum[RunW-1:0]);
  assign p3_ones_sum = {1'b0, p3_state_q.ones} + (OnesW + 1)'(p3_ones_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q     <= 1'b0;
      p4_info_q      <= '0;
      p4_bits_q      <= '0;
      p4_state_q     <= '0;
      p4_mark_q      <= 1'b0;
      p4_health_q    <= '0;
      p4_longest_q   <= '0;
      p4_first_run_q <= '0;
      p4_run_out_q   <= '0;
      p4_ones_q      <= '0;
      p4_words_q     <= '0;
      p4_left_less_q <= '0;
    end else begin
      p4_valid_q <= p3_valid_q;
      if (p3_valid_q) begin
        p4_info_q      <= p3_info_q;
        p4_bits_q      <= p3_bits_q;
        p4_state_q     <= p3_state_q;
        p4_mark_q      <= p3_mark_q;
        p4_health_q    <= p3_health_q;
        p4_longest_q   <= p3_longest_q;
        p4_first_run_q <= p3_first_run;
        p4_run_out_q   <= (p3_lead_q == CountW'(WordW)) ? p3_first_run : RunW'(p3_trail_q);
        p4_ones_q      <= p3_ones_sum[OnesW] ? OnesMax : p3_ones_sum[OnesW-1:0];
        p4_words_q     <= p3_state_q.words + 1'b1;
        p4_left_less_q <= p3_state_q.left - 1'b1;
      end
    end
  end

  // p4: limits and the stream's mode
  logic                 run_over;
  logic                 window_end;
  logic                 window_restart;
  logic                 density_over;
  logic                 detect;
  logic                 flag;
  logic                 request;
  mode_e                entry_mode;
  logic   [       15:0] entry_left;
  logic                 entry_from_reset;
  state_t               state_d;
  logic   [HealthW-1:0] health_d;
  logic                 auto_pulse;

  assign run_over = (inst_cfg_i.run_limit != '0) &&
      ((p4_first_run_q > inst_cfg_i.run_limit) ||
       (RunW'(p4_longest_q) > inst_cfg_i.run_limit));
  assign window_end = (inst_cfg_i.density_window != '0) &&
      (p4_words_q >= inst_cfg_i.density_window);
  assign window_restart = window_end || (inst_cfg_i.density_window == '0);
  assign density_over = window_end &&
      ((p4_ones_q < inst_cfg_i.density_low) || (p4_ones_q > inst_cfg_i.density_high));
  assign auto_pulse = inst_cfg_i.auto_reset && (inst_cfg_i.reset_width != '0);

  // a reset ends at the first unpulsed word after a pulsed one, or after two words without one
  assign entry_from_reset = (p4_state_q.mode == ModeReset) && !p4_mark_q &&
      (p4_state_q.seen || (p4_state_q.left == '0));

  always_comb begin
    entry_mode = p4_state_q.mode;
    entry_left = p4_state_q.left;
    if (entry_from_reset) begin
      entry_mode = ModeBlank;
      entry_left = inst_cfg_i.blanking;
    end
    if ((entry_mode == ModeBlank) && (entry_left == '0)) begin
      entry_mode = ModeNormal;
    end
  end

  always_comb begin
    state_d      = '0;
    state_d.mode = ModeNormal;
    flag         = 1'b1;
    detect       = 1'b0;
    request      = 1'b0;
    if (p4_mark_q) begin
      state_d.mode = ModeReset;
      state_d.seen = 1'b1;
    end else begin
      unique case (entry_mode)
        ModeNormal: begin
          if (run_over || density_over) begin
            detect = 1'b1;
            if (auto_pulse) begin
              request      = 1'b1;
              state_d.mode = ModeReset;
              state_d.left = ResetWait;
            end else begin
              state_d.mode = ModeBlank;
              state_d.left = inst_cfg_i.blanking;
            end
          end else begin
            flag          = 1'b0;
            state_d.last  = p4_bits_q[WordW-1];
            state_d.run   = p4_run_out_q;
            state_d.ones  = window_restart ? '0 : p4_ones_q;
            state_d.words = window_restart ? '0 : p4_words_q;
          end
        end
        ModeReset: begin
          state_d.mode = ModeReset;
          state_d.left = p4_left_less_q;
        end
        default: begin
          state_d.mode = ModeBlank;
          state_d.left = entry_from_reset ? entry_left - 1'b1 : p4_left_less_q;
        end
      endcase
    end
  end

  always_comb begin
    health_d = p4_health_q;
    if (detect) begin
      health_d = (p4_health_q > HealthMax - HealthStep) ? HealthMax : p4_health_q + HealthStep;
    end else if (p4_info_q.decay && (p4_health_q != '0)) begin
      health_d = p4_health_q - 1'b1;
    end
  end

  // p5: state write-back and results
  logic               p5_detect_q;
  logic               p5_request_q;
  logic [HealthW-1:0] p5_health_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      p5_valid_q   <= 1'b0;
      p5_stream_q  <= '0;
      p5_state_q   <= '0;
      p5_detect_q  <= 1'b0;
      p5_request_q <= 1'b0;
      p5_health_q  <= '0;
      out_word_o   <= '0;
    end else begin
      p5_valid_q <= p4_valid_q;
      if (p4_valid_q) begin
        p5_stream_q            <= p4_info_q.stream;
        p5_state_q             <= state_d;
        p5_detect_q            <= detect;
        p5_request_q           <= request;
        p5_health_q            <= health_d;
        out_word_o.stream      <= p4_info_q.stream;
        out_word_o.bits        <= p4_bits_q;
        out_word_o.unstable    <= flag;
        out_word_o.generation  <= p4_info_q.generation;
        out_word_o.word_parity <= p4_info_q.parity;
      end
    end
  end

  logic unused_p4;
  assign unused_p4 = ^{p4_info_q.group, p4_state_q.last, p4_state_q.run, p4_state_q.ones,
                       p4_state_q.words};

  assign out_valid_o = p5_valid_q;
  assign instability_o = p5_valid_q && p5_detect_q && run_i;
  assign instability_stream_o = p5_stream_q;
  assign request_valid_o = p5_valid_q && p5_request_q && run_i;
  assign request_stream_o = p5_stream_q;

  // health figures, cleared with the state RAM
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      health_q <= '{default: '0};
    end else if (clear_i) begin
      health_q <= '{default: '0};
    end else if (p5_valid_q && run_i) begin
      health_q[p5_stream_q[SlotW-1:0]] <= p5_health_q;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      health_o <= '0;
    end else if ({1'b0, health_stream_i} < (StreamW + 1)'(NumStreams)) begin
      health_o <= health_q[health_stream_i[SlotW-1:0]];
    end else begin
      health_o <= '0;
    end
  end

endmodule
