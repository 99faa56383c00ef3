// Front of the slice pipeline: S0 with its request queues, the tag and NRU arrays and the quota counts.
module mxl_slice_intake #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type excl_verdict_t = mxl_pkg::excl_verdict_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type sreq_t = mxl_slice_pkg::sreq_t,
    parameter type stage_t = mxl_slice_pkg::stage_t,
    parameter type wait_t = mxl_slice_pkg::wait_t,
    parameter type walk_pass_t = mxl_slice_pkg::walk_pass_t,
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned NumWbb = Cfg.NumWbb,
    localparam int unsigned NumWpt = Cfg.NumWpt,
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned PartW = $clog2(Cfg.NumPartitions),
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW,
    localparam int unsigned RoomW = $clog2(mxl_slice_pkg::OpQueueDepth + 1),
    localparam int unsigned GroupNum = mxl_slice_pkg::QueryGroups
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_bcast_t cfg_i,
    output logic init_done_o,
    // NEW REQUESTS
    input logic req_valid_i,
    input line_req_t req_i,
    output logic req_ready_o,
    input logic [Cfg.NumPorts-1:0] wdata_line_ready_i,
    input logic [Cfg.NumPorts-1:0][SlotW-1:0] wdata_line_slot_i,
    output logic [Cfg.NumPorts-1:0] wdata_line_take_o,
    input logic excl_verdict_valid_i,
    input excl_verdict_t excl_verdict_i,
    // MISS SIDE
    output logic cam_valid_o,
    output logic [LineW-1:0] cam_line_o,
    output logic [SetW-1:0] cam_set_o,
    input logic mshr_done_valid_i,
    input logic [MshrIdxW-1:0] mshr_done_idx_i,
    input logic [LineW-1:0] mshr_done_line_i,
    output logic mshr_done_take_o,
    input logic [NumMshrs-1:0] mshr_free_i,
    input logic [NumWbb-1:0] wbb_free_i,
    input logic [NumWpt-1:0] wpt_free_i,
    input logic [NumMshrs-1:0] mshr_busy_i,
    input logic [NumWbb-1:0] wbb_busy_i,
    // DATA STORE
    input logic [RoomW-1:0] op_room_i,
    input logic op_booked_i,  // an op is booked in this cycle
    input logic [GroupNum-1:0] query_hit_i,
    input logic [GroupNum-1:0] query_all_i,
    input logic ecc_retry_i,
    input line_req_t ecc_retry_req_i,
    input logic [WayW-1:0] ecc_retry_way_i,
    input logic [SlotW-1:0] ecc_retry_wslot_i,
    input logic ecc_retry_scrub_i,
    output logic [2:0] ecc_room_o,
    input logic poison_ins_i,
    input logic [LineW-1:0] poison_ins_line_i,
    input logic poison_ins_half_i,
    output logic poison_err_valid_o,
    output err_t poison_err_o,
    // MAINTENANCE
    input logic walk_valid_i,
    input walk_pass_t walk_pass_i,
    output logic walk_take_o,
    output walk_pass_t walk_pass_o,  // registered offer
    // S1 TO THE BACK END
    output logic s1_valid_o,
    output logic s1_older_o,  // s1_older_stage_o goes on
    output stage_t s1_older_stage_o,
    output stage_t s1_young_stage_o,
    output logic [LineW-1:0] s1_line_o,
    output mxl_slice_pkg::src_e s1_src_o,
    output mxl_slice_pkg::tag_row_t tag_row_o,
    output logic [Cfg.NumWays-1:0] tag_parity_err_o,
    output mxl_slice_pkg::nru_row_t nru_row_o,
    output logic verdict_valid_o,  // of the request in S3
    output logic verdict_pass_o,
    output logic at_quota_o,  // of the request in S3
    output logic quota_over_o,
    // STAGES OF THE BACK END
    input logic [PartW-1:0] s2_part_i,
    input logic [PartW-1:0] s3_part_i,
    // Only the request, the replay fields and the verdict number of S4 are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_t s4_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tag_write_slot_i,  // S4 or S5 keeps the next tag cycle
    input logic walk_s5_i,
    input logic [SetW-1:0] walk_s5_set_i,
    // S4 AND S5 DECISIONS
    input logic tag_wr_i,
    input logic [SetW-1:0] tag_wr_set_i,
    input mxl_slice_pkg::tag_row_t tag_wr_row_i,
    input logic nru_wr_i,
    input mxl_slice_pkg::nru_row_t nru_wr_row_i,
    input logic rq_insert_i,
    input logic rq_requeue_i,
    input wait_t rq_wait_i,
    input logic rq_retire_i,
    input logic ecc_keep_i,
    input logic poison_clr_i,
    input logic [1:0] poison_clr_halves_i,
    input logic scrub_found_i,
    input logic [WayW-1:0] scrub_found_way_i,
    input logic verdict_consume_i,
    input logic quota_add_i,
    input logic [Cfg.NumWays-1:0] quota_remove_i,
    input logic [Cfg.NumWays-1:0][PartW-1:0] quota_remove_part_i,
    input logic [Cfg.NumWays-1:0] quota_row_valid_i,
    input logic [Cfg.NumWays-1:0] quota_bad_i
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned RqDepth = Cfg.ReplayDepth;
  localparam int unsigned RqCountW = $clog2(Cfg.ReplayDepth + 1);

  // Takes the whole line address and reads its set field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(line_addr_t line);
    return line[NumSliceBits+:SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGES S1 TO S4 AS S0 SEES THEM
  // S0 reads only the line and the source of each stage. They are followed
  // here from the S1 registers, as the back end moves them, so that the
  // interlock starts at flops of this block.
  logic       go;
  line_addr_t s0_line;
  src_e       s0_src;
  logic       s0_older;
  stage_t     s0_older_stage;
  stage_t     s0_young_stage;
  logic       s1_valid_q;
  logic       s1_older_q;
  stage_t     s1_older_stage_q;
  stage_t     s1_young_stage_q;
  line_addr_t s1_line_q;
  src_e       s1_src_q;
  logic       s2_valid_q;
  logic       s3_valid_q;
  logic       s4_valid_q;
  line_addr_t s2_line_q;
  line_addr_t s3_line_q;
  line_addr_t s4_line_q;
  src_e       s2_src_q;
  src_e       s3_src_q;
  src_e       s4_src_q;
  stage_t     s1;
  stage_t     s2;
  stage_t     s3;
  stage_t     s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_line_q <= s1_line_q;
    s3_line_q <= s2_line_q;
    s4_line_q <= s3_line_q;
    s2_src_q  <= s1_src_q;
    s3_src_q  <= s2_src_q;
    s4_src_q  <= s3_src_q;
  end

  always_comb begin
    s1               = '0;
    s1.src           = s1_src_q;
    s1.sreq.req.line = s1_line_q;
    s2               = '0;
    s2.src           = s2_src_q;
    s2.sreq.req.line = s2_line_q;
    s3               = '0;
    s3.src           = s3_src_q;
    s3.sreq.req.line = s3_line_q;
    s4               = '0;
    s4.src           = s4_src_q;
    s4.sreq.req.line = s4_line_q;
  end

  // TAG AND NRU ARRAYS
  // The read command comes from S0 and the write command from S4 or S5, and
  // both are registered inside the arrays, so every macro input leaves a flop
  // of this block.
  logic tag_init_done;
  logic nru_init_done;
  logic init_done;

  assign init_done   = tag_init_done && nru_init_done;
  assign init_done_o = init_done;

  mxl_tag_array #(
      .Cfg      (Cfg),
      .tag_row_t(tag_row_t)
  ) u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (tag_init_done),
      .rd_req_i       (go),
      .rd_set_i       (set_of(s0_line)),
      .rd_row_o       (tag_row_o),
      .rd_parity_err_o(tag_parity_err_o),
      .wr_slot_i      (tag_write_slot_i),
      .wr_req_i       (tag_wr_i),
      .wr_set_i       (tag_wr_set_i),
      .wr_row_i       (tag_wr_row_i)
  );

  mxl_nru #(
      .Cfg      (Cfg),
      .nru_row_t(nru_row_t)
  ) u_nru (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(nru_init_done),
      .rd_req_i   (go),
      .rd_set_i   (set_of(s0_line)),
      .rd_row_o   (nru_row_o),
      .wr_req_i   (nru_wr_i),
      .wr_set_i   (set_of(s4_line_q)),
      .wr_row_i   (nru_wr_row_i)
  );

  // REGISTERED OFFERS AND TAKES
  // The maintenance pass, the MSHR completion and the write data of each port
  // are offered to S0 from registers of this block, and their takes leave
  // from registers a cycle after S0 takes them. A copy is therefore dropped
  // in the cycle S0 takes it and in the next, while its source still offers
  // what was taken. The write data of a port can then be taken every third
  // cycle, which is more than the two flits of a line allow.
  logic                          walk_valid_q;
  walk_pass_t                    walk_pass_q;
  logic                          walk_take;
  logic                          walk_take_q;
  logic                          done_valid_q;
  logic       [    MshrIdxW-1:0] done_idx_q;
  line_addr_t                    done_line_q;
  logic                          done_take;
  logic                          done_take_q;
  logic       [Cfg.NumPorts-1:0] line_ready_q;
  logic       [Cfg.NumPorts-1:0] line_take;
  logic       [Cfg.NumPorts-1:0] line_take_q;
  logic       [       RoomW-1:0] op_room_q;
  logic                          op_booked_q;
  logic       [       RoomW-1:0] op_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_take_q  <= 1'b0;
      done_valid_q <= 1'b0;
      done_take_q  <= 1'b0;
      line_ready_q <= '0;
      line_take_q  <= '0;
      op_room_q    <= '0;
      op_booked_q  <= 1'b0;
    end else begin
      walk_valid_q <= walk_valid_i && !walk_take && !walk_take_q;
      walk_take_q  <= walk_take;
      done_valid_q <= mshr_done_valid_i && !done_take && !done_take_q;
      done_take_q  <= done_take;
      line_ready_q <= wdata_line_ready_i & ~line_take & ~line_take_q;
      line_take_q  <= line_take;
      op_room_q    <= op_room_i;
      op_booked_q  <= op_booked_i;
    end
  end

  always_ff @(posedge clk_i) begin
    walk_pass_q <= walk_pass_i;
    done_idx_q  <= mshr_done_idx_i;
    done_line_q <= mshr_done_line_i;
  end

  assign walk_take_o       = walk_take_q;
  assign walk_pass_o       = walk_pass_q;
  assign mshr_done_take_o  = done_take_q;
  assign wdata_line_take_o = line_take_q;

  // The data-store queue's room of the last cycle, less the op booked in it,
  // is never more than its room now, because only a booking takes room.
  assign op_room           = op_room_q - RoomW'(op_booked_q);

  // EXCLUSIVE VERDICTS
  // The back end asks for the verdict of the request in S3, whose number
  // follows S1 and S2 here. A verdict that arrives while the request is in S3
  // is left to its replay, so that the monitor's input reaches no output.
  logic                   verdict_admit;
  logic [   VerdictW-1:0] verdict_next;
  logic                   verdict_full;
  logic [NumVerdicts-1:0] verdict_valid;
  logic [NumVerdicts-1:0] verdict_pass;
  logic [   VerdictW-1:0] verdict_s2_q;
  logic [   VerdictW-1:0] verdict_s3_q;

  always_ff @(posedge clk_i) begin
    verdict_s2_q <= s1_older_q ? s1_older_stage_q.sreq.verdict : s1_young_stage_q.sreq.verdict;
    verdict_s3_q <= verdict_s2_q;
  end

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
      .consume_i    (verdict_consume_i),
      .consume_idx_i(s4_i.sreq.verdict),
      .query_idx_i  (verdict_s3_q),
      .query_valid_o(verdict_valid_o),
      .query_pass_o (verdict_pass_o),
      .valid_o      (verdict_valid),
      .pass_o       (verdict_pass)
  );

  // INPUT QUEUE
  // The ready comes from registered state alone, so the crossbar's arbiter
  // never waits on the S0 choice. An exclusive write takes its verdict number
  // at the handshake, because its verdict returns a fixed time after the
  // crossbar's tap and may arrive while the write still waits here.
  logic                               head_valid;
  line_req_t                          head;
  logic      [VerdictW-1:0]           head_verdict;
  logic                               head_take;
  logic                               head_hold;

  // Sets held in the next cycle: S1 to S3 move on to S2 to S4, and a
  // maintenance pass in S4 moves on to S5.
  logic      [         3:0]           busy_valid;
  logic      [         3:0][SetW-1:0] busy_set;

  assign busy_valid = {s4_valid_q && s4_src_q == SrcMaint, s3_valid_q, s2_valid_q, s1_valid_q};
  assign busy_set   = {set_of(s4_line_q), set_of(s3_line_q), set_of(s2_line_q), set_of(s1_line_q)};

  mxl_slice_inq #(
      .Cfg       (Cfg),
      .line_req_t(line_req_t),
      .Depth     (InputDepth)
  ) u_inq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .open_i       (init_done && !verdict_full),
      .busy_valid_i (busy_valid),
      .busy_set_i   (busy_set),
      .head_hold_i  (head_hold),
      .in_valid_i   (req_valid_i),
      .in_i         (req_i),
      .in_verdict_i (verdict_next),
      .in_ready_o   (req_ready_o),
      .out_valid_o  (head_valid),
      .out_o        (head),
      .out_verdict_o(head_verdict),
      .out_take_i   (head_take)
  );

  assign verdict_admit = req_valid_i && req_ready_o && req_i.op == ReqWrite && req_i.excl;

  // ECC RETRY QUEUE
  logic                            ecc_valid;
  logic                            ecc_retry_pass;
  line_req_t                       ecc_head;
  way_t                            ecc_head_way;
  logic      [SlotW-1:0]           ecc_head_wslot;
  logic      [      2:0]           ecc_busy;
  logic      [      2:0][SetW-1:0] ecc_query_set;
  logic                            ecc_take;
  logic      [      2:0]           ecc_query_write;

  mxl_ecc_retry #(
      .Cfg       (Cfg),
      .line_req_t(line_req_t)
  ) u_ecc_retry (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (ecc_retry_i),
      .push_req_i   (ecc_retry_req_i),
      .push_way_i   (ecc_retry_way_i),
      .push_wslot_i (ecc_retry_wslot_i),
      .push_scrub_i (ecc_retry_scrub_i),
      .room_o       (ecc_room_o),
      .head_valid_o (ecc_valid),
      .head_retry_o (ecc_retry_pass),
      .head_req_o   (ecc_head),
      .head_way_o   (ecc_head_way),
      .head_wslot_o (ecc_head_wslot),
      .take_i       (ecc_take),
      .done_i       (s4_valid_q && s4_src_q == SrcEccRetry),
      .keep_i       (ecc_keep_i),
      .query_set_i  (ecc_query_set),
      .query_write_i(ecc_query_write),
      .query_busy_o (ecc_busy)
  );

  // REPLAY QUEUE
  // A request that waits for any free MSHR or WBB entry is ready at once
  // when one is free already.
  logic rq_ready_now;

  assign rq_ready_now = (rq_wait_i.kind == WaitFreeMshr && !(&mshr_busy_i)) ||
      (rq_wait_i.kind == WaitFreeWbb && !(&wbb_busy_i));

  logic  [ RqDepth-1:0] rq_cam;
  logic  [RqCountW-1:0] rq_free;
  logic                 rq_out_valid;
  logic  [     RqW-1:0] rq_out_slot;
  sreq_t                rq_out_sreq;
  logic                 rq_take;

  mxl_replay_queue #(
      .Cfg   (Cfg),
      .sreq_t(sreq_t),
      .wait_t(wait_t)
  ) u_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cam_line_i     (s0_line),
      .cam_match_o    (rq_cam),
      .free_count_o   (rq_free),
      .ins_valid_i    (rq_insert_i),
      .ins_requeue_i  (rq_requeue_i),
      .ins_slot_i     (s4_i.rq_slot),
      .ins_sreq_i     (s4_i.sreq),
      .ins_wait_i     (rq_wait_i),
      .ins_ready_now_i(rq_ready_now),
      .ins_older_i    (s4_i.rq_match),
      .retire_valid_i (rq_retire_i),
      .retire_slot_i  (s4_i.rq_slot),
      .out_valid_o    (rq_out_valid),
      .out_slot_o     (rq_out_slot),
      .out_sreq_o     (rq_out_sreq),
      .out_take_i     (rq_take),
      .mshr_free_i    (mshr_free_i),
      .wbb_free_i     (wbb_free_i),
      .wpt_free_i     (wpt_free_i),
      .any_mshr_free_i(|mshr_free_i),
      .any_wbb_free_i (|wbb_free_i),
      .verdict_valid_i(verdict_valid)
  );

  // POISON TABLE
  logic [1:0] poison_halves;
  logic       poison_full;
  logic       maint_unpoison;

  // An invalidate of one line by maintenance discards the line, so it also
  // discards the record of its lost halves.
  assign maint_unpoison = s4_valid_q && s4_src_q == SrcMaint && walk_pass_q.line_op &&
      walk_pass_q.op inside {MaintInvalidate, MaintCleanInvalidate};

  // A range walk clears its lines' entries at the pass of its last set.
  logic range_unpoison;
  logic last_set;

  assign last_set = set_of(s4_line_q) == SetW'(Cfg.NumSets - 1);
  assign range_unpoison = s4_valid_q && s4_src_q == SrcMaint && walk_pass_q.range &&
      walk_pass_q.op inside {MaintInvalidate, MaintCleanInvalidate} && last_set;

  mxl_poison #(
      .Cfg(Cfg)
  ) u_poison (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cam_line_i  (s0_line),
      .cam_halves_o(poison_halves),
      .ins_valid_i (poison_ins_i),
      .ins_line_i  (poison_ins_line_i),
      .ins_half_i  (poison_ins_half_i),
      .ins_full_o  (poison_full),
      .clr_valid_i (poison_clr_i || maint_unpoison),
      .clr_line_i  (s4_line_q),
      .clr_halves_i(maint_unpoison ? 2'b11 : poison_clr_halves_i),
      .clr_range_i (range_unpoison),
      .clr_first_i (walk_pass_q.first),
      .clr_last_i  (walk_pass_q.last)
  );

  // The full table is reported from a register, so that the data store's
  // insert does not reach the error log in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_err_valid_o <= 1'b0;
    end else begin
      poison_err_valid_o <= poison_full;
    end
  end

  always_ff @(posedge clk_i) begin
    poison_err_o      <= '0;
    poison_err_o.kind <= ErrPoisonFull;
    poison_err_o.line <= poison_ins_line_i;
    poison_err_o.set  <= set_of(poison_ins_line_i);
    poison_err_o.half <= poison_ins_half_i;
    poison_err_o.resp <= RespSlverr;
  end

  // SOURCE CHOICE
  stage_t older;
  stage_t young;
  logic   recount_row;
  logic   recount_counted;
  logic   recount_end;

  mxl_slice_source #(
      .Cfg        (Cfg),
      .line_req_t (line_req_t),
      .cfg_bcast_t(cfg_bcast_t),
      .sreq_t     (sreq_t),
      .stage_t    (stage_t),
      .walk_pass_t(walk_pass_t)
  ) u_source (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .init_done_i       (init_done),
      .s1_valid_i        (s1_valid_q),
      .s2_valid_i        (s2_valid_q),
      .s3_valid_i        (s3_valid_q),
      .s4_valid_i        (s4_valid_q),
      .s1_i              (s1),
      .s2_i              (s2),
      .s3_i              (s3),
      .s4_i              (s4),
      .s4_tag_write_i    (tag_write_slot_i),
      .walk_s5_i         (walk_s5_i),
      .walk_s5_set_i     (walk_s5_set_i),
      .op_room_i         (op_room),
      .rq_free_i         (rq_free),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .head_verdict_i    (head_verdict),
      .head_take_o       (head_take),
      .head_hold_o       (head_hold),
      .wdata_line_ready_i(line_ready_q),
      .wdata_line_slot_i (wdata_line_slot_i),
      .wdata_line_take_o (line_take),
      .done_valid_i      (done_valid_q),
      .done_idx_i        (done_idx_q),
      .done_line_i       (done_line_q),
      .mshr_done_take_o  (done_take),
      .ecc_valid_i       (ecc_valid),
      .ecc_retry_i       (ecc_retry_pass),
      .ecc_head_i        (ecc_head),
      .ecc_way_i         (ecc_head_way),
      .ecc_wslot_i       (ecc_head_wslot),
      .ecc_busy_i        (ecc_busy),
      .ecc_query_set_o   (ecc_query_set),
      .ecc_query_write_o (ecc_query_write),
      .ecc_take_o        (ecc_take),
      .rq_valid_i        (rq_out_valid),
      .rq_slot_i         (rq_out_slot),
      .rq_sreq_i         (rq_out_sreq),
      .rq_take_o         (rq_take),
      .walk_valid_i      (walk_valid_q),
      .walk_pass_i       (walk_pass_q),
      .walk_take_o       (walk_take),
      .scrub_found_i     (scrub_found_i),
      .scrub_found_way_i (scrub_found_way_i),
      .recount_row_o     (recount_row),
      .recount_counted_o (recount_counted),
      .recount_end_o     (recount_end),
      .query_hit_i       (query_hit_i),
      .query_all_i       (query_all_i),
      .go_o              (go),
      .line_o            (s0_line),
      .src_o             (s0_src),
      .pick_older_o      (s0_older),
      .older_o           (older),
      .young_o           (young)
  );

  // CAM RESULTS
  // The miss side answers its own lookups, from the line in S1.
  function automatic stage_t with_cam(stage_t stage);
    stage_t result;
    result          = stage;
    result.rq_match = rq_cam;
    result.poison   = poison_halves;
    return result;
  endfunction

  assign s0_older_stage = with_cam(older);
  assign s0_young_stage = with_cam(young);

  // S1 REGISTERS
  // The older and the younger candidate are registered apart and merged by
  // the back end, so the last select of S0 reaches only the line, the source
  // and the array commands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= go;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_older_q       <= s0_older;
    s1_older_stage_q <= s0_older_stage;
    s1_young_stage_q <= s0_young_stage;
    s1_line_q        <= s0_line;
    s1_src_q         <= s0_src;
  end

  assign s1_valid_o       = s1_valid_q;
  assign s1_older_o       = s1_older_q;
  assign s1_older_stage_o = s1_older_stage_q;
  assign s1_young_stage_o = s1_young_stage_q;
  assign s1_line_o        = s1_line_q;
  assign s1_src_o         = s1_src_q;

  // The miss side searches its tables with the line of S1, so that neither a
  // new request nor the S0 choice reaches its lookup in the same cycle. Its
  // registered answer joins the request in S2.
  assign cam_valid_o      = s1_valid_q;
  assign cam_line_o       = s1_line_q;
  assign cam_set_o        = set_of(s1_line_q);

  // QUOTAS
  // The quota unit answers a query a cycle later. It is asked for the request
  // in S2, and counts the requests in S3 and S4 as allocations.
  mxl_quota #(
      .Cfg        (Cfg),
      .cfg_bcast_t(cfg_bcast_t)
  ) u_quota (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .query_part_i (s2_part_i),
      .s2_valid_i   (s3_valid_q),
      .s2_part_i    (s3_part_i),
      .s3_valid_i   (s4_valid_q),
      .s3_part_i    (s4_i.sreq.req.part),
      .at_quota_o   (at_quota_o),
      .add_i        (quota_add_i),
      .add_part_i   (s4_i.sreq.req.part),
      .remove_i     (quota_remove_i),
      .remove_part_i(quota_remove_part_i),
      .row_valid_i  (quota_row_valid_i),
      .bad_i        (quota_bad_i),
      .count_row_i  (recount_row),
      .counted_i    (recount_counted),
      .pass_end_i   (recount_end),
      .over_part_i  (walk_pass_q.part),
      .over_o       (quota_over_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_replay_room :
  assert property (rq_insert_i && !rq_requeue_i |-> rq_free != '0);
  a_no_ready_in_init :
  assert property (req_ready_o |-> init_done);
  a_take_once :
  assert property (!(walk_take && walk_take_q) && !(done_take && done_take_q) &&
                   (line_take & line_take_q) == '0);
  a_line_take_ready :
  assert property ((wdata_line_take_o & ~wdata_line_ready_i) == '0);

  a_stage_copy :
  assert property (s4_valid_q |-> s4_i.src == s4_src_q && s4_i.sreq.req.line == s4_line_q);

  // A verdict known in S3 is still known in S4, because only S4 consumes it.
  logic verdict_s4_known_q;
  logic [VerdictW-1:0] verdict_s4_q;

  always_ff @(posedge clk_i) begin
    verdict_s4_known_q <= verdict_valid_o;
    verdict_s4_q       <= verdict_s3_q;
  end

  a_verdict_kept :
  assert property (s4_valid_q && s4_src_q != SrcEccRetry && s4_i.sreq.req.op == ReqWrite &&
                   s4_i.sreq.req.excl && verdict_s4_known_q |->
                   s4_i.sreq.verdict == verdict_s4_q && verdict_valid[verdict_s4_q] &&
                   verdict_pass[verdict_s4_q] == $past(
      verdict_pass_o
  ));

  // An offered replay entry is taken within a bound while no MSHR or WBB entry
  // is busy, because nothing else then holds it back for long.
  localparam int unsigned ReplayBound = 256;
  int unsigned rq_stall_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_stall_cycles <= 0;
    end else if (!rq_out_valid || rq_take || (|mshr_busy_i) || (|wbb_busy_i)) begin
      rq_stall_cycles <= 0;
    end else begin
      rq_stall_cycles <= rq_stall_cycles + 1;
    end
  end

  a_replay_progress :
  assert property (rq_stall_cycles < ReplayBound);
`endif

endmodule
