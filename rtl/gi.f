rtl/gi_pkg.sv
rtl/gi_pdly_pkg.sv
rtl/gi_servo_pkg.sv
rtl/common/gi_crc32_data.sv
rtl/common/gi_crc32_fold.sv
rtl/common/gi_crc32_step.sv
rtl/common/gi_div.sv
rtl/common/gi_fifo.sv
rtl/common/gi_hdr_walk.sv
rtl/common/gi_ram_1p.sv
rtl/common/gi_ram_1r1w.sv
rtl/common/gi_rr_arb.sv
rtl/common/gi_rst_sync.sv
rtl/common/gi_sync.sv
rtl/gi_parse_align.sv
rtl/gi_parse_fields.sv
rtl/gi_parse_queue.sv
rtl/gi_parse_stamp.sv
rtl/gi_parse.sv
rtl/gi_egress_launch.sv
rtl/gi_egress_check.sv
rtl/gi_egress_follow.sv
rtl/gi_egress.sv
rtl/gi_patch.sv
rtl/gi_phc.sv
rtl/gi_rtc_mul.sv
rtl/gi_rtc.sv
rtl/gi_trk_free.sv
rtl/gi_trk_age.sv
rtl/gi_trk_egress.sv
rtl/gi_trk_lookup.sv
rtl/gi_trk.sv
rtl/gi_pdly_mul.sv
rtl/gi_pdly_gen.sv
rtl/gi_pdly_port.sv
rtl/gi_pdly_meas.sv
rtl/gi_pdly_engine.sv
rtl/gi_pdly.sv
rtl/gi_servo_intake.sv
rtl/gi_servo_mac.sv
rtl/gi_servo.sv
rtl/gi_regs_counters.sv
rtl/gi_regs_irq.sv
rtl/gi_regs_port.sv
rtl/gi_regs.sv
rtl/gi_top.sv
