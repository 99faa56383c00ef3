// Cover points of the test plan, bound into the design from the testbench side.

// DATA FILE
// A bind whose target is not in the build is ignored, so every bench shares this file
bind mxl_tb mxl_cov_dump u_cov_dump ();
bind mxl_slice_tb mxl_cov_dump u_cov_dump ();

// INGRESS
bind mxl_ingress mxl_cov_burst u_cp_burst_read (
    .clk_i  (clk_i),
    .fire_i (ar_fire),
    .burst_i(axi_req_i.ar.burst),
    .len_i  (axi_req_i.ar.len),
    .size_i (axi_req_i.ar.size)
);
bind mxl_ingress mxl_cov_burst u_cp_burst_write (
    .clk_i  (clk_i),
    .fire_i (aw_fire),
    .burst_i(axi_req_i.aw.burst),
    .len_i  (axi_req_i.aw.len),
    .size_i (axi_req_i.aw.size)
);
bind mxl_ingress mxl_cov_wrap #(
    .LineW(LineWidth)
) u_cp_wrap_two_pieces (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .grant_i(rd_grant),
    .first_i(!rd_started_q),
    .wrap_i (ar_head.burst == mxl_pkg::BurstWrap),
    .line_i (rd_line)
);
bind mxl_ingress mxl_cov_event u_cp_txn_limit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(txn_count_q == MaxTxns)
);
bind mxl_rob mxl_cov_event u_cp_rob_full (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(!slot_free_o)
);

// CROSSBAR
// Only the crossbar's arbiters have an age wider than four bits
bind mxl_rr_arb mxl_cov_event u_cp_xbar_aged (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(AgeWidth > 4 && ack_i && (grant_o & aged_q) != '0)
);

// SLICE PIPELINE
bind mxl_slice_source mxl_cov_event u_cp_same_set_interlock (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && s0_open && !older_ok && fresh_room && set_busy(query_set_o[1]))
);
bind mxl_slice_source mxl_cov_event u_cp_replay_full (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && s0_open && !older_ok && !fresh_room)
);
bind mxl_replay_queue mxl_cov_event u_cp_replay_each_reason__line_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitNone)
);
bind mxl_replay_queue mxl_cov_event u_cp_replay_each_reason__mshr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitMshr)
);
bind mxl_replay_queue mxl_cov_event u_cp_replay_each_reason__wbb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitWbb)
);
bind mxl_replay_queue mxl_cov_event u_cp_replay_each_reason__wpt (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitWpt)
);
bind mxl_replay_queue mxl_cov_event u_cp_replay_each_reason__free_mshr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitFreeMshr)
);
bind mxl_replay_queue mxl_cov_event u_cp_replay_each_reason__free_wbb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitFreeWbb)
);
bind mxl_replay_queue mxl_cov_event u_cp_replay_each_reason__verdict (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitVerdict)
);
bind mxl_replay_queue mxl_cov_event u_cp_wpt_wait (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitWpt)
);

// TABLES FULL
bind mxl_mshr_file mxl_cov_event u_cp_mshr_full (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(32'(busy_count_o) == NumMshrs)
);
bind mxl_wbb mxl_cov_event u_cp_wbb_full (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(&busy_o)
);
bind mxl_wpt mxl_cov_event u_cp_wpt_full (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(!have_free_o)
);

// S3 DECISIONS
// The decision logic has no clock, so its points sit in the pipeline and read
// the decision through its outputs.
bind mxl_slice_pipe mxl_cov_event u_cp_read_merge (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.mshr_target_o && u_decide.stage_i.mshr_hit)
);
bind mxl_slice_pipe mxl_cov_event u_cp_write_merge (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.mshr_wmerge_o && !u_decide.mshr_alloc_o)
);
bind mxl_slice_pipe mxl_cov_event u_cp_merge_closed (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.rq_wait_o.kind == mxl_slice_pkg::WaitMshr &&
             u_decide.mshr_closed_i)
);
bind mxl_slice_pipe mxl_cov_event u_cp_stash (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.alloc_way && !u_decide.mshr_alloc_o)
);
bind mxl_slice_pipe mxl_cov_event u_cp_write_through (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.mshr_alloc_o &&
             u_decide.mshr_kind_o == mxl_slice_pkg::MshrWriteThru)
);
bind mxl_slice_pipe mxl_cov_event u_cp_wbb_read_hit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.wbb_book_o)
);
bind mxl_slice_pipe mxl_cov_event u_cp_fill_error_merged (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.stage_i.src == mxl_slice_pkg::SrcDone &&
             u_decide.mshr_fill_err_i && u_decide.mshr_wmerged_i)
);
bind mxl_slice_pipe mxl_cov_event u_cp_prefetch_drop_each__hit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.is_pf && !u_decide.mshr_alloc_o &&
             (u_decide.hit || u_decide.stage_i.mshr_hit || u_decide.stage_i.wbb_hit))
);
bind mxl_slice_pipe mxl_cov_event u_cp_prefetch_drop_each__threshold (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.is_pf && !u_decide.mshr_alloc_o &&
             u_decide.look_i.over_threshold)
);
bind mxl_slice_pipe mxl_cov_event u_cp_prefetch_drop_each__quota (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.is_pf && !u_decide.mshr_alloc_o &&
             u_decide.look_i.at_quota)
);
bind mxl_slice_pipe mxl_cov_event u_cp_insert_each_policy__duel (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.mshr_alloc_o && u_decide.alloc_way &&
             u_decide.cfg_i.part[u_decide.req.part].insert == mxl_pkg::InsertDuel)
);
bind mxl_slice_pipe mxl_cov_event u_cp_insert_each_policy__normal (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.mshr_alloc_o && u_decide.alloc_way &&
             u_decide.cfg_i.part[u_decide.req.part].insert == mxl_pkg::InsertNormal)
);
bind mxl_slice_pipe mxl_cov_event u_cp_insert_each_policy__low (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_decide.valid_i && u_decide.mshr_alloc_o && u_decide.alloc_way &&
             u_decide.cfg_i.part[u_decide.req.part].insert == mxl_pkg::InsertLow)
);

// DATA ECC
// The row of a whole-half write over a dirty uncorrectable half has no event,
// because the slice never reads that half.
bind mxl_data_check mxl_cov_event u_cp_ecc_each_case__single_bit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(d2_valid_i && !d2_killed_i && err_valid_o && err_o.kind == mxl_pkg::ErrEccCorrected)
);
bind mxl_data_check mxl_cov_event u_cp_ecc_each_case__clean (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(clean_retry)
);
bind mxl_data_check mxl_cov_event u_cp_ecc_each_case__dirty_read (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(d2_valid_i && !d2_killed_i && uncorr && d2_i.op.dirty &&
             d2_i.kind == mxl_slice_pkg::MicroDsRead)
);
bind mxl_data_check mxl_cov_event u_cp_ecc_each_case__dirty_partial_write (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(d2_valid_i && !d2_killed_i && uncorr && d2_i.op.dirty &&
             d2_i.kind == mxl_slice_pkg::MicroDsRmw)
);
bind mxl_data_check mxl_cov_event u_cp_ecc_each_case__dirty_victim (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(d2_valid_i && !d2_killed_i && uncorr && d2_i.kind == mxl_slice_pkg::MicroVictim)
);
bind mxl_data_check mxl_cov_event u_cp_ecc_each_case__poison_read (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(err_valid_o && err_o.kind == mxl_pkg::ErrPoisonRead)
);
bind mxl_poison mxl_cov_event u_cp_ecc_each_case__poison_full (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(ins_valid_i && ins_full_o)
);
bind mxl_slice_err_log mxl_cov_event u_cp_err_spill (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(source_spill != '0)
);

// MEMORY PORT WRITES
bind mxl_mem_write mxl_cov_event u_cp_wr_drain_each_cause__watermark (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(wr_accept && watermark && read_waiting_i)
);
bind mxl_mem_write mxl_cov_event u_cp_wr_drain_each_cause__no_read (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(wr_accept && !read_waiting_i)
);
bind mxl_mem_write mxl_cov_event u_cp_wr_drain_each_cause__age (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(wr_accept && (wr_grant & wr_aged_q) != '0)
);
bind mxl_mem_write mxl_cov_event u_cp_wr_drain_each_cause__maintenance (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(wr_accept && drain_q)
);

// EXCLUSIVE MONITOR
bind mxl_excl_monitor mxl_cov_event u_cp_excl_pass_fail__pass (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(pass != '0)
);
bind mxl_excl_monitor mxl_cov_event u_cp_excl_pass_fail__fail (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i((excl_write & ~pass) != '0)
);
bind mxl_excl_monitor mxl_cov_event u_cp_excl_pass_fail__replaced (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(slot_evict != '0)
);

// MAINTENANCE
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__clean_line (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintClean &&
             req_i.scope == mxl_pkg::ScopeLine)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__invalidate_line (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintInvalidate &&
             req_i.scope == mxl_pkg::ScopeLine)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__clean_invalidate_line (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintCleanInvalidate &&
             req_i.scope == mxl_pkg::ScopeLine)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__clean_partition (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintClean &&
             req_i.scope == mxl_pkg::ScopePartition)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__invalidate_partition (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintInvalidate &&
             req_i.scope == mxl_pkg::ScopePartition)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__clean_invalidate_partition (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintCleanInvalidate &&
             req_i.scope == mxl_pkg::ScopePartition)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__clean_set_way (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintClean &&
             req_i.scope == mxl_pkg::ScopeSetWay)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__invalidate_set_way (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintInvalidate &&
             req_i.scope == mxl_pkg::ScopeSetWay)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__clean_invalidate_set_way (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintCleanInvalidate &&
             req_i.scope == mxl_pkg::ScopeSetWay)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__clean_all (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintClean &&
             req_i.scope == mxl_pkg::ScopeAll)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__invalidate_all (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintInvalidate &&
             req_i.scope == mxl_pkg::ScopeAll)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__clean_invalidate_all (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintCleanInvalidate &&
             req_i.scope == mxl_pkg::ScopeAll)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__way_disable (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.scope == mxl_pkg::ScopeWayDisable)
);
bind mxl_maint mxl_cov_event u_cp_maint_each_scope__trim (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(req_valid_i && req_ready_o && req_i.scope == mxl_pkg::ScopeTrim)
);
bind mxl_slice_pipe mxl_cov_event u_cp_maint_each_scope__mshr_pending (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i(u_walk_decide.valid_i && ((u_walk_decide.pass_i.line_op && u_walk_decide.stage_i.mshr_hit) ||
             (u_walk_decide.scope & u_walk_decide.stage_i.reserved) != '0))
);
bind mxl_maint mxl_cov_edge u_cp_pwr_down (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .level_i(pwr_down_o != '0)
);
