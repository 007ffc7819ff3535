rtl/pkg/tst_pkg.sv
rtl/ring/tst_ring_slot.sv
rtl/ring/tst_ring_take.sv
rtl/ring/tst_ring_stop.sv
dv/unit/ring_stop/tb_mem_stop.sv
dv/unit/ring_stop/ring_bench.sv
dv/unit/ring_stop/tb.sv
