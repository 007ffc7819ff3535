[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS tst_pkg.sv tst_evict.sv evict_entries.sv --top evict_entries
prep -top evict_entries

[files]
rtl/pkg/tst_pkg.sv
rtl/evict/tst_evict.sv
formal/evict_entries.sv
