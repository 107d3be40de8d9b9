# Grant within ArbWaitMax cycles and each result at its port exactly RtcLatency cycles after
# its grant, for all 8 ports, unbounded by abc pdr, and the cover traces of both

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL gi_pkg.sv gi_rr_arb.sv gi_rtc_mul.sv gi_rtc.sv gi_rtc_props.sv gi_rtc_formal.sv --top gi_rtc_formal
prep -top gi_rtc_formal

[files]
../rtl/gi_pkg.sv
../rtl/common/gi_rr_arb.sv
../rtl/gi_rtc_mul.sv
../rtl/gi_rtc.sv
gi_rtc_props.sv
gi_rtc_formal.sv
