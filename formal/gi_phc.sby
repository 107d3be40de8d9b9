# Published time of the hardware clock at full size: nanoseconds below 10^9, and every cycle's
# time, seconds carry and epoch from the cycle before and the frequency word, slew and step in
# force, unbounded by k-induction at a depth past the lead distance

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 22
cover: mode cover
cover: depth 26

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL gi_pkg.sv gi_sync.sv gi_phc.sv gi_phc_props.sv gi_phc_formal.sv --top gi_phc_formal
prep -top gi_phc_formal

[files]
../rtl/gi_pkg.sv
../rtl/common/gi_sync.sv
../rtl/gi_phc.sv
gi_phc_props.sv
gi_phc_formal.sv
