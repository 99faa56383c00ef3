// Types and sizes shared by the units inside one slice.
package mxl_slice_pkg;

  import mxl_pkg::*;

  // SIZES
  localparam int unsigned RqW = $clog2(MxlCfg.ReplayDepth);
  localparam int unsigned WdataPortLines = MxlCfg.WdataPortLines;
  localparam int unsigned WdataLines = MxlCfg.NumPorts * WdataPortLines;
  localparam int unsigned WslotW = $clog2(WdataLines);
  localparam int unsigned NumVerdicts = 16;  // exclusive writes awaiting a verdict
  localparam int unsigned VerdictW = $clog2(NumVerdicts);
  localparam int unsigned NumReadTargets = 4;  // per MSHR
  localparam int unsigned NumMergeTargets = 2 * MxlCfg.NumMshrs;  // merged writes past each MSHR's first
  localparam int unsigned OpQueueDepth = 8;
  // The data store answers its set queries per group of sets, one set per
  // group in the layout build.
  localparam int unsigned QueryGroups = (MxlCfg.NumSets < 64) ? MxlCfg.NumSets : 64;
  localparam int unsigned QueryGroupW = $clog2(QueryGroups);
  // Requests taken from the crossbar before S0, in the input queue and its
  // arrival register. The depth is bounded by the write-data lines per port
  // (see mxl_slice).
  localparam int unsigned InputRoom = MxlCfg.WdataPortLines - MxlCfg.XbarReqDepth - 4;
  localparam int unsigned InputDepth = (InputRoom > 8) ? 8 : InputRoom;
  localparam int unsigned OpIdW = 4;
  localparam int unsigned DsAddrW = WayW + SetW;
  localparam int unsigned CreditW = $clog2(MxlCfg.XbarRspDepth + 1);
  localparam int unsigned RspQueueDepth = 64;  // response beats per destination port
  // An MSHR, WBB or write-pending index, or a verdict
  localparam int unsigned WaitIdxW = (MemIdxW > WptW) ?
      ((MemIdxW > VerdictW) ? MemIdxW : VerdictW) : ((WptW > VerdictW) ? WptW : VerdictW);
  localparam int unsigned HalfBytes = BytesPerLine / 2;

  // TAG ENTRY
  typedef struct packed {
    logic  valid;
    logic  dirty;
    part_t part;
    tag_t  tag;
    logic  parity;  // even parity over the other fields
  } tag_entry_t;

  typedef tag_entry_t [MxlCfg.NumWays-1:0] tag_row_t;

  typedef struct packed {
    logic [MxlCfg.NumWays-1:0] ref_bits;
    logic [MxlCfg.NumWays-1:0] pf_bits;   // inserted by a prefetch at low priority
  } nru_row_t;

  // REQUESTS INSIDE THE SLICE
  typedef enum logic [2:0] {
    SrcNew      = 3'd0,
    SrcReplay   = 3'd1,
    SrcDone     = 3'd2,  // tag pass that finishes an MSHR
    SrcEccInval = 3'd3,  // invalidate after an uncorrectable clean read
    SrcEccRetry = 3'd4,  // the read that found it, sent again
    SrcScrub    = 3'd5,  // scrubber visit of one set
    SrcMaint    = 3'd6   // maintenance pass of a line or a set
  } src_e;

  // Maintenance pass offered to S0. It stays stable until its S4 result.
  typedef struct packed {
    maint_op_e                 op;
    logic                      line_op;     // one line of a range, else a whole set
    line_addr_t                line;        // the set's address for a set pass
    logic [MxlCfg.NumWays-1:0] ways;
    logic                      match_part;
    logic                      trim;
    part_t                     part;
    logic                      hold_line;   // new requests to the line wait
    logic                      block_set;   // the set allocates nothing
    logic                      range;       // only lines from first to last
    line_addr_t                first;
    line_addr_t                last;
  } walk_pass_t;

  typedef struct packed {
    line_req_t           req;
    logic [WslotW-1:0]   wslot;
    logic [VerdictW-1:0] verdict;
  } sreq_t;

  typedef enum logic [2:0] {
    WaitNone     = 3'd0,
    WaitMshr     = 3'd1,
    WaitWbb      = 3'd2,
    WaitWpt      = 3'd3,
    WaitFreeMshr = 3'd4,
    WaitFreeWbb  = 3'd5,
    WaitVerdict  = 3'd6
  } wait_e;

  typedef struct packed {
    wait_e               kind;
    logic [WaitIdxW-1:0] idx;
  } wait_t;

  // PIPELINE STAGES
  typedef struct packed {
    src_e                          src;
    sreq_t                         sreq;
    logic [RqW-1:0]                rq_slot;
    way_t                          ecc_way;
    logic                          mshr_hit;  // also the MSHR of a tag pass
    logic [MshrW-1:0]              mshr_idx;
    logic                          wbb_hit;
    logic [WbbW-1:0]               wbb_idx;
    logic                          wpt_hit;
    logic [WptW-1:0]               wpt_idx;
    logic [MxlCfg.ReplayDepth-1:0] rq_match;
    logic [MxlCfg.NumWays-1:0]     reserved;
    logic [1:0]                    poison;    // halves in the poison table
  } stage_t;

  // Lookup results registered at the end of S3.
  typedef struct packed {
    tag_row_t                  row;
    nru_row_t                  nru;
    logic [MxlCfg.NumWays-1:0] parity_err;
    logic                      hit;
    way_t                      hit_way;
    logic [MxlCfg.NumWays-1:0] hit_pick;        // hit_way, one-hot
    logic                      victim_found;
    way_t                      victim_way;
    logic [MxlCfg.NumWays-1:0] victim_pick;     // victim_way, one-hot
    tag_entry_t                victim;
    logic                      victim_dirty;
    logic                      hit_dirty;
    logic                      clear_refs;
    logic [MxlCfg.NumWays-1:0] allowed;
    logic                      mshr_free;
    logic [MshrW-1:0]          mshr_free_idx;
    logic                      wbb_free;
    logic [WbbW-1:0]           wbb_free_idx;
    logic                      over_threshold;
    logic                      at_quota;        // the partition takes only its own lines
    logic                      insert_low;      // a fill leaves its reference bit clear
    logic                      pf_no_alloc;     // a prefetch miss would be dropped
    logic                      victim_waits;    // a dirty victim finds no free WBB entry
    logic                      tag_write;       // S4 may write the tag row
    logic                      verdict_valid;
    logic                      verdict_pass;
  } lookup_t;

  // MSHR
  typedef enum logic [1:0] {
    MshrRead      = 2'd0,
    MshrPrefetch  = 2'd1,
    MshrWriteThru = 2'd2
  } mshr_kind_e;

  typedef struct packed {
    logic [PortW-1:0]   port;
    logic [RspTagW-1:0] rsp_tag;
    logic [1:0]         halves;
    logic               crit;
    logic               excl;
    logic [1:0]         poison;   // halves answered with SLVERR
  } target_t;

  // A memory return of an MSHR, in arrival order
  typedef struct packed {
    logic [MshrW-1:0] idx;
    logic             half;
    logic             bresp;  // write-through B rather than an R beat
  } fill_event_t;

  // The fields of an MSHR entry that its fill engine reads
  typedef struct packed {
    line_addr_t                   line;
    way_t                         way;
    logic                         has_way;
    axi_resp_e [1:0]              half_resp;
    axi_resp_e                    b_resp;
    logic [1:0]                   mb_halves;
    logic [1:0]                   half_done;
    logic                         merge_pending;
    logic [NumReadTargets-1:0]    tvalid;
    target_t [NumReadTargets-1:0] targets;
    logic                         ack_pending;    // a merged write awaits its acknowledgement
    logic                         ack_last;
    target_t                      ack_target;     // the oldest one
  } mshr_fill_view_t;

  // DATA-STORE WORK
  typedef enum logic [2:0] {
    OpRead    = 3'd0,  // read hit
    OpWrite   = 3'd1,  // write hit or stash
    OpWbbRead = 3'd2,  // read served from the write-back buffer
    OpMerge   = 3'd3,  // write data into an MSHR merge buffer
    OpAck     = 3'd4,  // write acknowledgement only
    OpVictim  = 3'd5,  // dirty victim to the write-back buffer only
    OpScrub   = 3'd6   // read, correct and rewrite both halves
  } op_e;

  typedef struct packed {
    op_e                kind;
    logic               victim;      // move the old line to the WBB first
    logic [1:0]         halves;
    logic               first;       // half served first
    logic [1:0]         full;        // write covers the whole half
    set_t               set;
    way_t               way;
    line_addr_t         line;        // the victim's line when victim is set
    logic               dirty;       // line was dirty at lookup
    logic               hit_event;   // hit counted once the data check passes
    logic [PortW-1:0]   port;
    logic [RspTagW-1:0] rsp_tag;
    axi_resp_e          resp;
    logic               ack;         // acknowledge the write with the final half
    logic               free_wslot;
    logic [WslotW-1:0]  wslot;
    logic [WbbW-1:0]    wbb_idx;
    logic [MshrW-1:0]   mshr_idx;
    part_t              part;
    logic               alloc;
    logic               excl;
    logic [IdW-1:0]     axi_id;
    logic [1:0]         poison;      // halves read with SLVERR
    logic               pf_hit;      // first demand read of a prefetched line
  } op_t;

  typedef enum logic [3:0] {
    MicroDsRead  = 4'd0,
    MicroDsWrite = 4'd1,
    MicroDsRmw   = 4'd2,
    MicroVictim  = 4'd3,
    MicroWbbRead = 4'd4,
    MicroMerge   = 4'd5,
    MicroFill    = 4'd6,
    MicroFwd     = 4'd7,
    MicroAck     = 4'd8,
    MicroScrub   = 4'd9
  } micro_e;

  // One access of one line half, as it moves through D0 to D2.
  typedef struct packed {
    micro_e           kind;
    logic [OpIdW-1:0] op_id;
    logic             half;
    logic             rsp;         // drives a response beat
    logic             rsp_last;
    logic             other_sent;  // the other half was answered earlier
    logic             merged;      // fill merges written bytes
    logic             free_wslot;
    logic             count_hit;   // last step of an op that owes its hit event
    op_t              op;
  } micro_t;

  // Storage touched by a micro-operation, for the read-after-write check.
  typedef enum logic [1:0] {
    LocNone = 2'd0,
    LocDs   = 2'd1,
    LocWbb  = 2'd2,
    LocMb   = 2'd3
  } loc_space_e;

  typedef struct packed {
    loc_space_e         space;
    logic               half;
    logic [DsAddrW-1:0] addr;
  } loc_t;

  // Parity covers every field but itself.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tag_parity(tag_entry_t entry);
    return ^{entry.valid, entry.dirty, entry.part, entry.tag};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tag_entry_t tag_entry(logic valid, logic dirty, part_t part, tag_t tag);
    tag_entry_t entry;
    entry.valid  = valid;
    entry.dirty  = dirty;
    entry.part   = part;
    entry.tag    = tag;
    entry.parity = 1'b0;
    entry.parity = tag_parity(entry);
    return entry;
  endfunction

  // The entry with its dirty bit inverted. Inverting the parity bit with it
  // keeps a good entry's parity even, and keeps the parity tree off the late
  // way choice of S4.
  function automatic tag_entry_t tag_entry_flip_dirty(tag_entry_t entry);
    tag_entry_t flipped;
    flipped        = entry;
    flipped.dirty  = !entry.dirty;
    flipped.parity = !entry.parity;
    return flipped;
  endfunction

  // The place of an access depends on a few fields of the micro-operation.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic loc_t micro_rd_loc(micro_t micro);
    loc_t loc;
    loc.half = micro.half;
    loc.addr = '0;
    unique case (micro.kind)
      MicroDsRead, MicroDsRmw, MicroVictim, MicroScrub: begin
        loc.space = LocDs;
        loc.addr  = {micro.op.way, micro.op.set};
      end
      MicroWbbRead: begin
        loc.space = LocWbb;
        loc.addr  = DsAddrW'(micro.op.wbb_idx);
      end
      MicroFill: begin
        loc.space = micro.merged ? LocMb : LocNone;
        loc.addr  = DsAddrW'(micro.op.mshr_idx);
      end
      MicroMerge: begin
        loc.space = LocMb;
        loc.addr  = DsAddrW'(micro.op.mshr_idx);
      end
      MicroDsWrite, MicroFwd, MicroAck: loc.space = LocNone;
    endcase
    return loc;
  endfunction

  function automatic loc_t micro_wr_loc(micro_t micro);
    loc_t loc;
    loc.half = micro.half;
    loc.addr = '0;
    unique case (micro.kind)
      MicroDsWrite, MicroDsRmw, MicroFill, MicroScrub: begin
        loc.space = LocDs;
        loc.addr  = {micro.op.way, micro.op.set};
      end
      MicroVictim: begin
        loc.space = LocWbb;
        loc.addr  = DsAddrW'(micro.op.wbb_idx);
      end
      MicroMerge: begin
        loc.space = LocMb;
        loc.addr  = DsAddrW'(micro.op.mshr_idx);
      end
      MicroDsRead, MicroWbbRead, MicroFwd, MicroAck: loc.space = LocNone;
    endcase
    return loc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Micro-operations that read the data store, whose check may find an error
  function automatic logic micro_reads_ds(micro_e kind);
    return kind == MicroDsRead || kind == MicroDsRmw || kind == MicroVictim || kind == MicroScrub;
  endfunction

  // Every check of a clean line in flight may need an error-retry slot.
  function automatic logic micro_may_retry(micro_e kind, logic dirty);
    return kind == MicroDsRead || ((kind == MicroDsRmw || kind == MicroScrub) && !dirty);
  endfunction

  // Query group of a set. The upper set bits are folded in, so that sets a
  // power of two apart mostly fall into different groups.
  function automatic logic [QueryGroupW-1:0] query_group(set_t set);
    logic [QueryGroupW-1:0] group;
    group = '0;
    for (int unsigned bit_idx = 0; bit_idx < SetW; bit_idx++) begin
      group[bit_idx%QueryGroupW] ^= set[bit_idx];
    end
    return group;
  endfunction

  // ERROR SOURCES
  // The merger takes the sources in this order, lowest first. Each source
  // logs only the kinds given for it.
  localparam int unsigned NumErrSources = 5;

  typedef logic [15:0] err_kinds_t;  // one bit per err_kind_e value

  localparam err_kinds_t [NumErrSources-1:0] ErrSourceKinds = {
    err_kinds_t'(1 << ErrPoisonFull),  // poison table
    err_kinds_t'(1 << ErrWriteBackResp),  // write-pending B
    err_kinds_t'((1 << ErrFillResp) | (1 << ErrWriteThruResp)),  // MSHR file
    err_kinds_t'((1 << ErrEccCorrected) | (1 << ErrEccCleanUncorr) | (1 << ErrEccDirtyUncorr) |
                 (1 << ErrPoisonRead)),  // data check
    err_kinds_t'(1 << ErrTagParity)  // tag lookup
  };

endpackage
