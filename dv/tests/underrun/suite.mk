SUITE_TOPLEVEL := gi_top_tb
SUITE_SOURCES  := dv/tests/underrun/underrun.f
SUITE_MODULES  := test_underrun test_underrun_irq
SUITE_KNOWN    :=
