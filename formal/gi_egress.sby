# One egress port with fabric frames that ask for no correction: beats only for granted slots,
# every granted slot of a started frame filled, and every beat in order, none lost or repeated.
# Bounded at 26 cycles, where the first beats have passed the 13 cycles from grant to rewriter.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 22

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL gi_pkg.sv gi_fifo.sv gi_ram_1r1w.sv gi_crc32_step.sv gi_hdr_walk.sv gi_egress_launch.sv gi_egress_check.sv gi_egress_follow.sv gi_egress.sv gi_egress_props.sv gi_egress_formal.sv --top gi_egress_formal
prep -top gi_egress_formal

[files]
../rtl/gi_pkg.sv
../rtl/common/gi_fifo.sv
../rtl/common/gi_ram_1r1w.sv
../rtl/common/gi_crc32_step.sv
../rtl/common/gi_hdr_walk.sv
../rtl/gi_egress_launch.sv
../rtl/gi_egress_check.sv
../rtl/gi_egress_follow.sv
../rtl/gi_egress.sv
gi_egress_props.sv
gi_egress_formal.sv
