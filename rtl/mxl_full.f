+incdir+rtl/pkg
+incdir+rtl/common
rtl/pkg/mxl_pkg.sv
rtl/common/mxl_ram_pkg.sv
rtl/common/mxl_secded_pkg.sv
rtl/ctrl/mxl_ctrl_pkg.sv
rtl/common/mxl_fifo.sv
rtl/common/mxl_ram_1r1w.sv
rtl/common/mxl_ram_1r1w_macro.sv
rtl/common/mxl_ram_1r1w_tiles.sv
rtl/common/mxl_ram_array.sv
rtl/common/mxl_ram_sp.sv
rtl/common/mxl_ram_sp_macro.sv
rtl/common/mxl_ram_sp_tiles.sv
rtl/common/mxl_rr_arb.sv
rtl/common/mxl_rst_sync.sv
rtl/common/mxl_secded_dec.sv
rtl/common/mxl_secded_enc.sv
rtl/common/mxl_skid.sv
rtl/common/mxl_sync_cell.sv
rtl/ingress/mxl_burst_split.sv
rtl/ingress/mxl_ingress_queue.sv
rtl/ingress/mxl_ingress_write.sv
rtl/ingress/mxl_ingress.sv
rtl/ingress/mxl_rob_write.sv
rtl/ingress/mxl_rob.sv
rtl/prefetch/mxl_prefetch.sv
rtl/slice/mxl_slice_pkg.sv
rtl/slice/mxl_data_check.sv
rtl/slice/mxl_data_cmd.sv
rtl/slice/mxl_data_hazard.sv
rtl/slice/mxl_data_queue.sv
rtl/slice/mxl_data_sched.sv
rtl/slice/mxl_data_store.sv
rtl/slice/mxl_duel.sv
rtl/slice/mxl_ecc_retry.sv
rtl/slice/mxl_mshr_done.sv
rtl/slice/mxl_mshr_file.sv
rtl/slice/mxl_mshr_merge_buf.sv
rtl/slice/mxl_mshr_fill.sv
rtl/slice/mxl_mshr_wlist.sv
rtl/slice/mxl_nru.sv
rtl/slice/mxl_poison.sv
rtl/slice/mxl_quota.sv
rtl/slice/mxl_replay_queue.sv
rtl/slice/mxl_rsp_queue.sv
rtl/slice/mxl_scrub.sv
rtl/slice/mxl_verdicts.sv
rtl/slice/mxl_slice.sv
rtl/slice/mxl_slice_data.sv
rtl/slice/mxl_slice_decide.sv
rtl/slice/mxl_slice_err_log.sv
rtl/slice/mxl_slice_events.sv
rtl/slice/mxl_slice_lookup.sv
rtl/slice/mxl_slice_mem.sv
rtl/slice/mxl_slice_miss.sv
rtl/slice/mxl_slice_back.sv
rtl/slice/mxl_slice_pipe.sv
rtl/slice/mxl_slice_source.sv
rtl/slice/mxl_slice_intake.sv
rtl/slice/mxl_slice_inq.sv
rtl/slice/mxl_slice_walk.sv
rtl/slice/mxl_slice_walk_decide.sv
rtl/slice/mxl_tag_array.sv
rtl/slice/mxl_victim_sel.sv
rtl/slice/mxl_wbb.sv
rtl/slice/mxl_wdata_buf.sv
rtl/slice/mxl_wpt.sv
rtl/excl/mxl_excl_monitor.sv
rtl/xbar/mxl_xbar.sv
rtl/mem/mxl_mem_write.sv
rtl/mem/mxl_mem_port.sv
rtl/ctrl/mxl_ctrl_counters.sv
rtl/ctrl/mxl_ctrl_errlog.sv
rtl/ctrl/mxl_ctrl_maint.sv
rtl/ctrl/mxl_ctrl_regs.sv
rtl/ctrl/mxl_ctrl.sv
rtl/maint/mxl_maint.sv
rtl/top/mxl_top.sv
