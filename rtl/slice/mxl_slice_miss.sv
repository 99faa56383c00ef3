// Miss side of a slice: MSHRs, write-back buffer, write-pending table, walk tracking and memory requests.
module mxl_slice_miss #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned SliceIdx = 0,
    parameter type mem_req_t = mxl_pkg::mem_req_t,
    parameter type mem_wbeat_t = mxl_pkg::mem_wbeat_t,
    parameter type mem_rsp_t = mxl_pkg::mem_rsp_t,
    parameter type maint_cmd_t = mxl_pkg::maint_cmd_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter type micro_t = mxl_slice_pkg::micro_t,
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
    localparam int unsigned MshrCountW = $clog2(Cfg.NumMshrs + 1),
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned StrbW = Cfg.DataWidth / 8
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // MSHR LOOKUP
    input  logic                                        cam_valid_i,
    input  logic                      [      LineW-1:0] mshr_cam_line_i,
    output logic                                        mshr_cam_hit_o,
    output logic                      [   MshrIdxW-1:0] mshr_cam_idx_o,
    input  logic                      [       SetW-1:0] mshr_cam_set_i,
    output logic                      [Cfg.NumWays-1:0] mshr_reserved_o,
    output logic                      [   NumMshrs-1:0] mshr_busy_o,
    output logic                      [ MshrCountW-1:0] mshr_busy_count_o,
    input  logic                                        mshr_view_pass_i,
    input  logic                      [   MshrIdxW-1:0] mshr_view_pass_idx_i,
    output mxl_slice_pkg::mshr_kind_e                   mshr_view_kind_o,
    output logic                                        mshr_view_closed_o,
    output logic                                        mshr_view_wmerged_o,
    output logic                                        mshr_view_targets_full_o,
    output logic                                        mshr_view_has_way_o,
    output logic                      [       WayW-1:0] mshr_view_way_o,
    output logic                                        mshr_view_fill_err_o,
    output logic                                        mshr_view_wtargets_full_o,
    // MSHR UPDATES
    input  logic                                        mshr_alloc_i,
    input  logic                      [   MshrIdxW-1:0] mshr_alloc_idx_i,
    input  logic                      [      LineW-1:0] mshr_alloc_line_i,
    input  mxl_slice_pkg::mshr_kind_e                   mshr_alloc_kind_i,
    input  logic                                        mshr_alloc_has_way_i,
    input  logic                      [       WayW-1:0] mshr_alloc_way_i,
    input  logic                                        mshr_alloc_crit_i,
    input  logic                                        mshr_target_i,
    input  logic                      [   MshrIdxW-1:0] mshr_target_idx_i,
    input  target_t                                     mshr_target_read_i,
    input  logic                                        mshr_wmerge_i,
    input  logic                      [   MshrIdxW-1:0] mshr_wmerge_idx_i,
    input  logic                      [            1:0] mshr_wmerge_halves_i,
    input  logic                                        mshr_pass_i,
    input  logic                      [   MshrIdxW-1:0] mshr_pass_idx_i,
    input  logic                                        mshr_s3_match_i,
    input  logic                      [   MshrIdxW-1:0] mshr_s3_match_idx_i,
    input  logic                      [   NumMshrs-1:0] mshr_pin_i,
    output logic                      [   NumMshrs-1:0] mshr_free_o,
    output logic                                        mshr_done_valid_o,
    output logic                      [   MshrIdxW-1:0] mshr_done_idx_o,
    output logic                      [      LineW-1:0] mshr_done_line_o,
    input  logic                                        mshr_done_take_i,
    // WRITE-BACK AND WRITE-PENDING LOOKUP
    input  logic                      [      LineW-1:0] cam_line_i,
    output logic                                        wbb_cam_hit_o,
    output logic                      [    WbbIdxW-1:0] wbb_cam_idx_o,
    output logic                      [     NumWbb-1:0] wbb_busy_o,
    input  logic                                        wbb_alloc_i,
    input  logic                      [    WbbIdxW-1:0] wbb_alloc_idx_i,
    input  logic                      [      LineW-1:0] wbb_alloc_line_i,
    input  logic                                        wbb_book_i,
    input  logic                      [    WbbIdxW-1:0] wbb_book_idx_i,
    input  logic                      [     NumWbb-1:0] wbb_pin_i,
    output logic                      [     NumWbb-1:0] wbb_free_o,
    output logic                                        wpt_cam_hit_o,
    output logic                      [    WptIdxW-1:0] wpt_cam_idx_o,
    input  logic                      [     NumWpt-1:0] wpt_pin_i,
    output logic                      [     NumWpt-1:0] wpt_free_o,
    // MAINTENANCE
    input  logic                                        maint_valid_i,
    input  maint_cmd_t                                  maint_i,
    output logic                                        maint_ready_o,
    output logic                                        maint_done_o,
    output logic                                        maint_wb_err_o,
    output logic                                        maint_drain_o,
    output logic                                        walk_valid_o,
    output walk_pass_t                                  walk_pass_o,
    input  logic                                        walk_take_i,
    input  logic                                        walk_result_i,
    input  logic                                        walk_again_i,
    // DATA SIDE
    output logic                                        fill_valid_o,
    output micro_t                                      fill_micro_o,
    input  logic                                        fill_ready_i,
    input  logic                                        fill_rd_i,
    input  logic                                        mb_rd_i,
    input  logic                      [   MshrIdxW-1:0] mshr_rd_idx_i,
    input  logic                                        mshr_rd_half_i,
    output logic                      [      DataW-1:0] fill_data_o,
    output logic                      [      DataW-1:0] mb_data_o,
    output logic                      [      StrbW-1:0] mb_mask_o,
    input  logic                      [   MshrIdxW-1:0] mb_held_idx_i,
    input  logic                                        mb_held_half_i,
    output logic                                        mb_held_o,
    input  logic                                        mb_wr_i,
    input  logic                      [   MshrIdxW-1:0] mb_wr_idx_i,
    input  logic                                        mb_wr_half_i,
    input  logic                      [      StrbW-1:0] mb_wr_mask_i,
    input  logic                                        mb_wr_last_i,
    input  logic                      [      DataW-1:0] wr_data_i,
    input  logic                                        wbb_vic_wr_i,
    input  logic                      [    WbbIdxW-1:0] wbb_vic_idx_i,
    input  logic                                        wbb_vic_half_i,
    input  logic                                        wbb_vic_poison_i,
    input  logic                                        wbb_rd_i,
    input  logic                      [    WbbIdxW-1:0] wbb_rd_idx_i,
    input  logic                                        wbb_rd_half_i,
    input  logic                                        wbb_rd_done_i,
    output logic                      [      DataW-1:0] wbb_data_o,
    output logic                      [            1:0] wbb_rd_poison_o,
    // MEMORY
    output logic                                        mem_rd_req_valid_o,
    output mem_req_t                                    mem_rd_req_o,
    input  logic                                        mem_rd_req_ready_i,
    output logic                                        mem_wr_req_valid_o,
    output mem_req_t                                    mem_wr_req_o,
    input  logic                                        mem_wr_req_ready_i,
    input  logic                                        mem_wpull_i,
    output logic                                        mem_wbeat_valid_o,
    output mem_wbeat_t                                  mem_wbeat_o,
    input  logic                                        mem_wbeat_ready_i,
    input  logic                                        mem_rsp_valid_i,
    input  mem_rsp_t                                    mem_rsp_i,
    // ERRORS
    output logic                                        mshr_err_valid_o,
    output err_t                                        mshr_err_o,
    output logic                                        wb_err_valid_o,
    output err_t                                        wb_err_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  // MSHR FILE
  logic                         beat_mb_rd;
  logic       [   MshrIdxW-1:0] beat_mb_idx;
  logic                         beat_mb_half;
  logic                         beat_mb_gnt;
  logic       [            1:0] beat_mb_halves;
  logic       [   NumMshrs-1:0] fetch_pending;
  logic       [   NumMshrs-1:0] wthru_pending;
  logic                         fetch_issued;
  logic                         wthru_issued;
  logic       [   MshrIdxW-1:0] mem_mshr_idx;
  line_addr_t                   mem_mshr_line;
  logic                         mem_mshr_crit;
  err_kind_e                    mshr_err_kind;
  line_addr_t                   mshr_err_line;
  axi_resp_e                    mshr_err_resp;
  logic                         mshr_err_valid;
  logic                         mshr_err_take;
  err_t                         mshr_err;
  logic                         mshr_cam_hit;
  logic       [   MshrIdxW-1:0] mshr_cam_idx;
  logic       [Cfg.NumWays-1:0] mshr_reserved;
  logic       [   NumMshrs-1:0] mshr_pin;
  logic       [   NumMshrs-1:0] mshr_free;
  logic       [   MshrIdxW-1:0] mshr_view_idx;

  // The view names the entry of the request in S2 from this block's own
  // registered lookup, or the MSHR that a tag pass in S2 carries.
  assign mshr_view_idx = mshr_view_pass_i ? mshr_view_pass_idx_i : mshr_cam_idx_o;

  mxl_mshr_file #(
      .Cfg      (Cfg),
      .mem_rsp_t(mem_rsp_t),
      .target_t (target_t),
      .micro_t  (micro_t)
  ) u_mshrs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cam_line_i          (mshr_cam_line_i),
      .cam_hit_o           (mshr_cam_hit),
      .cam_idx_o           (mshr_cam_idx),
      .cam_set_i           (mshr_cam_set_i),
      .reserved_ways_o     (mshr_reserved),
      .busy_o              (mshr_busy_o),
      .busy_count_o        (mshr_busy_count_o),
      .view_idx_i          (mshr_view_idx),
      .view_kind_o         (mshr_view_kind_o),
      .view_closed_o       (mshr_view_closed_o),
      .view_wmerged_o      (mshr_view_wmerged_o),
      .view_targets_full_o (mshr_view_targets_full_o),
      .view_has_way_o      (mshr_view_has_way_o),
      .view_way_o          (mshr_view_way_o),
      .view_fill_err_o     (mshr_view_fill_err_o),
      .view_wtargets_full_o(mshr_view_wtargets_full_o),
      .alloc_i             (mshr_alloc_i),
      .alloc_idx_i         (mshr_alloc_idx_i),
      .alloc_line_i        (mshr_alloc_line_i),
      .alloc_kind_i        (mshr_alloc_kind_i),
      .alloc_has_way_i     (mshr_alloc_has_way_i),
      .alloc_way_i         (mshr_alloc_way_i),
      .alloc_crit_i        (mshr_alloc_crit_i),
      .target_i            (mshr_target_i),
      .target_idx_i        (mshr_target_idx_i),
      .target_read_i       (mshr_target_read_i),
      .wmerge_i            (mshr_wmerge_i),
      .wmerge_idx_i        (mshr_wmerge_idx_i),
      .wmerge_target_i     (mshr_target_read_i),
      .wmerge_halves_i     (mshr_wmerge_halves_i),
      .pass_i              (mshr_pass_i),
      .pass_idx_i          (mshr_pass_idx_i),
      .s3_match_i          (mshr_s3_match_i),
      .s3_match_idx_i      (mshr_s3_match_idx_i),
      .pin_i               (mshr_pin),
      .done_valid_o        (mshr_done_valid_o),
      .done_idx_o          (mshr_done_idx_o),
      .done_line_o         (mshr_done_line_o),
      .done_take_i         (mshr_done_take_i),
      .mb_wr_i             (mb_wr_i),
      .mb_wr_idx_i         (mb_wr_idx_i),
      .mb_wr_half_i        (mb_wr_half_i),
      .mb_wr_data_i        (wr_data_i),
      .mb_wr_mask_i        (mb_wr_mask_i),
      .mb_wr_last_i        (mb_wr_last_i),
      .mb_held_idx_i       (mb_held_idx_i),
      .mb_held_half_i      (mb_held_half_i),
      .mb_held_o           (mb_held_o),
      .fill_rd_i           (fill_rd_i),
      .fill_rd_idx_i       (mshr_rd_idx_i),
      .fill_rd_half_i      (mshr_rd_half_i),
      .fill_rd_data_o      (fill_data_o),
      .mb_rd_i             (mb_rd_i),
      .mb_rd_idx_i         (mshr_rd_idx_i),
      .mb_rd_half_i        (mshr_rd_half_i),
      .beat_rd_i           (beat_mb_rd),
      .beat_rd_idx_i       (beat_mb_idx),
      .beat_rd_half_i      (beat_mb_half),
      .beat_rd_gnt_o       (beat_mb_gnt),
      .mb_rd_data_o        (mb_data_o),
      .mb_rd_mask_o        (mb_mask_o),
      .beat_halves_o       (beat_mb_halves),
      .fill_valid_o        (fill_valid_o),
      .fill_micro_o        (fill_micro_o),
      .fill_ready_i        (fill_ready_i),
      .fetch_pending_o     (fetch_pending),
      .wthru_pending_o     (wthru_pending),
      .fetch_issued_i      (fetch_issued),
      .wthru_issued_i      (wthru_issued),
      .issued_idx_i        (mem_mshr_idx),
      .mem_view_idx_i      (mem_mshr_idx),
      .mem_view_line_o     (mem_mshr_line),
      .mem_view_crit_o     (mem_mshr_crit),
      .mem_rsp_valid_i     (mem_rsp_valid_i),
      .mem_rsp_i           (mem_rsp_i),
      .free_o              (mshr_free),
      .err_take_o          (mshr_err_take),
      .err_valid_o         (mshr_err_valid),
      .err_kind_o          (mshr_err_kind),
      .err_line_o          (mshr_err_line),
      .err_resp_o          (mshr_err_resp)
  );

  always_comb begin
    mshr_err = '0;
    mshr_err.kind = mshr_err_kind;
    mshr_err.line = mshr_err_line;
    mshr_err.set = mxl_set_of(mshr_err_line);
    mshr_err.resp = mshr_err_resp;
  end

  // WRITE-BACK BUFFER
  logic       [ NumWbb-1:0] wbb_unsent;
  logic       [ NumWbb-1:0] wbb_ready;
  logic                     wbb_sent;
  logic       [WbbIdxW-1:0] wbb_mem_idx;
  line_addr_t               wbb_mem_line;
  logic                     beat_wbb_rd;
  logic       [WbbIdxW-1:0] beat_wbb_idx;
  logic                     beat_wbb_half;
  logic                     beat_wbb_gnt;
  logic       [        1:0] beat_wbb_poison;
  logic                     wbb_wdone;
  logic       [WbbIdxW-1:0] wbb_wdone_idx;
  logic                     wbb_cam_hit;
  logic       [WbbIdxW-1:0] wbb_cam_idx;
  logic       [ NumWbb-1:0] wbb_pin;
  logic       [ NumWbb-1:0] wbb_free;

  mxl_wbb #(
      .Cfg(Cfg)
  ) u_wbb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cam_line_i     (cam_line_i),
      .cam_hit_o      (wbb_cam_hit),
      .cam_idx_o      (wbb_cam_idx),
      .busy_o         (wbb_busy_o),
      .unsent_o       (wbb_unsent),
      .alloc_i        (wbb_alloc_i),
      .alloc_idx_i    (wbb_alloc_idx_i),
      .alloc_line_i   (wbb_alloc_line_i),
      .read_book_i    (wbb_book_i),
      .read_book_idx_i(wbb_book_idx_i),
      .pin_i          (wbb_pin),
      .vic_wr_i       (wbb_vic_wr_i),
      .vic_idx_i      (wbb_vic_idx_i),
      .vic_half_i     (wbb_vic_half_i),
      .vic_data_i     (wr_data_i),
      .vic_poison_i   (wbb_vic_poison_i),
      .rd_i           (wbb_rd_i),
      .rd_idx_i       (wbb_rd_idx_i),
      .rd_half_i      (wbb_rd_half_i),
      .rd_done_i      (wbb_rd_done_i),
      .rd_data_o      (wbb_data_o),
      .rd_poison_o    (wbb_rd_poison_o),
      .ready_o        (wbb_ready),
      .sent_i         (wbb_sent),
      .sent_idx_i     (wbb_mem_idx),
      .view_idx_i     (wbb_mem_idx),
      .view_line_o    (wbb_mem_line),
      .beat_rd_i      (beat_wbb_rd),
      .beat_rd_idx_i  (beat_wbb_idx),
      .beat_rd_half_i (beat_wbb_half),
      .beat_rd_gnt_o  (beat_wbb_gnt),
      .beat_poison_o  (beat_wbb_poison),
      .wdone_i        (wbb_wdone),
      .wdone_idx_i    (wbb_wdone_idx),
      .free_o         (wbb_free)
  );

  // WRITE-PENDING TABLE
  logic                     wpt_have_free;
  logic       [WptIdxW-1:0] wpt_free_idx;
  logic                     wpt_reserve;
  logic                     wpt_activate;
  logic       [WptIdxW-1:0] wpt_activate_idx;
  logic       [ NumWpt-1:0] wpt_pending;
  logic                     wpt_b;
  line_addr_t               wpt_b_line;
  logic                     wpt_cam_hit;
  logic       [WptIdxW-1:0] wpt_cam_idx;
  logic       [ NumWpt-1:0] wpt_pin;
  logic       [ NumWpt-1:0] wpt_free;
  logic                     wb_err_valid;
  err_t                     wb_err;

  assign wpt_b = mem_rsp_valid_i && mem_rsp_i.write && mem_rsp_i.src == MemSrcWbb;

  mxl_wpt #(
      .Cfg(Cfg)
  ) u_wpt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cam_line_i    (cam_line_i),
      .cam_hit_o     (wpt_cam_hit),
      .cam_idx_o     (wpt_cam_idx),
      .have_free_o   (wpt_have_free),
      .free_idx_o    (wpt_free_idx),
      .reserve_i     (wpt_reserve),
      .reserve_line_i(wbb_mem_line),
      .activate_i    (wpt_activate),
      .activate_idx_i(wpt_activate_idx),
      .b_i           (wpt_b),
      .b_idx_i       (mem_rsp_i.idx[WptIdxW-1:0]),
      .b_line_o      (wpt_b_line),
      .pin_i         (wpt_pin),
      .free_o        (wpt_free),
      .pending_o     (wpt_pending)
  );

  // Write-back responses with an error go to the error log
  assign wb_err_valid = wpt_b && mem_rsp_i.resp != RespOkay;

  always_comb begin
    wb_err = '0;
    wb_err.kind = ErrWriteBackResp;
    wb_err.line = wpt_b_line;
    wb_err.set = mxl_set_of(wpt_b_line);
    wb_err.resp = mem_rsp_i.resp;
  end

  // MAINTENANCE
  mxl_slice_walk #(
      .Cfg        (Cfg),
      .SliceIdx   (SliceIdx),
      .maint_cmd_t(maint_cmd_t),
      .walk_pass_t(walk_pass_t)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (maint_valid_i),
      .cmd_i            (maint_i),
      .cmd_ready_o      (maint_ready_o),
      .done_o           (maint_done_o),
      .wb_err_o         (maint_wb_err_o),
      .drain_o          (maint_drain_o),
      .pass_valid_o     (walk_valid_o),
      .pass_o           (walk_pass_o),
      .pass_take_i      (walk_take_i),
      .result_valid_i   (walk_result_i),
      .result_again_i   (walk_again_i),
      .wbb_unsent_i     (wbb_unsent),
      .wbb_alloc_i      (wbb_alloc_i),
      .wbb_alloc_idx_i  (wbb_alloc_idx_i),
      .wbb_sent_i       (wbb_sent),
      .wbb_sent_idx_i   (wbb_mem_idx),
      .wpt_reserve_idx_i(wpt_free_idx),
      .wpt_pending_i    (wpt_pending),
      .wpt_b_i          (wpt_b),
      .wpt_b_idx_i      (mem_rsp_i.idx[WptIdxW-1:0]),
      .wpt_b_err_i      (mem_rsp_i.resp != RespOkay)
  );

  // MEMORY REQUESTS
  mxl_slice_mem #(
      .Cfg        (Cfg),
      .mem_req_t  (mem_req_t),
      .mem_wbeat_t(mem_wbeat_t)
  ) u_mem (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fetch_pending_i   (fetch_pending),
      .wthru_pending_i   (wthru_pending),
      .fetch_issued_o    (fetch_issued),
      .wthru_issued_o    (wthru_issued),
      .mshr_idx_o        (mem_mshr_idx),
      .mshr_line_i       (mem_mshr_line),
      .mshr_crit_i       (mem_mshr_crit),
      .wbb_ready_i       (wbb_ready),
      .wbb_sent_o        (wbb_sent),
      .wbb_idx_o         (wbb_mem_idx),
      .wbb_line_i        (wbb_mem_line),
      .wpt_have_free_i   (wpt_have_free),
      .wpt_free_idx_i    (wpt_free_idx),
      .wpt_reserve_o     (wpt_reserve),
      .mem_rd_req_valid_o(mem_rd_req_valid_o),
      .mem_rd_req_o      (mem_rd_req_o),
      .mem_rd_req_ready_i(mem_rd_req_ready_i),
      .mem_wr_req_valid_o(mem_wr_req_valid_o),
      .mem_wr_req_o      (mem_wr_req_o),
      .mem_wr_req_ready_i(mem_wr_req_ready_i),
      .mem_wpull_i       (mem_wpull_i),
      .mem_wbeat_valid_o (mem_wbeat_valid_o),
      .mem_wbeat_o       (mem_wbeat_o),
      .mem_wbeat_ready_i (mem_wbeat_ready_i),
      .mb_rd_o           (beat_mb_rd),
      .mb_rd_idx_o       (beat_mb_idx),
      .mb_rd_half_o      (beat_mb_half),
      .mb_rd_gnt_i       (beat_mb_gnt),
      .mb_halves_i       (beat_mb_halves),
      .mb_rd_data_i      (mb_data_o),
      .mb_rd_mask_i      (mb_mask_o),
      .wbb_rd_o          (beat_wbb_rd),
      .wbb_rd_idx_o      (beat_wbb_idx),
      .wbb_rd_half_o     (beat_wbb_half),
      .wbb_rd_gnt_i      (beat_wbb_gnt),
      .wbb_poison_i      (beat_wbb_poison),
      .wbb_rd_data_i     (wbb_data_o),
      .wbb_wdone_o       (wbb_wdone),
      .wbb_wdone_idx_o   (wbb_wdone_idx),
      .wpt_activate_o    (wpt_activate),
      .wpt_activate_idx_o(wpt_activate_idx)
  );

  // BOUNDARY REGISTERS
  // Lookup results, freed entries and error records leave from registers, so
  // no input reaches an output in the same cycle. The pipeline never stalls,
  // so the registered results belong to the request in S1. Its pin is taken
  // here from those results, because the pipeline pins S2 and S3 only.
  logic cam_valid_q;
  logic mshr_s1_hit;
  logic wbb_s1_hit;
  logic wpt_s1_hit;

  assign mshr_s1_hit = cam_valid_q && mshr_cam_hit_o;
  assign wbb_s1_hit  = cam_valid_q && wbb_cam_hit_o;
  assign wpt_s1_hit  = cam_valid_q && wpt_cam_hit_o;

  always_comb begin
    mshr_pin = mshr_pin_i;
    wbb_pin  = wbb_pin_i;
    wpt_pin  = wpt_pin_i;
    if (mshr_s1_hit) mshr_pin[mshr_cam_idx_o] = 1'b1;
    if (wbb_s1_hit) wbb_pin[wbb_cam_idx_o] = 1'b1;
    if (wpt_s1_hit) wpt_pin[wpt_cam_idx_o] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_valid_q      <= 1'b0;
      mshr_cam_hit_o   <= 1'b0;
      mshr_cam_idx_o   <= '0;
      mshr_reserved_o  <= '0;
      wbb_cam_hit_o    <= 1'b0;
      wbb_cam_idx_o    <= '0;
      wpt_cam_hit_o    <= 1'b0;
      wpt_cam_idx_o    <= '0;
      mshr_free_o      <= '0;
      wbb_free_o       <= '0;
      wpt_free_o       <= '0;
      mshr_err_valid_o <= 1'b0;
      wb_err_valid_o   <= 1'b0;
    end else begin
      cam_valid_q      <= cam_valid_i;
      mshr_cam_hit_o   <= mshr_cam_hit;
      mshr_cam_idx_o   <= mshr_cam_idx;
      mshr_reserved_o  <= mshr_reserved;
      wbb_cam_hit_o    <= wbb_cam_hit;
      wbb_cam_idx_o    <= wbb_cam_idx;
      wpt_cam_hit_o    <= wpt_cam_hit;
      wpt_cam_idx_o    <= wpt_cam_idx;
      mshr_free_o      <= mshr_free;
      wbb_free_o       <= wbb_free;
      wpt_free_o       <= wpt_free;
      mshr_err_valid_o <= mshr_err_valid;
      wb_err_valid_o   <= wb_err_valid;
    end
  end

  // The record is loaded on every failed MSHR response, whether or not it is
  // logged, so that the entry's target check stays off the record's enable.
  always_ff @(posedge clk_i) begin
    if (mshr_err_take) begin
      mshr_err_o <= mshr_err;
    end
    if (wb_err_valid) begin
      wb_err_o <= wb_err;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_fill_known :
  assert property (fill_valid_o |-> !$isunknown(fill_micro_o));
  a_mem_rd_req_known :
  assert property (mem_rd_req_valid_o |-> !$isunknown(mem_rd_req_o));
  a_mem_wr_req_known :
  assert property (mem_wr_req_valid_o |-> !$isunknown(mem_wr_req_o));
`endif

endmodule
