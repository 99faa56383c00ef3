// Tag pipeline of a slice: source choice and hazards in S0, tag read in S1 and S2, lookup in S3, decision in S4.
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
    output logic                      [    MshrIdxW-1:0]            mshr_view_idx_o,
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

  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);

  // Takes the whole line address and reads its set field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(line_addr_t line);
    return line[NumSliceBits+:SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE REGISTERS
  logic                                    s1_valid_q;
  logic                                    s2_valid_q;
  logic                                    s3_valid_q;
  logic                                    s4_valid_q;
  logic                                    s1_older_q;
  stage_t                                  s1_older_stage_q;
  stage_t                                  s1_young_stage_q;
  line_addr_t                              s1_line_q;
  src_e                                    s1_src_q;
  stage_t                                  s1;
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

  // TAG AND NRU ARRAYS
  logic                                    tag_init_done;
  logic                                    nru_init_done;
  logic                                    tag_rd;
  set_t                                    tag_rd_set;
  tag_row_t                                tag_row;
  logic       [Cfg.NumWays-1:0]            tag_parity_err;
  logic                                    tag_wr;
  logic                                    tag_wr_slot;
  set_t                                    tag_wr_set;
  tag_row_t                                tag_wr_row;
  nru_row_t                                nru_row;
  logic                                    nru_wr;
  nru_row_t                                nru_wr_row;

  assign init_done_o = tag_init_done && nru_init_done;

  mxl_tag_array #(
      .Cfg      (Cfg),
      .tag_row_t(tag_row_t)
  ) u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (tag_init_done),
      .rd_req_i       (tag_rd),
      .rd_set_i       (tag_rd_set),
      .rd_row_o       (tag_row),
      .rd_parity_err_o(tag_parity_err),
      .wr_slot_i      (tag_wr_slot),
      .wr_req_i       (tag_wr),
      .wr_set_i       (tag_wr_set),
      .wr_row_i       (tag_wr_row)
  );

  mxl_nru #(
      .Cfg      (Cfg),
      .nru_row_t(nru_row_t)
  ) u_nru (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(nru_init_done),
      .rd_req_i   (tag_rd),
      .rd_set_i   (tag_rd_set),
      .rd_row_o   (nru_row),
      .wr_req_i   (nru_wr),
      .wr_set_i   (set_of(s4_q.sreq.req.line)),
      .wr_row_i   (nru_wr_row)
  );

  // EXCLUSIVE VERDICTS
  logic                   verdict_consume;
  logic                   verdict_admit;
  logic [NumVerdicts-1:0] verdict_valid;
  logic [NumVerdicts-1:0] verdict_pass;
  logic [   VerdictW-1:0] verdict_next;
  logic                   verdict_full;
  logic                   s3_verdict_valid;
  logic                   s3_verdict_pass;

  mxl_verdicts #(
      .excl_verdict_t(excl_verdict_t)
  ) u_verdicts (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (excl_verdict_valid_i),
      .in_i         (excl_verdict_i),
      .admit_i      (verdict_admit),
      .admit_idx_o  (verdict_next),
      .full_o       (verdict_full),
      .consume_i    (verdict_consume),
      .consume_idx_i(s4_q.sreq.verdict),
      .query_idx_i  (s3_q.sreq.verdict),
      .query_valid_o(s3_verdict_valid),
      .query_pass_o (s3_verdict_pass),
      .valid_o      (verdict_valid),
      .pass_o       (verdict_pass)
  );

  // REGISTERED OFFERS
  // The maintenance pass and the MSHR completion are offered to S0 from
  // registers of the pipeline's own, so that no input of the pipeline reaches
  // its CAM lines or takes in the same cycle. Both sources hold their offer
  // until it is taken, and a copy is dropped in the cycle it is taken, so a
  // take always names the offer the source still holds.
  logic                      walk_valid_q;
  walk_pass_t                walk_pass_q;
  logic                      done_valid_q;
  logic       [MshrIdxW-1:0] done_idx_q;
  line_addr_t                done_line_q;
  logic                      hash_plain_q;
  logic       [   RoomW-1:0] op_room_q;
  logic                      op_pushed_q;
  logic       [   RoomW-1:0] op_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      hash_plain_q <= 1'b0;
      op_room_q    <= '0;
      op_pushed_q  <= 1'b0;
    end else begin
      walk_valid_q <= walk_valid_i && !walk_take_o;
      done_valid_q <= mshr_done_valid_i && !mshr_done_take_o;
      hash_plain_q <= cfg_i.hash_plain;
      op_room_q    <= op_room_i;
      op_pushed_q  <= op_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    walk_pass_q <= walk_pass_i;
    done_idx_q  <= mshr_done_idx_i;
    done_line_q <= mshr_done_line_i;
  end

  // The data-store queue's room of the last cycle, less the op booked in it,
  // is never more than its room now, because only a booking takes room.
  assign op_room = op_room_q - RoomW'(op_pushed_q);

  // S0 AND REQUEST QUEUES
  logic             go;
  logic             rq_insert;
  logic             rq_requeue;
  wait_t            rq_wait;
  logic             rq_ready_now;
  logic             rq_retire;
  logic             ecc_keep;
  logic             poison_clr;
  logic       [1:0] poison_clr_halves;
  logic             scrub_found;
  way_t             scrub_found_way;
  logic             recount_row;
  logic             recount_counted;
  logic             recount_end;
  line_addr_t       s0_line;
  src_e             s0_src;
  logic             s0_older;
  stage_t           s0_older_stage;
  stage_t           s0_young_stage;
  logic             poison_err_valid;
  err_t             poison_err;

  mxl_slice_intake #(
      .Cfg        (Cfg),
      .line_req_t (line_req_t),
      .cfg_bcast_t(cfg_bcast_t),
      .err_t      (err_t),
      .sreq_t     (sreq_t),
      .stage_t    (stage_t),
      .wait_t     (wait_t),
      .walk_pass_t(walk_pass_t)
  ) u_intake (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .init_done_i        (init_done_o),
      .req_valid_i        (req_valid_i),
      .req_i              (req_i),
      .req_ready_o        (req_ready_o),
      .wdata_line_ready_i (wdata_line_ready_i),
      .wdata_line_slot_i  (wdata_line_slot_i),
      .wdata_line_take_o  (wdata_line_take_o),
      .verdict_next_i     (verdict_next),
      .verdict_full_i     (verdict_full),
      .verdict_admit_o    (verdict_admit),
      .verdict_valid_i    (verdict_valid),
      .s1_valid_i         (s1_valid_q),
      .s2_valid_i         (s2_valid_q),
      .s3_valid_i         (s3_valid_q),
      .s4_valid_i         (s4_valid_q),
      .s1_i               (s1),
      .s2_i               (s2_q),
      .s3_i               (s3_q),
      .s4_i               (s4_q),
      .s4_tag_write_i     (tag_wr_slot),
      .walk_s5_i          (walk_s5_q),
      .walk_s5_set_i      (walk_set_q),
      .op_room_i          (op_room),
      .rq_insert_i        (rq_insert),
      .rq_requeue_i       (rq_requeue),
      .rq_wait_i          (rq_wait),
      .rq_ready_now_i     (rq_ready_now),
      .rq_retire_i        (rq_retire),
      .ecc_keep_i         (ecc_keep),
      .poison_clr_i       (poison_clr),
      .poison_clr_halves_i(poison_clr_halves),
      .scrub_found_i      (scrub_found),
      .scrub_found_way_i  (scrub_found_way),
      .recount_row_o      (recount_row),
      .recount_counted_o  (recount_counted),
      .recount_end_o      (recount_end),
      .mshr_done_valid_i  (done_valid_q),
      .mshr_done_idx_i    (done_idx_q),
      .mshr_done_line_i   (done_line_q),
      .mshr_done_take_o   (mshr_done_take_o),
      .mshr_free_i        (mshr_free_i),
      .wbb_free_i         (wbb_free_i),
      .wpt_free_i         (wpt_free_i),
      .mem_wait_i         ((|mshr_busy_i) || (|wbb_busy_i)),
      .query_hit_i        (query_hit_i),
      .query_all_i        (query_all_i),
      .ecc_retry_i        (ecc_retry_i),
      .ecc_retry_req_i    (ecc_retry_req_i),
      .ecc_retry_way_i    (ecc_retry_way_i),
      .ecc_retry_wslot_i  (ecc_retry_wslot_i),
      .ecc_retry_scrub_i  (ecc_retry_scrub_i),
      .ecc_room_o         (ecc_room_o),
      .poison_ins_i       (poison_ins_i),
      .poison_ins_line_i  (poison_ins_line_i),
      .poison_ins_half_i  (poison_ins_half_i),
      .poison_err_valid_o (poison_err_valid),
      .poison_err_o       (poison_err),
      .walk_valid_i       (walk_valid_q),
      .walk_pass_i        (walk_pass_q),
      .walk_take_o        (walk_take_o),
      .go_o               (go),
      .line_o             (s0_line),
      .src_o              (s0_src),
      .pick_older_o       (s0_older),
      .older_o            (s0_older_stage),
      .young_o            (s0_young_stage)
  );

  assign cam_valid_o     = go;

  // The full poison table is reported from a register, so that the data
  // store's insert does not reach the error log in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_err_valid_o <= 1'b0;
    end else begin
      poison_err_valid_o <= poison_err_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    poison_err_o <= poison_err;
  end

  assign mshr_cam_line_o = s0_line;
  assign mshr_cam_set_o  = set_of(s0_line);
  assign cam_line_o      = s0_line;
  assign tag_rd_set      = set_of(s0_line);

  // Only a request that issues reads the rows, because the read command is
  // registered.
  assign tag_rd          = go;

  // PINS
  // Entries matched in S1 to S4 stay until their request leaves S4. The miss
  // side pins for S1 itself from its registered lookup, so these pins come
  // from registers only. An entry that frees in this cycle is hidden from the
  // S0 lookup rather than pinned, which keeps the lookup out of the free path.
  always_comb begin
    mshr_pin_o = '0;
    wbb_pin_o  = '0;
    wpt_pin_o  = '0;
    if (s2_valid_q && s2_q.mshr_hit) mshr_pin_o[s2_q.mshr_idx] = 1'b1;
    if (s3_valid_q && s3_q.mshr_hit) mshr_pin_o[s3_q.mshr_idx] = 1'b1;
    if (s4_valid_q && s4_q.mshr_hit) mshr_pin_o[s4_q.mshr_idx] = 1'b1;
    if (s2_valid_q && s2_q.wbb_hit) wbb_pin_o[s2_q.wbb_idx] = 1'b1;
    if (s3_valid_q && s3_q.wbb_hit) wbb_pin_o[s3_q.wbb_idx] = 1'b1;
    if (s4_valid_q && s4_q.wbb_hit) wbb_pin_o[s4_q.wbb_idx] = 1'b1;
    if (s2_valid_q && s2_q.wpt_hit) wpt_pin_o[s2_q.wpt_idx] = 1'b1;
    if (s3_valid_q && s3_q.wpt_hit) wpt_pin_o[s3_q.wpt_idx] = 1'b1;
    if (s4_valid_q && s4_q.wpt_hit) wpt_pin_o[s4_q.wpt_idx] = 1'b1;
  end

  // QUOTAS
  // The quota unit answers a query a cycle later. It is asked for the request
  // in S2, and counts the requests in S3 and S4 as allocations.
  logic                   at_quota;
  logic                   quota_add;
  logic [Cfg.NumWays-1:0] quota_remove;
  logic                   quota_over;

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

  mxl_quota #(
      .Cfg        (Cfg),
      .cfg_bcast_t(cfg_bcast_t)
  ) u_quota (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .query_part_i (s2_q.sreq.req.part),
      .s2_valid_i   (s3_valid_q),
      .s2_part_i    (s3_q.sreq.req.part),
      .s3_valid_i   (s4_valid_q),
      .s3_part_i    (s4_q.sreq.req.part),
      .at_quota_o   (at_quota),
      .add_i        (quota_add),
      .add_part_i   (s4_q.sreq.req.part),
      .remove_i     (walk_s5_q ? walk_remove_q : quota_remove),
      .remove_part_i(walk_s5_q ? walk_remove_part_q : row_parts(s4_look_q.row)),
      .row_valid_i  (row_valid(s4_look_q.row)),
      .bad_i        (s4_valid_q ? s4_look_q.parity_err : '0),
      .count_row_i  (recount_row),
      .counted_i    (recount_counted),
      .pass_end_i   (recount_end),
      .over_part_i  (walk_pass_q.part),
      .over_o       (quota_over)
  );

  // S3 LOOKUP
  lookup_t s3_look;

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
      .tag_row_i        (tag_row),
      .parity_err_i     (tag_parity_err),
      .nru_row_i        (nru_row),
      .mshr_busy_i      (mshr_busy_i),
      .mshr_busy_count_i(mshr_busy_count_i),
      .wbb_busy_i       (wbb_busy_i),
      .verdict_valid_i  (s3_verdict_valid),
      .verdict_pass_i   (s3_verdict_pass),
      .at_quota_i       (at_quota),
      .miss_i           (event_o.miss),
      .miss_part_i      (event_o.part),
      .look_o           (s3_look)
  );

  // PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s4_look_q  <= '0;
    end else begin
      s1_valid_q <= go;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s4_look_q  <= s3_look;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_older_q       <= s0_older;
    s1_older_stage_q <= s0_older_stage;
    s1_young_stage_q <= s0_young_stage;
    s1_line_q        <= s0_line;
    s1_src_q         <= s0_src;
    s2_q             <= s1;
    s3_q             <= s2_q;
    s4_q             <= s3_q;
  end

  // S1 MERGE
  // The line and source come from their own registers, so the S0 interlock
  // reads no merge. The miss side's lookup results arrive here from its
  // registers. A tag pass names its MSHR itself.
  always_comb begin
    s1               = s1_older_q ? s1_older_stage_q : s1_young_stage_q;
    s1.sreq.req.line = s1_line_q;
    s1.src           = s1_src_q;
    if (s1_src_q != SrcDone) begin
      s1.mshr_hit = mshr_cam_hit_i;
      s1.mshr_idx = mshr_cam_idx_i;
    end
    s1.wbb_hit  = wbb_cam_hit_i;
    s1.wbb_idx  = wbb_cam_idx_i;
    s1.wpt_hit  = wpt_cam_hit_i;
    s1.wpt_idx  = wpt_cam_idx_i;
    s1.reserved = mshr_reserved_i;
  end

  // S4 DECISION
  logic       mshr_alloc;
  logic       mshr_target;
  logic       mshr_wmerge;
  target_t    target;
  logic       op_valid;
  logic       decide_tag_wr;
  tag_row_t   decide_tag_row;
  logic       decide_wbb_alloc;
  line_addr_t decide_wbb_line;
  logic       decide_op_valid;
  op_t        decide_op;

  assign mshr_view_idx_o = s3_q.mshr_idx;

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
      .s3_verdict_valid_i  (s3_verdict_valid),
      .s3_verdict_pass_i   (s3_verdict_pass),
      .s3_row_valid_i      (row_valid(tag_row)),
      .s3_parity_err_i     (tag_parity_err),
      .valid_i             (s4_valid_q),
      .stage_i             (s4_q),
      .look_i              (s4_look_q),
      .mshr_kind_i         (mshr_view_kind_i),
      .mshr_closed_i       (mshr_view_closed_i),
      .mshr_wmerged_i      (mshr_view_wmerged_i),
      .mshr_targets_full_i (mshr_view_targets_full_i),
      .mshr_has_way_i      (mshr_view_has_way_i),
      .mshr_way_i          (mshr_view_way_i),
      .mshr_fill_err_i     (mshr_view_fill_err_i),
      .mshr_wtargets_full_i(mshr_view_wtargets_full_i),
      .mshr_any_free_i     (!(&mshr_busy_i)),
      .wbb_any_free_i      (!(&wbb_busy_i)),
      .tag_wr_o            (decide_tag_wr),
      .tag_row_o           (decide_tag_row),
      .nru_wr_o            (nru_wr),
      .nru_row_o           (nru_wr_row),
      .mshr_alloc_o        (mshr_alloc),
      .mshr_kind_o         (mshr_alloc_kind_o),
      .mshr_has_way_o      (mshr_alloc_has_way_o),
      .mshr_way_o          (mshr_alloc_way_o),
      .mshr_target_o       (mshr_target),
      .mshr_wmerge_o       (mshr_wmerge),
      .target_o            (target),
      .halves_o            (mshr_wmerge_halves_o),
      .mshr_pass_o         (mshr_pass_o),
      .wbb_alloc_o         (decide_wbb_alloc),
      .wbb_line_o          (decide_wbb_line),
      .wbb_book_o          (wbb_book_o),
      .op_valid_o          (decide_op_valid),
      .op_o                (decide_op),
      .rq_insert_o         (rq_insert),
      .rq_requeue_o        (rq_requeue),
      .rq_wait_o           (rq_wait),
      .rq_ready_now_o      (rq_ready_now),
      .rq_retire_o         (rq_retire),
      .ecc_keep_o          (ecc_keep),
      .quota_add_o         (quota_add),
      .quota_remove_o      (quota_remove),
      .poison_clr_o        (poison_clr),
      .scrub_found_o       (scrub_found),
      .scrub_way_o         (scrub_found_way),
      .poison_clr_halves_o (poison_clr_halves),
      .verdict_consume_o   (verdict_consume),
      .event_o             (event_o),
      .err_valid_o         (err_valid_o),
      .err_o               (err_o)
  );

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
      .over_quota_i(quota_over),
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

  assign walk_result_o       = walk_s5_q;
  assign walk_again_o        = walk_again_q;
  assign tag_wr              = walk_s5_q || (decide_tag_wr && !walk_s4);
  assign tag_wr_row          = walk_s5_q ? walk_tag_row_q : decide_tag_row;
  assign tag_wr_set          = walk_s5_q ? walk_set_q : set_of(s4_q.sreq.req.line);
  assign tag_wr_slot         = walk_s5_q || (s4_valid_q && s4_look_q.tag_write);
  assign wbb_alloc_o         = walk_s5_q ? walk_wbb_alloc_q : decide_wbb_alloc;
  assign wbb_alloc_line_o    = walk_s5_q ? walk_wbb_line_q : decide_wbb_line;
  assign wbb_alloc_idx_o     = walk_s5_q ? walk_wbb_idx_q : s4_look_q.wbb_free_idx;
  assign op_valid            = walk_s5_q ? walk_op_valid_q : decide_op_valid;
  assign op_o                = walk_s5_q ? walk_op_q : decide_op;
  assign op_valid_o          = op_valid;

  // An allocating request names the free entry S3 picked for it.
  assign mshr_alloc_o        = mshr_alloc;
  assign mshr_alloc_idx_o    = s4_look_q.mshr_free_idx;
  assign mshr_alloc_line_o   = s4_q.sreq.req.line;
  assign mshr_alloc_crit_o   = s4_q.sreq.req.crit_half;
  assign mshr_target_o       = mshr_target;
  // A request that matched an MSHR can only target or merge into it, and one
  // that did not can only allocate, so the match picks the index.
  assign mshr_target_idx_o   = s4_q.mshr_hit ? s4_q.mshr_idx : s4_look_q.mshr_free_idx;
  assign mshr_target_read_o  = target;
  assign mshr_wmerge_o       = mshr_wmerge;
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
  assert property (tag_wr |-> tag_wr_slot);
  a_walk_alone :
  assert property (walk_s5_q |-> !s4_valid_q);
  a_walk_part_held :
  assert property (walk_s4 |-> $stable(walk_pass_q.part));
  a_op_room :
  assert property (op_valid_o |-> op_room_i != '0);

  a_verdict_registered :
  assert property (s4_valid_q && s4_q.src != SrcEccRetry && s4_q.sreq.req.op == ReqWrite &&
                   s4_q.sreq.req.excl |->
                   s4_look_q.verdict_valid == verdict_valid[s4_q.sreq.verdict] &&
                   (!s4_look_q.verdict_valid ||
                    s4_look_q.verdict_pass == verdict_pass[s4_q.sreq.verdict]));

  // No line is valid in two ways of a set.
  for (genvar i = 0; i < Cfg.NumWays; i++) begin : g_way
    for (genvar j = i + 1; j < Cfg.NumWays; j++) begin : g_pair
      a_line_in_one_way :
      assert property (s3_valid_q && tag_row[i].valid && tag_row[j].valid &&
                       !tag_parity_err[i] && !tag_parity_err[j] |-> tag_row[i].tag != tag_row[j].tag);
    end
  end
`endif

endmodule
