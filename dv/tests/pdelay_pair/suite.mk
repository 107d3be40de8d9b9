SUITE_TOPLEVEL := gi_pair_tb
SUITE_SOURCES  := rtl/gi.f dv/tb/gi_pair_tb.sv
SUITE_MODULES  := test_pdelay_pair
SUITE_KNOWN    :=
