SUITE_TOPLEVEL := gi_rtc
SUITE_SOURCES  := rtl/gi.f formal/gi_rtc_props.sv formal/gi_rtc_bind.sv
SUITE_MODULES  := test_directed test_reset test_bias test_random_0 test_random_1 test_random_2 test_random_3
SUITE_KNOWN    :=
