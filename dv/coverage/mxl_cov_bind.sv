// Cover points of the test plan, bound into the design from the testbench side.

// The formatter would break the long event patterns into one token a line.
// verilog_format: off

// DATA FILE
// A bind whose target is not in the build is ignored, so every bench shares this file
bind mxl_tb mxl_cov_dump u_cov_dump ();
bind mxl_slice_tb mxl_cov_dump u_cov_dump ();

// INGRESS
bind mxl_ingress mxl_cov_burst u_cov_burst_read (
    .clk_i  (clk_i),
    .fire_i (ar_fire),
    .burst_i(axi_req_i.ar.burst),
    .len_i  (axi_req_i.ar.len),
    .size_i (axi_req_i.ar.size)
);
bind mxl_ingress mxl_cov_burst u_cov_burst_write (
    .clk_i  (clk_i),
    .fire_i (aw_fire),
    .burst_i(axi_req_i.aw.burst),
    .len_i  (axi_req_i.aw.len),
    .size_i (axi_req_i.aw.size)
);
bind mxl_ingress mxl_cov_wrap #(
    .LineW(LineWidth)
) u_cov_wrap (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .grant_i(rd_grant),
    .first_i(!rd_started_q),
    .wrap_i (ar_head.burst == mxl_pkg::BurstWrap),
    .line_i (rd_line)
);
bind mxl_ingress mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        txn_limit: txn_count_q == MaxTxns,
        default: 1'b0
    })
);
bind mxl_rob mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        rob_full: !slot_free_o,
        default: 1'b0
    })
);

// CROSSBAR
// Only the crossbar's arbiters have an age wider than four bits
bind mxl_rr_arb mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        xbar_aged: AgeWidth > 4 && ack_i && (grant_o & aged_q) != '0,
        default: 1'b0
    })
);

// SLICE PIPELINE
bind mxl_slice_source mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        same_set_interlock: head_valid_i && s0_open && !older_ok && fresh_room && set_busy(ecc_query_set_o[1]),
        replay_full: head_valid_i && s0_open && !older_ok && !fresh_room,
        default: 1'b0
    })
);
bind mxl_replay_queue mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        replay_each_reason__line_order: ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitNone,
        replay_each_reason__mshr: ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitMshr,
        replay_each_reason__wbb: ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitWbb,
        replay_each_reason__wpt: ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitWpt,
        replay_each_reason__free_mshr: ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitFreeMshr,
        replay_each_reason__free_wbb: ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitFreeWbb,
        replay_each_reason__verdict: ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitVerdict,
        wpt_wait: ins_valid_i && ins_wait_i.kind == mxl_slice_pkg::WaitWpt,
        default: 1'b0
    })
);

// TABLES FULL
bind mxl_mshr_file mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        mshr_full: 32'(busy_count_o) == NumMshrs,
        default: 1'b0
    })
);
bind mxl_wbb mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        wbb_full: &busy_o,
        default: 1'b0
    })
);
bind mxl_wpt mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        wpt_full: !have_free_o,
        wpt_b_in_flight: b_i && pin_i[b_idx_i],
        default: 1'b0
    })
);

// S3 DECISIONS AND WALK
// The decision logic has no clock, so its points sit in the pipeline and read
// the decision through its outputs.
bind mxl_slice_back mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        read_merge: u_decide.valid_i && u_decide.mshr_target_o && u_decide.stage_i.mshr_hit,
        write_merge: u_decide.valid_i && u_decide.mshr_wmerge_o && !u_decide.mshr_alloc_o,
        merge_closed: u_decide.valid_i && u_decide.rq_wait_o.kind == mxl_slice_pkg::WaitMshr && u_decide.mshr_closed_i,
        stash: u_decide.valid_i && u_decide.alloc_way && !u_decide.mshr_alloc_o,
        write_through: u_decide.valid_i && u_decide.mshr_alloc_o && u_decide.mshr_kind_o == mxl_slice_pkg::MshrWriteThru,
        wbb_read_hit: u_decide.valid_i && u_decide.wbb_book_o,
        fill_error_merged: u_decide.valid_i && u_decide.stage_i.src == mxl_slice_pkg::SrcDone && u_decide.mshr_fill_err_i && u_decide.mshr_wmerged_i,
        prefetch_drop_each__hit: u_decide.valid_i && u_decide.plan_q.pf && !u_decide.mshr_alloc_o && (u_decide.hit || u_decide.stage_i.mshr_hit || u_decide.stage_i.wbb_hit),
        prefetch_drop_each__threshold: u_decide.valid_i && u_decide.plan_q.pf && !u_decide.mshr_alloc_o && u_decide.look_i.over_threshold,
        prefetch_drop_each__quota: u_decide.valid_i && u_decide.plan_q.pf && !u_decide.mshr_alloc_o && u_decide.look_i.at_quota,
        insert_each_policy__duel: u_decide.valid_i && u_decide.mshr_alloc_o && u_decide.alloc_way && cfg_i.part[u_decide.req.part].insert == mxl_pkg::InsertDuel,
        insert_each_policy__normal: u_decide.valid_i && u_decide.mshr_alloc_o && u_decide.alloc_way && cfg_i.part[u_decide.req.part].insert == mxl_pkg::InsertNormal,
        insert_each_policy__low: u_decide.valid_i && u_decide.mshr_alloc_o && u_decide.alloc_way && cfg_i.part[u_decide.req.part].insert == mxl_pkg::InsertLow,
        maint_each_scope__mshr_pending: u_walk_decide.valid_i && ((u_walk_decide.pass_i.line_op && u_walk_decide.stage_i.mshr_hit) || (u_walk_decide.scope & u_walk_decide.stage_i.reserved) != '0),
        default: 1'b0
    })
);

// DATA QUEUE
bind mxl_data_queue mxl_cov_victim #(
    .op_t (op_t),
    .Depth(QueueDepth)
) u_cov_victim (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .book_i   (op_valid_i),
    .booking_i(op_i),
    .valid_i  (queue_valid_q),
    .queue_i  (queue_q)
);

// DATA ECC
// The row of a whole-half write over a dirty uncorrectable half has no event,
// because the slice never reads that half.
bind mxl_data_check mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        ecc_each_case__single_bit: d2_valid_i && !d2_killed_i && err_valid_o && err_o.kind == mxl_pkg::ErrEccCorrected,
        ecc_each_case__clean: clean_retry,
        ecc_each_case__dirty_read: d2_valid_i && !d2_killed_i && uncorr && d2_i.op.dirty && d2_i.kind == mxl_slice_pkg::MicroDsRead,
        ecc_each_case__dirty_partial_write: d2_valid_i && !d2_killed_i && uncorr && d2_i.op.dirty && d2_i.kind == mxl_slice_pkg::MicroDsRmw,
        ecc_each_case__dirty_victim: d2_valid_i && !d2_killed_i && uncorr && d2_i.kind == mxl_slice_pkg::MicroVictim,
        ecc_each_case__poison_read: err_valid_o && err_o.kind == mxl_pkg::ErrPoisonRead,
        default: 1'b0
    })
);
bind mxl_poison mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        ecc_each_case__poison_full: ins_valid_i && ins_full_o,
        default: 1'b0
    })
);
bind mxl_slice_err_log mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        err_spill: source_spill != '0,
        default: 1'b0
    })
);

// MEMORY PORT WRITES
bind mxl_mem_write mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        wr_drain_each_cause__watermark: wr_accept && watermark && read_waiting_i,
        wr_drain_each_cause__no_read: wr_accept && !read_waiting_i,
        wr_drain_each_cause__age: wr_accept && (wr_grant & wr_aged_q) != '0,
        wr_drain_each_cause__maintenance: wr_accept && drain_q,
        default: 1'b0
    })
);

// EXCLUSIVE MONITOR
bind mxl_excl_monitor mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        excl_pass_fail__pass: pass != '0,
        excl_pass_fail__fail: (excl_write & ~pass) != '0,
        excl_pass_fail__replaced: slot_evict != '0,
        default: 1'b0
    })
);

// MAINTENANCE
bind mxl_maint mxl_cov_events u_cov_events (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .event_i('{
        maint_each_scope__clean_line: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintClean && req_i.scope == mxl_pkg::ScopeLine,
        maint_each_scope__invalidate_line: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintInvalidate && req_i.scope == mxl_pkg::ScopeLine,
        maint_each_scope__clean_invalidate_line: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintCleanInvalidate && req_i.scope == mxl_pkg::ScopeLine,
        maint_each_scope__clean_partition: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintClean && req_i.scope == mxl_pkg::ScopePartition,
        maint_each_scope__invalidate_partition: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintInvalidate && req_i.scope == mxl_pkg::ScopePartition,
        maint_each_scope__clean_invalidate_partition: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintCleanInvalidate && req_i.scope == mxl_pkg::ScopePartition,
        maint_each_scope__clean_set_way: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintClean && req_i.scope == mxl_pkg::ScopeSetWay,
        maint_each_scope__invalidate_set_way: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintInvalidate && req_i.scope == mxl_pkg::ScopeSetWay,
        maint_each_scope__clean_invalidate_set_way: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintCleanInvalidate && req_i.scope == mxl_pkg::ScopeSetWay,
        maint_each_scope__clean_all: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintClean && req_i.scope == mxl_pkg::ScopeAll,
        maint_each_scope__invalidate_all: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintInvalidate && req_i.scope == mxl_pkg::ScopeAll,
        maint_each_scope__clean_invalidate_all: req_valid_i && req_ready_o && req_i.op == mxl_pkg::MaintCleanInvalidate && req_i.scope == mxl_pkg::ScopeAll,
        maint_each_scope__way_disable: req_valid_i && req_ready_o && req_i.scope == mxl_pkg::ScopeWayDisable,
        maint_each_scope__trim: req_valid_i && req_ready_o && req_i.scope == mxl_pkg::ScopeTrim,
        pwr_down: pwr_down_o != '0,
        default: 1'b0
    })
);
// verilog_format: on
