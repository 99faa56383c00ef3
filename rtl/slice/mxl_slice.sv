// One slice of the cache: tag pipeline, data store, MSHRs, write-back buffer and memory side.
module mxl_slice #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned SliceIdx = 0,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type wdata_t = mxl_pkg::wdata_t,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type xbar_rsp_t = mxl_pkg::xbar_rsp_t,
    parameter type mem_req_t = mxl_pkg::mem_req_t,
    parameter type mem_wbeat_t = mxl_pkg::mem_wbeat_t,
    parameter type mem_rsp_t = mxl_pkg::mem_rsp_t,
    parameter type excl_verdict_t = mxl_pkg::excl_verdict_t,
    parameter type maint_cmd_t = mxl_pkg::maint_cmd_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t
) (
    input  logic                             clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_bcast_t                       cfg_i,
    output logic                             init_done_o,
    // REQUESTS AND WRITE DATA
    input  logic                             req_valid_i,
    input  line_req_t                        req_i,
    output logic                             req_ready_o,
    input  logic                             wdata_valid_i,
    input  wdata_t                           wdata_i,
    output logic                             wdata_ready_o,
    // RESPONSES
    output logic                             rsp_valid_o,
    output xbar_rsp_t                        rsp_o,
    input  logic          [Cfg.NumPorts-1:0] rsp_credit_i,
    // EXCLUSIVE VERDICTS
    input  logic                             excl_verdict_valid_i,
    input  excl_verdict_t                    excl_verdict_i,
    // MEMORY
    output logic                             mem_rd_req_valid_o,
    output mem_req_t                         mem_rd_req_o,
    input  logic                             mem_rd_req_ready_i,
    output logic                             mem_wr_req_valid_o,
    output mem_req_t                         mem_wr_req_o,
    input  logic                             mem_wr_req_ready_i,
    input  logic                             mem_wpull_i,
    output logic                             mem_wbeat_valid_o,
    output mem_wbeat_t                       mem_wbeat_o,
    input  logic                             mem_wbeat_ready_i,
    input  logic                             mem_rsp_valid_i,
    input  mem_rsp_t                         mem_rsp_i,
    // MAINTENANCE
    input  logic                             maint_valid_i,
    input  maint_cmd_t                       maint_i,
    output logic                             maint_ready_o,
    output logic                             maint_done_o,
    output logic                             maint_wb_err_o,
    output logic                             maint_drain_o,
    // EVENTS AND ERRORS
    output event_t                           event_o,
    output logic                             err_valid_o,
    output err_t                             err_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned NumWbb = Cfg.NumWbb;
  localparam int unsigned NumWpt = Cfg.NumWpt;
  localparam int unsigned SlotW = WslotW;
  localparam int unsigned RoomW = $clog2(OpQueueDepth + 1);

  // The slice's internal structs are sized by the package build.
  if (Cfg.NumSets != MxlCfg.NumSets || Cfg.NumWays != MxlCfg.NumWays ||
      Cfg.NumMshrs != MxlCfg.NumMshrs || Cfg.NumWbb != MxlCfg.NumWbb ||
      Cfg.NumWpt != MxlCfg.NumWpt || Cfg.ReplayDepth != MxlCfg.ReplayDepth ||
      Cfg.WdataPortLines != MxlCfg.WdataPortLines || Cfg.NumPorts != MxlCfg.NumPorts) begin : g_cfg_check
    $error("mxl_slice: Cfg must match the package build");
  end
  // A port's data can reach the slice ahead of every write request still
  // between the ingress and S0: the ingress's two-entry request queue and
  // output skid, the crossbar's request credits, and the slice's input queue
  // with its arrival register.
  if (Cfg.WdataPortLines < Cfg.XbarReqDepth + 4 + mxl_slice_pkg::InputDepth) begin : g_wdata_check
    $error("mxl_slice: too few write-data lines per port for the request credits");
  end
  if (WptW > MemIdxW) begin : g_idx_check
    $error("mxl_slice: write-pending index does not fit the memory index");
  end

  // WIRES
  logic       [Cfg.NumPorts-1:0]            line_ready;
  logic       [Cfg.NumPorts-1:0][SlotW-1:0] line_slot;
  logic       [Cfg.NumPorts-1:0]            line_take;

  logic                                     cam_valid;
  line_addr_t                               mshr_cam_line;
  logic                                     mshr_cam_hit;
  logic       [       MshrW-1:0]            mshr_cam_idx;
  set_t                                     mshr_cam_set;
  logic       [ Cfg.NumWays-1:0]            mshr_reserved;
  logic       [    NumMshrs-1:0]            mshr_busy;
  logic       [    MshrCntW-1:0]            mshr_busy_count;
  logic                                     done_valid;
  logic       [       MshrW-1:0]            done_idx;
  logic                                     done_take;
  line_addr_t                               done_line;
  logic                                     view_pass;
  logic       [       MshrW-1:0]            view_pass_idx;
  mshr_kind_e                               view_kind;
  logic                                     view_closed;
  logic                                     view_wmerged;
  logic                                     view_targets_full;
  logic                                     view_has_way;
  way_t                                     view_way;
  logic                                     view_fill_err;
  logic                                     view_wtargets_full;
  logic                                     mshr_alloc;
  logic       [       MshrW-1:0]            mshr_alloc_idx;
  line_addr_t                               mshr_alloc_line;
  mshr_kind_e                               mshr_alloc_kind;
  logic                                     mshr_alloc_has_way;
  way_t                                     mshr_alloc_way;
  logic                                     mshr_alloc_crit;
  logic                                     mshr_target;
  logic       [       MshrW-1:0]            mshr_target_idx;
  target_t                                  mshr_target_read;
  logic                                     mshr_wmerge;
  logic       [       MshrW-1:0]            mshr_wmerge_idx;
  logic       [             1:0]            mshr_wmerge_halves;
  logic                                     mshr_pass;
  logic       [       MshrW-1:0]            mshr_pass_idx;
  logic                                     s3_match;
  logic       [       MshrW-1:0]            s3_match_idx;
  logic       [    NumMshrs-1:0]            mshr_pin;
  logic       [    NumMshrs-1:0]            mshr_free;

  line_addr_t                               cam_line;
  logic                                     wbb_cam_hit;
  logic       [        WbbW-1:0]            wbb_cam_idx;
  logic       [      NumWbb-1:0]            wbb_busy;
  logic                                     walk_valid;
  walk_pass_t                               walk_pass;
  logic                                     walk_take;
  logic                                     walk_result;
  logic                                     walk_again;
  logic                                     wbb_alloc;
  logic       [        WbbW-1:0]            wbb_alloc_idx;
  line_addr_t                               wbb_alloc_line;
  logic                                     wbb_book;
  logic       [        WbbW-1:0]            wbb_book_idx;
  logic       [      NumWbb-1:0]            wbb_pin;
  logic       [      NumWbb-1:0]            wbb_free;
  logic                                     wpt_cam_hit;
  logic       [        WptW-1:0]            wpt_cam_idx;
  logic       [      NumWpt-1:0]            wpt_pin;
  logic       [      NumWpt-1:0]            wpt_free;

  logic                                     op_valid;
  op_t                                      op;
  logic       [       RoomW-1:0]            op_room;
  logic       [ QueryGroups-1:0]            query_hit;
  logic       [ QueryGroups-1:0]            query_all;
  logic                                     ecc_retry;
  line_req_t                                ecc_retry_req;
  way_t                                     ecc_retry_way;
  logic       [       SlotW-1:0]            ecc_retry_wslot;
  logic                                     ecc_retry_scrub;
  logic       [             2:0]            ecc_room;

  event_t                                   pipe_event;
  logic                                     pipe_err_valid;
  err_t                                     pipe_err;
  logic                                     poison_ins;
  line_addr_t                               poison_ins_line;
  logic                                     poison_ins_half;
  logic                                     poison_err_valid;
  err_t                                     poison_err;

  // DATA AND MISS SIDES
  logic                                     wdata_ready_raw;
  logic                                     fill_valid;
  micro_t                                   fill_micro;
  logic                                     fill_ready;
  logic                                     fill_rd;
  logic                                     mb_rd;
  logic       [       MshrW-1:0]            mshr_rd_idx;
  logic                                     mshr_rd_half;
  logic       [       DataW-1:0]            fill_data;
  logic       [       DataW-1:0]            mb_data;
  logic       [       StrbW-1:0]            mb_mask;
  logic       [       MshrW-1:0]            mb_held_idx;
  logic                                     mb_held_half;
  logic                                     mb_held;
  logic                                     mb_wr;
  logic       [       MshrW-1:0]            mb_wr_idx;
  logic                                     mb_wr_half;
  logic       [       StrbW-1:0]            mb_wr_mask;
  logic                                     mb_wr_last;
  logic       [       DataW-1:0]            wr_data;
  logic                                     wbb_vic_wr;
  logic       [        WbbW-1:0]            wbb_vic_idx;
  logic                                     wbb_vic_half;
  logic                                     wbb_vic_poison;
  logic                                     wbb_rd;
  logic       [        WbbW-1:0]            wbb_rd_idx;
  logic                                     wbb_rd_half;
  logic                                     wbb_rd_done;
  logic       [       DataW-1:0]            wbb_data;
  logic       [             1:0]            wbb_rd_poison;
  logic                                     sched_err_valid;
  err_t                                     sched_err;
  logic                                     mshr_err_valid;
  err_t                                     mshr_err;
  logic                                     wb_err_valid;
  err_t                                     wb_err;

  // TAG PIPELINE
  mxl_slice_pipe #(
      .Cfg           (Cfg),
      .SliceIdx      (SliceIdx),
      .line_req_t    (line_req_t),
      .excl_verdict_t(excl_verdict_t),
      .cfg_bcast_t   (cfg_bcast_t),
      .event_t       (event_t),
      .err_t         (err_t),
      .op_t          (op_t),
      .target_t      (target_t)
  ) u_pipe (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cfg_i                    (cfg_i),
      .init_done_o              (init_done_o),
      .req_valid_i              (req_valid_i),
      .req_i                    (req_i),
      .req_ready_o              (req_ready_o),
      .wdata_line_ready_i       (line_ready),
      .wdata_line_slot_i        (line_slot),
      .wdata_line_take_o        (line_take),
      .excl_verdict_valid_i     (excl_verdict_valid_i),
      .excl_verdict_i           (excl_verdict_i),
      .cam_valid_o              (cam_valid),
      .mshr_cam_line_o          (mshr_cam_line),
      .mshr_cam_hit_i           (mshr_cam_hit),
      .mshr_cam_idx_i           (mshr_cam_idx),
      .mshr_cam_set_o           (mshr_cam_set),
      .mshr_reserved_i          (mshr_reserved),
      .mshr_busy_i              (mshr_busy),
      .mshr_busy_count_i        (mshr_busy_count),
      .mshr_done_valid_i        (done_valid),
      .mshr_done_idx_i          (done_idx),
      .mshr_done_take_o         (done_take),
      .mshr_done_line_i         (done_line),
      .mshr_view_pass_o         (view_pass),
      .mshr_view_pass_idx_o     (view_pass_idx),
      .mshr_view_kind_i         (view_kind),
      .mshr_view_closed_i       (view_closed),
      .mshr_view_wmerged_i      (view_wmerged),
      .mshr_view_targets_full_i (view_targets_full),
      .mshr_view_has_way_i      (view_has_way),
      .mshr_view_way_i          (view_way),
      .mshr_view_fill_err_i     (view_fill_err),
      .mshr_view_wtargets_full_i(view_wtargets_full),
      .mshr_alloc_o             (mshr_alloc),
      .mshr_alloc_idx_o         (mshr_alloc_idx),
      .mshr_alloc_line_o        (mshr_alloc_line),
      .mshr_alloc_kind_o        (mshr_alloc_kind),
      .mshr_alloc_has_way_o     (mshr_alloc_has_way),
      .mshr_alloc_way_o         (mshr_alloc_way),
      .mshr_alloc_crit_o        (mshr_alloc_crit),
      .mshr_target_o            (mshr_target),
      .mshr_target_idx_o        (mshr_target_idx),
      .mshr_target_read_o       (mshr_target_read),
      .mshr_wmerge_o            (mshr_wmerge),
      .mshr_wmerge_idx_o        (mshr_wmerge_idx),
      .mshr_wmerge_halves_o     (mshr_wmerge_halves),
      .mshr_pass_o              (mshr_pass),
      .mshr_pass_idx_o          (mshr_pass_idx),
      .mshr_s3_match_o          (s3_match),
      .mshr_s3_match_idx_o      (s3_match_idx),
      .mshr_pin_o               (mshr_pin),
      .mshr_free_i              (mshr_free),
      .cam_line_o               (cam_line),
      .wbb_cam_hit_i            (wbb_cam_hit),
      .wbb_cam_idx_i            (wbb_cam_idx),
      .wbb_busy_i               (wbb_busy),
      .wbb_alloc_o              (wbb_alloc),
      .wbb_alloc_idx_o          (wbb_alloc_idx),
      .wbb_alloc_line_o         (wbb_alloc_line),
      .wbb_book_o               (wbb_book),
      .wbb_book_idx_o           (wbb_book_idx),
      .wbb_pin_o                (wbb_pin),
      .wbb_free_i               (wbb_free),
      .wpt_cam_hit_i            (wpt_cam_hit),
      .wpt_cam_idx_i            (wpt_cam_idx),
      .wpt_pin_o                (wpt_pin),
      .wpt_free_i               (wpt_free),
      .op_valid_o               (op_valid),
      .op_o                     (op),
      .op_room_i                (op_room),
      .query_hit_i              (query_hit),
      .query_all_i              (query_all),
      .ecc_retry_i              (ecc_retry),
      .ecc_retry_req_i          (ecc_retry_req),
      .ecc_retry_way_i          (ecc_retry_way),
      .ecc_retry_wslot_i        (ecc_retry_wslot),
      .ecc_retry_scrub_i        (ecc_retry_scrub),
      .ecc_room_o               (ecc_room),
      .poison_ins_i             (poison_ins),
      .poison_ins_line_i        (poison_ins_line),
      .poison_ins_half_i        (poison_ins_half),
      .poison_err_valid_o       (poison_err_valid),
      .poison_err_o             (poison_err),
      .walk_valid_i             (walk_valid),
      .walk_pass_i              (walk_pass),
      .walk_take_o              (walk_take),
      .walk_result_o            (walk_result),
      .walk_again_o             (walk_again),
      .event_o                  (pipe_event),
      .err_valid_o              (pipe_err_valid),
      .err_o                    (pipe_err)
  );

  // DATA SIDE
  mxl_slice_data #(
      .Cfg       (Cfg),
      .line_req_t(line_req_t),
      .wdata_t   (wdata_t),
      .rsp_t     (rsp_t),
      .xbar_rsp_t(xbar_rsp_t),
      .event_t   (event_t),
      .err_t     (err_t),
      .op_t      (op_t),
      .micro_t   (micro_t)
  ) u_data_side (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wdata_valid_i    (wdata_valid_i && init_done_o),
      .wdata_i          (wdata_i),
      .wdata_ready_o    (wdata_ready_raw),
      .line_ready_o     (line_ready),
      .line_slot_o      (line_slot),
      .line_take_i      (line_take),
      .op_valid_i       (op_valid),
      .op_i             (op),
      .op_room_o        (op_room),
      .query_hit_o      (query_hit),
      .query_all_o      (query_all),
      .ecc_room_i       (ecc_room),
      .ecc_retry_o      (ecc_retry),
      .ecc_retry_req_o  (ecc_retry_req),
      .ecc_retry_way_o  (ecc_retry_way),
      .ecc_retry_wslot_o(ecc_retry_wslot),
      .ecc_retry_scrub_o(ecc_retry_scrub),
      .poison_ins_o     (poison_ins),
      .poison_ins_line_o(poison_ins_line),
      .poison_ins_half_o(poison_ins_half),
      .fill_valid_i     (fill_valid),
      .fill_micro_i     (fill_micro),
      .fill_ready_o     (fill_ready),
      .fill_rd_o        (fill_rd),
      .mb_rd_o          (mb_rd),
      .mshr_rd_idx_o    (mshr_rd_idx),
      .mshr_rd_half_o   (mshr_rd_half),
      .fill_data_i      (fill_data),
      .mb_data_i        (mb_data),
      .mb_mask_i        (mb_mask),
      .mb_held_idx_o    (mb_held_idx),
      .mb_held_half_o   (mb_held_half),
      .mb_held_i        (mb_held),
      .mb_wr_o          (mb_wr),
      .mb_wr_idx_o      (mb_wr_idx),
      .mb_wr_half_o     (mb_wr_half),
      .mb_wr_mask_o     (mb_wr_mask),
      .mb_wr_last_o     (mb_wr_last),
      .wr_data_o        (wr_data),
      .wbb_vic_wr_o     (wbb_vic_wr),
      .wbb_vic_idx_o    (wbb_vic_idx),
      .wbb_vic_half_o   (wbb_vic_half),
      .wbb_vic_poison_o (wbb_vic_poison),
      .wbb_rd_o         (wbb_rd),
      .wbb_rd_idx_o     (wbb_rd_idx),
      .wbb_rd_half_o    (wbb_rd_half),
      .wbb_rd_done_o    (wbb_rd_done),
      .wbb_data_i       (wbb_data),
      .wbb_rd_poison_i  (wbb_rd_poison),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .rsp_credit_i     (rsp_credit_i),
      .pipe_event_i     (pipe_event),
      .event_o          (event_o),
      .err_valid_o      (sched_err_valid),
      .err_o            (sched_err)
  );

  // No transfer is taken while the tag arrays initialize.
  assign wdata_ready_o = wdata_ready_raw && init_done_o;

  // MISS SIDE
  mxl_slice_miss #(
      .Cfg        (Cfg),
      .SliceIdx   (SliceIdx),
      .mem_req_t  (mem_req_t),
      .mem_wbeat_t(mem_wbeat_t),
      .mem_rsp_t  (mem_rsp_t),
      .maint_cmd_t(maint_cmd_t),
      .err_t      (err_t),
      .target_t   (target_t),
      .micro_t    (micro_t),
      .walk_pass_t(walk_pass_t)
  ) u_miss_side (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cam_valid_i              (cam_valid),
      .mshr_cam_line_i          (mshr_cam_line),
      .mshr_cam_hit_o           (mshr_cam_hit),
      .mshr_cam_idx_o           (mshr_cam_idx),
      .mshr_cam_set_i           (mshr_cam_set),
      .mshr_reserved_o          (mshr_reserved),
      .mshr_busy_o              (mshr_busy),
      .mshr_busy_count_o        (mshr_busy_count),
      .mshr_view_pass_i         (view_pass),
      .mshr_view_pass_idx_i     (view_pass_idx),
      .mshr_view_kind_o         (view_kind),
      .mshr_view_closed_o       (view_closed),
      .mshr_view_wmerged_o      (view_wmerged),
      .mshr_view_targets_full_o (view_targets_full),
      .mshr_view_has_way_o      (view_has_way),
      .mshr_view_way_o          (view_way),
      .mshr_view_fill_err_o     (view_fill_err),
      .mshr_view_wtargets_full_o(view_wtargets_full),
      .mshr_alloc_i             (mshr_alloc),
      .mshr_alloc_idx_i         (mshr_alloc_idx),
      .mshr_alloc_line_i        (mshr_alloc_line),
      .mshr_alloc_kind_i        (mshr_alloc_kind),
      .mshr_alloc_has_way_i     (mshr_alloc_has_way),
      .mshr_alloc_way_i         (mshr_alloc_way),
      .mshr_alloc_crit_i        (mshr_alloc_crit),
      .mshr_target_i            (mshr_target),
      .mshr_target_idx_i        (mshr_target_idx),
      .mshr_target_read_i       (mshr_target_read),
      .mshr_wmerge_i            (mshr_wmerge),
      .mshr_wmerge_idx_i        (mshr_wmerge_idx),
      .mshr_wmerge_halves_i     (mshr_wmerge_halves),
      .mshr_pass_i              (mshr_pass),
      .mshr_pass_idx_i          (mshr_pass_idx),
      .mshr_s3_match_i          (s3_match),
      .mshr_s3_match_idx_i      (s3_match_idx),
      .mshr_pin_i               (mshr_pin),
      .mshr_free_o              (mshr_free),
      .mshr_done_valid_o        (done_valid),
      .mshr_done_idx_o          (done_idx),
      .mshr_done_line_o         (done_line),
      .mshr_done_take_i         (done_take),
      .cam_line_i               (cam_line),
      .wbb_cam_hit_o            (wbb_cam_hit),
      .wbb_cam_idx_o            (wbb_cam_idx),
      .wbb_busy_o               (wbb_busy),
      .wbb_alloc_i              (wbb_alloc),
      .wbb_alloc_idx_i          (wbb_alloc_idx),
      .wbb_alloc_line_i         (wbb_alloc_line),
      .wbb_book_i               (wbb_book),
      .wbb_book_idx_i           (wbb_book_idx),
      .wbb_pin_i                (wbb_pin),
      .wbb_free_o               (wbb_free),
      .wpt_cam_hit_o            (wpt_cam_hit),
      .wpt_cam_idx_o            (wpt_cam_idx),
      .wpt_pin_i                (wpt_pin),
      .wpt_free_o               (wpt_free),
      .maint_valid_i            (maint_valid_i),
      .maint_i                  (maint_i),
      .maint_ready_o            (maint_ready_o),
      .maint_done_o             (maint_done_o),
      .maint_wb_err_o           (maint_wb_err_o),
      .maint_drain_o            (maint_drain_o),
      .walk_valid_o             (walk_valid),
      .walk_pass_o              (walk_pass),
      .walk_take_i              (walk_take),
      .walk_result_i            (walk_result),
      .walk_again_i             (walk_again),
      .fill_valid_o             (fill_valid),
      .fill_micro_o             (fill_micro),
      .fill_ready_i             (fill_ready),
      .fill_rd_i                (fill_rd),
      .mb_rd_i                  (mb_rd),
      .mshr_rd_idx_i            (mshr_rd_idx),
      .mshr_rd_half_i           (mshr_rd_half),
      .fill_data_o              (fill_data),
      .mb_data_o                (mb_data),
      .mb_mask_o                (mb_mask),
      .mb_held_idx_i            (mb_held_idx),
      .mb_held_half_i           (mb_held_half),
      .mb_held_o                (mb_held),
      .mb_wr_i                  (mb_wr),
      .mb_wr_idx_i              (mb_wr_idx),
      .mb_wr_half_i             (mb_wr_half),
      .mb_wr_mask_i             (mb_wr_mask),
      .mb_wr_last_i             (mb_wr_last),
      .wr_data_i                (wr_data),
      .wbb_vic_wr_i             (wbb_vic_wr),
      .wbb_vic_idx_i            (wbb_vic_idx),
      .wbb_vic_half_i           (wbb_vic_half),
      .wbb_vic_poison_i         (wbb_vic_poison),
      .wbb_rd_i                 (wbb_rd),
      .wbb_rd_idx_i             (wbb_rd_idx),
      .wbb_rd_half_i            (wbb_rd_half),
      .wbb_rd_done_i            (wbb_rd_done),
      .wbb_data_o               (wbb_data),
      .wbb_rd_poison_o          (wbb_rd_poison),
      .mem_rd_req_valid_o       (mem_rd_req_valid_o),
      .mem_rd_req_o             (mem_rd_req_o),
      .mem_rd_req_ready_i       (mem_rd_req_ready_i),
      .mem_wr_req_valid_o       (mem_wr_req_valid_o),
      .mem_wr_req_o             (mem_wr_req_o),
      .mem_wr_req_ready_i       (mem_wr_req_ready_i),
      .mem_wpull_i              (mem_wpull_i),
      .mem_wbeat_valid_o        (mem_wbeat_valid_o),
      .mem_wbeat_o              (mem_wbeat_o),
      .mem_wbeat_ready_i        (mem_wbeat_ready_i),
      .mem_rsp_valid_i          (mem_rsp_valid_i),
      .mem_rsp_i                (mem_rsp_i),
      .mshr_err_valid_o         (mshr_err_valid),
      .mshr_err_o               (mshr_err),
      .wb_err_valid_o           (wb_err_valid),
      .wb_err_o                 (wb_err)
  );

  // ERROR LOG
  err_t [NumErrSources-1:0] err_in;
  logic [NumErrSources-1:0] err_push;

  assign err_push = {
    poison_err_valid, wb_err_valid, mshr_err_valid, sched_err_valid, pipe_err_valid
  };
  assign err_in = {poison_err, wb_err, mshr_err, sched_err, pipe_err};

  mxl_slice_err_log #(
      .err_t      (err_t),
      .NumSources (NumErrSources),
      .SourceKinds(ErrSourceKinds)
  ) u_err_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (err_push),
      .err_i      (err_in),
      .err_valid_o(err_valid_o),
      .err_o      (err_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_no_req_in_init :
  assert property (!init_done_o |-> !req_ready_o && !wdata_ready_o);
  a_mem_req_after_init :
  assert property (!init_done_o |-> !mem_rd_req_valid_o && !mem_wr_req_valid_o);

  // At most one memory transaction per line: MSHR, WBB and write-pending
  // lines are disjoint, checked on the line every lookup searches.
  a_one_owner :
  assert property ($onehot0({mshr_cam_hit, wbb_cam_hit, wpt_cam_hit}));
`endif

endmodule
