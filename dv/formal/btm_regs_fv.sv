module btm_regs_fv
  import btm_pkg::*;
#(
    parameter int unsigned NumChannels = 2,
    parameter int unsigned NumModulators = 1,
    parameter int unsigned MaxTaps = 64
) (
    input logic clk,
    input logic rst_ni,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,

    input logic   [63:0] cycle,
    input logic          pulse_valid,
    input pulse_t        pulse,
    input logic          pulse_ptp,
    input logic   [63:0] pulse_stamp,
    input logic          glitch,
    input logic          missed,
    input logic          holdover,
    input logic          tracking,
    input logic          holdover_enter,

    input logic                    instability,
    input logic [             7:0] instability_stream,
    input logic                    pair_fallback,
    input logic                    gap,
    input logic                    record,
    input logic [OverrunCount-1:0] overrun,
    input logic                    group_delay_rd_en,
    input logic [             6:0] group_delay_rd_channel,
    input logic                    group_delay_rd_generation,

    input servo_status_t        servo_status,
    input logic                 step,
    input logic                 lock_lost,
    input logic          [31:0] local_start,
    input logic                 local_run,

    // framer model: a record starts, with the generation of its first sample
    input logic framer_start,
    input logic framer_start_generation
);

  localparam int unsigned GroupDelayIndexW = (NumChannels > 1) ? $clog2(NumChannels) : 1;

  logic                           pready;
  logic         [           31:0] prdata;
  logic                           pslverr;
  logic                           irq;
  logic         [           31:0] window;
  logic         [            7:0] miss_limit;
  logic                           next_label_valid;
  logic         [           31:0] next_label;
  cfg_t                           cfg;
  cfg_t                           cfg_gen             [2];
  logic                           epoch;
  bank_cfg_t                      bank_cfg            [2];
  capture_cfg_t                   capture_cfg;
  inst_cfg_t                      inst_cfg;
  pair_cfg_t                      pair_cfg;
  logic                           reset_pulse_valid;
  logic         [            7:0] reset_pulse_stream;
  logic                           coef_write_valid;
  coef_write_t                    coef_write;
  logic                           framer_generation_q;
  logic         [GroupDelayW-1:0] group_delay_rd_data;
  servo_cfg_t                     servo_cfg;
  logic                           time_source;
  logic                           ptp_set_valid;
  btm_ptp_pkg::ptp_pulse_t        ptp_pulse;

  // the generator pulse carries only its stamp, so that PTP mode refuses every period change
  always_comb begin
    ptp_pulse           = '0;
    ptp_pulse.timestamp = pulse_stamp;
  end

  btm_regs #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators),
      .MaxTaps      (MaxTaps)
  ) u_dut (
      .clk                        (clk),
      .rst_ni                     (rst_ni),
      .paddr_i                    (paddr),
      .psel_i                     (psel),
      .penable_i                  (penable),
      .pwrite_i                   (pwrite),
      .pwdata_i                   (pwdata),
      .pstrb_i                    (pstrb),
      .pprot_i                    (pprot),
      .pready_o                   (pready),
      .prdata_o                   (prdata),
      .pslverr_o                  (pslverr),
      .irq_o                      (irq),
      .cycle_i                    (cycle),
      .pulse_valid_i              (pulse_valid),
      .pulse_i                    (pulse),
      .pulse_ptp_i                (pulse_ptp),
      .glitch_i                   (glitch),
      .missed_i                   (missed),
      .holdover_i                 (holdover),
      .tracking_i                 (tracking),
      .holdover_enter_i           (holdover_enter),
      .servo_status_i             (servo_status),
      .step_i                     (step),
      .lock_lost_i                (lock_lost),
      .local_start_i              (local_start),
      .local_run_i                (local_run),
      .local_generation_i         (cfg.generation),
      .window_o                   (window),
      .miss_limit_o               (miss_limit),
      .next_label_valid_o         (next_label_valid),
      .next_label_o               (next_label),
      .servo_cfg_o                (servo_cfg),
      .cfg_o                      (cfg),
      .cfg_gen_o                  (cfg_gen),
      .epoch_o                    (epoch),
      .bank_cfg_o                 (bank_cfg),
      .capture_cfg_o              (capture_cfg),
      .inst_cfg_o                 (inst_cfg),
      .pair_cfg_o                 (pair_cfg),
      .lms_cfg_o                  (),
      .pair_read_en_o             (),
      .pair_read_channel_o        (),
      .pair_read_select_o         (),
      .pair_read_data_i           ('0),
      .reset_pulse_valid_o        (reset_pulse_valid),
      .reset_pulse_stream_o       (reset_pulse_stream),
      .coef_write_valid_o         (coef_write_valid),
      .coef_write_o               (coef_write),
      .instability_i              (instability),
      .instability_stream_i       (instability_stream),
      .pair_fallback_i            (pair_fallback),
      .gap_i                      (gap),
      .record_i                   (record),
      .framer_generation_i        (framer_generation_q),
      .overrun_i                  (overrun),
      .group_delay_rd_en_i        (group_delay_rd_en),
      .group_delay_rd_channel_i   (group_delay_rd_channel),
      .group_delay_rd_generation_i(group_delay_rd_generation),
      .group_delay_rd_data_o      (group_delay_rd_data),
      .test_req_o                 (),
      .test_rdata_i               ('0),
      .test_error_i               (1'b1),
      .time_source_o              (time_source),
      .shadow_pulse_period_o      (),
      .ptp_set_valid_o            (ptp_set_valid),
      .ptp_set_time_o             (),
      .ptp_step_valid_o           (),
      .ptp_step_o                 (),
      .ptp_addend_valid_o         (),
      .ptp_addend_o               (),
      .ptp_sync_valid_o           (),
      .ptp_sync_o                 (),
      .ptp_event_enable_o         (),
      .ptp_latch_o                (),
      .ptp_pop_o                  (),
      .ptp_time_i                 ('0),
      .ptp_capture_i              ('0),
      .ptp_capture_count_i        ('0),
      .ptp_captured_i             (1'b0),
      .ptp_lost_i                 ('0),
      .ptp_pending_i              ('0),
      .ptp_addend_i               (btm_ptp_pkg::PtpAddendNominal),
      .ptp_synchronized_i         (1'b0),
      .ptp_applied_i              (1'b0),
      .ptp_pulse_i                (ptp_pulse)
  );

  function automatic logic [31:0] merge_bytes(input logic [31:0] stored, input logic [31:0] data,
                                              input logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) merged[b*8+:8] = strb[b] ? data[b*8+:8] : stored[b*8+:8];
    return merged;
  endfunction

  // reset in the first cycle, free afterwards
  logic initialized_q = 1'b0;
  logic checked_q = 1'b0;

  always_ff @(posedge clk) begin
    initialized_q <= 1'b1;
    checked_q     <= rst_ni;
  end

  env_reset_first :
  assume property (@(posedge clk) initialized_q || !rst_ni);

  // APB manager: access phase after setup, signals held until pready
  logic        apb_pending_q;
  logic [11:0] paddr_q;
  logic        pwrite_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_pending_q <= 1'b0;
    end else begin
      apb_pending_q <= psel && !(penable && pready);
    end
  end

  always_ff @(posedge clk) begin
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q  <= pstrb;
  end

  env_apb_enable :
  assume property (@(posedge clk) !rst_ni || (penable == apb_pending_q));

  env_apb_hold :
  assume property (@(posedge clk) !rst_ni || !apb_pending_q ||
      (psel && paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q && pstrb == pstrb_q));

  env_apb_read_strobes :
  assume property (@(posedge clk) !rst_ni || !psel || pwrite || pstrb == '0);

  // engine reads stay inside the table
  env_group_delay_channel :
  assume property (@(posedge clk) !group_delay_rd_en || 32'(group_delay_rd_channel) < NumChannels);

  // host view: completed transfers
  logic                        write_done;
  logic                        read_done;
  logic [           AddrW-1:0] word_addr;
  logic                        group_delay_addr;
  logic [GroupDelayIndexW-1:0] group_delay_index;

  assign write_done = rst_ni && psel && penable && pready && pwrite && !pslverr && (|pstrb);
  assign read_done = rst_ni && psel && penable && pready && !pwrite;
  assign word_addr = {paddr[AddrW-1:2], 2'b00};
  assign group_delay_addr = (word_addr[AddrW-1:9] == RegGroupDelayBase[AddrW-1:9]) &&
      (32'(word_addr[8:2]) < NumChannels);
  assign group_delay_index = GroupDelayIndexW'(word_addr[8:2]);

  // shadow model
  logic                    shadow_run_q;
  logic [       RateW-1:0] shadow_rate_q;
  logic                    shadow_bank_q;
  logic [      PhaseW-1:0] shadow_phase_q;
  logic [PulsePeriodW-1:0] shadow_period_q;
  logic [      LabelW-1:0] apply_label_q;
  logic                    armed_q;
  logic [             1:0] coef_select_q;
  logic [             1:0] bank_maybe_valid_q;
  logic [ GroupDelayW-1:0] delay_shadow_q     [NumChannels];
  logic [ GroupDelayW-1:0] delay_active_q     [NumChannels];
  logic [ GroupDelayW-1:0] delay_previous_q   [NumChannels];

  logic                    shadow_run;
  logic [       RateW-1:0] shadow_rate;
  logic                    shadow_bank;
  logic [      PhaseW-1:0] shadow_phase;
  logic [PulsePeriodW-1:0] shadow_period;
  logic [      LabelW-1:0] apply_label;
  logic                    armed;
  logic [             1:0] coef_select;
  logic [             1:0] bank_maybe_valid;
  logic [ GroupDelayW-1:0] delay_shadow       [NumChannels];
  logic [ GroupDelayW-1:0] delay_active       [NumChannels];
  logic [ GroupDelayW-1:0] delay_previous     [NumChannels];
  logic [            31:0] merged;

  always_comb begin
    shadow_run       = shadow_run_q;
    shadow_rate      = shadow_rate_q;
    shadow_bank      = shadow_bank_q;
    shadow_phase     = shadow_phase_q;
    shadow_period    = shadow_period_q;
    apply_label      = apply_label_q;
    armed            = armed_q;
    coef_select      = coef_select_q;
    bank_maybe_valid = bank_maybe_valid_q;
    delay_shadow     = delay_shadow_q;
    merged           = '0;

    if (write_done) begin
      unique case (word_addr)
        RegShRun: begin
          merged = merge_bytes(32'(shadow_run_q), pwdata, pstrb);
          shadow_run = merged[0];
        end
        RegShRate: begin
          merged = merge_bytes(32'(shadow_rate_q), pwdata, pstrb);
          shadow_rate = merged[RateW-1:0];
        end
        RegShBank: begin
          merged = merge_bytes(32'(shadow_bank_q), pwdata, pstrb);
          shadow_bank = merged[0];
        end
        RegShPhase: begin
          merged = merge_bytes(32'(shadow_phase_q), pwdata, pstrb);
          shadow_phase = merged[PhaseW-1:0];
        end
        RegShPulsePeriod: begin
          merged = merge_bytes(32'(shadow_period_q), pwdata, pstrb);
          shadow_period = merged[PulsePeriodW-1:0];
        end
        RegApplyLabel: begin
          apply_label = merge_bytes(apply_label_q, pwdata, pstrb);
        end
        RegCtrl: begin
          if (pstrb[0] && pwdata[0]) armed = 1'b1;
          if (pstrb[0] && pwdata[1]) armed = 1'b0;
        end
        RegCoefSelect: begin
          merged = merge_bytes(32'(coef_select_q), pwdata, pstrb);
          coef_select = merged[1:0];
          if (coef_select != 2'd3 && !coef_select[1]) bank_maybe_valid[coef_select[0]] = 1'b0;
        end
        RegCoefData: begin
          if (!coef_select_q[1]) bank_maybe_valid[coef_select_q[0]] = 1'b0;
        end
        RegCoefCheck: begin
          if (pstrb[0] && pwdata[0] && !coef_select_q[1]) begin
            bank_maybe_valid[coef_select_q[0]] = 1'b1;
          end
        end
        RegBank0Cfg: bank_maybe_valid[0] = 1'b0;
        RegBank1Cfg: bank_maybe_valid[1] = 1'b0;
        default: ;
      endcase
      if (group_delay_addr) delay_shadow[group_delay_index] = pwdata[GroupDelayW-1:0];
    end
  end

  // pulses that reach the apply logic by the documented rule: the source in force, and no generator
  // pulse stamped before the latest set strobe
  logic [63:0] cycle_q;
  logic [63:0] pulse_stamp_q;
  logic [63:0] set_cycle_q;
  logic [63:0] set_cycle;
  logic        pulse_counts;

  always_ff @(posedge clk) begin
    cycle_q       <= cycle;
    pulse_stamp_q <= pulse_stamp;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      set_cycle_q <= '0;
    end else if (ptp_set_valid) begin
      set_cycle_q <= cycle;
    end
  end

  assign set_cycle = ptp_set_valid ? cycle : set_cycle_q;
  assign pulse_counts = pulse_valid && (pulse_ptp == time_source) &&
      !(pulse_ptp && pulse_stamp < set_cycle);

  // the cycle counter steps by one and does not wrap in 2^64 cycles
  env_cycle_count :
  assume property (@(posedge clk) !(rst_ni && checked_q) ||
      (cycle == cycle_q + 1'b1 && cycle != '0));

  // ptp_pulse_i shows a generator pulse from the cycle before its pulse_valid_i (the time base's
  // register)
  env_ptp_pulse_held :
  assume property (@(posedge clk) !(rst_ni && checked_q) || !(pulse_valid && pulse_ptp) ||
      pulse_stamp == pulse_stamp_q);

  // a generator pulse reaches the register unit at least two cycles after its crossing
  env_ptp_pulse_latency :
  assume property (@(posedge clk) !(rst_ni && checked_q) || !(pulse_valid && pulse_ptp) ||
      pulse_stamp < cycle_q);

  // apply model
  logic [      LabelW-1:0] label_difference;
  logic                    pulse_armed;
  logic                    apply_match;
  logic                    apply_late;
  logic [PulsePeriodW+1:0] quarter_ms;
  logic [PulsePeriodW+1:0] rate_mask;
  logic                    not_whole;
  logic                    refuse_rules;
  logic                    apply_match_q;
  logic                    apply_late_q;
  logic                    refuse_rules_q;
  logic [      LabelW-1:0] pulse_label_q;

  assign label_difference = pulse.label - apply_label;
  // The apply model takes the pulses that the unit's apply logic sees, and the stale task proves
  // them equal to the documented rule. With the rule itself abc pdr does not converge, because the
  // unit compares the stamp a cycle ahead of the pulse.
  assign pulse_armed = u_dut.apply_pulse && armed;
  assign apply_match = pulse_armed && (pulse.label == apply_label);
  assign apply_late = pulse_armed && (pulse.label != apply_label) && !label_difference[LabelW-1];
  assign quarter_ms = {shadow_period, 2'b00};
  assign rate_mask = ((PulsePeriodW + 2)'(1) << shadow_rate) - 1'b1;
  assign not_whole = (shadow_rate <= RateW'(MaxRate)) && ((quarter_ms & rate_mask) != '0);

  // framer model: records start only while running, and only of a live generation
  cfg_t cfg_q;
  cfg_t cfg_gen_q[2];
  cfg_t cfg_old;
  cfg_t cfg_old_q;
  logic in_flight;
  logic in_flight_q;
  logic local_run_q;

  assign in_flight = cfg.run && (framer_generation_q != cfg.generation) &&
      (epoch ? cfg_q.run : in_flight_q);
  assign refuse_rules = not_whole || (shadow_rate > RateW'(MaxRate)) ||
      (shadow_run && !bank_maybe_valid[shadow_bank]) || in_flight;

  env_framer_live :
  assume property (@(posedge clk) !framer_start ||
      (cfg.run && (framer_start_generation == cfg.generation || in_flight)));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      framer_generation_q <= 1'b0;
    end else if (framer_start) begin
      framer_generation_q <= framer_start_generation;
    end
  end

  // protection at the time of a write, by the documented rule
  logic [2:0] protection;
  logic [2:0] protection_q;

  assign cfg_old   = cfg.generation ? cfg_gen[0] : cfg_gen[1];
  assign cfg_old_q = cfg_q.generation ? cfg_gen_q[0] : cfg_gen_q[1];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      protection[bank] = (cfg.run && cfg.bank == 1'(bank)) ||
          (in_flight && cfg_old.bank == 1'(bank));
    end
    protection[2] = cfg.run || local_run_q;
  end

  // group delays as the engines must see them: the old generation reads the value active
  // before the last apply until the channel is written again
  always_comb begin
    delay_active   = delay_active_q;
    delay_previous = delay_previous_q;
    if (epoch) begin
      delay_active   = delay_shadow_q;
      delay_previous = delay_active_q;
    end
  end

  logic                   delay_read_s1_q;
  logic                   delay_read_s2_q;
  logic [GroupDelayW-1:0] delay_expect_s1_q;
  logic [GroupDelayW-1:0] delay_expect_s2_q;
  logic                   host_delay_read_q;
  logic [GroupDelayW-1:0] host_delay_expect_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_run_q       <= 1'b0;
      shadow_rate_q      <= '0;
      shadow_bank_q      <= 1'b0;
      shadow_phase_q     <= DefaultPhaseOffset;
      shadow_period_q    <= DefaultPulsePeriodMs;
      apply_label_q      <= '0;
      armed_q            <= 1'b0;
      coef_select_q      <= 2'd3;
      bank_maybe_valid_q <= '0;
      delay_shadow_q     <= '{default: '0};
      delay_active_q     <= '{default: '0};
      delay_previous_q   <= '{default: '0};
      in_flight_q        <= 1'b0;
      local_run_q        <= 1'b0;
      apply_match_q      <= 1'b0;
      apply_late_q       <= 1'b0;
      refuse_rules_q     <= 1'b0;
      protection_q       <= '0;
      delay_read_s1_q    <= 1'b0;
      delay_read_s2_q    <= 1'b0;
      host_delay_read_q  <= 1'b0;
    end else begin
      shadow_run_q       <= shadow_run;
      shadow_rate_q      <= shadow_rate;
      shadow_bank_q      <= shadow_bank;
      shadow_phase_q     <= shadow_phase;
      shadow_period_q    <= shadow_period;
      apply_label_q      <= apply_label;
      armed_q            <= armed && !apply_match && !apply_late;
      coef_select_q      <= coef_select;
      bank_maybe_valid_q <= bank_maybe_valid;
      delay_shadow_q     <= delay_shadow;
      delay_active_q     <= delay_active;
      delay_previous_q   <= delay_previous;
      if (write_done && group_delay_addr) begin
        delay_previous_q[group_delay_index] <= delay_active[group_delay_index];
      end
      in_flight_q     <= in_flight;
      local_run_q     <= local_run;
      apply_match_q   <= apply_match;
      apply_late_q    <= apply_late;
      refuse_rules_q  <= refuse_rules;
      protection_q    <= protection;
      delay_read_s1_q <= group_delay_rd_en;
      delay_read_s2_q <= delay_read_s1_q;
      if (psel && !penable) host_delay_read_q <= !pwrite && group_delay_addr;
    end
  end

  always_ff @(posedge clk) begin
    cfg_q <= cfg;
    cfg_gen_q <= cfg_gen;
    pulse_label_q <= pulse.label;
    delay_expect_s1_q <= (group_delay_rd_generation == cfg.generation) ?
        delay_active[GroupDelayIndexW'(group_delay_rd_channel)] :
        delay_previous[GroupDelayIndexW'(group_delay_rd_channel)];
    delay_expect_s2_q <= delay_expect_s1_q;
    if (psel && !penable) host_delay_expect_q <= delay_shadow_q[group_delay_index];
  end

  logic past_ok;
  assign past_ok = rst_ni && checked_q;

  // the configuration changes only with the epoch strobe
  epoch_only_change :
  assert property (@(posedge clk) !past_ok || epoch ||
      (cfg == cfg_q && cfg_gen[0] == cfg_gen_q[0] && cfg_gen[1] == cfg_gen_q[1]));

  // an epoch follows an armed pulse whose label matched
  epoch_from_match :
  assert property (@(posedge clk) !past_ok || !epoch || apply_match_q);

  // every shadowed field at once, from the shadow of the apply cycle
  epoch_atomic :
  assert property (@(posedge clk) !past_ok || !epoch ||
      (cfg.run == shadow_run_q && cfg.rate == shadow_rate_q && cfg.bank == shadow_bank_q &&
       cfg.phase_offset == shadow_phase_q && cfg.pulse_period_ms == shadow_period_q &&
       cfg.epoch_label == pulse_label_q && cfg.generation != cfg_q.generation &&
       cfg_gen[cfg.generation] == cfg && cfg_old == cfg_q));

  epoch_active_generation :
  assert property (@(posedge clk) !rst_ni || cfg == cfg_gen[cfg.generation]);

  // the old generation holds while its samples may be in flight
  hold_old_generation :
  assert property (@(posedge clk) !past_ok || !in_flight_q || (!epoch && cfg_old == cfg_old_q));

  // a refused apply changes nothing
  hold_refused_apply :
  assert property (@(posedge clk) !past_ok || !(apply_late_q || (apply_match_q && refuse_rules_q)) ||
      (!epoch && cfg == cfg_q));

  epoch_cfg_legal :
  assert property (@(posedge clk) !rst_ni ||
      (cfg.rate <= RateW'(MaxRate) && cfg.phase_offset <= PhaseW'(399) &&
       cfg.pulse_period_ms != '0 && cfg.pulse_period_ms <= PulsePeriodW'(1000)));

  // coefficient writes reach only unprotected targets
  coef_write_unprotected :
  assert property (@(posedge clk) !past_ok || !coef_write_valid ||
      (coef_write.target != 2'd3 && !protection_q[coef_write.target]));

  // group delays switch with the rest of the configuration
  delay_engine_read :
  assert property (@(posedge clk) !rst_ni || !delay_read_s2_q ||
      group_delay_rd_data == delay_expect_s2_q);

  delay_host_read :
  assert property (@(posedge clk) !past_ok || !(read_done && host_delay_read_q) ||
      prdata == {8'd0, host_delay_expect_q});

  // the apply logic sees exactly the pulses of the documented rule
  stale_rule :
  assert property (@(posedge clk) !past_ok || (u_dut.apply_pulse == pulse_counts));

  // induction aid: the unit keeps the cycle of the latest set strobe
  lemma_set_cycle :
  assert property (@(posedge clk) !rst_ni || (u_dut.u_ptp.set_cycle_q == set_cycle_q));

  // reachability
  cover_stale_armed :
  cover property (@(posedge clk) past_ok && armed && pulse_valid && pulse_ptp && time_source &&
      pulse_stamp < set_cycle);

  cover_epoch :
  cover property (@(posedge clk) past_ok && epoch && cfg.phase_offset != DefaultPhaseOffset);

  cover_refused :
  cover property (@(posedge clk) past_ok && apply_late_q);

  cover_coef_write :
  cover property (@(posedge clk) past_ok && coef_write_valid);

  cover_delay_applied :
  cover property (@(posedge clk) rst_ni && delay_read_s2_q && group_delay_rd_data != '0);

  cover_delay_previous :
  cover property (@(posedge clk) past_ok && group_delay_rd_en &&
      group_delay_rd_generation != cfg.generation &&
      delay_previous[GroupDelayIndexW'(group_delay_rd_channel)] !=
      delay_active[GroupDelayIndexW'(group_delay_rd_channel)]);

endmodule
