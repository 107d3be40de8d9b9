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
