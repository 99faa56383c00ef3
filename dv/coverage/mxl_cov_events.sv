// Cover properties of the harness events, named as in the test plan.
module mxl_cov_events (
    input logic                    clk_i,
    input logic                    rst_ni,
    input mxl_cov_pkg::cov_event_t event_i
);

  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  cp_txn_limit :
  cover property (event_i.txn_limit);
  cp_rob_full :
  cover property (event_i.rob_full);
  cp_xbar_aged :
  cover property (event_i.xbar_aged);
  cp_same_set_interlock :
  cover property (event_i.same_set_interlock);
  cp_replay_full :
  cover property (event_i.replay_full);
  cp_replay_each_reason__line_order :
  cover property (event_i.replay_each_reason__line_order);
  cp_replay_each_reason__mshr :
  cover property (event_i.replay_each_reason__mshr);
  cp_replay_each_reason__wbb :
  cover property (event_i.replay_each_reason__wbb);
  cp_replay_each_reason__wpt :
  cover property (event_i.replay_each_reason__wpt);
  cp_replay_each_reason__free_mshr :
  cover property (event_i.replay_each_reason__free_mshr);
  cp_replay_each_reason__free_wbb :
  cover property (event_i.replay_each_reason__free_wbb);
  cp_replay_each_reason__verdict :
  cover property (event_i.replay_each_reason__verdict);
  cp_wpt_wait :
  cover property (event_i.wpt_wait);
  cp_mshr_full :
  cover property (event_i.mshr_full);
  cp_wbb_full :
  cover property (event_i.wbb_full);
  cp_wpt_full :
  cover property (event_i.wpt_full);
  cp_wpt_b_in_flight :
  cover property (event_i.wpt_b_in_flight);
  cp_read_merge :
  cover property (event_i.read_merge);
  cp_write_merge :
  cover property (event_i.write_merge);
  cp_merge_closed :
  cover property (event_i.merge_closed);
  cp_stash :
  cover property (event_i.stash);
  cp_write_through :
  cover property (event_i.write_through);
  cp_wbb_read_hit :
  cover property (event_i.wbb_read_hit);
  cp_fill_error_merged :
  cover property (event_i.fill_error_merged);
  cp_prefetch_drop_each__hit :
  cover property (event_i.prefetch_drop_each__hit);
  cp_prefetch_drop_each__threshold :
  cover property (event_i.prefetch_drop_each__threshold);
  cp_prefetch_drop_each__quota :
  cover property (event_i.prefetch_drop_each__quota);
  cp_insert_each_policy__duel :
  cover property (event_i.insert_each_policy__duel);
  cp_insert_each_policy__normal :
  cover property (event_i.insert_each_policy__normal);
  cp_insert_each_policy__low :
  cover property (event_i.insert_each_policy__low);
  cp_maint_each_scope__mshr_pending :
  cover property (event_i.maint_each_scope__mshr_pending);
  cp_ecc_each_case__single_bit :
  cover property (event_i.ecc_each_case__single_bit);
  cp_ecc_each_case__clean :
  cover property (event_i.ecc_each_case__clean);
  cp_ecc_each_case__dirty_read :
  cover property (event_i.ecc_each_case__dirty_read);
  cp_ecc_each_case__dirty_partial_write :
  cover property (event_i.ecc_each_case__dirty_partial_write);
  cp_ecc_each_case__dirty_victim :
  cover property (event_i.ecc_each_case__dirty_victim);
  cp_ecc_each_case__poison_read :
  cover property (event_i.ecc_each_case__poison_read);
  cp_ecc_each_case__poison_full :
  cover property (event_i.ecc_each_case__poison_full);
  cp_err_spill :
  cover property (event_i.err_spill);
  cp_wr_drain_each_cause__watermark :
  cover property (event_i.wr_drain_each_cause__watermark);
  cp_wr_drain_each_cause__no_read :
  cover property (event_i.wr_drain_each_cause__no_read);
  cp_wr_drain_each_cause__age :
  cover property (event_i.wr_drain_each_cause__age);
  cp_wr_drain_each_cause__maintenance :
  cover property (event_i.wr_drain_each_cause__maintenance);
  cp_excl_pass_fail__pass :
  cover property (event_i.excl_pass_fail__pass);
  cp_excl_pass_fail__fail :
  cover property (event_i.excl_pass_fail__fail);
  cp_excl_pass_fail__replaced :
  cover property (event_i.excl_pass_fail__replaced);
  cp_maint_each_scope__clean_line :
  cover property (event_i.maint_each_scope__clean_line);
  cp_maint_each_scope__invalidate_line :
  cover property (event_i.maint_each_scope__invalidate_line);
  cp_maint_each_scope__clean_invalidate_line :
  cover property (event_i.maint_each_scope__clean_invalidate_line);
  cp_maint_each_scope__clean_partition :
  cover property (event_i.maint_each_scope__clean_partition);
  cp_maint_each_scope__invalidate_partition :
  cover property (event_i.maint_each_scope__invalidate_partition);
  cp_maint_each_scope__clean_invalidate_partition :
  cover property (event_i.maint_each_scope__clean_invalidate_partition);
  cp_maint_each_scope__clean_set_way :
  cover property (event_i.maint_each_scope__clean_set_way);
  cp_maint_each_scope__invalidate_set_way :
  cover property (event_i.maint_each_scope__invalidate_set_way);
  cp_maint_each_scope__clean_invalidate_set_way :
  cover property (event_i.maint_each_scope__clean_invalidate_set_way);
  cp_maint_each_scope__clean_all :
  cover property (event_i.maint_each_scope__clean_all);
  cp_maint_each_scope__invalidate_all :
  cover property (event_i.maint_each_scope__invalidate_all);
  cp_maint_each_scope__clean_invalidate_all :
  cover property (event_i.maint_each_scope__clean_invalidate_all);
  cp_maint_each_scope__way_disable :
  cover property (event_i.maint_each_scope__way_disable);
  cp_maint_each_scope__trim :
  cover property (event_i.maint_each_scope__trim);
  cp_pwr_down__rise :
  cover property ($rose(event_i.pwr_down));
  cp_pwr_down__fall :
  cover property ($fell(event_i.pwr_down));

endmodule
