module btm_ptp_generator
  import btm_pkg::*;
  import btm_ptp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic        [      CycleW-1:0] cycle_i,
    input  logic        [            31:0] mod_period_i,
    input  logic        [      PhaseW-1:0] mod_phase_i,
    input  logic        [PtpPeriodMsW-1:0] period_ms_i,
    input  logic        [PtpPeriodMsW-1:0] shadow_period_ms_i,
    input  logic                           set_valid_i,
    input  logic        [      PtpNsW-1:0] clock_ns_i,
    input  logic                           clock_carry_i,
    input  logic        [    PtpFracW-1:0] clock_frac_i,
    input  logic        [  PtpSecLowW-1:0] clock_sec_low_i,
    input  logic signed [             2:0] clock_sec_delta_i,
    input  logic                           apply_i,
    input  logic signed [    PtpStepW-1:0] apply_step_i,
    input  logic        [  PtpAddendW-1:0] apply_addend_i,
    input  logic                           apply_sync_i,
    output logic                           cross_o,
    output logic                           pulse_valid_o,
    output ptp_pulse_t                     pulse_o,
    output logic                           applied_o
);

  localparam int unsigned RangeW = PtpStepW;
  localparam int unsigned CandW = 15;
  localparam int unsigned HalfW = 16;
  localparam int unsigned DeltaPartW = 16 + 23;
  localparam logic [PtpNsW-1:0] Guard = PtpGuardNs;
  localparam int unsigned DivideStages = 6;
  localparam int unsigned RealignStages = DivideStages + 4;
  localparam int unsigned RealignDivided = DivideStages;

  // realignment after reset, a set (the cycle after its strobe) or a new period
  logic start_q;
  logic set_q;
  logic [PtpPeriodMsW-1:0] period_seen_q;
  logic realign;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b1;
      set_q <= 1'b0;
      period_seen_q <= '0;
    end else begin
      start_q <= 1'b0;
      set_q <= set_valid_i;
      period_seen_q <= period_ms_i;
    end
  end

  assign realign = start_q || set_q || (period_ms_i != period_seen_q);

  ptp_period_t period_table;
  ptp_period_t shadow_table;

  btm_ptp_table u_period_table (
      .period_ms_i(period_ms_i),
      .period_o   (period_table)
  );

  btm_ptp_table u_shadow_table (
      .period_ms_i(shadow_period_ms_i),
      .period_o   (shadow_table)
  );

  // The distance R from the clock (its nanoseconds without the pending fraction carry) to the target,
  // in whole ns, counts down by 2 plus that carry each cycle. The crossing is R <= carry. A step is
  // left out of R and taken into the distance to the next target.
  logic signed [RangeW-1:0] range_q;
  logic reach0_q;
  logic reach1_q;
  logic armed_q;
  logic crossing;
  logic target_load;
  logic [RangeW-1:0] target_advance;
  logic signed [RangeW-1:0] range_d;

  assign crossing = armed_q && (reach0_q || (reach1_q && clock_carry_i)) && !set_valid_i && !realign;

  always_comb begin
    if (realign) begin
      range_d = ~RangeW'(clock_ns_i) - RangeW'(1) - RangeW'(clock_carry_i);
    end else begin
      range_d = range_q - RangeW'(2) - RangeW'(clock_carry_i) + (target_load ? target_advance : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q  <= '0;
      reach0_q <= 1'b0;
      reach1_q <= 1'b0;
    end else begin
      range_q  <= range_d;
      reach0_q <= range_d[RangeW-1] || (range_d == '0);
      reach1_q <= (range_d == RangeW'(1));
    end
  end

  // target boundary: seconds (low 32 bits), index within the second and label
  logic [LabelW-1:0] target_sec_q;
  logic [PtpIndexW-1:0] target_index_q;
  logic [LabelW-1:0] target_label_q;
  logic [LabelW-1:0] target_sec_d;
  logic [PtpIndexW-1:0] target_index_d;
  logic [LabelW-1:0] target_label_d;
  logic target_valid;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (realign || set_valid_i || crossing) begin
      armed_q <= 1'b0;
    end else if (target_load) begin
      armed_q <= target_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      target_sec_q   <= '0;
      target_index_q <= '0;
      target_label_q <= '0;
    end else if (target_load) begin
      target_sec_q   <= target_sec_d;
      target_index_q <= target_index_d;
      target_label_q <= target_label_d;
    end
  end

  // realignment: the first boundary above Z + 100 ns, from n = floor((N + 100) / P) + 1
  ptp_period_t period_q;
  logic [PtpNsW-1:0] snap_ns_q;
  logic [LabelW-1:0] snap_sec_q;
  logic [PtpSecLowW-1:0] snap_sec;
  logic [RealignStages-1:0] realign_stage_q;

  assign snap_sec = clock_sec_low_i + {{(PtpSecLowW - 3) {clock_sec_delta_i[2]}}, clock_sec_delta_i};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q   <= '0;
      snap_ns_q  <= '0;
      snap_sec_q <= '0;
    end else if (realign) begin
      period_q   <= period_table;
      snap_ns_q  <= clock_ns_i + PtpNsW'(clock_carry_i) + Guard;
      snap_sec_q <= snap_sec;
    end
  end

  logic [PtpQuotientW-1:0] realign_quotient;
  /* verilator lint_off UNUSEDSIGNAL */
  // agrees with the stage bits, checked by the bound checker
  logic realign_divided;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PtpNsW-1:0] realign_remainder;

  btm_ptp_divide u_realign_divide (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .valid_i    (realign_stage_q[0]),
      .dividend_i (PtpStepW'(snap_ns_q)),
      .divisor_i  (period_q.period_ns),
      .recip_i    (period_q.recip_ns),
      .valid_o    (realign_divided),
      .quotient_o (realign_quotient),
      .remainder_o(realign_remainder)
  );

  // Stage bits of the latest request only: a newer request restarts them, so the result of an older
  // one, still in the divider, is never taken.
  logic signed [CandW-1:0] realign_cand_q[3];
  logic [RangeW-1:0] realign_advance_q;
  logic [PtpIndexW-1:0] realign_index_q;
  logic [LabelW-1:0] realign_sec_q;
  logic [LabelW-1:0] realign_low_q;
  logic [LabelW-1:0] realign_high_q;
  logic [1:0] realign_shift;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      realign_stage_q <= '0;
    end else if (realign) begin
      realign_stage_q <= RealignStages'(1);
    end else begin
      realign_stage_q <= realign_stage_q << 1;
    end
  end

  always_comb begin
    if (!realign_cand_q[1][CandW-1]) begin
      realign_shift = realign_cand_q[2][CandW-1] ? 2'd1 : 2'd2;
    end else begin
      realign_shift = 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (realign_stage_q[RealignDivided]) begin
      for (int j = 0; j < 3; j++) begin
        realign_cand_q[j] <= CandW'(realign_quotient) + CandW'(1) -
            CandW'(j) * CandW'(period_q.per_second);
      end
      realign_advance_q <= RangeW'(snap_ns_q) + RangeW'(period_q.period_ns) -
          RangeW'(realign_remainder);
    end
    if (realign_stage_q[RealignDivided+1]) begin
      realign_index_q <= PtpIndexW'(realign_cand_q[realign_shift]);
      realign_sec_q   <= snap_sec_q + LabelW'(realign_shift);
    end
    if (realign_stage_q[RealignDivided+2]) begin
      realign_low_q  <= LabelW'(realign_sec_q[HalfW-1:0]) * LabelW'(period_q.per_second);
      realign_high_q <= LabelW'(realign_sec_q[LabelW-1:HalfW]) * LabelW'(period_q.per_second);
    end
  end

  // crossing: everything the pulse needs, held until the next crossing
  logic cross_valid_q;
  logic cross_target_q;
  logic signed [PtpStepW-1:0] cross_step_q;
  logic cross_applied_q;
  logic [PtpAddendW-1:0] cross_addend_q;
  logic cross_sync_q;
  logic [PtpFracW-1:0] cross_frac_q;
  logic [1:0] cross_over_ns_q;
  logic [CycleW-1:0] cross_cycle_q;
  logic [31:0] cross_period_q;
  logic [PhaseW-1:0] cross_phase_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // whole table entries are held, not every field is read
  ptp_period_t cross_table_q;
  ptp_period_t cross_shadow_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LabelW-1:0] cross_sec_q;
  logic [PtpIndexW-1:0] cross_index_q;
  logic [LabelW-1:0] cross_label_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cross_valid_q  <= 1'b0;
      cross_target_q <= 1'b0;
    end else begin
      cross_valid_q <= crossing;
      if (crossing) begin
        cross_target_q <= 1'b1;
      end else if (realign || target_load) begin
        cross_target_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (crossing) begin
      cross_step_q <= apply_step_i;
      cross_applied_q <= apply_i;
      cross_addend_q <= apply_addend_i;
      cross_sync_q <= apply_sync_i;
      cross_frac_q <= clock_frac_i;
      cross_over_ns_q <= 2'(clock_carry_i) - range_q[1:0];
      cross_cycle_q <= cycle_i;
      cross_period_q <= mod_period_i;
      cross_phase_q <= mod_phase_i;
      cross_table_q <= period_q;
      cross_shadow_q <= shadow_table;
      cross_sec_q <= target_sec_q;
      cross_index_q <= target_index_q;
      cross_label_q <= target_label_q;
    end
  end

  // stamp: delta = floor(ov x 6,871,948 / 2^32), ov = Z_c - B
  logic [DeltaPartW-1:0] delta_low_q;
  logic [DeltaPartW-1:0] delta_high_q;
  logic [PtpDeltaW-1:0] delta_ns_q;
  logic [DeltaPartW-33:0] delta_low_s2_q;
  logic [DeltaPartW-17:0] delta_high_s2_q;
  logic [PtpDeltaW-1:0] delta_ns_s2_q;
  logic delta_carry_s2_q;
  logic [PtpDeltaW-1:0] delta_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the carry out of the lower word is kept
  logic [32:0] delta_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign delta_sum = {1'b0, delta_low_q[31:0]} + {1'b0, delta_high_q[15:0], 16'h0000};

  always_ff @(posedge clk) begin
    delta_low_q <= DeltaPartW'(cross_frac_q[15:0]) * DeltaPartW'(PtpStampRecip);
    delta_high_q <= DeltaPartW'(cross_frac_q[31:16]) * DeltaPartW'(PtpStampRecip);
    delta_ns_q <= PtpDeltaW'(cross_over_ns_q) * PtpDeltaW'(PtpStampRecip);
    delta_carry_s2_q <= delta_sum[32];
    delta_low_s2_q <= delta_low_q[DeltaPartW-1:32];
    delta_high_s2_q <= delta_high_q[DeltaPartW-1:16];
    delta_ns_s2_q <= delta_ns_q;
    delta_q <= PtpDeltaW'(delta_low_s2_q) + PtpDeltaW'(delta_high_s2_q) + delta_ns_s2_q +
        PtpDeltaW'(delta_carry_s2_q);
  end

  // grid of the shadow period: offset within the second in ms, its quotient and the label
  logic [PtpPeriodMsW-1:0] grid_offset_q;
  logic [LabelW-1:0] grid_low_q;
  logic [LabelW-1:0] grid_high_q;
  logic [PtpPeriodMsW+PtpRecipW-1:0] grid_estimate_q;
  logic [LabelW-1:0] grid_base_q;
  logic [PtpPeriodMsW-1:0] grid_offset_s2_q;
  logic [PtpPeriodMsW-1:0] grid_quotient_q;
  logic [2*PtpPeriodMsW-1:0] grid_check_q;
  logic [LabelW-1:0] grid_base_s3_q;
  logic [PtpPeriodMsW-1:0] grid_offset_s3_q;
  logic grid_fit_q;
  logic [LabelW-1:0] grid_label_q;
  logic [PtpPeriodMsW-1:0] grid_quotient;

  assign grid_quotient = PtpPeriodMsW'(grid_estimate_q >> PtpRecipMsShift);

  always_ff @(posedge clk) begin
    grid_offset_q <= PtpPeriodMsW'(cross_index_q * cross_table_q.period_ms);
    grid_low_q <= LabelW'(cross_sec_q[HalfW-1:0]) * LabelW'(cross_shadow_q.per_second);
    grid_high_q <= LabelW'(cross_sec_q[LabelW-1:HalfW]) * LabelW'(cross_shadow_q.per_second);
    grid_estimate_q <= (PtpPeriodMsW + PtpRecipW)'(grid_offset_q) *
        (PtpPeriodMsW + PtpRecipW)'(cross_shadow_q.recip_ms);
    grid_base_q <= grid_low_q + (grid_high_q << HalfW);
    grid_offset_s2_q <= grid_offset_q;
    grid_quotient_q <= grid_quotient;
    grid_check_q <= (2 * PtpPeriodMsW)'(grid_quotient) * (2 * PtpPeriodMsW)'(cross_shadow_q.period_ms);
    grid_base_s3_q <= grid_base_q;
    grid_offset_s3_q <= grid_offset_s2_q;
    grid_fit_q <= cross_shadow_q.valid && (grid_check_q == (2 * PtpPeriodMsW)'(grid_offset_s3_q));
    grid_label_q <= grid_base_s3_q + LabelW'(grid_quotient_q);
  end

  // step split: q' = floor((D + P/2 + 10^9) / P), q = q' - K, p = D - q P
  logic [PtpStepW-1:0] split_dividend_q;
  logic split_valid_q;
  logic split_done;
  logic [PtpQuotientW-1:0] split_quotient;
  logic [PtpNsW-1:0] split_remainder;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
    end else begin
      split_valid_q <= cross_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    split_dividend_q <= cross_step_q + cross_table_q.split_offset;
  end

  btm_ptp_divide u_split_divide (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .valid_i    (split_valid_q),
      .dividend_i (split_dividend_q),
      .divisor_i  (cross_table_q.period_ns),
      .recip_i    (cross_table_q.recip_ns),
      .valid_o    (split_done),
      .quotient_o (split_quotient),
      .remainder_o(split_remainder)
  );

  // next target: index (S K + n) + q + 1, as (second, index) with the second moved by -1 to +2
  logic split_valid_s1_q;
  logic signed [PtpRemW-1:0] split_rem_q;
  logic [RangeW-1:0] split_advance_q;
  logic [LabelW-1:0] split_label_q;
  logic signed [CandW-1:0] split_cand_q[4];
  logic [1:0] split_shift;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_s1_q <= 1'b0;
    end else begin
      split_valid_s1_q <= split_done;
    end
  end

  always_ff @(posedge clk) begin
    split_rem_q <= $signed(PtpRemW'(split_remainder)) - $signed(PtpRemW'(cross_table_q.half_ns));
    split_advance_q <= cross_table_q.split_advance - RangeW'(split_remainder);
    split_label_q <= cross_label_q + LabelW'(split_quotient) - LabelW'(cross_table_q.per_second);
    for (int j = 0; j < 4; j++) begin
      split_cand_q[j] <= CandW'(cross_index_q) + CandW'(split_quotient) + CandW'(1) -
          CandW'(j) * CandW'(cross_table_q.per_second);
    end
  end

  always_comb begin
    if (split_cand_q[3][CandW-1] == 1'b0) begin
      split_shift = 2'd3;
    end else if (split_cand_q[2][CandW-1] == 1'b0) begin
      split_shift = 2'd2;
    end else if (split_cand_q[1][CandW-1] == 1'b0) begin
      split_shift = 2'd1;
    end else begin
      split_shift = 2'd0;
    end
  end

  // target loads: a realignment, or the crossing's next target unless a realignment came since
  logic realign_load;
  logic split_load;

  assign realign_load = realign_stage_q[RealignStages-1] && !realign;
  assign split_load   = split_valid_s1_q && cross_target_q && !realign;
  assign target_load  = realign_load || split_load;
  assign target_valid = realign_load ? period_q.valid : 1'b1;

  always_comb begin
    if (realign_load) begin
      target_advance = realign_advance_q;
      target_sec_d   = realign_sec_q;
      target_index_d = realign_index_q;
      target_label_d = realign_low_q + (realign_high_q << HalfW) + LabelW'(realign_index_q);
    end else begin
      target_advance = split_advance_q;
      target_sec_d   = cross_sec_q + LabelW'(split_shift) - LabelW'(1);
      target_index_d = PtpIndexW'(split_cand_q[split_shift]);
      target_label_d = split_label_q + LabelW'(1);
    end
  end

  // pulse
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_valid_o <= 1'b0;
      applied_o <= 1'b0;
    end else begin
      pulse_valid_o <= split_valid_s1_q;
      applied_o <= split_valid_s1_q && cross_applied_q;
    end
  end

  logic cross_stepped;

  assign cross_stepped = (cross_step_q != '0);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_o <= '0;
    end else if (split_valid_s1_q) begin
      pulse_o.label <= split_label_q;
      pulse_o.grid_ok <= grid_fit_q && !cross_stepped;
      pulse_o.grid_label <= (grid_fit_q && !cross_stepped) ? grid_label_q : '0;
      pulse_o.grid_period <= cross_shadow_q.period_ms;
      pulse_o.timestamp <= cross_cycle_q;
      pulse_o.period <= cross_period_q;
      pulse_o.phase <= cross_phase_q;
      pulse_o.delta <= delta_q;
      pulse_o.remainder <= split_rem_q;
      pulse_o.addend <= cross_addend_q;
      pulse_o.step <= cross_stepped;
      pulse_o.synchronized <= cross_sync_q;
    end
  end

  assign cross_o = crossing;

endmodule
