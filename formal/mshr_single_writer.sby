[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS tst_pkg.sv tst_mshr_merge.sv tst_mshr_entry.sv mshr_single_writer.sv --top mshr_single_writer
prep -top mshr_single_writer

[files]
rtl/pkg/tst_pkg.sv
rtl/mshr/tst_mshr_merge.sv
rtl/mshr/tst_mshr_entry.sv
formal/mshr_single_writer.sv
