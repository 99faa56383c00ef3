// S4 decision of the slice pipeline: hit, merge, allocate, replay or drop.
module mxl_slice_decide #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned SliceIdx = 0,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type stage_t = mxl_slice_pkg::stage_t,
    parameter type lookup_t = mxl_slice_pkg::lookup_t,
    parameter type op_t = mxl_slice_pkg::op_t,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter type wait_t = mxl_slice_pkg::wait_t,
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes))
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        hash_plain_i,
    // The decision reads only the fields it needs from these.
    /* verilator lint_off UNUSEDSIGNAL */
    // S3 REQUEST
    input  logic                                        s3_valid_i,
    input  stage_t                                      s3_stage_i,
    input  logic                                        s3_verdict_valid_i,
    input  logic                                        s3_verdict_pass_i,
    input  mxl_slice_pkg::tag_row_t                     s3_row_i,
    input  logic                      [Cfg.NumWays-1:0] s3_parity_err_i,
    // STATE OF THE MSHR MATCHED IN S3
    input  mxl_slice_pkg::mshr_kind_e                   mshr_kind_i,
    input  logic                                        mshr_closed_i,
    input  logic                                        mshr_wmerged_i,
    input  logic                                        mshr_targets_full_i,
    input  logic                                        mshr_has_way_i,
    input  logic                      [       WayW-1:0] mshr_way_i,
    input  logic                                        mshr_fill_err_i,
    input  logic                                        mshr_wtargets_full_i,
    // S4 REQUEST
    input  logic                                        valid_i,
    input  stage_t                                      stage_i,
    input  lookup_t                                     look_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        mshr_any_free_i,
    input  logic                                        wbb_any_free_i,
    // TAG AND NRU WRITES
    output logic                                        tag_wr_o,
    output mxl_slice_pkg::tag_row_t                     tag_row_o,
    output logic                                        nru_wr_o,
    output mxl_slice_pkg::nru_row_t                     nru_row_o,
    // MSHR, WBB AND DATA-STORE WORK
    output logic                                        mshr_alloc_o,
    output mxl_slice_pkg::mshr_kind_e                   mshr_kind_o,
    output logic                                        mshr_has_way_o,
    output logic                      [       WayW-1:0] mshr_way_o,
    output logic                                        mshr_target_o,
    output logic                                        mshr_wmerge_o,
    output target_t                                     target_o,
    output logic                      [            1:0] halves_o,
    output logic                                        mshr_pass_o,
    output logic                                        wbb_alloc_o,
    output logic                      [      LineW-1:0] wbb_line_o,
    output logic                                        wbb_book_o,
    output logic                                        op_valid_o,
    output op_t                                         op_o,
    // REPLAY
    output logic                                        rq_insert_o,
    output logic                                        rq_requeue_o,
    output wait_t                                       rq_wait_o,
    output logic                                        rq_ready_now_o,
    output logic                                        rq_retire_o,
    output logic                                        ecc_keep_o,
    // QUOTA COUNTS
    output logic                                        quota_add_o,
    output logic                      [Cfg.NumWays-1:0] quota_remove_o,
    // POISON TABLE
    output logic                                        poison_clr_o,
    output logic                      [            1:0] poison_clr_halves_o,
    // SCRUBBER
    output logic                                        scrub_found_o,
    output logic                      [       WayW-1:0] scrub_way_o,
    output logic                                        verdict_consume_o,
    // EVENTS AND ERRORS
    output event_t                                      event_o,
    output logic                                        err_valid_o,
    output err_t                                        err_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);

  // PLAN
  // The branches that depend only on the request, its CAM results and the
  // matched MSHR's view are taken in S3 from registered fields and
  // registered as one-hot classes. S4 then combines them with the registered
  // lookup bits, which keeps the decision a few gates deep in front of the
  // MSHR file and the data-store queue.
  typedef struct packed {
    logic                   read;         // demand read
    logic                   pf;           // prefetch
    logic                   write;
    logic                   rd_follow;    // read or prefetch, behind a replay entry of its line
    logic                   rd_wpt;       // read or prefetch, write-pending match
    logic                   rd_mshr;      // read or prefetch, MSHR match
    logic                   rd_wbb;       // read or prefetch, write-back match
    logic                   rd_look;      // read or prefetch, decided by the lookup
    logic                   rd_target;    // a demand read joins the matched MSHR
    logic                   pf_target;    // that MSHR is a prefetch
    logic                   pf_way;       // and it has a way
    logic                   rd_alloc;     // a read miss takes a way
    logic                   wr_follow;
    logic                   wr_verdict;   // exclusive write without its verdict
    logic                   wr_wpt;
    logic                   wr_wbb;
    logic                   wr_mshr;
    logic                   wr_merge;     // an MSHR match merges
    logic                   wr_fail;      // failed exclusive write
    logic                   wr_look;
    logic                   wr_stash;     // full line with the allocate hint
    logic                   partial;      // some half is written in part
    logic                   done;         // tag pass of a finished MSHR
    logic                   fill_err;     // the pass drops a failed fill
    way_t                   mshr_way;
    logic [Cfg.NumWays-1:0] mshr_pick;    // the failed fill's way, one-hot
    logic                   ecc_clear;    // an ECC invalidate clears its way
    logic [Cfg.NumWays-1:0] ecc_pick;     // that way, one-hot
    logic                   scrub_found;  // the visit books a way
    logic [Cfg.NumWays-1:0] scrub_pick;   // that way, one-hot
    logic                   replay;       // taken from the replay queue
    logic                   ecc_retry;
    logic                   consume;      // a known verdict is used unless the write replays
    wait_t                  stage_wait;   // the event of a replay the request fields decide
  } plan_t;

  function automatic wait_t wait_on(wait_e kind);
    wait_t event_wait;
    event_wait      = '0;
    event_wait.kind = kind;
    return event_wait;
  endfunction

  plan_t plan;
  plan_t plan_q;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    line_req_t s3_req;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      request;
    logic      follow;
    logic      ecc_retry;
    logic      verdict_known;
    logic      verdict_pass;
    logic      excl_fail;
    logic      rd;
    logic      wr;
    logic      no_hazard;
    logic      wr_known;  // a write that neither follows nor waits for its verdict
    logic      view_target;  // the matched MSHR takes another read target
    logic      view_merge;  // the matched MSHR takes a write
    s3_req = s3_stage_i.sreq.req;
    request = s3_valid_i && (s3_stage_i.src == SrcNew || s3_stage_i.src == SrcReplay ||
                             s3_stage_i.src == SrcEccRetry);
    // An ECC retry is older than every replay entry of its line, because its
    // first pass found none.
    follow = s3_stage_i.src == SrcNew && (|s3_stage_i.rq_match);
    // An exclusive write retried after an ECC error used its passing verdict
    // on its first pass, so the retry neither waits for nor consumes a
    // verdict. A failed exclusive write waits like any write, so that it still
    // completes after every older request to its line.
    ecc_retry = s3_stage_i.src == SrcEccRetry;
    verdict_known = ecc_retry || s3_verdict_valid_i;
    verdict_pass = ecc_retry || s3_verdict_pass_i;
    excl_fail = s3_req.excl && !verdict_pass;
    rd = request && s3_req.op != ReqWrite;
    wr = request && s3_req.op == ReqWrite;

    plan = '0;
    plan.read = request && s3_req.op == ReqRead;
    plan.pf = request && s3_req.op == ReqPrefetch;
    plan.write = wr;

    // Reads and prefetches
    plan.rd_follow = rd && follow;
    plan.rd_wpt = rd && !follow && s3_stage_i.wpt_hit;
    plan.rd_mshr = rd && !follow && !s3_stage_i.wpt_hit && s3_stage_i.mshr_hit;
    plan.rd_wbb = rd && !follow && !s3_stage_i.wpt_hit && !s3_stage_i.mshr_hit &&
        s3_stage_i.wbb_hit;
    plan.rd_look = rd && !follow && !s3_stage_i.wpt_hit && !s3_stage_i.mshr_hit &&
        !s3_stage_i.wbb_hit;
    plan.rd_alloc = s3_req.op == ReqPrefetch || s3_req.alloc;

    view_target = mshr_kind_i != MshrWriteThru && !mshr_closed_i && !mshr_wmerged_i &&
        !mshr_targets_full_i;
    view_merge = mshr_kind_i != MshrWriteThru && mshr_has_way_i && !mshr_closed_i &&
        !mshr_wtargets_full_i;
    plan.rd_target = plan.read && plan.rd_mshr && view_target;
    plan.pf_target = plan.rd_target && mshr_kind_i == MshrPrefetch;
    plan.pf_way = plan.pf_target && mshr_has_way_i;

    // Writes
    no_hazard = !s3_stage_i.wpt_hit && !s3_stage_i.wbb_hit && !s3_stage_i.mshr_hit;
    plan.wr_follow = wr && follow;
    plan.wr_verdict = wr && !follow && s3_req.excl && !verdict_known;
    wr_known = wr && !follow && !(s3_req.excl && !verdict_known);
    plan.wr_wpt = wr_known && s3_stage_i.wpt_hit;
    plan.wr_wbb = wr_known && !s3_stage_i.wpt_hit && s3_stage_i.wbb_hit;
    plan.wr_mshr = wr_known && !s3_stage_i.wpt_hit && !s3_stage_i.wbb_hit && s3_stage_i.mshr_hit;
    plan.wr_merge = plan.wr_mshr && !excl_fail && view_merge;
    plan.wr_fail = wr_known && no_hazard && excl_fail;
    plan.wr_look = wr_known && no_hazard && !excl_fail;
    plan.wr_stash = (&s3_req.mask) && s3_req.alloc;
    plan.partial = ((|s3_req.mask[BytesPerLine-1:HalfBytes]) &&
                    !(&s3_req.mask[BytesPerLine-1:HalfBytes])) ||
        ((|s3_req.mask[HalfBytes-1:0]) && !(&s3_req.mask[HalfBytes-1:0]));

    plan.done = s3_valid_i && s3_stage_i.src == SrcDone;
    plan.fill_err = plan.done && mshr_fill_err_i;
    plan.mshr_way = mshr_way_i;
    plan.mshr_pick = '0;
    plan.mshr_pick[mshr_way_i] = plan.fill_err;

    // A write that found the error has marked the line dirty itself, and no
    // other write reaches the set before this pass. A live MSHR of the line
    // means the way has been refilled since.
    begin
      /* verilator lint_off UNUSEDSIGNAL */
      tag_entry_t ecc_entry;
      /* verilator lint_on UNUSEDSIGNAL */
      ecc_entry = s3_row_i[s3_stage_i.ecc_way];
      plan.ecc_clear = s3_valid_i && s3_stage_i.src == SrcEccInval && ecc_entry.valid &&
          (!ecc_entry.dirty || s3_req.op == ReqWrite) &&
          ecc_entry.tag == s3_req.line[NumSliceBits+SetW+:TagW] &&
          !s3_parity_err_i[s3_stage_i.ecc_way] && !s3_stage_i.mshr_hit;
      plan.ecc_pick = '0;
      plan.ecc_pick[s3_stage_i.ecc_way] = plan.ecc_clear;
    end

    // A visit books the first valid way from its start that no MSHR holds.
    begin
      logic [Cfg.NumWays-1:0] scrub_ways;
      logic                   below;
      for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
        scrub_ways[way] = s3_row_i[way].valid && !s3_parity_err_i[way] &&
            !s3_stage_i.reserved[way] && WayW'(way) >= s3_stage_i.ecc_way;
      end
      plan.scrub_found = s3_valid_i && s3_stage_i.src == SrcScrub && (|scrub_ways);
      below = 1'b0;
      for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
        plan.scrub_pick[way] = scrub_ways[way] && !below;
        below = below || scrub_ways[way];
      end
    end

    plan.replay = s3_stage_i.src == SrcReplay;
    plan.ecc_retry = ecc_retry;
    plan.consume = wr && s3_req.excl && !ecc_retry && s3_verdict_valid_i;

    plan.stage_wait = wait_on(WaitNone);
    if (plan.wr_verdict) begin
      plan.stage_wait = wait_on(WaitVerdict);
      plan.stage_wait.idx[VerdictW-1:0] = s3_stage_i.sreq.verdict;
    end else if (plan.rd_wpt || plan.wr_wpt) begin
      plan.stage_wait = wait_on(WaitWpt);
      plan.stage_wait.idx[WptW-1:0] = s3_stage_i.wpt_idx;
    end else if (plan.wr_wbb) begin
      plan.stage_wait = wait_on(WaitWbb);
      plan.stage_wait.idx[WbbW-1:0] = s3_stage_i.wbb_idx;
    end else if (plan.rd_mshr || plan.wr_mshr) begin
      plan.stage_wait = wait_on(WaitMshr);
      plan.stage_wait.idx[MshrW-1:0] = s3_stage_i.mshr_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= '0;
    end else begin
      plan_q <= plan;
    end
  end

  // S4 REQUEST
  // The operation was read in S3.
  /* verilator lint_off UNUSEDSIGNAL */
  line_req_t        req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [1:0] halves;
  logic       [1:0] full;
  logic             first_half;
  set_t             set;
  tag_t             tag;
  logic             hit;
  // The parity bit of the victim entry is checked in S3.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t       victim;
  tag_entry_t       entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             victim_dirty;
  logic             hit_dirty;
  logic             checked_hit;
  axi_resp_e        ok_resp;

  assign req = stage_i.sreq.req;
  assign set = req.line[NumSliceBits+:SetW];
  assign tag = req.line[NumSliceBits+SetW+:TagW];
  assign halves = {|req.mask[BytesPerLine-1:HalfBytes], |req.mask[HalfBytes-1:0]};
  assign full = {&req.mask[BytesPerLine-1:HalfBytes], &req.mask[HalfBytes-1:0]};
  assign first_half = plan_q.write ? !halves[0] : req.crit_half;
  // The MSHR of a line takes precedence over the tag, which holds the new tag
  // from allocation on. The lookup classes have no MSHR match.
  assign hit = look_i.hit && !stage_i.mshr_hit;
  assign victim = look_i.victim;
  assign victim_dirty = look_i.victim_dirty;
  assign hit_dirty = look_i.hit_dirty;
  assign ok_resp = req.excl ? RespExokay : RespOkay;

  // DECISION
  // Exactly one action is asserted for a request, and none for other work.
  logic  act_target;
  logic  act_wbb_read;
  logic  act_read_hit;
  logic  act_alloc_read;
  logic  act_write_hit;
  logic  act_stash;
  logic  act_write_thru;
  logic  act_write_merge;
  logic  act_excl_fail;
  logic  replay_view;  // on the MSHR
  logic  replay_mshr_free;
  logic  replay_wbb_free;
  logic  act_replay;
  wait_t wait_for;

  // Reads and prefetches. A prefetch is dropped unless it misses in the
  // lookup and passes its own check, and then it finds a free MSHR and no
  // victim waiting, so it never replays.
  assign act_target = plan_q.rd_target;
  assign act_wbb_read = plan_q.read && plan_q.rd_wbb;
  assign act_read_hit = plan_q.read && plan_q.rd_look && look_i.hit;
  assign act_alloc_read = plan_q.rd_look && !look_i.hit && (plan_q.pf ? !look_i.pf_no_alloc :
      look_i.mshr_free && !(plan_q.rd_alloc && look_i.victim_waits));

  // Writes
  assign act_write_merge = plan_q.wr_merge;
  assign act_excl_fail = plan_q.wr_fail;
  assign act_write_hit = plan_q.wr_look && look_i.hit;
  assign act_stash = plan_q.wr_look && !look_i.hit && plan_q.wr_stash && look_i.victim_found &&
      !look_i.victim_waits;
  assign act_write_thru = plan_q.wr_look && !look_i.hit &&
      !(plan_q.wr_stash && look_i.victim_found) && look_i.mshr_free;

  // Replays
  assign replay_view = (plan_q.read && plan_q.rd_mshr && !plan_q.rd_target) ||
      (plan_q.wr_mshr && !plan_q.wr_merge);
  assign replay_mshr_free = !look_i.hit && !look_i.mshr_free &&
      ((plan_q.read && plan_q.rd_look) ||
       (plan_q.wr_look && !(plan_q.wr_stash && look_i.victim_found)));
  assign replay_wbb_free = !look_i.hit && look_i.victim_waits &&
      ((plan_q.read && plan_q.rd_look && look_i.mshr_free && plan_q.rd_alloc) ||
       (plan_q.wr_look && plan_q.wr_stash && look_i.victim_found));
  assign act_replay = (plan_q.read && (plan_q.rd_follow || plan_q.rd_wpt)) || plan_q.wr_follow ||
      plan_q.wr_verdict || plan_q.wr_wpt || plan_q.wr_wbb || replay_view || replay_mshr_free ||
      replay_wbb_free;

  always_comb begin
    wait_for = plan_q.stage_wait;
    if (replay_mshr_free) begin
      wait_for = wait_on(WaitFreeMshr);
    end else if (replay_wbb_free) begin
      wait_for = wait_on(WaitFreeWbb);
    end
  end

  logic alloc_way;  // the new line takes the victim way
  assign alloc_way = (act_alloc_read && plan_q.rd_alloc && look_i.victim_found) || act_stash;

  // TAG ROW
  // Ways with a parity error are dropped whenever the row is written. A stash
  // and a write hit on a clean line flip the dirty bit of a good entry.
  tag_entry_t fill_entry;
  tag_entry_t alloc_entry;

  assign fill_entry  = tag_entry(1'b1, 1'b0, req.part, tag);
  assign alloc_entry = act_stash ? tag_entry_flip_dirty(fill_entry) : fill_entry;

  always_comb begin
    entry     = look_i.row[look_i.hit_way];
    tag_row_o = look_i.row;
    tag_wr_o  = 1'b0;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      if (look_i.parity_err[way]) begin
        tag_row_o[way] = '0;
      end
    end
    if (alloc_way) begin
      tag_wr_o                     = 1'b1;
      tag_row_o[look_i.victim_way] = alloc_entry;
    end
    if (act_write_hit && !hit_dirty) begin
      entry                     = look_i.row[look_i.hit_way];
      tag_wr_o                  = 1'b1;
      tag_row_o[look_i.hit_way] = tag_entry_flip_dirty(entry);
    end
    if (plan_q.done) begin
      entry    = look_i.row[plan_q.mshr_way];
      tag_wr_o = 1'b1;
      if (plan_q.fill_err) begin
        tag_row_o[plan_q.mshr_way] = '0;
      end else begin
        tag_row_o[plan_q.mshr_way] = tag_entry(entry.valid, 1'b1, entry.part, entry.tag);
      end
    end
    if (plan_q.ecc_clear) begin
      tag_wr_o                   = 1'b1;
      tag_row_o[stage_i.ecc_way] = '0;
    end
    if (valid_i && (|look_i.parity_err)) begin
      tag_wr_o = 1'b1;
    end
  end

  // QUOTA COUNTS
  // Every valid entry that a tag write clears or replaces leaves its
  // partition's count, whatever cleared it.
  always_comb begin
    logic [Cfg.NumWays-1:0] valid;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      valid[way] = look_i.row[way].valid;
    end
    quota_add_o = alloc_way;
    quota_remove_o = valid_i ? (look_i.parity_err & valid) : '0;
    if (alloc_way) begin
      quota_remove_o = quota_remove_o | (look_i.victim_pick & valid);
    end
    quota_remove_o = quota_remove_o | (plan_q.mshr_pick & valid) | plan_q.ecc_pick;
  end

  // NRU
  // The first demand hit on a prefetched line only clears its prefetched bit,
  // so a stream read once does not look reused. A read that merges into a
  // prefetch's fill is that first use.
  logic pf_first_use;
  logic pf_merge;
  logic hit_pf;  // the hit way holds a prefetched line

  assign hit_pf = |(look_i.nru.pf_bits & look_i.hit_pick);
  assign pf_first_use = act_read_hit && hit_pf;
  assign pf_merge = plan_q.pf_target;

  // The ways are one-hot picks, so each bit of the row is a few gates.
  always_comb begin
    nru_row_o = look_i.nru;
    nru_wr_o  = 1'b0;
    if (plan_q.pf_way) begin
      nru_wr_o                           = 1'b1;
      nru_row_o.pf_bits[plan_q.mshr_way] = 1'b0;
    end
    if (act_read_hit || act_write_hit) begin
      nru_wr_o = 1'b1;
      if (hit_pf) begin
        nru_row_o.pf_bits = nru_row_o.pf_bits & ~look_i.hit_pick;
      end else begin
        nru_row_o.ref_bits = nru_row_o.ref_bits | look_i.hit_pick;
      end
    end
    if (alloc_way) begin
      nru_wr_o = 1'b1;
      if (look_i.clear_refs) begin
        nru_row_o.ref_bits = look_i.nru.ref_bits & ~look_i.allowed;
      end
      nru_row_o.ref_bits = (nru_row_o.ref_bits & ~look_i.victim_pick) |
          (look_i.insert_low ? '0 : look_i.victim_pick);
      nru_row_o.pf_bits = (nru_row_o.pf_bits & ~look_i.victim_pick) |
          (plan_q.pf ? look_i.victim_pick : '0);
    end
  end

  // SCRUB VISIT
  // The way was chosen in S3, and its entry is read through the one-hot pick.
  // Valid and parity were checked when the way was chosen.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t scrub_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    scrub_found_o = plan_q.scrub_found;
    scrub_way_o   = '0;
    scrub_entry   = '0;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      if (plan_q.scrub_pick[way]) begin
        scrub_way_o = scrub_way_o | WayW'(way);
        scrub_entry = scrub_entry | look_i.row[way];
      end
    end
  end

  // MSHR AND WBB
  always_comb begin
    target_o.port    = req.port;
    target_o.rsp_tag = req.rsp_tag;
    target_o.halves  = halves;
    target_o.crit    = req.crit_half;
    target_o.excl    = req.excl;
    target_o.poison  = stage_i.poison;
  end

  // A write that covers a whole half removes that half from the poison table.
  assign poison_clr_o = act_write_hit || act_stash || act_write_thru || act_write_merge;
  assign poison_clr_halves_o = full;

  assign mshr_alloc_o = act_alloc_read || act_write_thru;
  assign mshr_kind_o = plan_q.write ? MshrWriteThru : plan_q.pf ? MshrPrefetch : MshrRead;
  assign mshr_has_way_o = alloc_way;
  assign mshr_way_o = look_i.victim_way;
  assign mshr_target_o = (act_alloc_read && plan_q.read) || act_target;
  assign mshr_wmerge_o = act_write_merge || act_write_thru;
  assign halves_o = halves;
  assign mshr_pass_o = plan_q.done;

  assign wbb_alloc_o = alloc_way && victim_dirty;
  assign wbb_line_o = mxl_line_of(victim.tag, set, slice_t'(SliceIdx), hash_plain_i);
  assign wbb_book_o = act_wbb_read;

  // DATA-STORE WORK
  // A hit that reads a clean line may still turn into a miss when the data
  // check fails, so the data store counts it after the check.
  assign checked_hit = !hit_dirty && (act_read_hit || (act_write_hit && plan_q.partial));

  always_comb begin
    op_o = '0;
    op_o.halves = halves;
    op_o.first = first_half;
    op_o.full = full;
    op_o.set = set;
    op_o.line = req.line;
    op_o.port = req.port;
    op_o.rsp_tag = req.rsp_tag;
    op_o.resp = ok_resp;
    op_o.wslot = stage_i.sreq.wslot;
    op_o.wbb_idx = stage_i.wbb_idx;
    op_o.mshr_idx = stage_i.mshr_idx;
    op_o.part = req.part;
    op_o.alloc = req.alloc;
    op_o.excl = req.excl;
    op_o.axi_id = req.axi_id;
    op_o.poison = stage_i.poison;
    op_o.pf_hit = pf_first_use && checked_hit;
    op_o.way = look_i.hit_way;
    op_o.dirty = hit_dirty;
    op_o.hit_event = checked_hit;
    // The actions are one-hot, so their kinds are ORed.
    op_o.kind = op_e'(({3{act_write_hit || act_stash}} & 3'(OpWrite)) |
                      ({3{act_wbb_read}} & 3'(OpWbbRead)) |
                      ({3{act_write_merge || act_write_thru}} & 3'(OpMerge)) |
                      ({3{act_excl_fail}} & 3'(OpAck)) | ({3{act_alloc_read}} & 3'(OpVictim)));
    op_valid_o = act_read_hit || act_wbb_read || act_write_hit || act_stash || act_write_merge ||
        act_write_thru;
    if (act_write_hit || act_stash) begin
      op_o.ack = 1'b1;
    end
    if (act_stash) begin
      op_o.way     = look_i.victim_way;
      op_o.victim  = victim_dirty;
      op_o.wbb_idx = look_i.wbb_free_idx;
      op_o.dirty   = 1'b1;
      if (victim_dirty) begin
        op_o.line = wbb_line_o;
      end
    end
    if (act_alloc_read) begin
      op_valid_o   = alloc_way && victim_dirty;
      op_o.way     = look_i.victim_way;
      op_o.line    = wbb_line_o;
      op_o.victim  = 1'b1;
      op_o.wbb_idx = look_i.wbb_free_idx;
      op_o.dirty   = 1'b1;
    end
    if (act_write_thru) begin
      op_o.mshr_idx = look_i.mshr_free_idx;
    end
    if (act_excl_fail) begin
      op_valid_o      = 1'b1;
      op_o.resp       = RespOkay;
      op_o.free_wslot = 1'b1;
    end
    if (scrub_found_o) begin
      op_valid_o     = 1'b1;
      op_o.kind      = OpScrub;
      op_o.halves    = 2'b11;
      op_o.first     = 1'b0;
      op_o.full      = 2'b00;
      op_o.way       = scrub_way_o;
      op_o.line      = mxl_line_of(scrub_entry.tag, set, slice_t'(SliceIdx), hash_plain_i);
      op_o.dirty     = scrub_entry.dirty;
      op_o.part      = scrub_entry.part;
      op_o.resp      = RespOkay;
      op_o.hit_event = 1'b0;
      op_o.poison    = '0;
    end
  end

  // REPLAY
  assign rq_insert_o = act_replay && !plan_q.ecc_retry;
  assign ecc_keep_o = act_replay && plan_q.ecc_retry;
  assign rq_requeue_o = plan_q.replay;
  assign rq_wait_o = wait_for;
  assign rq_ready_now_o    = (wait_for.kind == WaitFreeMshr && mshr_any_free_i) ||
      (wait_for.kind == WaitFreeWbb && wbb_any_free_i);
  assign rq_retire_o = valid_i && plan_q.replay && !act_replay;
  assign verdict_consume_o = plan_q.consume && !act_replay;

  // EVENTS
  // A failed exclusive write counts as its lookup found the line.
  always_comb begin
    event_o = '0;
    event_o.part = req.part;
    event_o.hit = !checked_hit && (act_read_hit || act_wbb_read || act_write_hit ||
                                   (act_excl_fail && hit));
    event_o.miss = act_target || (act_alloc_read && plan_q.read) || act_stash || act_write_thru ||
        act_write_merge || (act_excl_fail && !hit);
    event_o.prefetch = act_alloc_read && plan_q.pf;
    // A checked hit reports its prefetch use with the hit, after the data check.
    event_o.pf_hit = (pf_first_use && !checked_hit) || (plan_q.read && pf_merge);
    event_o.evict = alloc_way && victim.valid && !(|(look_i.parity_err & look_i.victim_pick));
    event_o.evict_part = victim.part;
  end

  // TAG PARITY LOG
  always_comb begin
    err_o       = '0;
    err_o.kind  = ErrTagParity;
    err_o.set   = set;
    err_o.resp  = RespOkay;
    err_valid_o = valid_i && (|look_i.parity_err);
    for (int way = Cfg.NumWays - 1; way >= 0; way--) begin
      if (look_i.parity_err[way]) begin
        err_o.way = WayW'(unsigned'(way));
      end
    end
  end

endmodule
