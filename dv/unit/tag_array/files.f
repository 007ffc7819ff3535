rtl/pkg/tst_pkg.sv
rtl/lib/tst_ram_1p.sv
rtl/lib/tst_ram_1r1w.sv
rtl/tag/tst_tag_bank.sv
rtl/tag/tst_tag_array.sv
dv/unit/tag_array/tag_array_bench.sv
dv/unit/tag_array/tb.sv
