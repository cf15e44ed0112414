module btm_test_signal
  import btm_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_ni,
    input  logic    [          31:0]                 mod_period_i,
    input  logic    [    PhaseW-1:0]                 mod_phase_i,
    input  logic    [           1:0]                 mode_i,
    input  logic                                     enable_i,
    input  logic    [          22:0]                 amplitude_i,
    input  logic    [          23:0]                 period_words_i,
    input  logic    [          31:0]                 freq_i,
    input  logic    [MaxStreams-1:0]                 mask_i,
    input  logic                                     dac_enable_i,
    input  logic                                     restart_i,
    input  logic                                     dac_restart_i,
    output logic    [           1:0]                 inject_enable_o,
    output logic    [           1:0][MaxStreams-1:0] inject_mask_o,
    output sample_t [           1:0]                 inject_sample_o,
    output logic                                     injecting_o,
    output logic                                     test_dac_o,
    output logic    [          27:0]                 start_word_o,
    output logic                                     restart_pending_o,
    output logic                                     dac_restart_pending_o,
    output logic                                     dac_running_o
);

  localparam logic [PhaseW-1:0] InjectSamplePhase = 9'd200;
  localparam logic [PhaseW-1:0] DacSamplePhase = 9'd0;
  localparam logic [PhaseW-1:0] LastPhase = 9'(CyclesPerPeriod - 1);
  localparam logic [3:0] InjectSamplePeriod = 4'd14;
  localparam logic [3:0] DacRestartPeriod = 4'd15;
  localparam int unsigned DacIntegratorW = 28;
  localparam int unsigned DacOutputW = 32;

  typedef enum logic [1:0] {
    ModePulse = 2'd0,
    ModeStep  = 2'd1,
    ModeSine  = 2'd2
  } mode_e;

  typedef enum logic {
    TagInject = 1'b0,
    TagDac    = 1'b1
  } sine_tag_e;

  logic inject_sample_cycle;
  logic inject_load_cycle;
  logic dac_sample_cycle;
  logic dac_load_cycle;

  // The modulator interface completes word k in the slot of edge 16k + 15, so the value of word k is
  // loaded at the start of period 16k + 15. It is held in output slot k mod 2 for two words, because
  // a stalled sinc can still take word k after word k + 1 has been loaded.
  assign inject_sample_cycle = (mod_period_i[3:0] == InjectSamplePeriod) &&
                               (mod_phase_i == InjectSamplePhase);
  assign inject_load_cycle = (mod_period_i[3:0] == InjectSamplePeriod) && (mod_phase_i == LastPhase);
  assign dac_sample_cycle = (mod_phase_i == DacSamplePhase);
  assign dac_load_cycle = (mod_phase_i == LastPhase);

  // restart requests wait for their sample cycle
  logic restart_pending_q;
  logic dac_restart_pending_q;
  logic dac_restart_now;

  assign dac_restart_now = dac_sample_cycle && dac_restart_pending_q &&
                           (mod_period_i[3:0] == DacRestartPeriod);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= 1'b0;
      dac_restart_pending_q <= 1'b0;
    end else begin
      if (restart_i) restart_pending_q <= 1'b1;
      else if (inject_sample_cycle) restart_pending_q <= 1'b0;
      if (dac_restart_i) dac_restart_pending_q <= 1'b1;
      else if (dac_restart_now) dac_restart_pending_q <= 1'b0;
    end
  end

  // word sequence state
  logic [23:0] count_q;
  logic [23:0] count_next_q;
  logic        negative_q;
  logic [31:0] phase_q;
  logic [27:0] start_word_q;
  logic [27:0] sample_word;
  logic        count_wraps;

  assign sample_word = mod_period_i[31:4];
  assign count_wraps = (count_next_q >= period_words_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      count_next_q <= 24'd1;
      negative_q <= 1'b0;
      phase_q <= '0;
      start_word_q <= '0;
    end else begin
      if (inject_sample_cycle) begin
        if (restart_pending_q) begin
          count_q <= '0;
          negative_q <= 1'b0;
          phase_q <= '0;
          start_word_q <= sample_word;
        end else begin
          count_q <= count_wraps ? '0 : count_next_q;
          negative_q <= negative_q ^ count_wraps;
          phase_q <= phase_q + freq_i;
        end
      end
      count_next_q <= count_q + 24'd1;
    end
  end

  // settings of the word, taken at its sample cycle
  logic                  word_enable_q;
  logic [           1:0] word_mode_q;
  logic [          22:0] word_amplitude_q;
  logic [MaxStreams-1:0] word_mask_q;
  logic                  word_compute_q;
  logic                  word_slot_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      word_enable_q <= 1'b0;
      word_mode_q <= '0;
      word_amplitude_q <= '0;
      word_mask_q <= '0;
      word_compute_q <= 1'b0;
      word_slot_q <= 1'b0;
    end else begin
      word_compute_q <= inject_sample_cycle;
      if (inject_sample_cycle) begin
        word_slot_q <= sample_word[0];
        word_enable_q <= enable_i;
        word_mode_q <= mode_i;
        word_amplitude_q <= amplitude_i;
        word_mask_q <= mask_i;
      end
    end
  end

  // dac phase accumulator, 36 bits with a registered carry between its halves
  logic        [              31:0] dac_phase_low_q;
  logic        [               3:0] dac_phase_high_q;
  logic                             dac_phase_carry_q;
  logic        [              32:0] dac_phase_sum;
  logic        [              31:0] dac_request_phase_q;
  logic        [              22:0] dac_amplitude_q;
  logic                             dac_on_q;
  logic                             dac_bit_q;
  logic                             dac_compute_q;

  logic signed [DacIntegratorW-1:0] integrator1_q;
  logic signed [    DacOutputW-1:0] integrator2_q;

  assign dac_phase_sum = 33'(dac_restart_now ? 32'd0 : dac_phase_low_q) + 33'(freq_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dac_phase_low_q <= '0;
      dac_phase_high_q <= '0;
      dac_phase_carry_q <= 1'b0;
      dac_request_phase_q <= '0;
      dac_amplitude_q <= '0;
      dac_on_q <= 1'b0;
      dac_bit_q <= 1'b0;
      dac_compute_q <= 1'b0;
    end else begin
      dac_compute_q <= 1'b0;
      dac_phase_carry_q <= 1'b0;
      if (dac_phase_carry_q) dac_phase_high_q <= dac_phase_high_q + 4'd1;
      if (dac_sample_cycle) begin
        if (dac_restart_now) dac_on_q <= dac_enable_i;
        if (dac_restart_now ? dac_enable_i : dac_on_q) begin
          if (dac_restart_now) begin
            dac_request_phase_q <= '0;
            dac_phase_high_q <= '0;
            dac_bit_q <= 1'b1;
          end else begin
            dac_request_phase_q <= {dac_phase_high_q, dac_phase_low_q[31:4]};
            dac_bit_q <= !integrator2_q[DacOutputW-1];
          end
          dac_phase_low_q <= dac_phase_sum[31:0];
          dac_phase_carry_q <= dac_phase_sum[32];
          dac_amplitude_q <= amplitude_i;
          dac_compute_q <= 1'b1;
        end else begin
          dac_bit_q <= 1'b0;
        end
      end
    end
  end

  // shared sine evaluation
  logic sine_valid;
  logic sine_tag;
  sample_t sine_value;
  logic sine_request;
  logic [31:0] sine_phase;
  logic [22:0] sine_amplitude;
  logic sine_request_tag;

  assign sine_request = (word_compute_q && (word_mode_q == ModeSine)) || dac_compute_q;
  assign sine_request_tag = dac_compute_q ? TagDac : TagInject;
  assign sine_phase = dac_compute_q ? dac_request_phase_q : phase_q;
  assign sine_amplitude = dac_compute_q ? dac_amplitude_q : word_amplitude_q;

  btm_test_sine #(
      .TagW(1)
  ) u_sine (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (sine_request),
      .req_phase_i    (sine_phase),
      .req_amplitude_i(sine_amplitude),
      .req_tag_i      (sine_request_tag),
      .result_valid_o (sine_valid),
      .result_tag_o   (sine_tag),
      .result_o       (sine_value)
  );

  // value of the next word
  sample_t word_value_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      word_value_q <= '0;
    end else if (word_compute_q) begin
      unique case (word_mode_q)
        ModePulse: word_value_q <= (count_q == '0) ? sample_t'(word_amplitude_q) : '0;
        ModeStep:
        word_value_q <= negative_q ? -sample_t'(word_amplitude_q) : sample_t'(word_amplitude_q);
        default: word_value_q <= '0;
      endcase
    end else if (sine_valid && (sine_tag == TagInject)) begin
      word_value_q <= sine_value;
    end
  end

  // second-order sigma-delta loop of the dac sine, one update per modulator period
  typedef enum logic [1:0] {
    LoopIdle,
    LoopFirst,
    LoopSecond
  } loop_step_e;

  loop_step_e loop_step_q;
  logic signed [DacIntegratorW:0] loop_input_q;
  logic signed [DacIntegratorW:0] loop_feedback_q;
  logic signed [DacIntegratorW+1:0] integrator1_sum;
  logic signed [DacOutputW:0] integrator2_sum;
  logic signed [DacIntegratorW-1:0] integrator1_next;
  logic signed [DacOutputW-1:0] integrator2_next;
  logic signed [DacIntegratorW:0] full_scale;

  localparam logic signed [DacIntegratorW-1:0] Integrator1Max = {
    1'b0, {(DacIntegratorW - 1) {1'b1}}
  };
  localparam logic signed [DacOutputW-1:0] Integrator2Max = {1'b0, {(DacOutputW - 1) {1'b1}}};

  assign full_scale = dac_bit_q ? (DacIntegratorW + 1)'(1 << 23) : -(DacIntegratorW + 1)'(1 << 23);
  assign integrator1_sum = (DacIntegratorW + 2)'(integrator1_q) + (DacIntegratorW + 2)'(loop_input_q);
  assign integrator2_sum = (DacOutputW + 1)'(integrator2_q) + (DacOutputW + 1)'(loop_feedback_q);

  always_comb begin
    if (integrator1_sum > (DacIntegratorW + 2)'(Integrator1Max)) integrator1_next = Integrator1Max;
    else if (integrator1_sum < -(DacIntegratorW + 2)'(Integrator1Max))
      integrator1_next = -Integrator1Max;
    else integrator1_next = DacIntegratorW'(integrator1_sum);
    if (integrator2_sum > (DacOutputW + 1)'(Integrator2Max)) integrator2_next = Integrator2Max;
    else if (integrator2_sum < -(DacOutputW + 1)'(Integrator2Max))
      integrator2_next = -Integrator2Max;
    else integrator2_next = DacOutputW'(integrator2_sum);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_step_q <= LoopIdle;
      loop_input_q <= '0;
      loop_feedback_q <= '0;
      integrator1_q <= '0;
      integrator2_q <= '0;
    end else begin
      if (dac_restart_now) begin
        integrator1_q <= '0;
        integrator2_q <= '0;
      end
      unique case (loop_step_q)
        LoopIdle: begin
          if (sine_valid && (sine_tag == TagDac)) begin
            loop_input_q <= (DacIntegratorW + 1)'(sine_value) - full_scale;
            loop_step_q  <= LoopFirst;
          end
        end
        LoopFirst: begin
          integrator1_q <= integrator1_next;
          loop_feedback_q <= integrator1_next - full_scale;
          loop_step_q <= LoopSecond;
        end
        default: begin
          integrator2_q <= integrator2_next;
          loop_step_q   <= LoopIdle;
        end
      endcase
    end
  end

  // registered outputs, changed at fixed phases of the period counter
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_enable_o <= '0;
      inject_mask_o <= '0;
      inject_sample_o <= '0;
      injecting_o <= 1'b0;
      test_dac_o <= 1'b0;
    end else begin
      if (inject_load_cycle) begin
        inject_enable_o[word_slot_q] <= word_enable_q;
        inject_mask_o[word_slot_q]   <= word_enable_q ? word_mask_q : '0;
        inject_sample_o[word_slot_q] <= word_enable_q ? word_value_q : '0;
        injecting_o                  <= word_enable_q;
      end
      if (dac_load_cycle) test_dac_o <= dac_bit_q;
    end
  end

  assign start_word_o = start_word_q;
  assign restart_pending_o = restart_pending_q;
  assign dac_restart_pending_o = dac_restart_pending_q;
  assign dac_running_o = dac_on_q;

endmodule
