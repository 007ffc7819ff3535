rtl/pkg/tst_pkg.sv
rtl/snoop/tst_snoop_pkg.sv
rtl/lib/tst_ram_1p.sv
rtl/lib/tst_ram_1r1w.sv
rtl/lib/tst_sync_reset.sv
rtl/ring/tst_ring_slot.sv
rtl/ring/tst_ring_take.sv
rtl/ring/tst_ring_stop.sv
rtl/snoop/tst_snoop_open.sv
rtl/snoop/tst_snoop_outq.sv
rtl/snoop/tst_snoop_pipe.sv
rtl/snoop/tst_snoop_pool.sv
rtl/snoop/tst_snoop_retbuf.sv
rtl/snoop/tst_snoop_engine.sv
rtl/tag/tst_tag_bank.sv
rtl/tag/tst_tag_array.sv
rtl/data/tst_data_bank.sv
rtl/data/tst_data_victim_buffer.sv
rtl/data/tst_data_array.sv
rtl/mshr/tst_mshr_arbiter.sv
rtl/mshr/tst_mshr_merge.sv
rtl/mshr/tst_mshr_entry.sv
rtl/mshr/tst_mshr_l1.sv
rtl/mshr/tst_mshr_file.sv
rtl/core/tst_core_merge_limit.sv
rtl/core/tst_core_tag_port.sv
rtl/core/tst_core_hit_pipe.sv
rtl/core/tst_core_probe.sv
rtl/core/tst_core_rsp.sv
rtl/core/tst_core_wb.sv
rtl/core/tst_core_port.sv
rtl/evict/tst_evict.sv
rtl/top/tst_l2c_regs.sv
rtl/top/tst_l2c.sv
