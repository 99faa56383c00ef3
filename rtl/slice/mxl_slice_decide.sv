// S4 decision of the slice pipeline: hit, merge, allocate, replay or drop.
module mxl_slice_decide #(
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
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes))
) (
    // The decision reads only the fields it needs from these.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t                                  cfg_i,
    input  logic                                        valid_i,
    input  stage_t                                      stage_i,
    input  lookup_t                                     look_i,
    // STATE OF THE MATCHED MSHR
    input  mxl_slice_pkg::mshr_kind_e                   mshr_kind_i,
    input  logic                                        mshr_closed_i,
    input  logic                                        mshr_wmerged_i,
    input  logic                                        mshr_targets_full_i,
    input  logic                                        mshr_has_way_i,
    input  logic                      [       WayW-1:0] mshr_way_i,
    input  logic                                        mshr_fill_err_i,
    input  logic                                        mshr_wtargets_full_i,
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

  line_req_t        req;
  logic             is_read;
  logic             is_pf;
  logic             is_write;
  logic             is_request;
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
  tag_entry_t       ecc_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             victim_dirty;
  logic             hit_dirty;
  logic             follow;
  logic             ecc_retry;
  logic             verdict_known;
  logic             verdict_pass;
  logic             excl_fail;
  logic             checked_hit;
  axi_resp_e        ok_resp;

  assign req = stage_i.sreq.req;
  assign is_request = valid_i && (stage_i.src == SrcNew || stage_i.src == SrcReplay ||
                                  stage_i.src == SrcEccRetry);
  assign is_read = is_request && req.op == ReqRead;
  assign is_pf = is_request && req.op == ReqPrefetch;
  assign is_write = is_request && req.op == ReqWrite;
  assign set = req.line[NumSliceBits+:SetW];
  assign tag = req.line[NumSliceBits+SetW+:TagW];
  assign halves = {|req.mask[BytesPerLine-1:HalfBytes], |req.mask[HalfBytes-1:0]};
  assign full = {&req.mask[BytesPerLine-1:HalfBytes], &req.mask[HalfBytes-1:0]};
  assign first_half = is_write ? !halves[0] : req.crit_half;
  // The MSHR of a line takes precedence over the tag, which holds the new tag
  // from allocation on.
  assign hit = look_i.hit && !stage_i.mshr_hit;
  assign victim = look_i.victim;
  assign victim_dirty = look_i.victim_dirty;
  assign hit_dirty = look_i.hit_dirty;
  // An ECC retry is older than every replay entry of its line, because its
  // first pass found none.
  assign follow = stage_i.src == SrcNew && (|stage_i.rq_match);
  assign ok_resp = req.excl ? RespExokay : RespOkay;
  // An exclusive write retried after an ECC error used its passing verdict on
  // its first pass, so the retry neither waits for nor consumes a verdict.
  assign ecc_retry = stage_i.src == SrcEccRetry;
  assign verdict_known = ecc_retry || look_i.verdict_valid;
  assign verdict_pass = ecc_retry || look_i.verdict_pass;
  // A failed exclusive write waits like any write, so that it still completes
  // after every older request to its line.
  assign excl_fail = req.excl && !verdict_pass;

  // WAIT EVENTS
  function automatic wait_t wait_mshr(logic [MshrW-1:0] idx);
    wait_t event_wait;
    event_wait = '0;
    event_wait.kind = WaitMshr;
    event_wait.idx[MshrW-1:0] = idx;
    return event_wait;
  endfunction

  function automatic wait_t wait_wbb(logic [WbbW-1:0] idx);
    wait_t event_wait;
    event_wait = '0;
    event_wait.kind = WaitWbb;
    event_wait.idx[WbbW-1:0] = idx;
    return event_wait;
  endfunction

  function automatic wait_t wait_wpt(logic [WptW-1:0] idx);
    wait_t event_wait;
    event_wait = '0;
    event_wait.kind = WaitWpt;
    event_wait.idx[WptW-1:0] = idx;
    return event_wait;
  endfunction

  function automatic wait_t wait_verdict(logic [VerdictW-1:0] idx);
    wait_t event_wait;
    event_wait = '0;
    event_wait.kind = WaitVerdict;
    event_wait.idx[VerdictW-1:0] = idx;
    return event_wait;
  endfunction

  // DECISION
  typedef enum logic [3:0] {
    ActNone,
    ActReplay,
    ActDrop,
    ActTarget,
    ActWbbRead,
    ActReadHit,
    ActAllocRead,
    ActWriteHit,
    ActStash,
    ActWriteThru,
    ActWriteMerge,
    ActExclFail
  } action_e;

  action_e action;
  wait_t   wait_for;

  always_comb begin
    action   = ActNone;
    wait_for = '{kind: WaitNone, idx: '0};
    if (is_read || is_pf) begin
      if (follow) begin
        action = is_pf ? ActDrop : ActReplay;
      end else if (stage_i.wpt_hit) begin
        action   = is_pf ? ActDrop : ActReplay;
        wait_for = wait_wpt(stage_i.wpt_idx);
      end else if (stage_i.mshr_hit) begin
        if (is_pf) begin
          action = ActDrop;
        end else if (mshr_kind_i != MshrWriteThru && !mshr_closed_i && !mshr_wmerged_i &&
                     !mshr_targets_full_i) begin
          action = ActTarget;
        end else begin
          action   = ActReplay;
          wait_for = wait_mshr(stage_i.mshr_idx);
        end
      end else if (stage_i.wbb_hit) begin
        action = is_pf ? ActDrop : ActWbbRead;
      end else if (hit) begin
        action = is_pf ? ActDrop : ActReadHit;
      end else if (is_pf && look_i.pf_no_alloc) begin
        action = ActDrop;
      end else if (!look_i.mshr_free) begin
        action   = ActReplay;
        wait_for = '{kind: WaitFreeMshr, idx: '0};
      end else if ((is_pf || req.alloc) && look_i.victim_waits) begin
        action   = ActReplay;
        wait_for = '{kind: WaitFreeWbb, idx: '0};
      end else begin
        action = ActAllocRead;
      end
    end else if (is_write) begin
      if (follow) begin
        action = ActReplay;
      end else if (req.excl && !verdict_known) begin
        action   = ActReplay;
        wait_for = wait_verdict(stage_i.sreq.verdict);
      end else if (stage_i.wpt_hit) begin
        action   = ActReplay;
        wait_for = wait_wpt(stage_i.wpt_idx);
      end else if (stage_i.wbb_hit) begin
        action   = ActReplay;
        wait_for = wait_wbb(stage_i.wbb_idx);
      end else if (stage_i.mshr_hit) begin
        if (!excl_fail && mshr_kind_i != MshrWriteThru && mshr_has_way_i && !mshr_closed_i &&
            !mshr_wtargets_full_i) begin
          action = ActWriteMerge;
        end else begin
          action   = ActReplay;
          wait_for = wait_mshr(stage_i.mshr_idx);
        end
      end else if (excl_fail) begin
        action = ActExclFail;
      end else if (hit) begin
        action = ActWriteHit;
      end else if ((&full) && req.alloc && look_i.victim_found) begin
        if (look_i.victim_waits) begin
          action   = ActReplay;
          wait_for = '{kind: WaitFreeWbb, idx: '0};
        end else begin
          action = ActStash;
        end
      end else if (!look_i.mshr_free) begin
        action   = ActReplay;
        wait_for = '{kind: WaitFreeMshr, idx: '0};
      end else begin
        action = ActWriteThru;
      end
    end
  end

  logic alloc_way;  // the new line takes the victim way
  assign alloc_way = (action == ActAllocRead && (is_pf || req.alloc) && look_i.victim_found) ||
      action == ActStash;

  // A write that found the error has marked the line dirty itself, and no
  // other write reaches the set before this pass. A live MSHR of the line
  // means the way has been refilled since.
  logic ecc_clear;

  assign ecc_entry = look_i.row[stage_i.ecc_way];
  assign ecc_clear = valid_i && stage_i.src == SrcEccInval && ecc_entry.valid &&
      (!ecc_entry.dirty || req.op == ReqWrite) && ecc_entry.tag == tag &&
      !look_i.parity_err[stage_i.ecc_way] && !stage_i.mshr_hit;

  // TAG ROW
  // Ways with a parity error are dropped whenever the row is written. A stash
  // and a write hit on a clean line flip the dirty bit of a good entry.
  tag_entry_t fill_entry;
  tag_entry_t alloc_entry;

  assign fill_entry  = tag_entry(1'b1, 1'b0, req.part, tag);
  assign alloc_entry = (action == ActStash) ? tag_entry_flip_dirty(fill_entry) : fill_entry;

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
    if (action == ActWriteHit && !hit_dirty) begin
      entry                     = look_i.row[look_i.hit_way];
      tag_wr_o                  = 1'b1;
      tag_row_o[look_i.hit_way] = tag_entry_flip_dirty(entry);
    end
    if (valid_i && stage_i.src == SrcDone) begin
      entry    = look_i.row[mshr_way_i];
      tag_wr_o = 1'b1;
      if (mshr_fill_err_i) begin
        tag_row_o[mshr_way_i] = '0;
      end else begin
        tag_row_o[mshr_way_i] = tag_entry(entry.valid, 1'b1, entry.part, entry.tag);
      end
    end
    if (ecc_clear) begin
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
      quota_remove_o[look_i.victim_way] = valid[look_i.victim_way];
    end
    if (valid_i && stage_i.src == SrcDone && mshr_fill_err_i) begin
      quota_remove_o[mshr_way_i] = valid[mshr_way_i];
    end
    if (ecc_clear) begin
      quota_remove_o[stage_i.ecc_way] = 1'b1;
    end
  end

  // NRU
  // The first demand hit on a prefetched line only clears its prefetched bit,
  // so a stream read once does not look reused. A read that merges into a
  // prefetch's fill is that first use.
  logic pf_first_use;
  logic pf_merge;

  assign pf_first_use = action == ActReadHit && look_i.nru.pf_bits[look_i.hit_way];
  assign pf_merge = action == ActTarget && mshr_kind_i == MshrPrefetch;

  always_comb begin
    nru_row_o = look_i.nru;
    nru_wr_o  = 1'b0;
    if (pf_merge && mshr_has_way_i) begin
      nru_wr_o                      = 1'b1;
      nru_row_o.pf_bits[mshr_way_i] = 1'b0;
    end
    if (action == ActReadHit || action == ActWriteHit) begin
      nru_wr_o = 1'b1;
      if (look_i.nru.pf_bits[look_i.hit_way]) begin
        nru_row_o.pf_bits[look_i.hit_way] = 1'b0;
      end else begin
        nru_row_o.ref_bits[look_i.hit_way] = 1'b1;
      end
    end
    if (alloc_way) begin
      nru_wr_o = 1'b1;
      if (look_i.clear_refs) begin
        nru_row_o.ref_bits = look_i.nru.ref_bits & ~look_i.allowed;
      end
      nru_row_o.ref_bits[look_i.victim_way] = !look_i.insert_low;
      nru_row_o.pf_bits[look_i.victim_way]  = is_pf;
    end
  end

  // SCRUB VISIT
  // A visit books the first valid way from its start that no MSHR holds.
  logic       [Cfg.NumWays-1:0] scrub_ways;
  // Valid and parity were checked when the way was chosen.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t                   scrub_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      scrub_ways[way] = look_i.row[way].valid && !look_i.parity_err[way] && !stage_i.reserved[way] &&
          WayW'(way) >= stage_i.ecc_way;
    end
    scrub_found_o = valid_i && stage_i.src == SrcScrub && (|scrub_ways);
    scrub_way_o   = '0;
    for (int way = Cfg.NumWays - 1; way >= 0; way--) begin
      if (scrub_ways[way]) begin
        scrub_way_o = WayW'(unsigned'(way));
      end
    end
  end

  assign scrub_entry = look_i.row[scrub_way_o];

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
  assign poison_clr_o = action == ActWriteHit || action == ActStash || action == ActWriteThru ||
      action == ActWriteMerge;
  assign poison_clr_halves_o = full;

  assign mshr_alloc_o = action == ActAllocRead || action == ActWriteThru;
  assign mshr_kind_o = (action == ActWriteThru) ? MshrWriteThru : is_pf ? MshrPrefetch : MshrRead;
  assign mshr_has_way_o = alloc_way;
  assign mshr_way_o = look_i.victim_way;
  assign mshr_target_o = (action == ActAllocRead && is_read) || action == ActTarget;
  assign mshr_wmerge_o = action == ActWriteMerge || action == ActWriteThru;
  assign halves_o = halves;
  assign mshr_pass_o = valid_i && stage_i.src == SrcDone;

  assign wbb_alloc_o = alloc_way && victim_dirty;
  assign wbb_line_o = mxl_line_of(victim.tag, set, slice_t'(SliceIdx), cfg_i.hash_plain);
  assign wbb_book_o = action == ActWbbRead;

  // DATA-STORE WORK
  // A hit that reads a clean line may still turn into a miss when the data
  // check fails, so the data store counts it after the check.
  assign checked_hit = !hit_dirty &&
      (action == ActReadHit || (action == ActWriteHit && (halves & ~full) != '0));

  always_comb begin
    op_o           = '0;
    op_o.halves    = halves;
    op_o.first     = first_half;
    op_o.full      = full;
    op_o.set       = set;
    op_o.line      = req.line;
    op_o.port      = req.port;
    op_o.rsp_tag   = req.rsp_tag;
    op_o.resp      = ok_resp;
    op_o.wslot     = stage_i.sreq.wslot;
    op_o.wbb_idx   = stage_i.wbb_idx;
    op_o.mshr_idx  = stage_i.mshr_idx;
    op_o.part      = req.part;
    op_o.alloc     = req.alloc;
    op_o.excl      = req.excl;
    op_o.axi_id    = req.axi_id;
    op_o.poison    = stage_i.poison;
    op_o.pf_hit    = pf_first_use && checked_hit;
    op_o.way       = look_i.hit_way;
    op_o.dirty     = hit_dirty;
    op_o.hit_event = checked_hit;
    op_valid_o     = 1'b0;
    unique case (action)
      ActReadHit: begin
        op_valid_o = 1'b1;
        op_o.kind  = OpRead;
      end
      ActWbbRead: begin
        op_valid_o = 1'b1;
        op_o.kind  = OpWbbRead;
      end
      ActWriteHit: begin
        op_valid_o = 1'b1;
        op_o.kind  = OpWrite;
        op_o.ack   = 1'b1;
      end
      ActStash: begin
        op_valid_o   = 1'b1;
        op_o.kind    = OpWrite;
        op_o.ack     = 1'b1;
        op_o.way     = look_i.victim_way;
        op_o.victim  = victim_dirty;
        op_o.wbb_idx = look_i.wbb_free_idx;
        op_o.dirty   = 1'b1;
        if (victim_dirty) begin
          op_o.line = wbb_line_o;
        end
      end
      ActAllocRead: begin
        op_valid_o   = alloc_way && victim_dirty;
        op_o.kind    = OpVictim;
        op_o.way     = look_i.victim_way;
        op_o.line    = wbb_line_o;
        op_o.victim  = 1'b1;
        op_o.wbb_idx = look_i.wbb_free_idx;
        op_o.dirty   = 1'b1;
      end
      ActWriteMerge: begin
        op_valid_o = 1'b1;
        op_o.kind  = OpMerge;
      end
      ActWriteThru: begin
        op_valid_o    = 1'b1;
        op_o.kind     = OpMerge;
        op_o.mshr_idx = look_i.mshr_free_idx;
      end
      ActExclFail: begin
        op_valid_o      = 1'b1;
        op_o.kind       = OpAck;
        op_o.resp       = RespOkay;
        op_o.free_wslot = 1'b1;
      end
      ActNone, ActReplay, ActDrop, ActTarget: begin
        if (scrub_found_o) begin
          op_valid_o     = 1'b1;
          op_o.kind      = OpScrub;
          op_o.halves    = 2'b11;
          op_o.first     = 1'b0;
          op_o.full      = 2'b00;
          op_o.way       = scrub_way_o;
          op_o.line      = mxl_line_of(scrub_entry.tag, set, slice_t'(SliceIdx), cfg_i.hash_plain);
          op_o.dirty     = scrub_entry.dirty;
          op_o.part      = scrub_entry.part;
          op_o.resp      = RespOkay;
          op_o.hit_event = 1'b0;
          op_o.poison    = '0;
        end
      end
    endcase
  end

  // REPLAY
  assign rq_insert_o = action == ActReplay && stage_i.src != SrcEccRetry;
  assign ecc_keep_o = action == ActReplay && stage_i.src == SrcEccRetry;
  assign rq_requeue_o = stage_i.src == SrcReplay;
  assign rq_wait_o = wait_for;
  assign rq_ready_now_o    = (wait_for.kind == WaitFreeMshr && mshr_any_free_i) ||
      (wait_for.kind == WaitFreeWbb && wbb_any_free_i);
  assign rq_retire_o = valid_i && stage_i.src == SrcReplay && action != ActReplay;
  assign verdict_consume_o = is_write && req.excl && !ecc_retry && look_i.verdict_valid &&
      action != ActReplay;

  // EVENTS
  // A failed exclusive write counts as its lookup found the line.
  always_comb begin
    event_o = '0;
    event_o.part = req.part;
    event_o.hit        = (is_read || is_write) && !checked_hit &&
        (action == ActReadHit || action == ActWbbRead || action == ActWriteHit ||
         (action == ActExclFail && hit));
    event_o.miss       = (is_read || is_write) &&
        (action == ActTarget || action == ActAllocRead || action == ActStash ||
         action == ActWriteThru || action == ActWriteMerge || (action == ActExclFail && !hit));
    event_o.prefetch = is_pf && action == ActAllocRead;
    // A checked hit reports its prefetch use with the hit, after the data check.
    event_o.pf_hit = (pf_first_use && !checked_hit) || (is_read && pf_merge);
    event_o.evict = alloc_way && victim.valid && !look_i.parity_err[look_i.victim_way];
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
