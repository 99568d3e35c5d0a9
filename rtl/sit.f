rtl/sit_pkg.sv
rtl/common/sit_rst_sync.sv
rtl/common/sit_fifo.sv
rtl/common/sit_ram_sp.sv
rtl/common/sit_ram_1r1w.sv
rtl/sit_regs_sqrt.sv
rtl/sit_regs_div.sv
rtl/sit_regs_derive.sv
rtl/sit_regs.sv
rtl/sit_mon.sv
rtl/sit_ingress_chan.sv
rtl/sit_ingress.sv
rtl/sit_qrd_rsqrt_rom.sv
rtl/sit_qrd_row.sv
rtl/sit_qrd_sort.sv
rtl/sit_qrd.sv
rtl/sit_chmem.sv
rtl/sit_rot.sv
rtl/sit_sched_prepare.sv
rtl/sit_sched.sv
rtl/sit_tse_expand.sv
rtl/sit_tse_thresh.sv
rtl/sit_tse_store.sv
rtl/sit_tse_ctrl.sv
rtl/sit_tse.sv
rtl/sit_kbest_child.sv
rtl/sit_kbest_stage.sv
rtl/sit_kbest_fill.sv
rtl/sit_kbest_lane.sv
rtl/sit_kbest_leaf.sv
rtl/sit_kbest.sv
rtl/sit_llr.sv
rtl/sit_reorder.sv
rtl/sit_top.sv
