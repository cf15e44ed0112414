module btm_servo
  import btm_pkg::*;
  import btm_servo_pkg::*;
  import btm_ptp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           pulse_valid_i,
    input  pulse_t                         pulse_i,
    input  logic                           holdover_enter_i,
    input  logic                           late_valid_i,
    input  pulse_t                         late_i,
    input  cfg_t                           cfg_i,
    input  logic                           epoch_i,
    input  servo_cfg_t                     servo_cfg_i,
    input  logic                           ptp_i,
    input  ptp_pulse_t                     ptp_pulse_i,
    output logic                           ctx_valid_o,
    output interval_ctx_t                  ctx_o,
    output servo_status_t                  status_o,
    output logic                           lock_lost_o,
    output logic                           step_o,
    output logic                           spacing_valid_o,
    output logic          [          31:0] spacing_cycles_o,
    output logic          [          31:0] spacing_periods_o,
    output logic          [    PhaseW-1:0] spacing_phase_o,
    output logic          [BaseTicksW-1:0] spacing_ticks_o,
    output logic                           inbox_ready_o
);

  localparam int unsigned GainPreShift = 16;
  localparam int unsigned ErrorReadShift = 8;
  localparam int unsigned FreqReadShift = 12;
  localparam int unsigned SlewReadShift = 16;
  localparam int unsigned SettleW = 8;
  localparam int unsigned FracW = 32;
  localparam logic [SettleW-1:0] SettleOne = SettleW'(1);
  localparam int unsigned TickRoundShift = 16;

  // event
  logic event_take;
  logic [LabelW-1:0] event_label_q;
  logic [31:0] event_period_q;
  logic [PhaseW-1:0] event_phase_q;
  logic event_predicted_q;
  logic event_enter_q;
  logic event_late_q;
  logic event_run_q;
  logic event_generation_q;
  logic [PulsePeriodW-1:0] event_period_ms_q;
  logic event_epoch_q;
  servo_cfg_t event_servo_cfg_q;
  logic event_ptp_q;
  logic [LabelW-1:0] event_epoch_label_q;
  logic [PtpDeltaW-1:0] event_delta_q;
  logic [PtpRemW-1:0] event_remainder_q;
  logic [PtpAddendW-1:0] event_addend_q;
  logic event_step_q;
  logic event_synchronized_q;
  logic other_waiting;

  // source change
  logic source_q;
  logic loop_reset_pending_q;
  logic loop_reset;

  // ptp reciprocal and tick length
  logic recip_valid_q;
  logic [PtpAddendW-1:0] recip_addend_q;
  logic recip_needed;
  logic recip_start;
  logic [RecipW-1:0] recip;
  logic [TickLenW-1:0] ptp_tick_q;
  logic ptp_push;
  logic [LabelW-1:0] ptp_label;

  // servo state
  servo_mode_e mode_q;
  logic [SettleW-1:0] settle_q;
  logic [LockCountW-1:0] lock_count_q;
  logic [GridPosW-1:0] theta_q;
  logic [TickLenW-1:0] tick_q;
  logic [DriftW-1:0] drift_q;
  logic [DriftTickW-1:0] drift_tick_q;
  logic [SlewW-1:0] slew_q;
  logic [DriftW-1:0] bias_q;
  logic [GridPosW-1:0] theta_pred_q;
  logic [SlewW-1:0] slew_next_q;
  logic [BaseTicksW-1:0] ticks_q;
  logic [SlewRateW-1:0] slew_rate_q;
  logic locked_q;

  // event temporaries
  logic [GridPosW-1:0] stamp_q;
  logic [GridPosW-1:0] error_q;
  logic [ClampW-1:0] clamped_q;
  operand_t magnitude_q;
  operand_t product_q;
  operand_t scratch_q;
  logic [TickLenW-1:0] mean_q;
  logic step_q;
  logic accepted_q;

  // sequencing
  step_e step_state_q;
  logic alu_start;
  logic alu_multiply;
  operand_t alu_x;
  operand_t alu_y;
  logic alu_carry;
  logic [MultiplierW-1:0] alu_multiplier;
  logic [CountW-1:0] alu_count;
  logic alu_done;
  operand_t alu_result;
  logic step_done;
  logic result_negative;
  logic divide_start;
  logic divide_done;
  logic [DriftTickW-1:0] divide_quotient;
  logic [BaseTicksW-1:0] event_ticks;
  logic rescale;

  logic error_in_range;
  logic [ClampW-1:0] error_clamped;
  logic [SettleW-1:0] settle_target;
  logic [SettleW-1:0] settle_more;
  logic lock_ready;
  logic lock_now;
  logic slew_fits;
  logic [SlewW-1:0] slew_limited;

  logic ctx_valid_q;
  interval_ctx_t ctx_q;
  servo_status_t status_q;
  logic lock_lost_q;
  logic step_strobe_q;

  // pulse spacing for the tracker
  logic [GridPosW-1:0] spacing_estimate_q;
  logic [PhaseW-1:0] spacing_phase_next_q;
  logic spacing_valid_q;
  logic [31:0] spacing_cycles_q;
  logic [31:0] spacing_periods_q;
  logic [PhaseW-1:0] spacing_phase_q;
  logic [BaseTicksW-1:0] spacing_ticks_q;
  logic spacing_wanted;

  btm_servo_inbox u_inbox (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .pulse_valid_i       (pulse_valid_i),
      .pulse_i             (pulse_i),
      .holdover_enter_i    (holdover_enter_i),
      .late_valid_i        (late_valid_i),
      .late_i              (late_i),
      .cfg_i               (cfg_i),
      .epoch_i             (epoch_i),
      .servo_cfg_i         (servo_cfg_i),
      .ptp_i               (ptp_i),
      .ptp_pulse_i         (ptp_pulse_i),
      .idle_i              (step_state_q == StepIdle),
      .take_o              (event_take),
      .event_label_o       (event_label_q),
      .event_period_o      (event_period_q),
      .event_phase_o       (event_phase_q),
      .event_predicted_o   (event_predicted_q),
      .event_enter_o       (event_enter_q),
      .event_late_o        (event_late_q),
      .event_run_o         (event_run_q),
      .event_generation_o  (event_generation_q),
      .event_period_ms_o   (event_period_ms_q),
      .event_epoch_o       (event_epoch_q),
      .event_servo_cfg_o   (event_servo_cfg_q),
      .event_ptp_o         (event_ptp_q),
      .event_epoch_label_o (event_epoch_label_q),
      .event_delta_o       (event_delta_q),
      .event_remainder_o   (event_remainder_q),
      .event_addend_o      (event_addend_q),
      .event_step_o        (event_step_q),
      .event_synchronized_o(event_synchronized_q),
      .other_waiting_o     (other_waiting),
      .ready_o             (inbox_ready_o)
  );

  // A change of the source returns the loop to idle once the events of the old source are done.
  assign loop_reset = loop_reset_pending_q && (step_state_q == StepIdle) && !other_waiting;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      source_q <= 1'b0;
      loop_reset_pending_q <= 1'b0;
    end else begin
      source_q <= ptp_i;
      if (ptp_i != source_q) begin
        loop_reset_pending_q <= 1'b1;
      end else if (loop_reset) begin
        loop_reset_pending_q <= 1'b0;
      end
    end
  end

  // error limit
  assign error_in_range = (&error_q[GridPosW-1:ClampW-1]) || !(|error_q[GridPosW-1:ClampW-1]);
  assign error_clamped = error_in_range ? error_q[ClampW-1:0] :
      error_q[GridPosW-1] ? {1'b1, {(ClampW - 1) {1'b0}}} : {1'b0, {(ClampW - 1) {1'b1}}};

  assign result_negative = alu_result[OperandW-1];
  assign settle_target = (event_servo_cfg_q.settle_count == '0) ? SettleOne :
      event_servo_cfg_q.settle_count;
  assign settle_more = (&settle_q) ? settle_q : settle_q + 1'b1;
  assign lock_ready = lock_count_q >= event_servo_cfg_q.lock_count;
  assign lock_now = (mode_q == ServoTrack) && lock_ready && !result_negative;

  assign slew_fits = (&alu_result[OperandW-1:SlewW-1]) || !(|alu_result[OperandW-1:SlewW-1]);
  assign slew_limited = slew_fits ? alu_result[SlewW-1:0] :
      alu_result[OperandW-1] ? {1'b1, {(SlewW - 1) {1'b0}}} : {1'b0, {(SlewW - 1) {1'b1}}};

  assign spacing_wanted = (mode_q == ServoTrack) || (mode_q == ServoHoldover);

  // a change of the pulse period at this pulse rescales the drift to the new interval
  assign event_ticks = BaseTicksW'(event_period_ms_q) << 4;
  assign rescale = event_ticks != ticks_q;

  btm_servo_operands u_operands (
      .step_i              (step_state_q),
      .mode_i              (mode_q),
      .servo_cfg_i         (event_servo_cfg_q),
      .event_phase_i       (event_phase_q),
      .stamp_i             (stamp_q),
      .error_i             (error_q),
      .clamped_i           (clamped_q),
      .magnitude_i         (magnitude_q),
      .product_i           (product_q),
      .scratch_i           (scratch_q),
      .mean_i              (mean_q),
      .theta_i             (theta_q),
      .theta_pred_i        (theta_pred_q),
      .tick_i              (tick_q),
      .drift_i             (drift_q),
      .drift_tick_i        (drift_tick_q),
      .event_ticks_i       (event_ticks),
      .slew_i              (slew_q),
      .bias_i              (bias_q),
      .slew_next_i         (slew_next_q),
      .ticks_i             (ticks_q),
      .slew_rate_i         (slew_rate_q),
      .spacing_estimate_i  (spacing_estimate_q),
      .spacing_phase_next_i(spacing_phase_next_q),
      .ptp_delta_i         (event_delta_q),
      .ptp_remainder_i     (event_remainder_q),
      .ptp_addend_i        (event_addend_q),
      .recip_i             (recip),
      .ptp_tick_i          (ptp_tick_q),
      .multiply_o          (alu_multiply),
      .x_o                 (alu_x),
      .y_o                 (alu_y),
      .carry_o             (alu_carry),
      .multiplier_o        (alu_multiplier),
      .count_o             (alu_count)
  );

  btm_servo_sequencer u_sequencer (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .take_i           (event_take),
      .late_i           (event_late_q),
      .predicted_i      (event_predicted_q),
      .mode_i           (mode_q),
      .spacing_wanted_i (spacing_wanted),
      .rescale_i        (rescale),
      .ptp_i            (event_ptp_q),
      .recip_needed_i   (recip_needed),
      .divide_done_i    (divide_done),
      .result_negative_i(result_negative),
      .alu_done_i       (alu_done),
      .step_o           (step_state_q),
      .alu_start_o      (alu_start),
      .divide_start_o   (divide_start),
      .recip_start_o    (recip_start),
      .step_done_o      (step_done)
  );

  btm_servo_alu #(
      .OperandW   (OperandW),
      .MultiplierW(MultiplierW),
      .CountW     (CountW)
  ) u_alu (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .start_i     (alu_start),
      .multiply_i  (alu_multiply),
      .x_i         (alu_x),
      .y_i         (alu_y),
      .carry_i     (alu_carry),
      .multiplier_i(alu_multiplier),
      .count_i     (alu_count),
      .done_o      (alu_done),
      .result_o    (alu_result)
  );

  // drift per tick, divided by the base ticks of the interval the event ends, and the reciprocal of
  // the ptp addend from 25 A
  btm_servo_divider u_divider (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .start_i        (divide_start),
      .drift_i        (drift_q),
      .ticks_i        (ticks_q),
      .recip_start_i  (recip_start),
      .recip_divisor_i(product_q[RecipDivisorW-1:0]),
      .done_o         (divide_done),
      .quotient_o     (divide_quotient),
      .recip_o        (recip)
  );

  // The divider holds R until its next division.
  assign recip_needed = !recip_valid_q || (event_addend_q != recip_addend_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_valid_q  <= 1'b0;
      recip_addend_q <= '0;
      ptp_tick_q     <= '0;
    end else if ((ptp_i != source_q) || divide_start || recip_start) begin
      recip_valid_q <= 1'b0;
    end else if (step_done && (step_state_q == StepPtpTickRound)) begin
      recip_valid_q  <= 1'b1;
      recip_addend_q <= event_addend_q;
      ptp_tick_q     <= alu_result[TickLenW+TickRoundShift-1:TickRoundShift];
    end
  end

  // event temporaries
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
      error_q <= '0;
      clamped_q <= '0;
      magnitude_q <= '0;
      product_q <= '0;
      scratch_q <= '0;
      mean_q <= '0;
    end else if (step_done) begin
      unique case (step_state_q)
        StepStamp: stamp_q <= {event_period_q, alu_result[FracW-1:0]};
        StepSlot, StepPtpSlot: stamp_q <= alu_result[GridPosW-1:0];
        StepError, StepLateError: error_q <= alu_result[GridPosW-1:0];
        StepMagnitude, StepBiasMagnitude, StepSlewMagnitude, StepPtpMagnitude:
        magnitude_q <= alu_result;
        StepPhaseProduct, StepFreqProduct, StepDriftProduct, StepPredictProduct, StepSlewProduct,
        StepSpacingCycles, StepPtpDelta, StepPtpDivisor, StepPtpTick, StepPtpProduct:
        product_q <= alu_result;
        StepFreqBase, StepBiasDiff, StepSlewRemain, StepPtpRemainder: scratch_q <= alu_result;
        StepMean: mean_q <= alu_result[TickLenW-1:0];
        default: stamp_q <= stamp_q;
      endcase
      if (step_state_q == StepMagnitude) clamped_q <= error_clamped;
    end
  end

  // servo state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ServoIdle;
      settle_q <= '0;
      lock_count_q <= '0;
      theta_q <= '0;
      tick_q <= '0;
      drift_q <= '0;
      drift_tick_q <= '0;
      slew_q <= '0;
      bias_q <= '0;
      step_q <= 1'b0;
      accepted_q <= 1'b0;
    end else if (loop_reset) begin
      mode_q <= ServoIdle;
      step_q <= 1'b0;
    end else if (step_done) begin
      unique case (step_state_q)
        StepStamp: accepted_q <= !event_predicted_q && (mode_q != ServoIdle);
        StepInit: begin
          theta_q <= stamp_q;
          tick_q <= NominalTickLength;
          drift_q <= '0;
          drift_tick_q <= '0;
          slew_q <= '0;
          bias_q <= '0;
          settle_q <= '0;
          mode_q <= ServoAcquire;
        end
        StepStandIn: begin
          theta_q <= theta_pred_q;
          tick_q  <= alu_result[TickLenW-1:0];
          slew_q  <= slew_next_q;
          if (mode_q == ServoAcquire) settle_q <= '0;
          if (event_enter_q) mode_q <= ServoHoldover;
        end
        StepMagnitude: begin
          if (event_late_q) begin
            theta_q <= stamp_q;
            bias_q <= '0;
            lock_count_q <= '0;
            mode_q <= ServoTrack;
          end
        end
        StepPhase: theta_q <= alu_result[GridPosW-1:0];
        StepFreq: tick_q <= alu_result[TickLenW-1:0];
        StepDrift: begin
          drift_q <= alu_result[DriftW-1:0];
          slew_q  <= slew_next_q;
          if ((mode_q == ServoTrack) && !(&lock_count_q)) lock_count_q <= lock_count_q + 1'b1;
        end
        StepSettle: begin
          if (result_negative) begin
            settle_q <= '0;
          end else begin
            settle_q <= settle_more;
            if (settle_more >= settle_target) begin
              mode_q <= ServoTrack;
              bias_q <= '0;
              lock_count_q <= '0;
            end
          end
        end
        StepBias: bias_q <= alu_result[DriftW-1:0];
        StepDriftTick: drift_tick_q <= divide_quotient;
        StepRescale: drift_q <= alu_result[DriftW+GainPreShift-1:GainPreShift];
        StepBiasCheck: begin
          if (result_negative) begin
            mode_q   <= ServoAcquire;
            settle_q <= '0;
          end
        end
        StepReturn: begin
          theta_q <= stamp_q;
          tick_q <= alu_result[TickLenW-1:0];
          bias_q <= '0;
          lock_count_q <= '0;
          mode_q <= ServoTrack;
        end
        StepThreshold: begin
          if (result_negative) begin
            slew_q <= '0;
            step_q <= 1'b1;
          end
        end
        StepSlewIn: slew_q <= slew_limited;
        // a late return's step waits for the next context, so the flag clears only at a push
        StepLock: step_q <= 1'b0;
        default: mode_q <= mode_q;
      endcase
    end
  end

  // prediction for the next event
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_pred_q <= '0;
      slew_next_q <= '0;
      ticks_q <= '0;
      slew_rate_q <= '0;
    end else if (step_done) begin
      unique case (step_state_q)
        StepLock: begin
          ticks_q <= event_ticks;
          slew_rate_q <= event_servo_cfg_q.slew_rate;
        end
        StepThreshold: begin
          if (event_late_q && result_negative) slew_next_q <= '0;
        end
        StepSlewIn: begin
          if (event_late_q) slew_next_q <= slew_limited;
        end
        StepPredict: theta_pred_q <= alu_result[GridPosW-1:0];
        StepSlewRemain: begin
          if (result_negative) slew_next_q <= '0;
        end
        StepSlewSign: slew_next_q <= alu_result[SlewW-1:0];
        default: theta_pred_q <= theta_pred_q;
      endcase
    end
  end

  // A ptp context is pushed from the position step, with the loop left alone.
  assign ptp_push  = step_done && (step_state_q == StepPtpPosition);
  assign ptp_label = event_epoch_q ? event_epoch_label_q : event_label_q;

  // lock and context
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      lock_lost_q <= 1'b0;
      step_strobe_q <= 1'b0;
      ctx_valid_q <= 1'b0;
    end else begin
      lock_lost_q   <= 1'b0;
      step_strobe_q <= 1'b0;
      ctx_valid_q   <= 1'b0;
      if (step_done && (step_state_q == StepLock)) begin
        locked_q <= lock_now;
        lock_lost_q <= locked_q && !lock_now;
        step_strobe_q <= step_q;
        ctx_valid_q <= 1'b1;
      end
      if (ptp_push) begin
        locked_q <= event_synchronized_q;
        lock_lost_q <= locked_q && !event_synchronized_q;
        step_strobe_q <= event_step_q;
        ctx_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else if (step_done && (step_state_q == StepLock)) begin
      ctx_q.position <= theta_q;
      ctx_q.tick_length <= tick_q;
      ctx_q.drift <= drift_tick_q;
      ctx_q.slew <= slew_q;
      ctx_q.slew_rate <= event_servo_cfg_q.slew_rate;
      ctx_q.slew_limit <= event_servo_cfg_q.slew_limit;
      ctx_q.base_ticks <= event_ticks;
      ctx_q.label <= event_label_q;
      ctx_q.generation <= event_generation_q;
      ctx_q.run <= event_run_q;
      ctx_q.epoch <= event_epoch_q;
      ctx_q.locked <= lock_now;
      ctx_q.holdover <= (mode_q == ServoHoldover);
      ctx_q.step <= step_q;
    end else if (ptp_push) begin
      ctx_q.position <= alu_result[GridPosW-1:0];
      ctx_q.tick_length <= ptp_tick_q;
      ctx_q.drift <= '0;
      ctx_q.slew <= '0;
      ctx_q.slew_rate <= event_servo_cfg_q.slew_rate;
      ctx_q.slew_limit <= event_servo_cfg_q.slew_limit;
      ctx_q.base_ticks <= event_ticks;
      ctx_q.label <= ptp_label;
      ctx_q.generation <= event_generation_q;
      ctx_q.run <= event_run_q;
      ctx_q.epoch <= event_epoch_q;
      ctx_q.locked <= event_synchronized_q;
      ctx_q.holdover <= 1'b0;
      ctx_q.step <= event_step_q;
    end
  end

  // readouts
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      if (step_done && (step_state_q == StepLock)) begin
        status_q.mode <= mode_q;
        status_q.locked <= lock_now;
        status_q.slewing <= result_negative;
        if (accepted_q) begin
          status_q.phase_error <= saturate(shift_right(sext64(error_q), 6'(ErrorReadShift)));
        end
        status_q.drift <= saturate(sext48(drift_q));
        status_q.slew_remaining <= saturate(shift_right(sext48(slew_q), 6'(SlewReadShift)));
      end
      if (loop_reset || ptp_push) begin
        status_q.mode <= ServoIdle;
        status_q.slewing <= 1'b0;
        status_q.phase_error <= '0;
        status_q.drift <= '0;
        status_q.slew_remaining <= '0;
      end
      if (ptp_push) status_q.locked <= event_synchronized_q;
      if (step_done && (step_state_q inside {StepFreqError, StepPtpFreqError})) begin
        status_q.freq_error <= saturate(shift_right(alu_result, 6'(FreqReadShift)));
      end
    end
  end

  // pulse spacing
  // The estimate is the interval-mean tick length times the base ticks of the context just pushed, the
  // same product that predicts the next pulse.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_estimate_q   <= '0;
      spacing_phase_next_q <= '0;
    end else if (step_done) begin
      if ((step_state_q == StepPredict) && !event_late_q) begin
        spacing_estimate_q <= product_q[GridPosW+GainPreShift-1:GainPreShift];
      end
      if (step_state_q == StepSpacingPhase) begin
        spacing_phase_next_q <= alu_result[FracW+PhaseW-1:FracW];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_valid_q   <= 1'b0;
      spacing_cycles_q  <= '0;
      spacing_periods_q <= '0;
      spacing_phase_q   <= '0;
      spacing_ticks_q   <= '0;
    end else if (loop_reset) begin
      spacing_valid_q <= 1'b0;
    end else if (step_done) begin
      if ((step_state_q == StepLock) && !spacing_wanted) spacing_valid_q <= 1'b0;
      if (step_state_q == StepSpacingSum) begin
        spacing_valid_q   <= 1'b1;
        spacing_cycles_q  <= alu_result[31:0];
        spacing_periods_q <= spacing_estimate_q[GridPosW-1:FracW];
        spacing_phase_q   <= spacing_phase_next_q;
        spacing_ticks_q   <= ticks_q;
      end
    end
  end

  assign spacing_valid_o = spacing_valid_q;
  assign spacing_cycles_o = spacing_cycles_q;
  assign spacing_periods_o = spacing_periods_q;
  assign spacing_phase_o = spacing_phase_q;
  assign spacing_ticks_o = spacing_ticks_q;

  assign ctx_valid_o = ctx_valid_q;
  assign ctx_o = ctx_q;
  assign status_o = status_q;
  assign lock_lost_o = lock_lost_q;
  assign step_o = step_strobe_q;

endmodule
