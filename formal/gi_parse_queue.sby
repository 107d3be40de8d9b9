# Ingress queue at 2 beats, 2 records and 2 answers: every record leaves with its own frame's
# last beat, and the beats of a tracked frame leave in order and whole, or its loss is counted.
# Unbounded by abc pdr, with the cover traces.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL gi_pkg.sv gi_fifo.sv gi_ram_1r1w.sv gi_parse_queue.sv gi_parse_queue_formal_pkg.sv gi_parse_queue_props.sv gi_parse_queue_formal.sv --top gi_parse_queue_formal
prep -top gi_parse_queue_formal

[files]
../rtl/gi_pkg.sv
../rtl/common/gi_fifo.sv
../rtl/common/gi_ram_1r1w.sv
../rtl/gi_parse_queue.sv
gi_parse_queue_formal_pkg.sv
gi_parse_queue_props.sv
gi_parse_queue_formal.sv
