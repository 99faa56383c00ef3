// MSHR checkers bound into every MSHR file and merged-write list of a testbench.
bind mxl_mshr_file mxl_mshr_checker #(
    .Cfg      (Cfg),
    .mem_rsp_t(mem_rsp_t),
    .target_t (target_t),
    .micro_t  (micro_t),
    .NumStore (NumStore)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_q(valid_q),
    .line_q(line_q),
    .has_way_q(has_way_q),
    .way_q(way_q),
    .free_o(free_o),
    .pin_i(pin_i),
    .mb_pending(mb_pending),
    .fetch_pending_o(fetch_pending_o),
    .wthru_pending_o(wthru_pending_o),
    .alloc_i(alloc_i),
    .alloc_idx_i(alloc_idx_i),
    .wmerge_i(wmerge_i),
    .wmerge_idx_i(wmerge_idx_i),
    .fetch_issued_i(fetch_issued_i),
    .wthru_issued_i(wthru_issued_i),
    .issued_idx_i(issued_idx_i),
    .mem_rsp_valid_i(mem_rsp_valid_i),
    .mem_rsp_i(mem_rsp_i),
    .wpending(wpending),
    .ack_pop(ack_pop),
    .cur_idx(cur_idx),
    .ack_target(ack_target),
    .fill_valid_o(fill_valid_o),
    .fill_micro_o(fill_micro_o),
    .fill_ready_i(fill_ready_i),
    .fill_may_start (u_fill.event_valid && (!u_fill.cur_valid_q || u_fill.cur_finish) &&
                     !u_fill.head_view_i.merge_pending),
    .fill_start(u_fill.start)
);

bind mxl_mshr_wlist mxl_mshr_wlist_checker #(
    .Cfg     (Cfg),
    .target_t(target_t),
    .NumStore(NumStore)
) u_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_i       (alloc_i),
    .alloc_idx_i   (alloc_idx_i),
    .merge_i       (merge_i),
    .merge_idx_i   (merge_idx_i),
    .merge_target_i(merge_target_i),
    .pop_i         (pop_i),
    .pending_o     (pending_o),
    .cur_idx_i     (cur_idx_i),
    .cur_last_o    (cur_last_o),
    .cur_target_o  (cur_target_o)
);
