// S0 of the slice pipeline: which source looks up next, and which line it looks up.
module mxl_slice_source #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type sreq_t = mxl_slice_pkg::sreq_t,
    parameter type stage_t = mxl_slice_pkg::stage_t,
    parameter type walk_pass_t = mxl_slice_pkg::walk_pass_t,
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW,
    localparam int unsigned RqSlotW = mxl_slice_pkg::RqW,
    localparam int unsigned VerdictW = mxl_slice_pkg::VerdictW,
    localparam int unsigned RoomW = $clog2(mxl_slice_pkg::OpQueueDepth + 1),
    localparam int unsigned RqCountW = $clog2(Cfg.ReplayDepth + 1),
    localparam int unsigned GroupNum = mxl_slice_pkg::QueryGroups
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  cfg_bcast_t                                        cfg_i,
    input  logic                                              init_done_i,
    // STAGES S1 TO S4
    input  logic                                              s1_valid_i,
    input  logic                                              s2_valid_i,
    input  logic                                              s3_valid_i,
    input  logic                                              s4_valid_i,
    // Only the source and the line of each stage are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_t                                            s1_i,
    input  stage_t                                            s2_i,
    input  stage_t                                            s3_i,
    input  stage_t                                            s4_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                              s4_tag_write_i,
    input  logic                                              walk_s5_i,
    input  logic                [        SetW-1:0]            walk_s5_set_i,
    input  logic                [       RoomW-1:0]            op_room_i,
    input  logic                [    RqCountW-1:0]            rq_free_i,
    // NEW REQUESTS
    input  logic                                              head_valid_i,
    input  line_req_t                                         head_i,
    input  logic                [    VerdictW-1:0]            head_verdict_i,
    output logic                                              head_take_o,
    output logic                                              head_hold_o,
    input  logic                [Cfg.NumPorts-1:0]            wdata_line_ready_i,
    input  logic                [Cfg.NumPorts-1:0][SlotW-1:0] wdata_line_slot_i,
    output logic                [Cfg.NumPorts-1:0]            wdata_line_take_o,
    // MSHR COMPLETIONS
    input  logic                                              done_valid_i,
    input  logic                [    MshrIdxW-1:0]            done_idx_i,
    input  logic                [       LineW-1:0]            done_line_i,
    output logic                                              mshr_done_take_o,
    // ECC RETRIES
    input  logic                                              ecc_valid_i,
    input  logic                                              ecc_retry_i,
    input  line_req_t                                         ecc_head_i,
    input  logic                [        WayW-1:0]            ecc_way_i,
    input  logic                [       SlotW-1:0]            ecc_wslot_i,
    input  logic                [             2:0]            ecc_busy_i,
    output logic                [             2:0][ SetW-1:0] ecc_query_set_o,
    output logic                [             2:0]            ecc_query_write_o,
    output logic                                              ecc_take_o,
    // REPLAY QUEUE
    input  logic                                              rq_valid_i,
    input  logic                [     RqSlotW-1:0]            rq_slot_i,
    input  sreq_t                                             rq_sreq_i,
    output logic                                              rq_take_o,
    // MAINTENANCE
    input  logic                                              walk_valid_i,
    // Only the line, the line hold and the pass itself are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_pass_t                                        walk_pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              walk_take_o,
    // SCRUB RESULT IN S4
    input  logic                                              scrub_found_i,
    input  logic                [        WayW-1:0]            scrub_found_way_i,
    output logic                                              recount_row_o,
    output logic                                              recount_counted_o,
    output logic                                              recount_end_o,
    // DATA-STORE QUERIES
    input  logic                [    GroupNum-1:0]            query_hit_i,
    input  logic                [    GroupNum-1:0]            query_all_i,
    // LOOKUP
    output logic                                              go_o,
    output logic                [       LineW-1:0]            line_o,
    output mxl_slice_pkg::src_e                               src_o,
    output logic                                              pick_older_o,
    output stage_t                                            older_o,
    output stage_t                                            young_o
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

  // HAZARDS
  logic [2:0] pipe_count;
  logic [2:0] fresh_count;  // requests in S1 to S4 that may take a new replay slot
  logic       s0_open;
  logic       fresh_room;

  function automatic logic fresh(src_e src);
    return src == SrcNew;
  endfunction

  function automatic logic set_busy(set_t set);
    return (s1_valid_i && set_of(s1_i.sreq.req.line) == set) ||
        (s2_valid_i && set_of(s2_i.sreq.req.line) == set) ||
        (s3_valid_i && set_of(s3_i.sreq.req.line) == set) ||
        (s4_valid_i && set_of(s4_i.sreq.req.line) == set) || (walk_s5_i && walk_s5_set_i == set);
  endfunction

  always_comb begin
    pipe_count = 3'(s1_valid_i) + 3'(s2_valid_i) + 3'(s3_valid_i) + 3'(s4_valid_i) + 3'(walk_s5_i);
    fresh_count = 3'(s1_valid_i && fresh(s1_i.src)) + 3'(s2_valid_i && fresh(s2_i.src)) +
        3'(s3_valid_i && fresh(s3_i.src)) + 3'(s4_valid_i && fresh(s4_i.src));
  end

  // S0 issues nothing while S4 or a maintenance pass in S5 writes the tag
  // row, because both commands are registered for the same cycle, or while
  // the data-store queue could not take one op from every request in flight.
  // It also leaves the cycle behind a maintenance pass empty, so that S4 is
  // empty while the pass acts in S5.
  assign s0_open = init_done_i && !s4_tag_write_i && !(s1_valid_i && s1_i.src == SrcMaint) &&
      (op_room_i > RoomW'(pipe_count));
  assign fresh_room = int'(rq_free_i) > int'(fresh_count);

  // SCRUBBER
  logic scrub_valid;
  logic scrub_urgent;
  set_t scrub_set;
  way_t scrub_way;
  logic scrub_take;

  mxl_scrub #(
      .Cfg        (Cfg),
      .cfg_bcast_t(cfg_bcast_t)
  ) u_scrub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .visit_valid_o (scrub_valid),
      .visit_urgent_o(scrub_urgent),
      .visit_set_o   (scrub_set),
      .visit_way_o   (scrub_way),
      .take_i        (scrub_take),
      .decide_valid_i(s4_valid_i),
      .decide_visit_i(s4_i.src == SrcScrub),
      .decide_set_i  (set_of(s4_i.sreq.req.line)),
      .count_set_i   (walk_s5_i ? walk_s5_set_i : set_of(s4_i.sreq.req.line)),
      .found_i       (scrub_found_i),
      .found_way_i   (scrub_found_way_i),
      .count_row_o   (recount_row_o),
      .counted_o     (recount_counted_o),
      .pass_end_o    (recount_end_o)
  );

  // CANDIDATES
  logic       done_ok;
  logic       ecc_ok;
  logic       rq_ok;
  logic       maint_ok;
  logic       new_ok;
  logic       scrub_ok;
  logic       older_ok;
  logic       rq_write;
  logic       new_write;
  logic       head_first;  // a new request waits and no visit goes ahead of it
  logic       go;
  line_addr_t scrub_line;

  assign rq_write   = rq_sreq_i.req.op == ReqWrite;
  assign new_write  = head_i.op == ReqWrite;

  // A visit names its set through a line with tag 0, and its first way.
  assign scrub_line = LineW'(scrub_set) << NumSliceBits;

  // DATA-STORE QUERIES
  // The data store answers from registers for every query group, so each
  // source reads the answer for its own set.
  set_t rq_set;
  set_t new_set;
  logic rq_hit;
  logic rq_all;
  logic new_hit;
  logic new_all;
  logic scrub_hit;
  logic scrub_all;

  assign rq_set = set_of(rq_sreq_i.req.line);
  assign new_set = set_of(head_i.line);
  assign rq_hit = query_hit_i[query_group(rq_set)];
  assign rq_all = query_all_i[query_group(rq_set)];
  assign new_hit = query_hit_i[query_group(new_set)];
  assign new_all = query_all_i[query_group(new_set)];
  assign scrub_hit = query_hit_i[query_group(scrub_set)];
  assign scrub_all = query_all_i[query_group(scrub_set)];

  // A visit goes only while no new request waits, unless it has waited an
  // interval.
  assign head_first = head_valid_i && !scrub_urgent;

  assign done_ok = done_valid_i && !set_busy(set_of(done_line_i));
  // A retry that cannot finish stays at the head of the retry queue and goes
  // again, rather than taking a replay slot. Replayed writes to its set wait
  // for it, so a retry waiting for replay room could deadlock a full queue.
  assign ecc_ok = ecc_valid_i && !set_busy(set_of(ecc_head_i.line));
  assign rq_ok = rq_valid_i && !set_busy(
      rq_set
  ) && !rq_all && !(rq_write && rq_hit) && !ecc_busy_i[0];
  assign maint_ok = walk_valid_i && !set_busy(set_of(walk_pass_i.line)) && !ecc_busy_i[2];
  // A range line that is waiting holds back new requests to its line.
  assign new_ok = head_first && fresh_room &&
      !(walk_pass_i.hold_line && head_i.line == walk_pass_i.line) && !set_busy(
      new_set
  ) && !new_all && !(new_write && (new_hit || !wdata_line_ready_i[head_i.port])) && !ecc_busy_i[1];

  // Holds that outlast the interlock, for the input queue's choice of head
  assign head_hold_o = (walk_pass_i.hold_line && head_i.line == walk_pass_i.line) ||
      (!scrub_urgent && ecc_busy_i[1]);

  assign scrub_ok = scrub_valid && !head_first && !set_busy(
      scrub_set
  ) && !scrub_all && !scrub_hit && !ecc_busy_i[1];

  assign older_ok = done_ok || ecc_ok || rq_ok || maint_ok;
  assign go = s0_open && (older_ok || new_ok || scrub_ok);

  // STAGE AND LOOKUP LINE
  // The stage leaves out the new request's own checks. When no older source
  // goes, the one young source that may go either goes or nothing goes, so
  // the new request's checks only decide go.
  stage_t older;
  stage_t young;

  always_comb begin
    stage_t fresh_stage;
    stage_t scrub_stage;
    stage_t ahead_stage;
    older = '0;
    if (done_ok) begin
      older.src           = SrcDone;
      older.sreq.req.line = done_line_i;
      older.mshr_hit      = 1'b1;
      older.mshr_idx      = done_idx_i;
    end else if (ecc_ok) begin
      older.src        = ecc_retry_i ? SrcEccRetry : SrcEccInval;
      older.sreq.req   = ecc_head_i;
      older.sreq.wslot = ecc_wslot_i;
      older.ecc_way    = ecc_way_i;
    end else if (rq_ok) begin
      older.src     = SrcReplay;
      older.sreq    = rq_sreq_i;
      older.rq_slot = rq_slot_i;
    end else begin
      older.src           = SrcMaint;
      older.sreq.req.line = walk_pass_i.line;
    end

    fresh_stage               = '0;
    fresh_stage.src           = SrcNew;
    fresh_stage.sreq.req      = head_i;
    fresh_stage.sreq.wslot    = wdata_line_slot_i[head_i.port];
    fresh_stage.sreq.verdict  = head_verdict_i;

    scrub_stage               = '0;
    scrub_stage.src           = SrcScrub;
    scrub_stage.sreq.req.line = scrub_line;
    scrub_stage.ecc_way       = scrub_way;

    ahead_stage               = scrub_urgent ? scrub_stage : fresh_stage;

    young                     = head_valid_i ? ahead_stage : scrub_stage;
  end

  // Only the line and the source of the choice are used in S0. The older and
  // the younger stage are registered apart and merged in S1, so the last
  // select here reaches only the line, the CAMs and the tag and NRU command
  // registers.
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t s0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s0           = older_ok ? older : young;
  assign go_o         = go;
  assign line_o       = s0.sreq.req.line;
  assign src_o        = s0.src;
  assign pick_older_o = older_ok;
  assign older_o      = older;
  assign young_o      = young;

  // TAKES
  logic rq_take;
  logic ecc_take;

  // Each take is decoded from its own source's checks rather than from go,
  // which waits on the new request's checks.
  assign mshr_done_take_o = s0_open && older_ok && older.src == SrcDone;
  assign rq_take = s0_open && older_ok && older.src == SrcReplay;
  assign walk_take_o = s0_open && older_ok && older.src == SrcMaint;
  assign head_take_o = s0_open && !older_ok && new_ok;
  assign scrub_take = s0_open && !older_ok && scrub_ok;
  assign ecc_take = s0_open && older_ok && (older.src == SrcEccInval || older.src == SrcEccRetry);

  assign rq_take_o = rq_take;
  assign ecc_take_o = ecc_take;

  always_comb begin
    wdata_line_take_o = '0;
    if (head_take_o && new_write) begin
      wdata_line_take_o[head_i.port] = 1'b1;
    end
  end

  // RETRY QUERIES
  // The scrubber uses query 1 unless a new request goes first. It and the
  // maintenance pass are ordered as writes.
  assign ecc_query_set_o   = {set_of(walk_pass_i.line), head_first ? new_set : scrub_set, rq_set};
  assign ecc_query_write_o = {1'b1, head_first ? new_write : 1'b1, rq_write};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_ready_of_stage :
  assert property (head_take_o == (go && s0.src == SrcNew));
  a_new_ok :
  assert property (go && s0.src == SrcNew |-> new_ok);
  a_scrub_ok :
  assert property (go && s0.src == SrcScrub |-> scrub_ok);
  a_takes_of_stage :
  assert property (scrub_take == (go && s0.src == SrcScrub) &&
                   rq_take == (go && s0.src == SrcReplay) &&
                   mshr_done_take_o == (go && s0.src == SrcDone) &&
                   walk_take_o == (go && s0.src == SrcMaint) &&
                   ecc_take == (go && s0.src inside {SrcEccInval, SrcEccRetry}));
  a_set_interlock :
  assert property (go |-> !set_busy(set_of(line_o)));
`endif

endmodule
