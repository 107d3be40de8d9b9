SUITE_TOPLEVEL := gi_top_tb
SUITE_SOURCES  := rtl/gi.f dv/tb/gi_top_tb.sv
SUITE_MODULES  := test_regs test_clock test_pair test_all_ports test_correction test_errors test_link \
                  test_overflow test_linerate test_reset test_residence_clock test_stress test_corners
SUITE_KNOWN    :=
