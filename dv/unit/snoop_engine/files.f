rtl/pkg/tst_pkg.sv
rtl/snoop/tst_snoop_pkg.sv
rtl/lib/tst_ram_1r1w.sv
rtl/snoop/tst_snoop_retbuf.sv
rtl/snoop/tst_snoop_open.sv
rtl/snoop/tst_snoop_pipe.sv
rtl/snoop/tst_snoop_outq.sv
rtl/snoop/tst_snoop_pool.sv
rtl/snoop/tst_snoop_engine.sv
dv/unit/snoop_engine/snoop_harness.sv
dv/unit/snoop_engine/tb.sv
