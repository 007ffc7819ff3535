rtl/pkg/tst_pkg.sv
rtl/lib/tst_ram_1p.sv
rtl/data/tst_data_bank.sv
rtl/data/tst_data_victim_buffer.sv
rtl/data/tst_data_array.sv
dv/unit/data_array/data_array_bench.sv
dv/unit/data_array/tb.sv
