# Rewriter, for any control words and results: every beat leaves exactly PatchLatency cycles
# after it came, with its framing, unbounded by k-induction. Frames that ask for no change
# leave untouched, bounded at 12 cycles, which carries frames of up to 6 beats through all
# six stages.

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 8
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DGI_FORMAL_FRAMING_ONLY gi_pkg.sv gi_fifo.sv gi_ram_1r1w.sv gi_crc32_data.sv gi_crc32_fold.sv gi_crc32_step.sv gi_patch.sv gi_patch_props.sv gi_patch_formal.sv --top gi_patch_formal
~prove: read_slang -DSYNTHESIS -DFORMAL gi_pkg.sv gi_fifo.sv gi_ram_1r1w.sv gi_crc32_data.sv gi_crc32_fold.sv gi_crc32_step.sv gi_patch.sv gi_patch_props.sv gi_patch_formal.sv --top gi_patch_formal
prep -top gi_patch_formal

[files]
../rtl/gi_pkg.sv
../rtl/common/gi_fifo.sv
../rtl/common/gi_ram_1r1w.sv
../rtl/common/gi_crc32_data.sv
../rtl/common/gi_crc32_fold.sv
../rtl/common/gi_crc32_step.sv
../rtl/gi_patch.sv
gi_patch_props.sv
gi_patch_formal.sv
