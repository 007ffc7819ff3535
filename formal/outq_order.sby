[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS tst_pkg.sv tst_snoop_pkg.sv tst_ram_1r1w.sv tst_snoop_outq.sv outq_order.sv --top outq_order
prep -top outq_order

[files]
rtl/pkg/tst_pkg.sv
rtl/snoop/tst_snoop_pkg.sv
rtl/lib/tst_ram_1r1w.sv
rtl/snoop/tst_snoop_outq.sv
formal/outq_order.sv
