rtl/btm_pkg.sv
rtl/btm_ptp_pkg.sv
rtl/btm_coef_pkg.sv
rtl/btm_hb_pkg.sv
rtl/btm_resampler_pkg.sv
rtl/btm_pair_pkg.sv
rtl/btm_servo_pkg.sv
rtl/btm_regs_pkg.sv
rtl/btm_cycle_counter.sv
rtl/btm_dfe.sv
rtl/btm_droop.sv
rtl/btm_droop_csa.sv
rtl/btm_final_fir.sv
rtl/btm_fir_csa_tree.sv
rtl/btm_fir_input_buffer.sv
rtl/btm_fir_mac.sv
rtl/btm_framer.sv
rtl/btm_framer_fifo.sv
rtl/btm_halfband.sv
rtl/btm_hb_arbiter.sv
rtl/btm_hb_csa_tree.sv
rtl/btm_hb_datapath.sv
rtl/btm_hb_fifo.sv
rtl/btm_hb_filter.sv
rtl/btm_modif.sv
rtl/btm_modif_buffer.sv
rtl/btm_modif_capture.sv
rtl/btm_modif_clock.sv
rtl/btm_modif_detect.sv
rtl/btm_modif_pulse.sv
rtl/btm_modif_serial.sv
rtl/btm_pair_lms_mult.sv
rtl/btm_pair_lms.sv
rtl/btm_pair.sv
rtl/btm_pair_combiner_mix.sv
rtl/btm_pair_combiner.sv
rtl/btm_pair_fifo.sv
rtl/btm_pair_recip.sv
rtl/btm_pulse_frontend.sv
rtl/btm_pulse_tracker.sv
rtl/btm_ram_1r1w.sv
rtl/btm_ram_core.sv
rtl/btm_ram_sp.sv
rtl/btm_regs.sv
rtl/btm_regs_apb.sv
rtl/btm_regs_apply.sv
rtl/btm_regs_coef.sv
rtl/btm_regs_counter.sv
rtl/btm_regs_crc.sv
rtl/btm_regs_decode.sv
rtl/btm_regs_events.sv
rtl/btm_regs_group_delay.sv
rtl/btm_regs_chain.sv
rtl/btm_regs_servo.sv
rtl/btm_regs_shadow.sv
rtl/btm_regs_time.sv
rtl/btm_regs_ptp.sv
rtl/btm_reset_sync.sv
rtl/btm_sinc.sv
rtl/btm_sync.sv
rtl/btm_servo_alu.sv
rtl/btm_servo_divider.sv
rtl/btm_servo_inbox.sv
rtl/btm_servo_operands.sv
rtl/btm_servo_sequencer.sv
rtl/btm_servo.sv
rtl/btm_timebase.sv
rtl/btm_ctx_fifo.sv
rtl/btm_token_slew.sv
rtl/btm_token_datapath.sv
rtl/btm_token_gen.sv
rtl/btm_local_cfg.sv
rtl/btm_resampler_position.sv
rtl/btm_resampler_history.sv
rtl/btm_resampler_mac.sv
rtl/btm_resampler.sv
rtl/btm_test_sine_table.sv
rtl/btm_test_sine.sv
rtl/btm_test_signal.sv
rtl/btm_test_count.sv
rtl/btm_test.sv
rtl/btm_ptp_table.sv
rtl/btm_ptp_pending.sv
rtl/btm_ptp_clock.sv
rtl/btm_ptp_resolve.sv
rtl/btm_ptp_fifo.sv
rtl/btm_ptp_capture.sv
rtl/btm_ptp_divide.sv
rtl/btm_ptp_generator.sv
rtl/btm_ptp.sv
