// Tag pipeline of a slice, in two parts that are laid out as hard blocks of their own.
module mxl_slice_pipe #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned SliceIdx = 0,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type excl_verdict_t = mxl_pkg::excl_verdict_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type op_t = mxl_slice_pkg::op_t,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter type walk_pass_t = mxl_slice_pkg::walk_pass_t,
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned NumWbb = Cfg.NumWbb,
    localparam int unsigned NumWpt = Cfg.NumWpt,
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned WptIdxW = $clog2(Cfg.NumWpt),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW,
    localparam int unsigned MshrCountW = $clog2(Cfg.NumMshrs + 1),
    localparam int unsigned RoomW = $clog2(mxl_slice_pkg::OpQueueDepth + 1),
    localparam int unsigned GroupNum = mxl_slice_pkg::QueryGroups
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  cfg_bcast_t                                              cfg_i,
    output logic                                                    init_done_o,
    // NEW REQUESTS
    input  logic                                                    req_valid_i,
    input  line_req_t                                               req_i,
    output logic                                                    req_ready_o,
    input  logic                      [Cfg.NumPorts-1:0]            wdata_line_ready_i,
    input  logic                      [Cfg.NumPorts-1:0][SlotW-1:0] wdata_line_slot_i,
    output logic                      [Cfg.NumPorts-1:0]            wdata_line_take_o,
    input  logic                                                    excl_verdict_valid_i,
    input  excl_verdict_t                                           excl_verdict_i,
    // MSHR FILE
    output logic                                                    cam_valid_o,
    output logic                      [       LineW-1:0]            mshr_cam_line_o,
    input  logic                                                    mshr_cam_hit_i,
    input  logic                      [    MshrIdxW-1:0]            mshr_cam_idx_i,
    output logic                      [        SetW-1:0]            mshr_cam_set_o,
    input  logic                      [ Cfg.NumWays-1:0]            mshr_reserved_i,
    input  logic                      [    NumMshrs-1:0]            mshr_busy_i,
    input  logic                      [  MshrCountW-1:0]            mshr_busy_count_i,
    input  logic                                                    mshr_done_valid_i,
    input  logic                      [    MshrIdxW-1:0]            mshr_done_idx_i,
    output logic                                                    mshr_done_take_o,
    input  logic                      [       LineW-1:0]            mshr_done_line_i,
    output logic                                                    mshr_view_pass_o,
    output logic                      [    MshrIdxW-1:0]            mshr_view_pass_idx_o,
    input  mxl_slice_pkg::mshr_kind_e                               mshr_view_kind_i,
    input  logic                                                    mshr_view_closed_i,
    input  logic                                                    mshr_view_wmerged_i,
    input  logic                                                    mshr_view_targets_full_i,
    input  logic                                                    mshr_view_has_way_i,
    input  logic                      [        WayW-1:0]            mshr_view_way_i,
    input  logic                                                    mshr_view_fill_err_i,
    input  logic                                                    mshr_view_wtargets_full_i,
    output logic                                                    mshr_alloc_o,
    output logic                      [    MshrIdxW-1:0]            mshr_alloc_idx_o,
    output logic                      [       LineW-1:0]            mshr_alloc_line_o,
    output mxl_slice_pkg::mshr_kind_e                               mshr_alloc_kind_o,
    output logic                                                    mshr_alloc_has_way_o,
    output logic                      [        WayW-1:0]            mshr_alloc_way_o,
    output logic                                                    mshr_alloc_crit_o,
    output logic                                                    mshr_target_o,
    output logic                      [    MshrIdxW-1:0]            mshr_target_idx_o,
    output target_t                                                 mshr_target_read_o,
    output logic                                                    mshr_wmerge_o,
    output logic                      [    MshrIdxW-1:0]            mshr_wmerge_idx_o,
    output logic                      [             1:0]            mshr_wmerge_halves_o,
    output logic                                                    mshr_pass_o,
    output logic                      [    MshrIdxW-1:0]            mshr_pass_idx_o,
    output logic                                                    mshr_s3_match_o,
    output logic                      [    MshrIdxW-1:0]            mshr_s3_match_idx_o,
    output logic                      [    NumMshrs-1:0]            mshr_pin_o,
    input  logic                      [    NumMshrs-1:0]            mshr_free_i,
    // WRITE-BACK BUFFER AND WRITE-PENDING TABLE
    output logic                      [       LineW-1:0]            cam_line_o,
    input  logic                                                    wbb_cam_hit_i,
    input  logic                      [     WbbIdxW-1:0]            wbb_cam_idx_i,
    input  logic                      [      NumWbb-1:0]            wbb_busy_i,
    output logic                                                    wbb_alloc_o,
    output logic                      [     WbbIdxW-1:0]            wbb_alloc_idx_o,
    output logic                      [       LineW-1:0]            wbb_alloc_line_o,
    output logic                                                    wbb_book_o,
    output logic                      [     WbbIdxW-1:0]            wbb_book_idx_o,
    output logic                      [      NumWbb-1:0]            wbb_pin_o,
    input  logic                      [      NumWbb-1:0]            wbb_free_i,
    input  logic                                                    wpt_cam_hit_i,
    input  logic                      [     WptIdxW-1:0]            wpt_cam_idx_i,
    output logic                      [      NumWpt-1:0]            wpt_pin_o,
    input  logic                      [      NumWpt-1:0]            wpt_free_i,
    // DATA-STORE BOOKING
    output logic                                                    op_valid_o,
    output op_t                                                     op_o,
    input  logic                      [       RoomW-1:0]            op_room_i,
    input  logic                      [    GroupNum-1:0]            query_hit_i,
    input  logic                      [    GroupNum-1:0]            query_all_i,
    input  logic                                                    ecc_retry_i,
    input  line_req_t                                               ecc_retry_req_i,
    input  logic                      [        WayW-1:0]            ecc_retry_way_i,
    input  logic                      [       SlotW-1:0]            ecc_retry_wslot_i,
    input  logic                                                    ecc_retry_scrub_i,
    output logic                      [             2:0]            ecc_room_o,
    // POISON TABLE
    input  logic                                                    poison_ins_i,
    input  logic                      [       LineW-1:0]            poison_ins_line_i,
    input  logic                                                    poison_ins_half_i,
    output logic                                                    poison_err_valid_o,
    output err_t                                                    poison_err_o,
    // MAINTENANCE
    input  logic                                                    walk_valid_i,
    input  walk_pass_t                                              walk_pass_i,
    output logic                                                    walk_take_o,
    output logic                                                    walk_result_o,
    output logic                                                    walk_again_o,
    // EVENTS AND ERRORS
    output event_t                                                  event_o,
    output logic                                                    err_valid_o,
    output err_t                                                    err_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  // INTAKE TO BACK END
  logic                                    s1_valid;
  logic                                    s1_older;
  stage_t                                  s1_older_stage;
  stage_t                                  s1_young_stage;
  line_addr_t                              s1_line;
  src_e                                    s1_src;
  tag_row_t                                tag_row;
  logic       [Cfg.NumWays-1:0]            tag_parity_err;
  nru_row_t                                nru_row;
  logic                                    verdict_valid;
  logic                                    verdict_pass;
  logic                                    at_quota;
  logic                                    quota_over;
  walk_pass_t                              walk_pass;
  line_addr_t                              cam_line;

  // BACK END TO INTAKE
  part_t                                   s2_part;
  part_t                                   s3_part;
  stage_t                                  s4;
  logic                                    tag_write_slot;
  logic                                    walk_s5;
  set_t                                    walk_s5_set;
  logic                                    tag_wr;
  set_t                                    tag_wr_set;
  tag_row_t                                tag_wr_row;
  logic                                    nru_wr;
  nru_row_t                                nru_wr_row;
  logic                                    rq_insert;
  logic                                    rq_requeue;
  wait_t                                   rq_wait;
  logic                                    rq_retire;
  logic                                    ecc_keep;
  logic                                    poison_clr;
  logic       [            1:0]            poison_clr_halves;
  logic                                    scrub_found;
  way_t                                    scrub_found_way;
  logic                                    verdict_consume;
  logic                                    quota_add;
  logic       [Cfg.NumWays-1:0]            quota_remove;
  logic       [Cfg.NumWays-1:0][PartW-1:0] quota_remove_part;
  logic       [Cfg.NumWays-1:0]            quota_row_valid;
  logic       [Cfg.NumWays-1:0]            quota_bad;

  assign mshr_cam_line_o = cam_line;
  assign cam_line_o      = cam_line;

  // INTAKE
  mxl_slice_intake #(
      .Cfg           (Cfg),
      .line_req_t    (line_req_t),
      .excl_verdict_t(excl_verdict_t),
      .cfg_bcast_t   (cfg_bcast_t),
      .err_t         (err_t),
      .sreq_t        (sreq_t),
      .stage_t       (stage_t),
      .wait_t        (wait_t),
      .walk_pass_t   (walk_pass_t)
  ) u_intake (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .init_done_o         (init_done_o),
      .req_valid_i         (req_valid_i),
      .req_i               (req_i),
      .req_ready_o         (req_ready_o),
      .wdata_line_ready_i  (wdata_line_ready_i),
      .wdata_line_slot_i   (wdata_line_slot_i),
      .wdata_line_take_o   (wdata_line_take_o),
      .excl_verdict_valid_i(excl_verdict_valid_i),
      .excl_verdict_i      (excl_verdict_i),
      .cam_valid_o         (cam_valid_o),
      .cam_line_o          (cam_line),
      .cam_set_o           (mshr_cam_set_o),
      .mshr_done_valid_i   (mshr_done_valid_i),
      .mshr_done_idx_i     (mshr_done_idx_i),
      .mshr_done_line_i    (mshr_done_line_i),
      .mshr_done_take_o    (mshr_done_take_o),
      .mshr_free_i         (mshr_free_i),
      .wbb_free_i          (wbb_free_i),
      .wpt_free_i          (wpt_free_i),
      .mshr_busy_i         (mshr_busy_i),
      .wbb_busy_i          (wbb_busy_i),
      .op_room_i           (op_room_i),
      .op_booked_i         (op_valid_o),
      .query_hit_i         (query_hit_i),
      .query_all_i         (query_all_i),
      .ecc_retry_i         (ecc_retry_i),
      .ecc_retry_req_i     (ecc_retry_req_i),
      .ecc_retry_way_i     (ecc_retry_way_i),
      .ecc_retry_wslot_i   (ecc_retry_wslot_i),
      .ecc_retry_scrub_i   (ecc_retry_scrub_i),
      .ecc_room_o          (ecc_room_o),
      .poison_ins_i        (poison_ins_i),
      .poison_ins_line_i   (poison_ins_line_i),
      .poison_ins_half_i   (poison_ins_half_i),
      .poison_err_valid_o  (poison_err_valid_o),
      .poison_err_o        (poison_err_o),
      .walk_valid_i        (walk_valid_i),
      .walk_pass_i         (walk_pass_i),
      .walk_take_o         (walk_take_o),
      .walk_pass_o         (walk_pass),
      .s1_valid_o          (s1_valid),
      .s1_older_o          (s1_older),
      .s1_older_stage_o    (s1_older_stage),
      .s1_young_stage_o    (s1_young_stage),
      .s1_line_o           (s1_line),
      .s1_src_o            (s1_src),
      .tag_row_o           (tag_row),
      .tag_parity_err_o    (tag_parity_err),
      .nru_row_o           (nru_row),
      .verdict_valid_o     (verdict_valid),
      .verdict_pass_o      (verdict_pass),
      .at_quota_o          (at_quota),
      .quota_over_o        (quota_over),
      .s2_part_i           (s2_part),
      .s3_part_i           (s3_part),
      .s4_i                (s4),
      .tag_write_slot_i    (tag_write_slot),
      .walk_s5_i           (walk_s5),
      .walk_s5_set_i       (walk_s5_set),
      .tag_wr_i            (tag_wr),
      .tag_wr_set_i        (tag_wr_set),
      .tag_wr_row_i        (tag_wr_row),
      .nru_wr_i            (nru_wr),
      .nru_wr_row_i        (nru_wr_row),
      .rq_insert_i         (rq_insert),
      .rq_requeue_i        (rq_requeue),
      .rq_wait_i           (rq_wait),
      .rq_retire_i         (rq_retire),
      .ecc_keep_i          (ecc_keep),
      .poison_clr_i        (poison_clr),
      .poison_clr_halves_i (poison_clr_halves),
      .scrub_found_i       (scrub_found),
      .scrub_found_way_i   (scrub_found_way),
      .verdict_consume_i   (verdict_consume),
      .quota_add_i         (quota_add),
      .quota_remove_i      (quota_remove),
      .quota_remove_part_i (quota_remove_part),
      .quota_row_valid_i   (quota_row_valid),
      .quota_bad_i         (quota_bad)
  );

  // BACK END
  mxl_slice_back #(
      .Cfg        (Cfg),
      .SliceIdx   (SliceIdx),
      .cfg_bcast_t(cfg_bcast_t),
      .event_t    (event_t),
      .err_t      (err_t),
      .stage_t    (stage_t),
      .lookup_t   (lookup_t),
      .op_t       (op_t),
      .target_t   (target_t),
      .wait_t     (wait_t),
      .walk_pass_t(walk_pass_t)
  ) u_back (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cfg_i                    (cfg_i),
      .s1_valid_i               (s1_valid),
      .s1_older_i               (s1_older),
      .s1_older_stage_i         (s1_older_stage),
      .s1_young_stage_i         (s1_young_stage),
      .s1_line_i                (s1_line),
      .s1_src_i                 (s1_src),
      .tag_row_i                (tag_row),
      .tag_parity_err_i         (tag_parity_err),
      .nru_row_i                (nru_row),
      .verdict_valid_i          (verdict_valid),
      .verdict_pass_i           (verdict_pass),
      .at_quota_i               (at_quota),
      .quota_over_i             (quota_over),
      .walk_pass_i              (walk_pass),
      .s2_part_o                (s2_part),
      .s3_part_o                (s3_part),
      .s4_o                     (s4),
      .tag_write_slot_o         (tag_write_slot),
      .walk_s5_o                (walk_s5),
      .walk_s5_set_o            (walk_s5_set),
      .tag_wr_o                 (tag_wr),
      .tag_wr_set_o             (tag_wr_set),
      .tag_wr_row_o             (tag_wr_row),
      .nru_wr_o                 (nru_wr),
      .nru_wr_row_o             (nru_wr_row),
      .rq_insert_o              (rq_insert),
      .rq_requeue_o             (rq_requeue),
      .rq_wait_o                (rq_wait),
      .rq_retire_o              (rq_retire),
      .ecc_keep_o               (ecc_keep),
      .poison_clr_o             (poison_clr),
      .poison_clr_halves_o      (poison_clr_halves),
      .scrub_found_o            (scrub_found),
      .scrub_found_way_o        (scrub_found_way),
      .verdict_consume_o        (verdict_consume),
      .quota_add_o              (quota_add),
      .quota_remove_o           (quota_remove),
      .quota_remove_part_o      (quota_remove_part),
      .quota_row_valid_o        (quota_row_valid),
      .quota_bad_o              (quota_bad),
      .mshr_cam_hit_i           (mshr_cam_hit_i),
      .mshr_cam_idx_i           (mshr_cam_idx_i),
      .mshr_reserved_i          (mshr_reserved_i),
      .mshr_busy_i              (mshr_busy_i),
      .mshr_busy_count_i        (mshr_busy_count_i),
      .mshr_view_pass_o         (mshr_view_pass_o),
      .mshr_view_pass_idx_o     (mshr_view_pass_idx_o),
      .mshr_view_kind_i         (mshr_view_kind_i),
      .mshr_view_closed_i       (mshr_view_closed_i),
      .mshr_view_wmerged_i      (mshr_view_wmerged_i),
      .mshr_view_targets_full_i (mshr_view_targets_full_i),
      .mshr_view_has_way_i      (mshr_view_has_way_i),
      .mshr_view_way_i          (mshr_view_way_i),
      .mshr_view_fill_err_i     (mshr_view_fill_err_i),
      .mshr_view_wtargets_full_i(mshr_view_wtargets_full_i),
      .mshr_alloc_o             (mshr_alloc_o),
      .mshr_alloc_idx_o         (mshr_alloc_idx_o),
      .mshr_alloc_line_o        (mshr_alloc_line_o),
      .mshr_alloc_kind_o        (mshr_alloc_kind_o),
      .mshr_alloc_has_way_o     (mshr_alloc_has_way_o),
      .mshr_alloc_way_o         (mshr_alloc_way_o),
      .mshr_alloc_crit_o        (mshr_alloc_crit_o),
      .mshr_target_o            (mshr_target_o),
      .mshr_target_idx_o        (mshr_target_idx_o),
      .mshr_target_read_o       (mshr_target_read_o),
      .mshr_wmerge_o            (mshr_wmerge_o),
      .mshr_wmerge_idx_o        (mshr_wmerge_idx_o),
      .mshr_wmerge_halves_o     (mshr_wmerge_halves_o),
      .mshr_pass_o              (mshr_pass_o),
      .mshr_pass_idx_o          (mshr_pass_idx_o),
      .mshr_s3_match_o          (mshr_s3_match_o),
      .mshr_s3_match_idx_o      (mshr_s3_match_idx_o),
      .mshr_pin_o               (mshr_pin_o),
      .wbb_cam_hit_i            (wbb_cam_hit_i),
      .wbb_cam_idx_i            (wbb_cam_idx_i),
      .wbb_busy_i               (wbb_busy_i),
      .wbb_alloc_o              (wbb_alloc_o),
      .wbb_alloc_idx_o          (wbb_alloc_idx_o),
      .wbb_alloc_line_o         (wbb_alloc_line_o),
      .wbb_book_o               (wbb_book_o),
      .wbb_book_idx_o           (wbb_book_idx_o),
      .wbb_pin_o                (wbb_pin_o),
      .wpt_cam_hit_i            (wpt_cam_hit_i),
      .wpt_cam_idx_i            (wpt_cam_idx_i),
      .wpt_pin_o                (wpt_pin_o),
      .op_valid_o               (op_valid_o),
      .op_o                     (op_o),
      .walk_result_o            (walk_result_o),
      .walk_again_o             (walk_again_o),
      .event_o                  (event_o),
      .err_valid_o              (err_valid_o),
      .err_o                    (err_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_op_room :
  assert property (op_valid_o |-> op_room_i != '0);
`endif

endmodule
