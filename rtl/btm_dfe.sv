module btm_dfe
  import btm_pkg::*;
  import btm_ptp_pkg::*;
#(
    parameter int unsigned NumChannels = 128,
    parameter int unsigned NumModulators = 2,
    parameter int unsigned MaxTaps = 256,
    localparam int unsigned NumStreams = NumChannels * NumModulators
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // modulators
    output logic                   mod_clk_a_o,
    output logic                   mod_clk_b_o,
    output logic [ NumStreams-1:0] mod_rst_o,
    input  logic [NumChannels-1:0] mod_data_a_i,
    input  logic [NumChannels-1:0] mod_data_b_i,
    // time
    input  logic                   timepulse_i,
    input  logic [  PtpEvents-1:0] ptp_event_i,
    // apb4 slave
    input  logic [      AddrW-1:0] paddr,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [           31:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic                   pready,
    output logic [           31:0] prdata,
    output logic                   pslverr,
    // axi4-stream master
    output logic [           63:0] tdata,
    output logic [            7:0] tkeep,
    output logic                   tlast,
    output logic                   tvalid,
    input  logic                   tready,
    // misc
    output logic                   test_dac_o,
    output logic                   irq_o
);

  // supported builds
  if (NumChannels < 1 || NumChannels > MaxChannels || NumModulators < 1 ||
      NumModulators > MaxModulators || NumStreams > MaxStreams || MaxTaps < MinTaps ||
      MaxTaps > MaxTapsLimit || MaxTaps % 2 != 0) begin : g_bad_build
    $error(
        "btm_dfe: unsupported build %0d channels, %0d modulators, %0d taps",
        NumChannels,
        NumModulators,
        MaxTaps
    );
  end

  logic rst_sync_n;

  // time base
  logic [CycleW-1:0] timebase_regs_cycle;
  logic [PhaseW-1:0] timebase_modif_phase;
  logic [31:0] timebase_modif_period;
  logic timebase_regs_pulse_valid;
  logic timebase_regs_pulse_ptp;
  pulse_t timebase_regs_pulse;
  logic timebase_regs_glitch;
  logic timebase_regs_missed;
  logic timebase_regs_holdover;
  logic timebase_regs_tracking;
  logic timebase_regs_holdover_enter;
  logic timebase_token_ctx_valid;
  interval_ctx_t timebase_token_ctx;
  servo_status_t timebase_regs_servo_status;
  logic timebase_regs_lock_lost;
  logic timebase_regs_step;

  // ptp clock
  logic regs_timebase_time_source;
  logic [PulsePeriodW-1:0] regs_ptp_shadow_period;
  logic regs_ptp_set_valid;
  ptp_set_t regs_ptp_set_time;
  logic regs_ptp_step_valid;
  logic [PtpStepW-1:0] regs_ptp_step;
  logic regs_ptp_addend_valid;
  logic [PtpAddendW-1:0] regs_ptp_addend;
  logic regs_ptp_sync_valid;
  logic regs_ptp_sync;
  logic [PtpEvents-1:0] regs_ptp_event_enable;
  logic regs_ptp_latch;
  logic regs_ptp_pop;
  ptp_time_t ptp_regs_time;
  ptp_capture_t ptp_regs_capture;
  logic [PtpFifoCountW-1:0] ptp_regs_capture_count;
  logic ptp_regs_captured;
  logic [PtpEvents-1:0] ptp_regs_lost;
  logic [2:0] ptp_regs_pending;
  logic [PtpAddendW-1:0] ptp_regs_addend;
  logic ptp_regs_synchronized;
  logic ptp_timebase_pulse_valid;
  ptp_pulse_t ptp_timebase_pulse;
  logic ptp_regs_applied;

  // grid tokens and local configuration
  logic token_resampler_valid;
  grid_token_t token_resampler_token;
  logic resampler_token_ready;
  logic resampler_local_gen_done;
  cfg_t local_cfg;
  logic local_regs_run;
  logic [31:0] modif_resampler_gen_start[2];
  logic [1:0] local_resampler_gen_start;

  // registers
  logic [31:0] regs_timebase_window;
  logic [7:0] regs_timebase_miss_limit;
  logic regs_timebase_next_label_valid;
  logic [LabelW-1:0] regs_timebase_next_label;
  cfg_t regs_cfg;
  cfg_t regs_cfg_gen[2];
  logic regs_epoch;
  bank_cfg_t regs_bank_cfg[2];
  capture_cfg_t regs_modif_capture_cfg;
  inst_cfg_t regs_modif_inst_cfg;
  pair_cfg_t regs_pair_cfg;
  btm_pair_pkg::lms_cfg_t regs_pair_lms_cfg;
  logic regs_pair_read_en;
  logic [ChannelW-1:0] regs_pair_read_channel;
  logic [btm_pair_pkg::ReadoutSelectW-1:0] regs_pair_read_select;
  logic [btm_pair_pkg::ReadoutW-1:0] pair_regs_read_data;
  logic regs_modif_reset_pulse_valid;
  logic [StreamW-1:0] regs_modif_reset_pulse_stream;
  logic regs_coef_write_valid;
  coef_write_t regs_coef_write;
  logic [GroupDelayW-1:0] regs_group_delay_rd_data;
  servo_cfg_t regs_timebase_servo_cfg;
  logic resampler_regs_gd_rd_en;
  logic [ChannelW-1:0] resampler_regs_gd_rd_channel;
  logic resampler_regs_gd_rd_generation;
  logic resampler_pair_trim_rd_en;
  logic [ChannelW-1:0] resampler_pair_trim_rd_channel;
  logic [TrimTickW-1:0] resampler_pair_trim_rd_tick;
  logic signed [TrimW-1:0] pair_resampler_trim;
  logic [5:0] framer_resampler_free_records;
  logic [8:0] grid_span[2];

  // test unit
  logic regs_test_req;
  logic [5:0] regs_test_addr;
  logic regs_test_write;
  logic [31:0] regs_test_wdata;
  logic [3:0] regs_test_strb;
  logic [31:0] test_regs_rdata;
  logic test_regs_error;
  logic [1:0] test_sinc_inject_enable;
  logic [1:0][255:0] test_sinc_inject_mask;
  sample_t [1:0] test_sinc_inject_sample;
  logic hb_test_clip_valid;

  // data path
  logic modif_sinc_valid;
  mod_word_t modif_sinc_word;
  logic sinc_modif_ready;
  logic modif_regs_instability;
  logic [StreamW-1:0] modif_regs_instability_stream;
  logic [StreamW-1:0] pair_modif_health_stream;
  logic [HealthW-1:0] modif_pair_health;

  logic sinc_droop_valid;
  stream_sample_t sinc_droop_sample;
  logic droop_sinc_ready;

  logic droop_hb_valid;
  stream_sample_t droop_hb_sample;
  logic hb_droop_ready;

  logic hb_resampler_valid;
  stream_sample_t hb_resampler_sample;
  logic resampler_hb_ready;
  logic resampler_hb_valid;
  grid_sample_t resampler_hb_sample;
  logic hb_resampler_ready;

  logic hb_pair_valid;
  grid_sample_t hb_pair_sample;
  logic pair_hb_ready;

  logic pair_fir_valid;
  channel_sample_t pair_fir_sample;
  logic fir_pair_ready;
  logic pair_regs_fallback;

  logic fir_framer_valid;
  channel_sample_t fir_framer_sample;
  logic framer_fir_ready;

  logic framer_regs_gap;
  logic framer_regs_record;
  logic framer_regs_generation;

  logic [OverrunCount-1:0] unit_regs_overrun;

  btm_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  btm_timebase u_timebase (
      .clk               (clk),
      .rst_ni            (rst_sync_n),
      .timepulse_i       (timepulse_i),
      .cfg_i             (regs_cfg),
      .window_i          (regs_timebase_window),
      .miss_limit_i      (regs_timebase_miss_limit),
      .next_label_valid_i(regs_timebase_next_label_valid),
      .next_label_i      (regs_timebase_next_label),
      .epoch_i           (regs_epoch),
      .servo_cfg_i       (regs_timebase_servo_cfg),
      .time_source_i     (regs_timebase_time_source),
      .ptp_pulse_valid_i (ptp_timebase_pulse_valid),
      .ptp_pulse_i       (ptp_timebase_pulse),
      .cycle_o           (timebase_regs_cycle),
      .mod_phase_o       (timebase_modif_phase),
      .mod_period_o      (timebase_modif_period),
      .pulse_valid_o     (timebase_regs_pulse_valid),
      .pulse_o           (timebase_regs_pulse),
      .pulse_ptp_o       (timebase_regs_pulse_ptp),
      .glitch_o          (timebase_regs_glitch),
      .missed_o          (timebase_regs_missed),
      .holdover_o        (timebase_regs_holdover),
      .tracking_o        (timebase_regs_tracking),
      .holdover_enter_o  (timebase_regs_holdover_enter),
      .ctx_valid_o       (timebase_token_ctx_valid),
      .ctx_o             (timebase_token_ctx),
      .servo_status_o    (timebase_regs_servo_status),
      .lock_lost_o       (timebase_regs_lock_lost),
      .step_o            (timebase_regs_step)
  );

  btm_ptp u_ptp (
      .clk               (clk),
      .rst_ni            (rst_sync_n),
      .ptp_event_i       (ptp_event_i),
      .cycle_i           (timebase_regs_cycle),
      .mod_period_i      (timebase_modif_period),
      .mod_phase_i       (timebase_modif_phase),
      .period_ms_i       (regs_cfg.pulse_period_ms),
      .shadow_period_ms_i(regs_ptp_shadow_period),
      .set_valid_i       (regs_ptp_set_valid),
      .set_time_i        (regs_ptp_set_time),
      .step_valid_i      (regs_ptp_step_valid),
      .step_i            (regs_ptp_step),
      .addend_valid_i    (regs_ptp_addend_valid),
      .addend_i          (regs_ptp_addend),
      .sync_valid_i      (regs_ptp_sync_valid),
      .sync_i            (regs_ptp_sync),
      .event_enable_i    (regs_ptp_event_enable),
      .latch_i           (regs_ptp_latch),
      .pop_i             (regs_ptp_pop),
      .time_o            (ptp_regs_time),
      .capture_o         (ptp_regs_capture),
      .capture_count_o   (ptp_regs_capture_count),
      .captured_o        (ptp_regs_captured),
      .lost_o            (ptp_regs_lost),
      .pending_o         (ptp_regs_pending),
      .addend_o          (ptp_regs_addend),
      .synchronized_o    (ptp_regs_synchronized),
      .pulse_valid_o     (ptp_timebase_pulse_valid),
      .pulse_o           (ptp_timebase_pulse),
      .applied_o         (ptp_regs_applied)
  );

  btm_token_gen u_token_gen (
      .clk          (clk),
      .rst_ni       (rst_sync_n),
      .ctx_valid_i  (timebase_token_ctx_valid),
      .ctx_i        (timebase_token_ctx),
      .cfg_gen_i    (regs_cfg_gen),
      .bank_cfg_i   (regs_bank_cfg),
      .token_valid_o(token_resampler_valid),
      .token_o      (token_resampler_token),
      .token_ready_i(resampler_token_ready),
      .overrun_o    (unit_regs_overrun[OverrunToken])
  );

  btm_local_cfg u_local_cfg (
      .clk         (clk),
      .rst_ni      (rst_sync_n),
      .cfg_i       (regs_cfg),
      .mod_period_i(timebase_modif_period),
      .mod_phase_i (timebase_modif_phase),
      .gen_done_i  (resampler_local_gen_done),
      .cfg_local_o (local_cfg),
      .local_run_o (local_regs_run),
      .gen_start_o (local_resampler_gen_start)
  );

  btm_regs #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators),
      .MaxTaps      (MaxTaps)
  ) u_regs (
      .clk                        (clk),
      .rst_ni                     (rst_sync_n),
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
      .irq_o                      (irq_o),
      .cycle_i                    (timebase_regs_cycle),
      .pulse_valid_i              (timebase_regs_pulse_valid),
      .pulse_i                    (timebase_regs_pulse),
      .pulse_ptp_i                (timebase_regs_pulse_ptp),
      .glitch_i                   (timebase_regs_glitch),
      .missed_i                   (timebase_regs_missed),
      .holdover_i                 (timebase_regs_holdover),
      .tracking_i                 (timebase_regs_tracking),
      .holdover_enter_i           (timebase_regs_holdover_enter),
      .window_o                   (regs_timebase_window),
      .miss_limit_o               (regs_timebase_miss_limit),
      .next_label_valid_o         (regs_timebase_next_label_valid),
      .next_label_o               (regs_timebase_next_label),
      .cfg_o                      (regs_cfg),
      .cfg_gen_o                  (regs_cfg_gen),
      .epoch_o                    (regs_epoch),
      .bank_cfg_o                 (regs_bank_cfg),
      .capture_cfg_o              (regs_modif_capture_cfg),
      .inst_cfg_o                 (regs_modif_inst_cfg),
      .pair_cfg_o                 (regs_pair_cfg),
      .lms_cfg_o                  (regs_pair_lms_cfg),
      .pair_read_en_o             (regs_pair_read_en),
      .pair_read_channel_o        (regs_pair_read_channel),
      .pair_read_select_o         (regs_pair_read_select),
      .pair_read_data_i           (pair_regs_read_data),
      .reset_pulse_valid_o        (regs_modif_reset_pulse_valid),
      .reset_pulse_stream_o       (regs_modif_reset_pulse_stream),
      .coef_write_valid_o         (regs_coef_write_valid),
      .coef_write_o               (regs_coef_write),
      .instability_i              (modif_regs_instability),
      .instability_stream_i       (modif_regs_instability_stream),
      .pair_fallback_i            (pair_regs_fallback),
      .gap_i                      (framer_regs_gap),
      .record_i                   (framer_regs_record),
      .framer_generation_i        (framer_regs_generation),
      .overrun_i                  (unit_regs_overrun),
      .group_delay_rd_en_i        (resampler_regs_gd_rd_en),
      .group_delay_rd_channel_i   (resampler_regs_gd_rd_channel),
      .group_delay_rd_generation_i(resampler_regs_gd_rd_generation),
      .group_delay_rd_data_o      (regs_group_delay_rd_data),
      .servo_cfg_o                (regs_timebase_servo_cfg),
      .servo_status_i             (timebase_regs_servo_status),
      .lock_lost_i                (timebase_regs_lock_lost),
      .step_i                     (timebase_regs_step),
      .local_run_i                (local_regs_run),
      .local_generation_i         (local_cfg.generation),
      .local_start_i              (modif_resampler_gen_start[local_cfg.generation]),
      .test_req_o                 (regs_test_req),
      .test_addr_o                (regs_test_addr),
      .test_write_o               (regs_test_write),
      .test_wdata_o               (regs_test_wdata),
      .test_strb_o                (regs_test_strb),
      .test_rdata_i               (test_regs_rdata),
      .test_error_i               (test_regs_error),
      .time_source_o              (regs_timebase_time_source),
      .shadow_pulse_period_o      (regs_ptp_shadow_period),
      .ptp_set_valid_o            (regs_ptp_set_valid),
      .ptp_set_time_o             (regs_ptp_set_time),
      .ptp_step_valid_o           (regs_ptp_step_valid),
      .ptp_step_o                 (regs_ptp_step),
      .ptp_addend_valid_o         (regs_ptp_addend_valid),
      .ptp_addend_o               (regs_ptp_addend),
      .ptp_sync_valid_o           (regs_ptp_sync_valid),
      .ptp_sync_o                 (regs_ptp_sync),
      .ptp_event_enable_o         (regs_ptp_event_enable),
      .ptp_latch_o                (regs_ptp_latch),
      .ptp_pop_o                  (regs_ptp_pop),
      .ptp_time_i                 (ptp_regs_time),
      .ptp_capture_i              (ptp_regs_capture),
      .ptp_capture_count_i        (ptp_regs_capture_count),
      .ptp_captured_i             (ptp_regs_captured),
      .ptp_lost_i                 (ptp_regs_lost),
      .ptp_pending_i              (ptp_regs_pending),
      .ptp_addend_i               (ptp_regs_addend),
      .ptp_synchronized_i         (ptp_regs_synchronized),
      .ptp_applied_i              (ptp_regs_applied),
      .ptp_pulse_i                (ptp_timebase_pulse)
  );

  btm_modif #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_modif (
      .clk                 (clk),
      .rst_ni              (rst_sync_n),
      .mod_phase_i         (timebase_modif_phase),
      .mod_period_i        (timebase_modif_period),
      .cfg_i               (local_cfg),
      .capture_cfg_i       (regs_modif_capture_cfg),
      .inst_cfg_i          (regs_modif_inst_cfg),
      .reset_pulse_valid_i (regs_modif_reset_pulse_valid),
      .reset_pulse_stream_i(regs_modif_reset_pulse_stream),
      .mod_clk_a_o         (mod_clk_a_o),
      .mod_clk_b_o         (mod_clk_b_o),
      .mod_rst_o           (mod_rst_o),
      .mod_data_a_i        (mod_data_a_i),
      .mod_data_b_i        (mod_data_b_i),
      .word_valid_o        (modif_sinc_valid),
      .word_o              (modif_sinc_word),
      .word_ready_i        (sinc_modif_ready),
      .instability_o       (modif_regs_instability),
      .instability_stream_o(modif_regs_instability_stream),
      .health_stream_i     (pair_modif_health_stream),
      .health_o            (modif_pair_health),
      .gen_start_period_o  (modif_resampler_gen_start),
      .overrun_o           (unit_regs_overrun[OverrunModif])
  );

  // the test unit will drive the injection point
  btm_sinc #(
      .NumStreams(NumStreams)
  ) u_sinc (
      .clk            (clk),
      .rst_ni         (rst_sync_n),
      .cfg_i          (local_cfg),
      .word_valid_i   (modif_sinc_valid),
      .word_i         (modif_sinc_word),
      .word_ready_o   (sinc_modif_ready),
      .sample_valid_o (sinc_droop_valid),
      .sample_o       (sinc_droop_sample),
      .sample_ready_i (droop_sinc_ready),
      .inject_enable_i(test_sinc_inject_enable),
      .inject_mask_i  (test_sinc_inject_mask),
      .inject_sample_i(test_sinc_inject_sample),
      .overrun_o      (unit_regs_overrun[OverrunSinc])
  );

  btm_droop #(
      .NumStreams(NumStreams)
  ) u_droop (
      .clk        (clk),
      .rst_ni     (rst_sync_n),
      .cfg_i      (local_cfg),
      .in_valid_i (sinc_droop_valid),
      .in_i       (sinc_droop_sample),
      .in_ready_o (droop_sinc_ready),
      .out_valid_o(droop_hb_valid),
      .out_o      (droop_hb_sample),
      .out_ready_i(hb_droop_ready),
      .overrun_o  (unit_regs_overrun[OverrunDroop])
  );

  btm_halfband #(
      .NumStreams(NumStreams)
  ) u_halfband (
      .clk          (clk),
      .rst_ni       (rst_sync_n),
      .cfg_i        (local_cfg),
      .cfg_gen_i    (regs_cfg_gen),
      .droop_valid_i(droop_hb_valid),
      .droop_i      (droop_hb_sample),
      .droop_ready_o(hb_droop_ready),
      .local_valid_o(hb_resampler_valid),
      .local_o      (hb_resampler_sample),
      .local_ready_i(resampler_hb_ready),
      .grid_valid_i (resampler_hb_valid),
      .grid_i       (resampler_hb_sample),
      .grid_ready_o (hb_resampler_ready),
      .grid_valid_o (hb_pair_valid),
      .grid_o       (hb_pair_sample),
      .grid_ready_i (pair_hb_ready),
      .overrun_o    (unit_regs_overrun[OverrunHalfband])
  );

  btm_resampler #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_resampler (
      .clk                  (clk),
      .rst_ni               (rst_sync_n),
      .cfg_gen_i            (regs_cfg_gen),
      .in_valid_i           (hb_resampler_valid),
      .in_i                 (hb_resampler_sample),
      .in_ready_o           (resampler_hb_ready),
      .token_valid_i        (token_resampler_valid),
      .token_i              (token_resampler_token),
      .token_ready_o        (resampler_token_ready),
      .gen_start_period_i   (modif_resampler_gen_start),
      .gen_start_i          (local_resampler_gen_start),
      .gd_rd_en_o           (resampler_regs_gd_rd_en),
      .gd_rd_channel_o      (resampler_regs_gd_rd_channel),
      .gd_rd_generation_o   (resampler_regs_gd_rd_generation),
      .gd_rd_data_i         (regs_group_delay_rd_data),
      .trim_rd_en_o         (resampler_pair_trim_rd_en),
      .trim_rd_channel_o    (resampler_pair_trim_rd_channel),
      .trim_rd_tick_o       (resampler_pair_trim_rd_tick),
      .trim_i               (pair_resampler_trim),
      .coef_write_valid_i   (regs_coef_write_valid),
      .coef_write_i         (regs_coef_write),
      .framer_free_records_i(framer_resampler_free_records),
      .out_valid_o          (resampler_hb_valid),
      .out_o                (resampler_hb_sample),
      .out_ready_i          (hb_resampler_ready),
      .gen_done_o           (resampler_local_gen_done),
      .overrun_o            (unit_regs_overrun[OverrunResampler])
  );

  btm_pair #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_pair (
      .clk                 (clk),
      .rst_ni              (rst_sync_n),
      .cfg_i               (regs_cfg),
      .cfg_gen_i           (regs_cfg_gen),
      .pair_cfg_i          (regs_pair_cfg),
      .lms_cfg_i           (regs_pair_lms_cfg),
      .converged_i         ('0),
      .in_valid_i          (hb_pair_valid),
      .in_i                (hb_pair_sample),
      .in_ready_o          (pair_hb_ready),
      .health_stream_o     (pair_modif_health_stream),
      .health_i            (modif_pair_health),
      .out_valid_o         (pair_fir_valid),
      .out_o               (pair_fir_sample),
      .out_ready_i         (fir_pair_ready),
      .fallback_o          (pair_regs_fallback),
      .trim_rd_en_i        (resampler_pair_trim_rd_en),
      .trim_rd_channel_i   (resampler_pair_trim_rd_channel),
      .trim_rd_tick_i      (resampler_pair_trim_rd_tick),
      .trim_o              (pair_resampler_trim),
      .readout_rd_en_i     (regs_pair_read_en),
      .readout_rd_channel_i(regs_pair_read_channel),
      .readout_rd_select_i (regs_pair_read_select),
      .readout_o           (pair_regs_read_data),
      .overrun_o           (unit_regs_overrun[OverrunPair])
  );

  btm_final_fir #(
      .NumChannels(NumChannels),
      .MaxTaps    (MaxTaps)
  ) u_final_fir (
      .clk               (clk),
      .rst_ni            (rst_sync_n),
      .cfg_i             (regs_cfg),
      .cfg_gen_i         (regs_cfg_gen),
      .bank_cfg_i        (regs_bank_cfg),
      .coef_write_valid_i(regs_coef_write_valid),
      .coef_write_i      (regs_coef_write),
      .in_valid_i        (pair_fir_valid),
      .in_i              (pair_fir_sample),
      .in_ready_o        (fir_pair_ready),
      .out_valid_o       (fir_framer_valid),
      .out_o             (fir_framer_sample),
      .out_ready_i       (framer_fir_ready),
      .overrun_o         (unit_regs_overrun[OverrunFinal])
  );

  // records whose final filter window reaches before the generation: L / 2 + 7
  for (genvar g = 0; g < 2; g++) begin : g_grid_span
    assign grid_span[g] = 9'(regs_bank_cfg[regs_cfg_gen[g].bank].length >> 1) + 9'd7;
  end

  btm_framer #(
      .NumChannels(NumChannels)
  ) u_framer (
      .clk           (clk),
      .rst_ni        (rst_sync_n),
      .cfg_i         (regs_cfg),
      .cfg_gen_i     (regs_cfg_gen),
      .grid_span_i   (grid_span),
      .in_valid_i    (fir_framer_valid),
      .in_i          (fir_framer_sample),
      .in_ready_o    (framer_fir_ready),
      .tdata_o       (tdata),
      .tkeep_o       (tkeep),
      .tlast_o       (tlast),
      .tvalid_o      (tvalid),
      .tready_i      (tready),
      .gap_o         (framer_regs_gap),
      .record_o      (framer_regs_record),
      .generation_o  (framer_regs_generation),
      .free_records_o(framer_resampler_free_records),
      .overrun_o     (unit_regs_overrun[OverrunFramer])
  );

  // clipped samples per stream, counted at the H6 output
  assign hb_test_clip_valid = hb_pair_valid & pair_hb_ready & hb_pair_sample.flags.clip;

  btm_test #(
      .NumChannels  (NumChannels),
      .NumModulators(NumModulators)
  ) u_test (
      .clk                 (clk),
      .rst_ni              (rst_sync_n),
      .mod_period_i        (timebase_modif_period),
      .mod_phase_i         (timebase_modif_phase),
      .req_i               (regs_test_req),
      .write_i             (regs_test_write),
      .addr_i              (regs_test_addr),
      .wdata_i             (regs_test_wdata),
      .strb_i              (regs_test_strb),
      .rdata_o             (test_regs_rdata),
      .error_o             (test_regs_error),
      .inject_enable_o     (test_sinc_inject_enable),
      .inject_mask_o       (test_sinc_inject_mask),
      .inject_sample_o     (test_sinc_inject_sample),
      .test_dac_o          (test_dac_o),
      .clip_valid_i        (hb_test_clip_valid),
      .clip_stream_i       (hb_pair_sample.stream),
      .instability_i       (modif_regs_instability),
      .instability_stream_i(modif_regs_instability_stream)
  );

endmodule
