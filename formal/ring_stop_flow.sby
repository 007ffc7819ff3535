[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS tst_pkg.sv tst_ring_slot.sv tst_ring_take.sv tst_ring_stop.sv ring_stop_flow.sv --top ring_stop_flow
prep -top ring_stop_flow

[files]
rtl/pkg/tst_pkg.sv
rtl/ring/tst_ring_slot.sv
rtl/ring/tst_ring_take.sv
rtl/ring/tst_ring_stop.sv
formal/ring_stop_flow.sv
