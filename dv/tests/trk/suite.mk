SUITE_TOPLEVEL := gi_trk
SUITE_SOURCES  := rtl/gi.f
SUITE_MODULES  := test_directed test_aging test_reset test_random_0 test_random_1 test_random_2 test_random_3
SUITE_KNOWN    :=
