rtl/pkg/tst_pkg.sv
rtl/core/tst_core_tag_port.sv
rtl/core/tst_core_hit_pipe.sv
rtl/core/tst_core_rsp.sv
rtl/core/tst_core_wb.sv
rtl/core/tst_core_probe.sv
rtl/core/tst_core_port.sv
dv/unit/core_port/tb.sv
