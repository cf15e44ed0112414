module btm_regs_chk
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 128
) (
    input logic                                   clk,
    input logic                                   rst_ni,
    input cfg_t                                   cfg_o,
    input cfg_t                                   cfg_gen_o               [2],
    input logic                                   epoch_o,
    input logic                                   framer_generation_i,
    input logic                                   local_run_i,
    input logic                                   local_generation_i,
    input servo_cfg_t                             servo_cfg_o,
    input logic                                   coef_write_valid_o,
    input coef_write_t                            coef_write_o,
    input logic                                   next_label_valid_o,
    input logic                                   reset_pulse_valid_o,
    input logic                                   irq_o,
    input logic                                   group_delay_rd_en_i,
    input logic                    [         6:0] group_delay_rd_channel_i,
    input logic                    [IrqCount-1:0] irq_status,
    input logic                    [IrqCount-1:0] irq_enable,
    input logic                    [         2:0] coef_valid,
    input logic                    [         2:0] coef_protected,
    input logic                                   apply_done,
    input logic                                   apply_refused,
    input logic                                   in_transition,
    input logic                    [        31:0] window_o,
    input logic                                   armed,
    input logic                                   data_path_stopped,
    input logic                                   time_source_o,
    input logic                                   ptp_set_valid_o,
    input logic                                   ptp_step_valid_o,
    input logic                    [        31:0] ptp_step_o,
    input logic                                   ptp_addend_valid_o,
    input logic                    [        31:0] ptp_addend_o,
    input logic                                   ptp_sync_valid_o,
    input logic                                   ptp_latch_o,
    input logic                                   ptp_pop_o,
    input logic                    [        11:0] paddr_i,
    input logic                                   psel_i,
    input logic                                   penable_i,
    input logic                                   pwrite_i,
    input logic                    [        31:0] pwdata_i,
    input logic                    [         3:0] pstrb_i,
    input logic                                   pready_o,
    input logic                                   pslverr_o,
    input logic                                   pulse_valid_i,
    input pulse_t                                 pulse_i,
    input logic                                   pulse_ptp_i,
    input logic                    [  CycleW-1:0] cycle_i,
    input btm_ptp_pkg::ptp_pulse_t                ptp_pulse_i,
    input logic                    [         9:0] shadow_pulse_period_o,
    input logic                    [  LabelW-1:0] apply_label_next,
    input logic                                   ptp_locked,
    input logic                                   ptp_captured_i,
    input logic                    [         1:0] ptp_lost_i,
    input logic                                   ptp_applied_i,
    input logic                                   ptp_pulse_before_set
);

  logic       framer_generation_q;
  logic       local_run_q;
  logic       local_generation_q;
  logic       transition_seen;
  logic [2:0] protection_seen;
  logic [2:0] protection_seen_q;
  logic [4:0] whole_mask;
  logic       previous_bank;
  cfg_t       cfg_gen0;
  cfg_t       cfg_gen1;

  assign cfg_gen0 = cfg_gen_o[0];
  assign cfg_gen1 = cfg_gen_o[1];

  assign previous_bank = cfg_o.generation ? cfg_gen0.bank : cfg_gen1.bank;

  // the unit judges the framer and the local stages one cycle late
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

  // protection recomputed from the ports and the transition
  assign transition_seen = cfg_o.run & (framer_generation_q != cfg_o.generation);
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      protection_seen[bank] = (cfg_o.run & (cfg_o.bank == 1'(bank))) |
                              (in_transition & (previous_bank == 1'(bank)));
    end
    protection_seen[2] = cfg_o.run | local_run_q;
  end

  assign whole_mask = 5'((1 << cfg_o.rate) - 1);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      protection_seen_q <= '0;
    end else begin
      protection_seen_q <= protection_seen;
    end
  end

  a_protection_matches :
  assert property (@(posedge clk) disable iff (!rst_ni) protection_seen == coef_protected);

  a_transition_covers_framer :
  assert property (@(posedge clk) disable iff (!rst_ni) transition_seen |-> in_transition);

  a_transition_needs_run :
  assert property (@(posedge clk) disable iff (!rst_ni) in_transition |-> cfg_o.run || local_run_q ||
                  (local_generation_q != cfg_o.generation));

  a_stop_tail_is_transition :
  assert property (@(posedge clk) disable iff (!rst_ni) !cfg_o.run && local_run_q |-> in_transition);

  // configuration
  a_active_is_own_generation :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cfg_o == (cfg_o.generation ? cfg_gen1 : cfg_gen0));

  a_generation_fields :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cfg_gen0.generation == 1'b0 && cfg_gen1.generation == 1'b1);

  a_epoch_marks_change :
  assert property (@(posedge clk) disable iff (!rst_ni) epoch_o == (cfg_o.generation != $past(
      cfg_o.generation
  )));

  a_config_held :
  assert property (@(posedge clk) disable iff (!rst_ni) !epoch_o |-> $stable(
      cfg_o
  ) && $stable(
      cfg_gen0
  ) && $stable(
      cfg_gen1
  ));

  a_old_generation_kept :
  assert property (@(posedge clk) disable iff (!rst_ni) epoch_o |-> (cfg_o.generation ? $stable(
      cfg_gen0
  ) : $stable(
      cfg_gen1
  )));

  a_active_legal :
  assert property (@(posedge clk) disable iff (!rst_ni)
      cfg_o.rate <= 3'(MaxRate) && cfg_o.phase_offset <= 9'd399 && cfg_o.pulse_period_ms != '0 &&
      cfg_o.pulse_period_ms <= 10'd1000 &&
      ({cfg_o.pulse_period_ms, 2'b00} & 12'(whole_mask)) == '0);

  a_no_apply_in_transition :
  assert property (@(posedge clk) disable iff (!rst_ni) epoch_o |-> !$past(in_transition));

  a_apply_outcome_exclusive :
  assert property (@(posedge clk) disable iff (!rst_ni) !(apply_done && apply_refused));

  a_running_bank_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) cfg_o.run |-> coef_valid[cfg_o.bank]);

  // a protected target keeps its valid bit
  for (genvar target = 0; target < 3; target++) begin : g_target
    a_protected_valid_held :
    assert property (@(posedge clk) disable iff (!rst_ni) $past(
        coef_protected[target]
    ) |-> coef_valid[target] == $past(
        coef_valid[target]
    ));
  end

  // coefficient writes never reach a protected target
  a_coef_target_known :
  assert property (@(posedge clk) disable iff (!rst_ni)
      coef_write_valid_o |-> coef_write_o.target != 2'd3);

  a_coef_write_unprotected :
  assert property (@(posedge clk) disable iff (!rst_ni)
      coef_write_valid_o |-> !protection_seen_q[coef_write_o.target]);

  // strobes from APB writes last one cycle, as a transfer takes two
  a_next_label_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) next_label_valid_o |=> !next_label_valid_o);

  a_reset_pulse_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni)
      reset_pulse_valid_o |=> !reset_pulse_valid_o);

  a_coef_write_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) coef_write_valid_o |=> !coef_write_valid_o);

  // interrupt line
  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_ni) irq_o == $past(|(irq_status & irq_enable)));

  a_irq_reset :
  assert property (@(posedge clk) !rst_ni |-> !irq_o);

  // the stopped bank stays protected until the local stages halt
  a_stop_bank_protected :
  assert property (@(posedge clk) disable iff (!rst_ni)
      !cfg_o.run && local_run_q |-> coef_protected[previous_bank] && coef_protected[2]);

  a_window_legal :
  assert property (@(posedge clk) disable iff (!rst_ni) window_o <= 32'd131_071);

  a_slew_limit_legal :
  assert property (@(posedge clk) disable iff (!rst_ni) servo_cfg_o.slew_limit <= MaxSlewLimit);

  // PTP strobes come from single transfers
  a_ptp_set_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_set_valid_o |=> !ptp_set_valid_o);

  a_ptp_step_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_step_valid_o |=> !ptp_step_valid_o);

  a_ptp_addend_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_addend_valid_o |=> !ptp_addend_valid_o);

  a_ptp_sync_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_sync_valid_o |=> !ptp_sync_valid_o);

  a_ptp_latch_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_latch_o |=> !ptp_latch_o);

  a_ptp_pop_strobe :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_pop_o |=> !ptp_pop_o);

  // the clock is set and the source changed only while the data path is stopped and nothing is armed
  a_ptp_set_stopped :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_set_valid_o |-> $past(
      data_path_stopped
  ) && !$past(
      armed
  ));

  a_time_source_change :
  assert property (@(posedge clk) disable iff (!rst_ni) time_source_o != $past(
      time_source_o
  ) |-> $past(
      data_path_stopped
  ) && !$past(
      armed
  ));

  a_ptp_step_legal :
  assert property (@(posedge clk) disable iff (!rst_ni) ptp_step_valid_o |-> $signed(
      ptp_step_o
  ) <= 32'sd1_000_000_000 && $signed(
      ptp_step_o
  ) >= -32'sd1_000_000_000);

  a_ptp_addend_legal :
  assert property (@(posedge clk) disable iff (!rst_ni)
      ptp_addend_o >= 32'h70b0_0000 && ptp_addend_o <= 32'h7150_0000);

  a_ptp_period_divides :
  assert property (@(posedge clk) disable iff (!rst_ni)
      epoch_o && time_source_o |-> (1000 % int'(cfg_o.pulse_period_ms)) == 0);

  a_next_label_gps_only :
  assert property (@(posedge clk) disable iff (!rst_ni) next_label_valid_o |-> !$past(
      time_source_o
  ));

  // PTP refusals, each refused write seen in its access cycle
  logic [11:0] apb_word;
  logic        apb_write_done;
  logic        apb_write_refused;
  logic        set_command;

  assign apb_word = {paddr_i[11:2], 2'b00};
  assign apb_write_done = psel_i && penable_i && pready_o && pwrite_i;
  assign apb_write_refused = apb_write_done && pslverr_o && pstrb_i != '0;
  assign set_command = apb_write_refused && apb_word == RegPtpCommand && pwdata_i[0] && pstrb_i[0];

  c_ptp_set_ns_refused :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_refused && apb_word == RegPtpSetNs);

  c_ptp_command_refused_run :
  cover property (@(posedge clk) disable iff (!rst_ni) set_command && cfg_o.run);

  c_ptp_command_refused_local_run :
  cover property (@(posedge clk) disable iff (!rst_ni) set_command && !cfg_o.run && local_run_i);

  // local_run_i falls in the access cycle, still a transition on the registered input
  c_ptp_command_refused_transition :
  cover property (@(posedge clk) disable iff (!rst_ni)
      set_command && !cfg_o.run && !local_run_i && local_run_q);

  c_ptp_command_refused_armed :
  cover property (@(posedge clk) disable iff (!rst_ni) set_command && data_path_stopped && armed);

  c_ptp_step_refused :
  cover property (@(posedge clk) disable iff (!rst_ni) apb_write_refused && apb_word == RegPtpStep);

  c_ptp_addend_refused :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_refused && apb_word == RegPtpAddend);

  c_time_source_refused_running :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_refused && apb_word == RegTimeSource && !data_path_stopped);

  c_time_source_refused_armed :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_refused && apb_word == RegTimeSource && data_path_stopped && armed);

  c_next_label_refused_ptp :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_refused && apb_word == RegNextLabel && time_source_o);

  // pulses kept from the apply logic: a pulse of the other source, or a generator pulse stamped
  // before the cycle of the latest set strobe
  logic [CycleW-1:0] set_cycle_q;
  logic [CycleW-1:0] set_cycle;
  logic              pulse_other_source;
  logic              pulse_stale;
  logic              pulse_ignored;
  logic              ctrl_write;
  logic              apply_armed_now;
  logic              time_source_written;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      set_cycle_q <= '0;
    end else if (ptp_set_valid_o) begin
      set_cycle_q <= cycle_i;
    end
  end

  assign set_cycle = ptp_set_valid_o ? cycle_i : set_cycle_q;
  assign pulse_other_source = pulse_valid_i && (pulse_ptp_i != time_source_o);
  assign pulse_stale = pulse_valid_i && pulse_ptp_i && time_source_o &&
      (ptp_pulse_i.timestamp < set_cycle);
  assign pulse_ignored = pulse_other_source || pulse_stale;

  // the arm as the apply logic sees it, with a CTRL write of this cycle
  assign ctrl_write = apb_write_done && apb_word == RegCtrl && pstrb_i[0];
  assign apply_armed_now = (armed || (ctrl_write && pwdata_i[0])) && !(ctrl_write && pwdata_i[1]);
  assign time_source_written = apb_write_done && !pslverr_o && pstrb_i != '0 &&
      apb_word == RegTimeSource;

  a_ignored_pulse_no_apply :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pulse_ignored |-> !apply_done && !apply_refused);

  a_ignored_pulse_keeps_arm :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pulse_ignored && armed && !ctrl_write |=> armed && !epoch_o);

  a_locked_other_source :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pulse_other_source && !time_source_written |=> $stable(
      ptp_locked
  ));

  a_locked_changes :
  assert property (@(posedge clk) disable iff (!rst_ni) !$stable(
      ptp_locked
  ) |-> $past(
      time_source_written || (pulse_valid_i && pulse_ptp_i && time_source_o)
  ));

  a_locked_from_generator :
  assert property (@(posedge clk) disable iff (!rst_ni)
      pulse_valid_i && pulse_ptp_i && time_source_o && !time_source_written |=>
      ptp_locked == $past(
      ptp_pulse_i.synchronized
  ));

  // reset state of the stale flag, which the next cycle overwrites
  a_ptp_stale_reset :
  assert property (@(posedge clk) !rst_ni |-> !ptp_pulse_before_set);

  c_stale_pulse_at_label :
  cover property (@(posedge clk) disable iff (!rst_ni)
      pulse_stale && apply_armed_now && pulse_i.label == apply_label_next);

  c_stale_pulse_past_label :
  cover property (@(posedge clk) disable iff (!rst_ni) pulse_stale && apply_armed_now && $signed(
      pulse_i.label - apply_label_next
  ) > 0);

  c_gps_pulse_at_label_ptp_mode :
  cover property (@(posedge clk) disable iff (!rst_ni)
      pulse_other_source && time_source_o && apply_armed_now &&
      pulse_i.label == apply_label_next);

  c_ptp_pulse_at_label_gps_mode :
  cover property (@(posedge clk) disable iff (!rst_ni)
      pulse_other_source && !time_source_o && apply_armed_now &&
      pulse_i.label == apply_label_next);

  // applies at a generator pulse, judged one cycle later: a refusal clears the arm without an epoch
  logic              ptp_pulse_armed_q;
  logic              period_illegal_q;
  logic              period_change_q;
  logic              grid_ok_q;
  logic              grid_period_match_q;
  logic              pulse_step_q;
  logic [LabelW-1:0] grid_label_q;
  logic              period_illegal;
  logic              ptp_apply_refused;

  assign period_illegal = shadow_pulse_period_o != '0 && (1000 % int'(shadow_pulse_period_o)) != 0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ptp_pulse_armed_q   <= 1'b0;
      period_illegal_q    <= 1'b0;
      period_change_q     <= 1'b0;
      grid_ok_q           <= 1'b0;
      grid_period_match_q <= 1'b0;
      pulse_step_q        <= 1'b0;
      grid_label_q        <= '0;
    end else begin
      ptp_pulse_armed_q   <= armed && pulse_valid_i && time_source_o && !pulse_ignored;
      period_illegal_q    <= period_illegal;
      period_change_q     <= shadow_pulse_period_o != cfg_o.pulse_period_ms;
      grid_ok_q           <= ptp_pulse_i.grid_ok;
      grid_period_match_q <= ptp_pulse_i.grid_period == shadow_pulse_period_o;
      pulse_step_q        <= ptp_pulse_i.step;
      grid_label_q        <= ptp_pulse_i.grid_label;
    end
  end

  assign ptp_apply_refused = ptp_pulse_armed_q && !armed && !epoch_o;

  c_ptp_apply_refused_period :
  cover property (@(posedge clk) disable iff (!rst_ni) ptp_apply_refused && period_illegal_q);

  c_ptp_apply_refused_grid_off :
  cover property (@(posedge clk) disable iff (!rst_ni)
      ptp_apply_refused && !period_illegal_q && period_change_q && !grid_ok_q);

  c_ptp_apply_refused_grid_period :
  cover property (@(posedge clk) disable iff (!rst_ni)
      ptp_apply_refused && !period_illegal_q && period_change_q && grid_ok_q && !grid_period_match_q);

  c_ptp_apply_refused_step :
  cover property (@(posedge clk) disable iff (!rst_ni)
      ptp_apply_refused && !period_change_q && pulse_step_q);

  c_ptp_apply_new_period :
  cover property (@(posedge clk) disable iff (!rst_ni)
      epoch_o && ptp_pulse_armed_q && period_change_q);

  a_ptp_apply_on_grid :
  assert property (@(posedge clk) disable iff (!rst_ni)
      epoch_o && ptp_pulse_armed_q && period_change_q |->
      !period_illegal_q && grid_ok_q && grid_period_match_q && cfg_o.epoch_label == grid_label_q);

  // requests that meet in one cycle
  c_ptp_period_written_before_pulse :
  cover property (@(posedge clk) disable iff (!rst_ni)
      armed && pulse_valid_i && time_source_o && ptp_pulse_i.grid_ok &&
      ptp_pulse_i.grid_period != shadow_pulse_period_o);

  c_ptp_lost_with_clear :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_done && apb_word == RegCounterClear && pwdata_i[0] && pstrb_i[0] && ptp_lost_i != '0);

  c_ptp_lost_in_read :
  cover property (@(posedge clk) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o && !pwrite_i && apb_word == RegPtpLost0 && ptp_lost_i[0]);

  c_ptp_capture_with_clear :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_done && apb_word == RegIrqStatus && pstrb_i[1] && pwdata_i[IrqPtpCapture] &&
      ptp_captured_i);

  c_ptp_lost_with_irq_clear :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_done && apb_word == RegIrqStatus && pstrb_i[1] && pwdata_i[IrqPtpLost] &&
      ptp_lost_i != '0);

  c_ptp_applied_with_clear :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_done && apb_word == RegIrqStatus && pstrb_i[1] && pwdata_i[IrqPtpApplied] &&
      ptp_applied_i);

  c_ptp_command_with_apply :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_done && apb_word == RegPtpCommand && pwdata_i[0] && pstrb_i[0] && armed &&
      pulse_valid_i);

  c_time_source_with_pulse :
  cover property (@(posedge clk) disable iff (!rst_ni)
      apb_write_done && !pslverr_o && apb_word == RegTimeSource && pstrb_i[0] &&
      pwdata_i[0] != time_source_o && pulse_valid_i);

  c_ptp_pop_with_capture :
  cover property (@(posedge clk) disable iff (!rst_ni) ptp_pop_o && ptp_captured_i);

  // engine reads stay inside the table
  a_group_delay_channel :
  assert property (@(posedge clk) disable iff (!rst_ni)
      group_delay_rd_en_i |-> 32'(group_delay_rd_channel_i) < NumChannels);

endmodule

bind btm_regs btm_regs_chk #(
    .NumChannels(NumChannels)
) u_regs_chk (
    .clk                     (clk),
    .rst_ni                  (rst_ni),
    .cfg_o                   (cfg_o),
    .cfg_gen_o               (cfg_gen_o),
    .epoch_o                 (epoch_o),
    .framer_generation_i     (framer_generation_i),
    .local_run_i             (local_run_i),
    .local_generation_i      (local_generation_i),
    .servo_cfg_o             (servo_cfg_o),
    .coef_write_valid_o      (coef_write_valid_o),
    .coef_write_o            (coef_write_o),
    .next_label_valid_o      (next_label_valid_o),
    .reset_pulse_valid_o     (reset_pulse_valid_o),
    .irq_o                   (irq_o),
    .group_delay_rd_en_i     (group_delay_rd_en_i),
    .group_delay_rd_channel_i(group_delay_rd_channel_i),
    .irq_status              (irq_status),
    .irq_enable              (irq_enable),
    .coef_valid              (coef_valid),
    .coef_protected          (coef_protected),
    .apply_done              (apply_done),
    .apply_refused           (apply_refused),
    .in_transition           (in_transition),
    .window_o                (window_o),
    .armed                   (armed),
    .data_path_stopped       (data_path_stopped),
    .time_source_o           (time_source_o),
    .ptp_set_valid_o         (ptp_set_valid_o),
    .ptp_step_valid_o        (ptp_step_valid_o),
    .ptp_step_o              (ptp_step_o),
    .ptp_addend_valid_o      (ptp_addend_valid_o),
    .ptp_addend_o            (ptp_addend_o),
    .ptp_sync_valid_o        (ptp_sync_valid_o),
    .ptp_latch_o             (ptp_latch_o),
    .ptp_pop_o               (ptp_pop_o),
    .paddr_i                 (paddr_i),
    .psel_i                  (psel_i),
    .penable_i               (penable_i),
    .pwrite_i                (pwrite_i),
    .pwdata_i                (pwdata_i),
    .pstrb_i                 (pstrb_i),
    .pready_o                (pready_o),
    .pslverr_o               (pslverr_o),
    .pulse_valid_i           (pulse_valid_i),
    .pulse_i                 (pulse_i),
    .pulse_ptp_i             (pulse_ptp_i),
    .cycle_i                 (cycle_i),
    .ptp_pulse_i             (ptp_pulse_i),
    .shadow_pulse_period_o   (shadow_pulse_period_o),
    .apply_label_next        (apply_label_next),
    .ptp_locked              (ptp_locked),
    .ptp_captured_i          (ptp_captured_i),
    .ptp_lost_i              (ptp_lost_i),
    .ptp_applied_i           (ptp_applied_i),
    .ptp_pulse_before_set    (u_ptp.pulse_before_set_q)
);
