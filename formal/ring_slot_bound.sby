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
read_slang -DSYNTHESIS tst_pkg.sv tst_ring_slot.sv ring_slot_bound.sv --top ring_slot_bound
prep -top ring_slot_bound

[files]
rtl/pkg/tst_pkg.sv
rtl/ring/tst_ring_slot.sv
formal/ring_slot_bound.sv
