module btm_regs_apply (
    input logic clk,
    input logic rst_ni,

    // host state as it stands after this cycle's write
    input logic                             arm_i,
    input logic                             cancel_i,
    input logic [      btm_pkg::LabelW-1:0] apply_label_i,
    input logic                             shadow_run_i,
    input logic [       btm_pkg::RateW-1:0] shadow_rate_i,
    input logic                             shadow_bank_i,
    input logic [      btm_pkg::PhaseW-1:0] shadow_phase_i,
    input logic [btm_pkg::PulsePeriodW-1:0] shadow_pulse_period_i,
    input logic [                      1:0] bank_valid_i,
    input logic                             framer_generation_i,
    input logic                             record_i,
    input logic                             gap_i,
    input logic                             local_run_i,
    input logic                             local_generation_i,

    input logic                       pulse_valid_i,
    input logic [btm_pkg::LabelW-1:0] pulse_label_i,

    // PTP mode: the generator's boundary of the shadow period, taken with the pulse
    input logic                             ptp_mode_i,
    input logic                             grid_ok_i,
    input logic [      btm_pkg::LabelW-1:0] grid_label_i,
    input logic [btm_pkg::PulsePeriodW-1:0] grid_period_i,

    output logic                armed_o,
    output logic                transition_o,
    output logic                local_run_o,
    output btm_pkg::cfg_t       cfg_o,
    output btm_pkg::cfg_t       cfg_gen_o   [2],
    output logic                epoch_o,
    output logic                done_o,
    output logic                refused_o,
    output logic          [6:0] reasons_o
);

  import btm_pkg::*;

  typedef struct packed {
    logic ptp_grid;
    logic ptp_period;
    logic late;
    logic in_transition;
    logic bank_invalid;
    logic rate;
    logic not_whole;
  } reasons_t;

  logic                        armed_q;
  cfg_t                        cfg_q;
  cfg_t                        cfg_gen_q           [2];
  logic                        epoch_q;
  reasons_t                    reasons_q;
  logic                        stale_q;
  logic                        framer_generation_q;
  logic                        local_run_q;
  logic                        local_generation_q;

  logic                        armed;
  logic                        label_equal;
  logic     [      LabelW-1:0] label_difference;
  logic                        match;
  logic                        late;
  logic     [PulsePeriodW+1:0] quarter_ms;
  logic     [PulsePeriodW+1:0] rate_mask;
  reasons_t                    checks;
  logic                        refuse_checks;
  logic                        period_change;
  logic                        period_divides;
  logic                        grid_match;
  cfg_t                        cfg_next;

  assign armed = (armed_q | arm_i) & ~cancel_i;

  // The framer's generation and the local stage state are registered before they form the
  // transition, because the transition decides pslverr of a write in the same cycle. Only an apply
  // starts a transition, so the delay only makes its end one cycle later.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      framer_generation_q <= 1'b0;
      local_run_q         <= 1'b0;
      local_generation_q  <= 1'b0;
    end else begin
      framer_generation_q <= framer_generation_i;
      local_run_q         <= local_run_i;
      local_generation_q  <= local_generation_i;
    end
  end

  assign local_run_o = local_run_q;

  // the framer's generation is one bit, so after two applies without a record it already shows
  // the new generation. Such an apply waits for a record or gap of that generation instead.
  // After a stop the old generation's ticks still run until the local stages halt, and an apply
  // then would hand their generation bit to a new configuration. The local stages follow an apply
  // only at their next switch point, and an apply before that would never reach them.
  assign transition_o = (cfg_q.run ? ((framer_generation_q != cfg_q.generation) | stale_q) :
                                     local_run_q) | (local_generation_q != cfg_q.generation);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (done_o) begin
      stale_q <= (framer_generation_i == cfg_next.generation);
    end else if ((record_i || gap_i) && framer_generation_i == cfg_q.generation) begin
      stale_q <= 1'b0;
    end
  end

  // label comparison, signed 32-bit difference
  assign label_equal      = (pulse_label_i == apply_label_i);
  assign label_difference = pulse_label_i - apply_label_i;
  assign match            = pulse_valid_i & armed & label_equal;
  assign late             = pulse_valid_i & armed & ~label_equal & ~label_difference[LabelW-1];

  // records per pulse interval must be whole: the low r bits of 4 x period are zero
  assign quarter_ms       = {shadow_pulse_period_i, 2'b00};
  assign rate_mask        = (PulsePeriodW + 2)'((1 << shadow_rate_i) - 1);

  // the generator marks boundaries only of a period that divides the second
  always_comb begin
    case (shadow_pulse_period_i)
      10'd1, 10'd2, 10'd4, 10'd5, 10'd8, 10'd10, 10'd20, 10'd25, 10'd40, 10'd50, 10'd100, 10'd125,
      10'd200, 10'd250, 10'd500, 10'd1000:
      period_divides = 1'b1;
      default: period_divides = 1'b0;
    endcase
  end

  // in PTP mode a new period starts only at a boundary of its own grid
  assign period_change = (shadow_pulse_period_i != cfg_q.pulse_period_ms);
  assign grid_match = grid_ok_i & (grid_period_i == shadow_pulse_period_i);

  always_comb begin
    checks               = '0;
    checks.not_whole     = |(quarter_ms & rate_mask);
    checks.rate          = shadow_rate_i > RateW'(MaxRate);
    checks.bank_invalid  = shadow_run_i & ~bank_valid_i[shadow_bank_i];
    checks.in_transition = transition_o;
    checks.ptp_period    = ptp_mode_i & ~period_divides;
    checks.ptp_grid      = ptp_mode_i & period_change & ~grid_match;
  end

  assign refuse_checks = |checks;
  assign done_o        = match & ~refuse_checks;
  assign refused_o     = late | (match & refuse_checks);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= armed & ~match & ~late;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reasons_q <= '0;
    end else if (match || late) begin
      reasons_q <= late ? reasons_t'{late: 1'b1, default: 1'b0} : checks;
    end
  end

  // new configuration
  always_comb begin
    cfg_next                 = cfg_q;
    cfg_next.run             = shadow_run_i;
    cfg_next.rate            = shadow_rate_i;
    cfg_next.bank            = shadow_bank_i;
    cfg_next.phase_offset    = shadow_phase_i;
    cfg_next.pulse_period_ms = shadow_pulse_period_i;
    cfg_next.epoch_label     = (ptp_mode_i && period_change) ? grid_label_i : pulse_label_i;
    cfg_next.generation      = ~cfg_q.generation;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= cfg_t'{
          run: 1'b0,
          rate: '0,
          bank: 1'b0,
          phase_offset: DefaultPhaseOffset,
          pulse_period_ms: DefaultPulsePeriodMs,
          epoch_label: '0,
          generation: 1'b0
      };
    end else if (done_o) begin
      cfg_q <= cfg_next;
    end
  end

  for (genvar g = 0; g < 2; g++) begin : g_generation
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_gen_q[g] <= cfg_t'{
            run: 1'b0,
            rate: '0,
            bank: 1'b0,
            phase_offset: DefaultPhaseOffset,
            pulse_period_ms: DefaultPulsePeriodMs,
            epoch_label: '0,
            generation: 1'(g)
        };
      end else if (done_o && cfg_next.generation == 1'(g)) begin
        cfg_gen_q[g] <= cfg_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
    end else begin
      epoch_q <= done_o;
    end
  end

  assign armed_o   = armed_q;
  assign cfg_o     = cfg_q;
  assign cfg_gen_o = cfg_gen_q;
  assign epoch_o   = epoch_q;
  assign reasons_o = reasons_q;

endmodule
