# Proof of the tracker's no-loss and no-duplication properties at 4 entries, 2 ports and a 2-bit
# hash, by k-induction over the lemmas of the harness, and reachability of its corner cases

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL gi_pkg.sv gi_fifo.sv gi_ram_1p.sv gi_ram_1r1w.sv gi_rr_arb.sv gi_trk_free.sv gi_trk_age.sv gi_trk_egress.sv gi_trk_lookup.sv gi_trk.sv gi_trk_formal_pkg.sv gi_trk_formal.sv --top gi_trk_formal
prep -top gi_trk_formal

[files]
../rtl/gi_pkg.sv
../rtl/common/gi_fifo.sv
../rtl/common/gi_ram_1p.sv
../rtl/common/gi_ram_1r1w.sv
../rtl/common/gi_rr_arb.sv
../rtl/gi_trk_free.sv
../rtl/gi_trk_age.sv
../rtl/gi_trk_egress.sv
../rtl/gi_trk_lookup.sv
../rtl/gi_trk.sv
gi_trk_formal_pkg.sv
gi_trk_formal.sv
