rtl/pkg/tst_pkg.sv
rtl/mshr/tst_mshr_arbiter.sv
rtl/mshr/tst_mshr_merge.sv
rtl/mshr/tst_mshr_entry.sv
rtl/mshr/tst_mshr_l1.sv
rtl/mshr/tst_mshr_file.sv
+incdir+dv/unit/mshr_file
dv/unit/mshr_file/tst_mshr_file_env.sv
dv/unit/mshr_file/tb.sv
