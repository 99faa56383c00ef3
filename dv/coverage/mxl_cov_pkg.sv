// Harness events that the coverage benches count, one field per event.
package mxl_cov_pkg;

  typedef struct packed {
    logic txn_limit;
    logic rob_full;
    logic xbar_aged;
    logic same_set_interlock;
    logic replay_full;
    logic replay_each_reason__line_order;
    logic replay_each_reason__mshr;
    logic replay_each_reason__wbb;
    logic replay_each_reason__wpt;
    logic replay_each_reason__free_mshr;
    logic replay_each_reason__free_wbb;
    logic replay_each_reason__verdict;
    logic wpt_wait;
    logic mshr_full;
    logic wbb_full;
    logic wpt_full;
    logic wpt_b_in_flight;
    logic read_merge;
    logic write_merge;
    logic merge_closed;
    logic stash;
    logic write_through;
    logic wbb_read_hit;
    logic fill_error_merged;
    logic prefetch_drop_each__hit;
    logic prefetch_drop_each__threshold;
    logic prefetch_drop_each__quota;
    logic insert_each_policy__duel;
    logic insert_each_policy__normal;
    logic insert_each_policy__low;
    logic maint_each_scope__mshr_pending;
    logic ecc_each_case__single_bit;
    logic ecc_each_case__clean;
    logic ecc_each_case__dirty_read;
    logic ecc_each_case__dirty_partial_write;
    logic ecc_each_case__dirty_victim;
    logic ecc_each_case__poison_read;
    logic ecc_each_case__poison_full;
    logic err_spill;
    logic wr_drain_each_cause__watermark;
    logic wr_drain_each_cause__no_read;
    logic wr_drain_each_cause__age;
    logic wr_drain_each_cause__maintenance;
    logic excl_pass_fail__pass;
    logic excl_pass_fail__fail;
    logic excl_pass_fail__replaced;
    logic maint_each_scope__clean_line;
    logic maint_each_scope__invalidate_line;
    logic maint_each_scope__clean_invalidate_line;
    logic maint_each_scope__clean_partition;
    logic maint_each_scope__invalidate_partition;
    logic maint_each_scope__clean_invalidate_partition;
    logic maint_each_scope__clean_set_way;
    logic maint_each_scope__invalidate_set_way;
    logic maint_each_scope__clean_invalidate_set_way;
    logic maint_each_scope__clean_all;
    logic maint_each_scope__invalidate_all;
    logic maint_each_scope__clean_invalidate_all;
    logic maint_each_scope__way_disable;
    logic maint_each_scope__trim;
    logic pwr_down;  // level, counted as it rises and falls
  } cov_event_t;

endpackage
