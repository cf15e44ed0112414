module btm_regs_fv_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128
) (
    input logic                          clk,
    input logic                          rst_ni,
    input logic        [           11:0] paddr_i,
    input logic                          psel_i,
    input logic                          penable_i,
    input logic                          pwrite_i,
    input logic        [           31:0] pwdata_i,
    input logic        [            3:0] pstrb_i,
    input logic                          pready_o,
    input logic        [           31:0] prdata_o,
    input logic                          pslverr_o,
    input logic                          pulse_valid_i,
    input pulse_t                        pulse_i,
    input logic                          pulse_ptp_i,
    input logic        [     CycleW-1:0] cycle_i,
    input logic        [     CycleW-1:0] ptp_pulse_stamp_i,
    input logic                          time_source_o,
    input logic                          ptp_set_valid_o,
    input logic                          apply_pulse,
    input logic                          framer_generation_i,
    input cfg_t                          cfg_o,
    input cfg_t                          cfg_gen_o                  [2],
    input logic                          epoch_o,
    input logic                          coef_write_valid_o,
    input coef_write_t                   coef_write_o,
    input logic                          group_delay_rd_en_i,
    input logic        [            6:0] group_delay_rd_channel_i,
    input logic                          group_delay_rd_generation_i,
    input logic                          local_run_i,
    input logic        [GroupDelayW-1:0] group_delay_rd_data_o
);

  localparam int unsigned IndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  function automatic logic [31:0] merge_bytes(input logic [31:0] stored, input logic [31:0] data,
                                              input logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[b*8+:8] = strb[b] ? data[b*8+:8] : stored[b*8+:8];
    return merged;
  endfunction

  // completed transfers
  logic              write_done;
  logic              read_done;
  logic [ AddrW-1:0] word_addr;
  logic              delay_addr;
  logic [IndexW-1:0] delay_index;

  assign write_done = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o && (|pstrb_i);
  assign read_done = psel_i && penable_i && pready_o && !pwrite_i;
  assign word_addr = {paddr_i[AddrW-1:2], 2'b00};
  assign delay_addr = (word_addr[AddrW-1:9] == RegGroupDelayBase[AddrW-1:9]) &&
      (32'(word_addr[8:2]) < NumChannels);
  assign delay_index = IndexW'(word_addr[8:2]);

  // host model of the shadow registers, the apply and the coefficient loads
  logic                    shadow_run_q;
  logic [       RateW-1:0] shadow_rate_q;
  logic                    shadow_bank_q;
  logic [      PhaseW-1:0] shadow_phase_q;
  logic [PulsePeriodW-1:0] shadow_period_q;
  logic [      LabelW-1:0] apply_label_q;
  logic                    armed_q;
  logic [             1:0] coef_select_q;
  logic [             1:0] maybe_valid_q;
  logic [ GroupDelayW-1:0] delay_shadow_q  [NumChannels];
  logic [ GroupDelayW-1:0] delay_active_q  [NumChannels];
  logic [ GroupDelayW-1:0] delay_previous_q[NumChannels];

  logic                    shadow_run;
  logic [       RateW-1:0] shadow_rate;
  logic                    shadow_bank;
  logic [      PhaseW-1:0] shadow_phase;
  logic [PulsePeriodW-1:0] shadow_period;
  logic [      LabelW-1:0] apply_label;
  logic                    armed;
  logic [             1:0] coef_select;
  logic [             1:0] maybe_valid;
  logic [            31:0] merged;

  always_comb begin
    shadow_run    = shadow_run_q;
    shadow_rate   = shadow_rate_q;
    shadow_bank   = shadow_bank_q;
    shadow_phase  = shadow_phase_q;
    shadow_period = shadow_period_q;
    apply_label   = apply_label_q;
    armed         = armed_q;
    coef_select   = coef_select_q;
    maybe_valid   = maybe_valid_q;
    merged        = '0;
    if (write_done) begin
      unique case (word_addr)
        RegShRun: begin
          merged = merge_bytes(32'(shadow_run_q), pwdata_i, pstrb_i);
          shadow_run = merged[0];
        end
        RegShRate: begin
          merged = merge_bytes(32'(shadow_rate_q), pwdata_i, pstrb_i);
          shadow_rate = merged[RateW-1:0];
        end
        RegShBank: begin
          merged = merge_bytes(32'(shadow_bank_q), pwdata_i, pstrb_i);
          shadow_bank = merged[0];
        end
        RegShPhase: begin
          merged = merge_bytes(32'(shadow_phase_q), pwdata_i, pstrb_i);
          shadow_phase = merged[PhaseW-1:0];
        end
        RegShPulsePeriod: begin
          merged = merge_bytes(32'(shadow_period_q), pwdata_i, pstrb_i);
          shadow_period = merged[PulsePeriodW-1:0];
        end
        RegApplyLabel: apply_label = merge_bytes(apply_label_q, pwdata_i, pstrb_i);
        RegCtrl: begin
          if (pstrb_i[0] && pwdata_i[0]) armed = 1'b1;
          if (pstrb_i[0] && pwdata_i[1]) armed = 1'b0;
        end
        RegCoefSelect: begin
          merged = merge_bytes(32'(coef_select_q), pwdata_i, pstrb_i);
          coef_select = merged[1:0];
          if (!coef_select[1]) maybe_valid[coef_select[0]] = 1'b0;
        end
        RegCoefData: if (!coef_select_q[1]) maybe_valid[coef_select_q[0]] = 1'b0;
        RegCoefCheck: begin
          if (pstrb_i[0] && pwdata_i[0] && !coef_select_q[1]) maybe_valid[coef_select_q[0]] = 1'b1;
        end
        RegBank0Cfg: maybe_valid[0] = 1'b0;
        RegBank1Cfg: maybe_valid[1] = 1'b0;
        default: ;
      endcase
    end
  end

  // pulses that reach the apply logic: the source in force, and no generator pulse stamped before
  // the latest set strobe
  logic [CycleW-1:0] set_cycle_q;
  logic [CycleW-1:0] set_cycle;
  logic              pulse_counts;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      set_cycle_q <= '0;
    end else if (ptp_set_valid_o) begin
      set_cycle_q <= cycle_i;
    end
  end

  assign set_cycle = ptp_set_valid_o ? cycle_i : set_cycle_q;
  assign pulse_counts = pulse_valid_i && (pulse_ptp_i == time_source_o) &&
      !(pulse_ptp_i && ptp_pulse_stamp_i < set_cycle);

  // apply decision by the documented rules
  logic [      LabelW-1:0] label_difference;
  logic                    apply_match;
  logic                    apply_late;
  logic [PulsePeriodW+1:0] rate_mask;
  logic                    refuse_rules;
  cfg_t                    cfg_q;
  cfg_t                    cfg_old;
  logic                    in_flight;
  logic                    in_flight_q;
  logic                    local_run_q;
  logic [             2:0] protection;

  assign label_difference = pulse_i.label - apply_label;
  assign apply_match = pulse_counts && armed && (pulse_i.label == apply_label);
  assign apply_late = pulse_counts && armed && (pulse_i.label != apply_label) &&
      !label_difference[LabelW-1];
  assign rate_mask = ((PulsePeriodW + 2)'(1) << shadow_rate) - 1'b1;
  assign cfg_old = cfg_o.generation ? cfg_gen_o[0] : cfg_gen_o[1];

  // samples of the old generation may be in flight until the framer starts a new one
  assign in_flight = cfg_o.run && (framer_generation_i != cfg_o.generation) &&
      (epoch_o ? cfg_q.run : in_flight_q);

  assign refuse_rules = (shadow_rate > RateW'(MaxRate)) ||
      (({shadow_period, 2'b00} & rate_mask) != '0) ||
      (shadow_run && !maybe_valid[shadow_bank]) || in_flight;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      protection[bank] = (cfg_o.run && cfg_o.bank == 1'(bank)) ||
          (in_flight && cfg_old.bank == 1'(bank));
    end
    protection[2] = cfg_o.run || local_run_q;
  end

  logic              apply_match_q;
  logic              apply_refused_q;
  logic [LabelW-1:0] pulse_label_q;
  logic [       2:0] protection_q;
  cfg_t              cfg_old_before_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_run_q    <= 1'b0;
      shadow_rate_q   <= '0;
      shadow_bank_q   <= 1'b0;
      shadow_phase_q  <= DefaultPhaseOffset;
      shadow_period_q <= DefaultPulsePeriodMs;
      apply_label_q   <= '0;
      armed_q         <= 1'b0;
      coef_select_q   <= 2'd3;
      maybe_valid_q   <= '0;
      in_flight_q     <= 1'b0;
      local_run_q     <= 1'b0;
      apply_match_q   <= 1'b0;
      apply_refused_q <= 1'b0;
      protection_q    <= '0;
    end else begin
      shadow_run_q    <= shadow_run;
      shadow_rate_q   <= shadow_rate;
      shadow_bank_q   <= shadow_bank;
      shadow_phase_q  <= shadow_phase;
      shadow_period_q <= shadow_period;
      apply_label_q   <= apply_label;
      armed_q         <= armed && !apply_match && !apply_late;
      coef_select_q   <= coef_select;
      maybe_valid_q   <= maybe_valid;
      in_flight_q     <= in_flight;
      local_run_q     <= local_run_i;
      apply_match_q   <= apply_match;
      apply_refused_q <= apply_late || (apply_match && refuse_rules);
      protection_q    <= protection;
    end
  end

  always_ff @(posedge clk) begin
    cfg_q            <= cfg_o;
    cfg_old_before_q <= cfg_old;
    pulse_label_q    <= pulse_i.label;
  end

  // group delays, shadow and active copies
  logic                   delay_read_s1_q;
  logic                   delay_read_s2_q;
  logic [GroupDelayW-1:0] delay_expect_s1_q;
  logic [GroupDelayW-1:0] delay_expect_s2_q;
  logic [GroupDelayW-1:0] delay_active_now;
  logic [GroupDelayW-1:0] delay_previous_now;
  logic [GroupDelayW-1:0] delay_written_active;
  logic                   host_delay_read_q;
  logic [GroupDelayW-1:0] host_delay_expect_q;

  // the old generation reads the value active before the last apply, until the channel is
  // written again
  assign delay_active_now = epoch_o ? delay_shadow_q[IndexW'(group_delay_rd_channel_i)] :
      delay_active_q[IndexW'(group_delay_rd_channel_i)];
  assign delay_previous_now = epoch_o ? delay_active_q[IndexW'(group_delay_rd_channel_i)] :
      delay_previous_q[IndexW'(group_delay_rd_channel_i)];
  assign delay_written_active = epoch_o ? delay_shadow_q[delay_index] : delay_active_q[delay_index];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        delay_shadow_q[c]   <= '0;
        delay_active_q[c]   <= '0;
        delay_previous_q[c] <= '0;
      end
      host_delay_read_q <= 1'b0;
      delay_read_s1_q   <= 1'b0;
      delay_read_s2_q   <= 1'b0;
    end else begin
      delay_read_s1_q <= group_delay_rd_en_i;
      delay_read_s2_q <= delay_read_s1_q;
      if (epoch_o) begin
        delay_active_q   <= delay_shadow_q;
        delay_previous_q <= delay_active_q;
      end
      if (write_done && delay_addr) delay_previous_q[delay_index] <= delay_written_active;
      if (write_done && delay_addr) delay_shadow_q[delay_index] <= pwdata_i[GroupDelayW-1:0];
      if (psel_i && !penable_i) host_delay_read_q <= !pwrite_i && delay_addr;
    end
  end

  always_ff @(posedge clk) begin
    delay_expect_s1_q <= (group_delay_rd_generation_i == cfg_o.generation) ? delay_active_now :
        delay_previous_now;
    delay_expect_s2_q <= delay_expect_s1_q;
    if (psel_i && !penable_i) host_delay_expect_q <= delay_shadow_q[delay_index];
  end

  stale_rule :
  assert property (@(posedge clk) disable iff (!rst_ni) apply_pulse == pulse_counts);

  epoch_from_match :
  assert property (@(posedge clk) disable iff (!rst_ni) epoch_o |-> apply_match_q);

  epoch_atomic :
  assert property (@(posedge clk) disable iff (!rst_ni) epoch_o |->
      cfg_o.run == shadow_run_q && cfg_o.rate == shadow_rate_q && cfg_o.bank == shadow_bank_q &&
      cfg_o.phase_offset == shadow_phase_q && cfg_o.pulse_period_ms == shadow_period_q &&
      cfg_o.epoch_label == pulse_label_q && cfg_o.generation != cfg_q.generation &&
      cfg_old == cfg_q);

  hold_old_generation :
  assert property (@(posedge clk) disable iff (!rst_ni) in_flight_q |->
      !epoch_o && cfg_old == cfg_old_before_q);

  hold_refused_apply :
  assert property (@(posedge clk) disable iff (!rst_ni) apply_refused_q |->
      !epoch_o && cfg_o == cfg_q);

  coef_write_unprotected :
  assert property (@(posedge clk) disable iff (!rst_ni) coef_write_valid_o |->
      coef_write_o.target != 2'd3 && !protection_q[coef_write_o.target]);

  delay_engine_read :
  assert property (@(posedge clk) disable iff (!rst_ni) delay_read_s2_q |->
      group_delay_rd_data_o == delay_expect_s2_q);

  delay_host_read :
  assert property (@(posedge clk) disable iff (!rst_ni) read_done && host_delay_read_q |->
      prdata_o == {8'd0, host_delay_expect_q});

endmodule

bind btm_regs btm_regs_fv_chk #(
    .NumChannels(NumChannels)
) u_regs_fv_chk (
    .clk                        (clk),
    .rst_ni                     (rst_ni),
    .paddr_i                    (paddr_i),
    .psel_i                     (psel_i),
    .penable_i                  (penable_i),
    .pwrite_i                   (pwrite_i),
    .pwdata_i                   (pwdata_i),
    .pstrb_i                    (pstrb_i),
    .pready_o                   (pready_o),
    .prdata_o                   (prdata_o),
    .pslverr_o                  (pslverr_o),
    .pulse_valid_i              (pulse_valid_i),
    .pulse_i                    (pulse_i),
    .pulse_ptp_i                (pulse_ptp_i),
    .cycle_i                    (cycle_i),
    .ptp_pulse_stamp_i          (ptp_pulse_i.timestamp),
    .time_source_o              (time_source_o),
    .ptp_set_valid_o            (ptp_set_valid_o),
    .apply_pulse                (apply_pulse),
    .framer_generation_i        (framer_generation_i),
    .cfg_o                      (cfg_o),
    .cfg_gen_o                  (cfg_gen_o),
    .epoch_o                    (epoch_o),
    .coef_write_valid_o         (coef_write_valid_o),
    .coef_write_o               (coef_write_o),
    .group_delay_rd_en_i        (group_delay_rd_en_i),
    .group_delay_rd_channel_i   (group_delay_rd_channel_i),
    .group_delay_rd_generation_i(group_delay_rd_generation_i),
    .local_run_i                (local_run_i),
    .group_delay_rd_data_o      (group_delay_rd_data_o)
);
