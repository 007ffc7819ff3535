-f rtl/tst_l2c.f
+incdir+dv/tb
dv/top/full_ring/tst_tb_cfg_pkg.sv
dv/tb/tst_tb_pkg.sv
dv/tb/tst_tb_pass_stop.sv
dv/tb/tst_tb_mem_stop.sv
dv/tb/tst_tb_ring_monitor.sv
dv/tb/tst_tb_l1.sv
dv/tb/tst_tb_coherence.sv
dv/tb/tst_tb_ring.sv
dv/tb/tst_tb_test.sv
dv/tb/tb.sv
