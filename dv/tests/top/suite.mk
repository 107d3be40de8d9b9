SUITE_TOPLEVEL := gi_top_tb
SUITE_SOURCES  := rtl/gi.f dv/tb/gi_top_tb.sv formal/gi_rtc_props.sv formal/gi_rtc_bind.sv \
                  formal/gi_phc_props.sv formal/gi_phc_bind.sv \
                  formal/gi_parse_queue_props.sv formal/gi_parse_queue_bind.sv \
                  formal/gi_egress_props.sv formal/gi_patch_props.sv formal/gi_egress_bind.sv
SUITE_MODULES  := test_regs test_clock test_pair test_all_ports test_correction test_errors test_link \
                  test_overflow test_linerate test_reset test_residence_clock test_stress test_stress_peers test_corners \
                  test_egress_pause test_pdelay test_pdelay_faults test_pdelay_timing \
                  test_two_step test_two_step_corners test_short_pair \
                  test_servo_lock test_servo_lock_two_step test_servo_lock_slow \
                  test_servo_lock_two_step_fast test_servo test_servo_response test_rate_ratio \
                  test_header test_irq \
                  test_wire test_meet test_link_flap test_stale_handle test_pdelay_timeouts

# Coverage closure
SUITE_MODULES  += test_cover_frames

# Long modules run as several parts side by side
SUITE_SPLIT := test_wire.line_rate_all_ports \
  test_servo.outlier_run test_servo.clamp \
  test_pdelay_faults.missing_and_stray_responses test_pdelay_faults.phc_step_during_exchanges \
  test_irq.peer_delay_sources test_irq.servo_and_tracker_sources \
  test_two_step_corners.back_to_back_on_every_port test_two_step_corners.link_down_around_a_pair \
  test_two_step.follow_ups_behind_traffic test_two_step.duplicates_wrap_and_domains test_two_step.pending_256 \
  test_reset.reset_every_unit \
  test_regs.reset_values+read_write_fields test_regs.clear_against_increment+register_effects \
  test_corners.correction_field_positions+last_beat_fill+short_frames_back_to_back+tag_ages+subcycle_offset_limits \
  test_corners.largest_calibration+residence_sign_boundary+link_delay_on_peer_to_peer_sync+calibration_write_edges \
  test_corners.domain_table+peer_delay_actions+unknown_domain_follow_up+header_boundaries
