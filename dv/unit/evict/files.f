rtl/pkg/tst_pkg.sv
rtl/evict/tst_evict.sv
dv/unit/evict/tb.sv
