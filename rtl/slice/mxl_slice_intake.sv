// S0 of the slice pipeline with the request queues it chooses from.
module mxl_slice_intake #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type line_req_t = mxl_pkg::line_req_t,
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
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW,
    localparam int unsigned VerdictW = mxl_slice_pkg::VerdictW,
    localparam int unsigned NumVerdicts = mxl_slice_pkg::NumVerdicts,
    localparam int unsigned RoomW = $clog2(mxl_slice_pkg::OpQueueDepth + 1),
    localparam int unsigned GroupNum = mxl_slice_pkg::QueryGroups
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_bcast_t cfg_i,
    input logic init_done_i,
    // NEW REQUESTS
    input logic req_valid_i,
    input line_req_t req_i,
    output logic req_ready_o,
    input logic [Cfg.NumPorts-1:0] wdata_line_ready_i,
    input logic [Cfg.NumPorts-1:0][SlotW-1:0] wdata_line_slot_i,
    output logic [Cfg.NumPorts-1:0] wdata_line_take_o,
    input logic [VerdictW-1:0] verdict_next_i,
    input logic verdict_full_i,
    output logic verdict_admit_o,
    input logic [NumVerdicts-1:0] verdict_valid_i,
    // STAGES S1 TO S4
    input logic s1_valid_i,
    input logic s2_valid_i,
    input logic s3_valid_i,
    input logic s4_valid_i,
    input stage_t s1_i,
    input stage_t s2_i,
    input stage_t s3_i,
    input stage_t s4_i,
    input logic s4_tag_write_i,  // S4 or S5 keeps the next tag cycle for a write
    input logic walk_s5_i,
    input logic [SetW-1:0] walk_s5_set_i,
    input logic [RoomW-1:0] op_room_i,
    // S4 DECISION
    input logic rq_insert_i,
    input logic rq_requeue_i,
    input wait_t rq_wait_i,
    input logic rq_ready_now_i,
    input logic rq_retire_i,
    input logic ecc_keep_i,
    input logic poison_clr_i,
    input logic [1:0] poison_clr_halves_i,
    input logic scrub_found_i,
    input logic [WayW-1:0] scrub_found_way_i,
    output logic recount_row_o,
    output logic recount_counted_o,
    output logic recount_end_o,
    // MSHR FILE, WRITE-BACK BUFFER AND WRITE-PENDING TABLE
    input logic mshr_done_valid_i,
    input logic [MshrIdxW-1:0] mshr_done_idx_i,
    input logic [LineW-1:0] mshr_done_line_i,
    output logic mshr_done_take_o,
    input logic [NumMshrs-1:0] mshr_free_i,
    input logic [NumWbb-1:0] wbb_free_i,
    input logic [NumWpt-1:0] wpt_free_i,
    input logic mem_wait_i,  // an entry waits on memory
    // DATA-STORE QUERIES AND ECC RETRIES
    input logic [GroupNum-1:0] query_hit_i,
    input logic [GroupNum-1:0] query_all_i,
    input logic ecc_retry_i,
    input line_req_t ecc_retry_req_i,
    input logic [WayW-1:0] ecc_retry_way_i,
    input logic [SlotW-1:0] ecc_retry_wslot_i,
    input logic ecc_retry_scrub_i,
    output logic [2:0] ecc_room_o,
    // POISON TABLE
    input logic poison_ins_i,
    input logic [LineW-1:0] poison_ins_line_i,
    input logic poison_ins_half_i,
    output logic poison_err_valid_o,
    output err_t poison_err_o,
    // MAINTENANCE
    input logic walk_valid_i,
    input walk_pass_t walk_pass_i,
    output logic walk_take_o,
    // LOOKUP
    output logic go_o,
    output logic [LineW-1:0] line_o,
    output mxl_slice_pkg::src_e src_o,
    output logic pick_older_o,  // older_o goes, else young_o
    output stage_t older_o,
    output stage_t young_o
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

  // INPUT QUEUE
  // The ready comes from registered state alone, so the crossbar's arbiter
  // never waits on the S0 choice. An exclusive write takes its verdict number
  // at the handshake, because its verdict returns a fixed time after the
  // crossbar's tap and may arrive while the write still waits here. With one
  // entry the queue is the skid, which S0 bypasses while it is empty.
  logic                     head_valid;
  line_req_t                head;
  logic      [VerdictW-1:0] head_verdict;
  logic                     head_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     head_hold;  // read by the queue, not by the skid
  /* verilator lint_on UNUSEDSIGNAL */

  if (InputDepth == 1) begin : g_skid
    mxl_slice_skid #(
        .line_req_t(line_req_t)
    ) u_skid (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .open_i       (init_done_i && !verdict_full_i),
        .in_valid_i   (req_valid_i),
        .in_i         (req_i),
        .in_verdict_i (verdict_next_i),
        .in_ready_o   (req_ready_o),
        .out_valid_o  (head_valid),
        .out_o        (head),
        .out_verdict_o(head_verdict),
        .out_take_i   (head_take)
    );
  end else begin : g_queue
    // Sets held in the next cycle: S1 to S3 move on to S2 to S4, and a
    // maintenance pass in S4 moves on to S5.
    logic [3:0]           busy_valid;
    logic [3:0][SetW-1:0] busy_set;

    assign busy_valid = {s4_valid_i && s4_i.src == SrcMaint, s3_valid_i, s2_valid_i, s1_valid_i};
    assign busy_set = {
      set_of(s4_i.sreq.req.line),
      set_of(s3_i.sreq.req.line),
      set_of(s2_i.sreq.req.line),
      set_of(s1_i.sreq.req.line)
    };

    mxl_slice_inq #(
        .Cfg       (Cfg),
        .line_req_t(line_req_t),
        .Depth     (InputDepth)
    ) u_inq (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .open_i       (init_done_i && !verdict_full_i),
        .busy_valid_i (busy_valid),
        .busy_set_i   (busy_set),
        .head_hold_i  (head_hold),
        .in_valid_i   (req_valid_i),
        .in_i         (req_i),
        .in_verdict_i (verdict_next_i),
        .in_ready_o   (req_ready_o),
        .out_valid_o  (head_valid),
        .out_o        (head),
        .out_verdict_o(head_verdict),
        .out_take_i   (head_take)
    );
  end

  assign verdict_admit_o = req_valid_i && req_ready_o && req_i.op == ReqWrite && req_i.excl;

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
      .done_i       (s4_valid_i && s4_i.src == SrcEccRetry),
      .keep_i       (ecc_keep_i),
      .query_set_i  (ecc_query_set),
      .query_write_i(ecc_query_write),
      .query_busy_o (ecc_busy)
  );

  // REPLAY QUEUE
  logic       [ RqDepth-1:0] rq_cam;
  logic       [RqCountW-1:0] rq_free;
  logic                      rq_out_valid;
  logic       [     RqW-1:0] rq_out_slot;
  sreq_t                     rq_out_sreq;
  logic                      rq_take;
  line_addr_t                s0_line;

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
      .ins_ready_now_i(rq_ready_now_i),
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
      .verdict_valid_i(verdict_valid_i)
  );

  // POISON TABLE
  logic [1:0] poison_halves;
  logic       poison_full;
  logic       maint_unpoison;

  // An invalidate of one line by maintenance discards the line, so it also
  // discards the record of its lost halves.
  assign maint_unpoison = s4_valid_i && s4_i.src == SrcMaint && walk_pass_i.line_op &&
      walk_pass_i.op inside {MaintInvalidate, MaintCleanInvalidate};

  // A range walk clears its lines' entries at the pass of its last set.
  logic range_unpoison;
  logic last_set;

  assign last_set = set_of(s4_i.sreq.req.line) == SetW'(Cfg.NumSets - 1);
  assign range_unpoison = s4_valid_i && s4_i.src == SrcMaint && walk_pass_i.range &&
      walk_pass_i.op inside {MaintInvalidate, MaintCleanInvalidate} && last_set;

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
      .clr_line_i  (s4_i.sreq.req.line),
      .clr_halves_i(maint_unpoison ? 2'b11 : poison_clr_halves_i),
      .clr_range_i (range_unpoison),
      .clr_first_i (walk_pass_i.first),
      .clr_last_i  (walk_pass_i.last)
  );

  always_comb begin
    poison_err_valid_o = poison_full;
    poison_err_o       = '0;
    poison_err_o.kind  = ErrPoisonFull;
    poison_err_o.line  = poison_ins_line_i;
    poison_err_o.set   = set_of(poison_ins_line_i);
    poison_err_o.half  = poison_ins_half_i;
    poison_err_o.resp  = RespSlverr;
  end

  // SOURCE CHOICE
  stage_t older;
  stage_t young;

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
      .init_done_i       (init_done_i),
      .s1_valid_i        (s1_valid_i),
      .s2_valid_i        (s2_valid_i),
      .s3_valid_i        (s3_valid_i),
      .s4_valid_i        (s4_valid_i),
      .s1_i              (s1_i),
      .s2_i              (s2_i),
      .s3_i              (s3_i),
      .s4_i              (s4_i),
      .s4_tag_write_i    (s4_tag_write_i),
      .walk_s5_i         (walk_s5_i),
      .walk_s5_set_i     (walk_s5_set_i),
      .op_room_i         (op_room_i),
      .rq_free_i         (rq_free),
      .head_valid_i      (head_valid),
      .head_i            (head),
      .head_verdict_i    (head_verdict),
      .head_take_o       (head_take),
      .head_hold_o       (head_hold),
      .wdata_line_ready_i(wdata_line_ready_i),
      .wdata_line_slot_i (wdata_line_slot_i),
      .wdata_line_take_o (wdata_line_take_o),
      .done_valid_i      (mshr_done_valid_i),
      .done_idx_i        (mshr_done_idx_i),
      .done_line_i       (mshr_done_line_i),
      .mshr_done_take_o  (mshr_done_take_o),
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
      .walk_valid_i      (walk_valid_i),
      .walk_pass_i       (walk_pass_i),
      .walk_take_o       (walk_take_o),
      .scrub_found_i     (scrub_found_i),
      .scrub_found_way_i (scrub_found_way_i),
      .recount_row_o     (recount_row_o),
      .recount_counted_o (recount_counted_o),
      .recount_end_o     (recount_end_o),
      .query_hit_i       (query_hit_i),
      .query_all_i       (query_all_i),
      .go_o              (go_o),
      .line_o            (s0_line),
      .src_o             (src_o),
      .pick_older_o      (pick_older_o),
      .older_o           (older),
      .young_o           (young)
  );

  assign line_o = s0_line;

  // CAM RESULTS
  // The miss side answers its own lookups in S1.
  function automatic stage_t with_cam(stage_t stage);
    stage_t result;
    result          = stage;
    result.rq_match = rq_cam;
    result.poison   = poison_halves;
    return result;
  endfunction

  assign older_o = with_cam(older);
  assign young_o = with_cam(young);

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
  assert property (req_ready_o |-> init_done_i);

  // An offered replay entry is taken within a bound while no MSHR or WBB entry
  // waits on memory, because nothing else then holds it back for long.
  localparam int unsigned ReplayBound = 256;
  int unsigned rq_stall_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_stall_cycles <= 0;
    end else if (!rq_out_valid || rq_take || mem_wait_i) begin
      rq_stall_cycles <= 0;
    end else begin
      rq_stall_cycles <= rq_stall_cycles + 1;
    end
  end

  a_replay_progress :
  assert property (rq_stall_cycles < ReplayBound);
`endif

endmodule
