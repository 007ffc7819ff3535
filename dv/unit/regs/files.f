rtl/pkg/tst_pkg.sv
rtl/lib/tst_sync_reset.sv
rtl/top/tst_l2c_regs.sv
dv/unit/regs/tb.sv
