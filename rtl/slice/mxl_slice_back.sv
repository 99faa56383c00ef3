// Back of the slice pipeline: S2 to S5 with the lookup, the decision and the maintenance pass.
module mxl_slice_back #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned SliceIdx = 0,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type stage_t = mxl_slice_pkg::stage_t,
    parameter type lookup_t = mxl_slice_pkg::lookup_t,
    parameter type op_t = mxl_slice_pkg::op_t,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter type wait_t = mxl_slice_pkg::wait_t,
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
    localparam int unsigned PartW = $clog2(Cfg.NumPartitions),
    localparam int unsigned MshrCountW = $clog2(Cfg.NumMshrs + 1)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  cfg_bcast_t                                             cfg_i,
    // S1 FROM THE INTAKE
    input  logic                                                   s1_valid_i,
    input  logic                                                   s1_older_i,
    input  stage_t                                                 s1_older_stage_i,
    input  stage_t                                                 s1_young_stage_i,
    input  logic                      [      LineW-1:0]            s1_line_i,
    input  mxl_slice_pkg::src_e                                    s1_src_i,
    input  mxl_slice_pkg::tag_row_t                                tag_row_i,
    input  logic                      [Cfg.NumWays-1:0]            tag_parity_err_i,
    input  mxl_slice_pkg::nru_row_t                                nru_row_i,
    input  logic                                                   verdict_valid_i,
    input  logic                                                   verdict_pass_i,
    input  logic                                                   at_quota_i,
    input  logic                                                   quota_over_i,
    input  walk_pass_t                                             walk_pass_i,
    // STAGES S2 TO S4 FOR THE INTAKE
    output logic                      [      PartW-1:0]            s2_part_o,
    output logic                      [      PartW-1:0]            s3_part_o,
    output stage_t                                                 s4_o,
    output logic                                                   tag_write_slot_o,
    output logic                                                   walk_s5_o,
    output logic                      [       SetW-1:0]            walk_s5_set_o,
    // DECISIONS FOR THE INTAKE
    output logic                                                   tag_wr_o,
    output logic                      [       SetW-1:0]            tag_wr_set_o,
    output mxl_slice_pkg::tag_row_t                                tag_wr_row_o,
    output logic                                                   nru_wr_o,
    output mxl_slice_pkg::nru_row_t                                nru_wr_row_o,
    output logic                                                   rq_insert_o,
    output logic                                                   rq_requeue_o,
    output wait_t                                                  rq_wait_o,
    output logic                                                   rq_retire_o,
    output logic                                                   ecc_keep_o,
    output logic                                                   poison_clr_o,
    output logic                      [            1:0]            poison_clr_halves_o,
    output logic                                                   scrub_found_o,
    output logic                      [       WayW-1:0]            scrub_found_way_o,
    output logic                                                   verdict_consume_o,
    output logic                                                   quota_add_o,
    output logic                      [Cfg.NumWays-1:0]            quota_remove_o,
    output logic                      [Cfg.NumWays-1:0][PartW-1:0] quota_remove_part_o,
    output logic                      [Cfg.NumWays-1:0]            quota_row_valid_o,
    output logic                      [Cfg.NumWays-1:0]            quota_bad_o,
    // MSHR FILE
    input  logic                                                   mshr_cam_hit_i,
    input  logic                      [   MshrIdxW-1:0]            mshr_cam_idx_i,
    input  logic                      [Cfg.NumWays-1:0]            mshr_reserved_i,
    input  logic                      [   NumMshrs-1:0]            mshr_busy_i,
    input  logic                      [ MshrCountW-1:0]            mshr_busy_count_i,
    output logic                                                   mshr_view_pass_o,
    output logic                      [   MshrIdxW-1:0]            mshr_view_pass_idx_o,
    input  mxl_slice_pkg::mshr_kind_e                              mshr_view_kind_i,
    input  logic                                                   mshr_view_closed_i,
    input  logic                                                   mshr_view_wmerged_i,
    input  logic                                                   mshr_view_targets_full_i,
    input  logic                                                   mshr_view_has_way_i,
    input  logic                      [       WayW-1:0]            mshr_view_way_i,
    input  logic                                                   mshr_view_fill_err_i,
    input  logic                                                   mshr_view_wtargets_full_i,
    output logic                                                   mshr_alloc_o,
    output logic                      [   MshrIdxW-1:0]            mshr_alloc_idx_o,
    output logic                      [      LineW-1:0]            mshr_alloc_line_o,
    output mxl_slice_pkg::mshr_kind_e                              mshr_alloc_kind_o,
    output logic                                                   mshr_alloc_has_way_o,
    output logic                      [       WayW-1:0]            mshr_alloc_way_o,
    output logic                                                   mshr_alloc_crit_o,
    output logic                                                   mshr_target_o,
    output logic                      [   MshrIdxW-1:0]            mshr_target_idx_o,
    output target_t                                                mshr_target_read_o,
    output logic                                                   mshr_wmerge_o,
    output logic                      [   MshrIdxW-1:0]            mshr_wmerge_idx_o,
    output logic                      [            1:0]            mshr_wmerge_halves_o,
    output logic                                                   mshr_pass_o,
    output logic                      [   MshrIdxW-1:0]            mshr_pass_idx_o,
    output logic                                                   mshr_s3_match_o,
    output logic                      [   MshrIdxW-1:0]            mshr_s3_match_idx_o,
    output logic                      [   NumMshrs-1:0]            mshr_pin_o,
    // WRITE-BACK BUFFER AND WRITE-PENDING TABLE
    input  logic                                                   wbb_cam_hit_i,
    input  logic                      [    WbbIdxW-1:0]            wbb_cam_idx_i,
    input  logic                      [     NumWbb-1:0]            wbb_busy_i,
    output logic                                                   wbb_alloc_o,
    output logic                      [    WbbIdxW-1:0]            wbb_alloc_idx_o,
    output logic                      [      LineW-1:0]            wbb_alloc_line_o,
    output logic                                                   wbb_book_o,
    output logic                      [    WbbIdxW-1:0]            wbb_book_idx_o,
    output logic                      [     NumWbb-1:0]            wbb_pin_o,
    input  logic                                                   wpt_cam_hit_i,
    input  logic                      [    WptIdxW-1:0]            wpt_cam_idx_i,
    output logic                      [     NumWpt-1:0]            wpt_pin_o,
    // DATA-STORE BOOKING
    output logic                                                   op_valid_o,
    output op_t                                                    op_o,
    // MAINTENANCE
    output logic                                                   walk_result_o,
    output logic                                                   walk_again_o,
    // EVENTS AND ERRORS
    output event_t                                                 event_o,
    output logic                                                   err_valid_o,
    output err_t                                                   err_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);

  // Takes the whole line address and reads its set field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(line_addr_t line);
    return line[NumSliceBits+:SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE REGISTERS
  logic                                    s2_valid_q;
  logic                                    s3_valid_q;
  logic                                    s4_valid_q;
  stage_t                                  s1;
  stage_t                                  s2;
  stage_t                                  s2_q;
  stage_t                                  s3_q;
  stage_t                                  s4_q;
  lookup_t                                 s4_look_q;

  // MAINTENANCE PASS IN S5
  logic                                    walk_s5_q;
  set_t                                    walk_set_q;
  tag_row_t                                walk_tag_row_q;
  logic                                    walk_wbb_alloc_q;
  line_addr_t                              walk_wbb_line_q;
  logic       [    WbbIdxW-1:0]            walk_wbb_idx_q;
  logic                                    walk_op_valid_q;
  op_t                                     walk_op_q;
  logic       [Cfg.NumWays-1:0]            walk_remove_q;
  logic       [Cfg.NumWays-1:0][PartW-1:0] walk_remove_part_q;
  logic                                    walk_again_q;

  // MAINTENANCE PASS OFFER
  // The pass stays stable from its offer to its S4 result, so a copy a cycle
  // behind the intake's serves the lookup and the pass decision, and keeps
  // the pass decision inside this block.
  walk_pass_t                              walk_pass_q;

  always_ff @(posedge clk_i) begin
    walk_pass_q <= walk_pass_i;
  end

  // S1 MERGE
  // The line and the source come from registers of their own in the intake,
  // so its interlock reads no merge.
  always_comb begin
    s1               = s1_older_i ? s1_older_stage_i : s1_young_stage_i;
    s1.sreq.req.line = s1_line_i;
    s1.src           = s1_src_i;
  end

  // S2 MERGE
  // The miss side searched its tables with the line in S1, and its
  // registered results arrive here. A tag pass names its MSHR itself.
  always_comb begin
    s2 = s2_q;
    if (s2_q.src != SrcDone) begin
      s2.mshr_hit = mshr_cam_hit_i;
      s2.mshr_idx = mshr_cam_idx_i;
    end
    s2.wbb_hit  = wbb_cam_hit_i;
    s2.wbb_idx  = wbb_cam_idx_i;
    s2.wpt_hit  = wpt_cam_hit_i;
    s2.wpt_idx  = wpt_cam_idx_i;
    s2.reserved = mshr_reserved_i;
  end

  // PIPELINE
  lookup_t s3_look;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s4_look_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_i;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s4_look_q  <= s3_look;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_q <= s1;
    s3_q <= s2;
    s4_q <= s3_q;
  end
  assign s2_part_o = s2_q.sreq.req.part;
  assign s3_part_o = s3_q.sreq.req.part;
  assign s4_o      = s4_q;

  // PINS
  // Entries matched in S3 and S4 stay until their request leaves S4. The miss
  // side pins for S2 itself from its registered lookup, so these pins come
  // from registers only.
  always_comb begin
    mshr_pin_o = '0;
    wbb_pin_o  = '0;
    wpt_pin_o  = '0;
    if (s3_valid_q && s3_q.mshr_hit) mshr_pin_o[s3_q.mshr_idx] = 1'b1;
    if (s4_valid_q && s4_q.mshr_hit) mshr_pin_o[s4_q.mshr_idx] = 1'b1;
    if (s3_valid_q && s3_q.wbb_hit) wbb_pin_o[s3_q.wbb_idx] = 1'b1;
    if (s4_valid_q && s4_q.wbb_hit) wbb_pin_o[s4_q.wbb_idx] = 1'b1;
    if (s3_valid_q && s3_q.wpt_hit) wpt_pin_o[s3_q.wpt_idx] = 1'b1;
    if (s4_valid_q && s4_q.wpt_hit) wpt_pin_o[s4_q.wpt_idx] = 1'b1;
  end

  // S3 LOOKUP
  mxl_slice_lookup #(
      .Cfg        (Cfg),
      .cfg_bcast_t(cfg_bcast_t),
      .stage_t    (stage_t),
      .lookup_t   (lookup_t),
      .walk_pass_t(walk_pass_t)
  ) u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .s3_valid_i       (s3_valid_q),
      .s4_valid_i       (s4_valid_q),
      .s2_i             (s2_q),
      .s3_i             (s3_q),
      .s4_i             (s4_q),
      .s4_look_i        (s4_look_q),
      .walk_wbb_alloc_i (walk_wbb_alloc_q),
      .walk_wbb_idx_i   (walk_wbb_idx_q),
      .walk_pass_i      (walk_pass_q),
      .tag_row_i        (tag_row_i),
      .parity_err_i     (tag_parity_err_i),
      .nru_row_i        (nru_row_i),
      .mshr_busy_i      (mshr_busy_i),
      .mshr_busy_count_i(mshr_busy_count_i),
      .wbb_busy_i       (wbb_busy_i),
      .verdict_valid_i  (verdict_valid_i),
      .verdict_pass_i   (verdict_pass_i),
      .at_quota_i       (at_quota_i),
      .miss_i           (event_o.miss),
      .miss_part_i      (event_o.part),
      .look_o           (s3_look)
  );

  // S4 DECISION
  // The intake finds a replay that can go at once itself, from the busy
  // entries it reads, so that no busy vector leaves this block in the cycle
  // it arrives.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         rq_ready_now;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         hash_plain_q;
  logic                         decide_tag_wr;
  tag_row_t                     decide_tag_row;
  logic                         decide_wbb_alloc;
  line_addr_t                   decide_wbb_line;
  logic                         decide_op_valid;
  op_t                          decide_op;
  logic       [Cfg.NumWays-1:0] decide_remove;
  logic                         decide_err_valid;
  err_t                         decide_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_plain_q <= 1'b0;
    end else begin
      hash_plain_q <= cfg_i.hash_plain;
    end
  end

  function automatic logic [Cfg.NumWays-1:0][PartW-1:0] row_parts(tag_row_t row);
    logic [Cfg.NumWays-1:0][PartW-1:0] parts;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      parts[way] = row[way].part;
    end
    return parts;
  endfunction

  function automatic logic [Cfg.NumWays-1:0] row_valid(tag_row_t row);
    logic [Cfg.NumWays-1:0] valid;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      valid[way] = row[way].valid;
    end
    return valid;
  endfunction

  // The miss side names the entry of a request in S2 from its own lookup,
  // and that of a tag pass from these, and S3 reads its registered view.
  assign mshr_view_pass_o     = s2_valid_q && s2_q.src == SrcDone;
  assign mshr_view_pass_idx_o = s2_q.mshr_idx;

  mxl_slice_decide #(
      .Cfg     (Cfg),
      .SliceIdx(SliceIdx),
      .event_t (event_t),
      .err_t   (err_t),
      .stage_t (stage_t),
      .lookup_t(lookup_t),
      .op_t    (op_t),
      .target_t(target_t),
      .wait_t  (wait_t)
  ) u_decide (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .hash_plain_i        (hash_plain_q),
      .s3_valid_i          (s3_valid_q),
      .s3_stage_i          (s3_q),
      .s3_verdict_valid_i  (verdict_valid_i),
      .s3_verdict_pass_i   (verdict_pass_i),
      .s3_row_i            (tag_row_i),
      .s3_parity_err_i     (tag_parity_err_i),
      .mshr_kind_i         (mshr_view_kind_i),
      .mshr_closed_i       (mshr_view_closed_i),
      .mshr_wmerged_i      (mshr_view_wmerged_i),
      .mshr_targets_full_i (mshr_view_targets_full_i),
      .mshr_has_way_i      (mshr_view_has_way_i),
      .mshr_way_i          (mshr_view_way_i),
      .mshr_fill_err_i     (mshr_view_fill_err_i),
      .mshr_wtargets_full_i(mshr_view_wtargets_full_i),
      .valid_i             (s4_valid_q),
      .stage_i             (s4_q),
      .look_i              (s4_look_q),
      .mshr_any_free_i     (1'b0),
      .wbb_any_free_i      (1'b0),
      .tag_wr_o            (decide_tag_wr),
      .tag_row_o           (decide_tag_row),
      .nru_wr_o            (nru_wr_o),
      .nru_row_o           (nru_wr_row_o),
      .mshr_alloc_o        (mshr_alloc_o),
      .mshr_kind_o         (mshr_alloc_kind_o),
      .mshr_has_way_o      (mshr_alloc_has_way_o),
      .mshr_way_o          (mshr_alloc_way_o),
      .mshr_target_o       (mshr_target_o),
      .mshr_wmerge_o       (mshr_wmerge_o),
      .target_o            (mshr_target_read_o),
      .halves_o            (mshr_wmerge_halves_o),
      .mshr_pass_o         (mshr_pass_o),
      .wbb_alloc_o         (decide_wbb_alloc),
      .wbb_line_o          (decide_wbb_line),
      .wbb_book_o          (wbb_book_o),
      .op_valid_o          (decide_op_valid),
      .op_o                (decide_op),
      .rq_insert_o         (rq_insert_o),
      .rq_requeue_o        (rq_requeue_o),
      .rq_wait_o           (rq_wait_o),
      .rq_ready_now_o      (rq_ready_now),
      .rq_retire_o         (rq_retire_o),
      .ecc_keep_o          (ecc_keep_o),
      .quota_add_o         (quota_add_o),
      .quota_remove_o      (decide_remove),
      .poison_clr_o        (poison_clr_o),
      .scrub_found_o       (scrub_found_o),
      .scrub_way_o         (scrub_found_way_o),
      .poison_clr_halves_o (poison_clr_halves_o),
      .verdict_consume_o   (verdict_consume_o),
      .event_o             (event_o),
      .err_valid_o         (decide_err_valid),
      .err_o               (decide_err)
  );

  // PARITY RECORD
  // The record is registered like every other source of the slice's error
  // log, so that it reaches the log in detection order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= decide_err_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide_err_valid) begin
      err_o <= decide_err;
    end
  end

  // MAINTENANCE PASS
  // The pass is no request, so the ordinary decision gives it no work beyond
  // the parity log. Its own decision is registered and acts a cycle after S4,
  // in S5, so the way choices of a pass stay off the row write and the
  // data-store booking. S0 leaves a gap behind every pass, so S4 is empty
  // while the pass is in S5.
  logic                         walk_s4;
  logic                         walk_tag_wr;
  tag_row_t                     walk_tag_row;
  logic                         walk_wbb_alloc;
  line_addr_t                   walk_wbb_line;
  logic                         walk_op_valid;
  op_t                          walk_op;
  logic       [Cfg.NumWays-1:0] walk_remove;
  logic                         walk_again;

  assign walk_s4 = s4_valid_q && s4_q.src == SrcMaint;

  mxl_slice_walk_decide #(
      .Cfg        (Cfg),
      .SliceIdx   (SliceIdx),
      .walk_pass_t(walk_pass_t),
      .stage_t    (stage_t),
      .lookup_t   (lookup_t),
      .op_t       (op_t)
  ) u_walk_decide (
      .valid_i     (walk_s4),
      .hash_plain_i(hash_plain_q),
      .over_quota_i(quota_over_i),
      .pass_i      (walk_pass_q),
      .stage_i     (s4_q),
      .look_i      (s4_look_q),
      .tag_wr_o    (walk_tag_wr),
      .tag_row_o   (walk_tag_row),
      .wbb_alloc_o (walk_wbb_alloc),
      .wbb_line_o  (walk_wbb_line),
      .op_valid_o  (walk_op_valid),
      .op_o        (walk_op),
      .remove_o    (walk_remove),
      .again_o     (walk_again)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_s5_q        <= 1'b0;
      walk_wbb_alloc_q <= 1'b0;
      walk_op_valid_q  <= 1'b0;
      walk_remove_q    <= '0;
    end else begin
      walk_s5_q        <= walk_s4 && walk_tag_wr;
      walk_wbb_alloc_q <= walk_s4 && walk_wbb_alloc;
      walk_op_valid_q  <= walk_s4 && walk_op_valid;
      walk_remove_q    <= walk_s4 ? walk_remove : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_s4) begin
      walk_set_q         <= set_of(s4_q.sreq.req.line);
      walk_tag_row_q     <= walk_tag_row;
      walk_wbb_line_q    <= walk_wbb_line;
      walk_wbb_idx_q     <= s4_look_q.wbb_free_idx;
      walk_op_q          <= walk_op;
      walk_remove_part_q <= row_parts(s4_look_q.row);
      walk_again_q       <= walk_again;
    end
  end

  // WRITES AND BOOKINGS OF S4 AND S5
  assign walk_result_o    = walk_s5_q;
  assign walk_again_o     = walk_again_q;
  assign walk_s5_o        = walk_s5_q;
  assign walk_s5_set_o    = walk_set_q;
  assign tag_wr_o         = walk_s5_q || (decide_tag_wr && !walk_s4);
  assign tag_wr_set_o     = walk_s5_q ? walk_set_q : set_of(s4_q.sreq.req.line);
  assign tag_write_slot_o = walk_s5_q || (s4_valid_q && s4_look_q.tag_write);
  assign wbb_alloc_o      = walk_s5_q ? walk_wbb_alloc_q : decide_wbb_alloc;
  assign wbb_alloc_line_o = walk_s5_q ? walk_wbb_line_q : decide_wbb_line;
  assign wbb_alloc_idx_o  = walk_s5_q ? walk_wbb_idx_q : s4_look_q.wbb_free_idx;
  assign op_valid_o       = walk_s5_q ? walk_op_valid_q : decide_op_valid;
  assign op_o             = walk_s5_q ? walk_op_q : decide_op;

  // The row is registered here in every write slot, and the tag array
  // writes it from this register a cycle later. Reset clears it, because
  // the array writes it while it initializes.
  tag_row_t tag_wr_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_row_q <= '0;
    end else if (tag_write_slot_o) begin
      tag_wr_row_q <= walk_s5_q ? walk_tag_row_q : decide_tag_row;
    end
  end

  assign tag_wr_row_o        = tag_wr_row_q;

  // QUOTA COUNTS
  assign quota_remove_o      = walk_s5_q ? walk_remove_q : decide_remove;
  assign quota_remove_part_o = walk_s5_q ? walk_remove_part_q : row_parts(s4_look_q.row);
  assign quota_row_valid_o   = row_valid(s4_look_q.row);
  assign quota_bad_o         = s4_valid_q ? s4_look_q.parity_err : '0;

  // An allocating request names the free entry S3 picked for it.
  assign mshr_alloc_idx_o    = s4_look_q.mshr_free_idx;
  assign mshr_alloc_line_o   = s4_q.sreq.req.line;
  assign mshr_alloc_crit_o   = s4_q.sreq.req.crit_half;
  // A request that matched an MSHR can only target or merge into it, and one
  // that did not can only allocate, so the match picks the index.
  assign mshr_target_idx_o   = s4_q.mshr_hit ? s4_q.mshr_idx : s4_look_q.mshr_free_idx;
  assign mshr_wmerge_idx_o   = s4_q.mshr_hit ? s4_q.mshr_idx : s4_look_q.mshr_free_idx;
  assign mshr_pass_idx_o     = s4_q.mshr_idx;
  assign mshr_s3_match_o     = s4_valid_q && s4_q.mshr_hit;
  assign mshr_s3_match_idx_o = s4_q.mshr_idx;
  assign wbb_book_idx_o      = s4_q.wbb_idx;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_tag_write_slot :
  assert property (tag_wr_o |-> tag_write_slot_o);
  a_walk_alone :
  assert property (walk_s5_q |-> !s4_valid_q);
  a_walk_part_held :
  assert property (walk_s4 |-> $stable(walk_pass_q.part));

  // No line is valid in two ways of a set.
  for (genvar i = 0; i < Cfg.NumWays; i++) begin : g_way
    for (genvar j = i + 1; j < Cfg.NumWays; j++) begin : g_pair
      a_line_in_one_way :
      assert property (s3_valid_q && tag_row_i[i].valid && tag_row_i[j].valid &&
                       !tag_parity_err_i[i] && !tag_parity_err_i[j] |->
                       tag_row_i[i].tag != tag_row_i[j].tag);
    end
  end
`endif

endmodule
