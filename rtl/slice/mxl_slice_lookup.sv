// S3 of the slice pipeline: tag compare, allowed ways, victim and free entries.
module mxl_slice_lookup #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type stage_t = mxl_slice_pkg::stage_t,
    parameter type lookup_t = mxl_slice_pkg::lookup_t,
    parameter type walk_pass_t = mxl_slice_pkg::walk_pass_t,
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned NumWbb = Cfg.NumWbb,
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned PartW = $clog2(Cfg.NumPartitions),
    localparam int unsigned MshrCountW = $clog2(Cfg.NumMshrs + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_bcast_t cfg_i,
    // STAGES
    input logic s3_valid_i,
    input logic s4_valid_i,
    // Each stage is read only for the fields its step needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_t s2_i,
    input stage_t s3_i,
    input stage_t s4_i,
    input lookup_t s4_look_i,
    input logic walk_wbb_alloc_i,  // a pass in S5 takes an entry
    input logic [WbbIdxW-1:0] walk_wbb_idx_i,
    input walk_pass_t walk_pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // ROWS READ FROM S1
    input mxl_slice_pkg::tag_row_t tag_row_i,
    input logic [Cfg.NumWays-1:0] parity_err_i,
    input mxl_slice_pkg::nru_row_t nru_row_i,
    // ENTRIES IN USE
    input logic [NumMshrs-1:0] mshr_busy_i,
    input logic [MshrCountW-1:0] mshr_busy_count_i,
    input logic [NumWbb-1:0] wbb_busy_i,
    input logic verdict_valid_i,
    input logic verdict_pass_i,
    input logic at_quota_i,
    // DEMAND MISSES DECIDED IN S4
    input logic miss_i,
    input logic [PartW-1:0] miss_part_i,
    output lookup_t look_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(line_addr_t line);
    return line[NumSliceBits+:SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [Cfg.NumWays-1:0] valid_bits(tag_row_t row);
    logic [Cfg.NumWays-1:0] bits;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      bits[way] = row[way].valid;
    end
    return bits;
  endfunction

  function automatic logic [Cfg.NumWays-1:0] dirty_bits(tag_row_t row);
    logic [Cfg.NumWays-1:0] bits;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      bits[way] = row[way].dirty;
    end
    return bits;
  endfunction

  // INSERTION POLICY
  logic insert_low;

  mxl_duel #(
      .Cfg        (Cfg),
      .cfg_bcast_t(cfg_bcast_t)
  ) u_duel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .query_part_i(s3_i.sreq.req.part),
      .query_set_i (set_of(s3_i.sreq.req.line)),
      .query_pf_i  (s3_i.sreq.req.op == ReqPrefetch),
      .low_o       (insert_low),
      .miss_i      (miss_i),
      .miss_part_i (miss_part_i),
      .miss_set_i  (set_of(s4_i.sreq.req.line))
  );

  // PARTITION SETTINGS
  // Read for the request in S2 and registered, so the partition table stays
  // off the S3 compare. Allocation then follows the table from the same
  // cycle as the quota check in S2 does.
  logic [Cfg.NumWays-1:0] part_ways_q;
  logic                   part_closed_q;  // quota of 0

  always_ff @(posedge clk_i) begin
    part_ways_q   <= cfg_i.part[s2_i.sreq.req.part].way_mask;
    part_closed_q <= cfg_i.part[s2_i.sreq.req.part].quota == '0;
  end

  // COMPARE
  lookup_t                   look;
  logic                      victim_found;
  way_t                      victim_way;
  logic    [Cfg.NumWays-1:0] victim_pick;
  logic    [Cfg.NumWays-1:0] way_hit;
  logic                      hit_dirty;
  logic                      clear_refs;
  logic    [Cfg.NumWays-1:0] allowed_any;  // below quota
  logic    [Cfg.NumWays-1:0] allowed_own;  // at quota

  always_comb begin
    tag_t                    tag;
    part_t                   part;
    logic  [   NumMshrs-1:0] mshr_avail;
    logic  [     NumWbb-1:0] wbb_avail;
    logic                    is_write;
    logic                    plain;
    logic  [Cfg.NumWays-1:0] own;
    tag             = s3_i.sreq.req.line[NumSliceBits+SetW+:TagW];
    part            = s3_i.sreq.req.part;
    look            = '0;
    look.row        = tag_row_i;
    look.nru        = nru_row_i;
    look.parity_err = parity_err_i;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      way_hit[way] = tag_row_i[way].valid && !parity_err_i[way] && tag_row_i[way].tag == tag;
    end
    look.hit = |way_hit;
    look.hit_pick = way_hit;
    hit_dirty = |(way_hit & dirty_bits(tag_row_i));
    for (int way = Cfg.NumWays - 1; way >= 0; way--) begin
      if (way_hit[way]) begin
        look.hit_way = WayW'(unsigned'(way));
      end
    end
    // At its quota a partition replaces only its own lines, and a quota of
    // zero never allocates.
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      own[way] = tag_row_i[way].valid && !parity_err_i[way] && tag_row_i[way].part == part;
    end
    look.at_quota = at_quota_i;
    look.insert_low = insert_low;
    allowed_any = part_ways_q & ~cfg_i.way_disable & ~s3_i.reserved;
    if (part_closed_q || (walk_pass_i.block_set && set_of(
            walk_pass_i.line
        ) == set_of(
            s3_i.sreq.req.line
        ))) begin
      allowed_any = '0;
    end
    allowed_own = allowed_any & own;
    look.allowed = at_quota_i ? allowed_own : allowed_any;

    // Conservative counts: an older request in S4 is taken to allocate.
    mshr_avail = ~mshr_busy_i;
    wbb_avail = ~wbb_busy_i;
    if (s4_valid_i) begin
      mshr_avail[s4_look_i.mshr_free_idx] = 1'b0;
      wbb_avail[s4_look_i.wbb_free_idx]   = 1'b0;
    end
    if (walk_wbb_alloc_i) begin
      wbb_avail[walk_wbb_idx_i] = 1'b0;
    end
    look.mshr_free = |mshr_avail;
    look.wbb_free  = |wbb_avail;
    for (int idx = NumMshrs - 1; idx >= 0; idx--) begin
      if (mshr_avail[idx]) begin
        look.mshr_free_idx = MshrIdxW'(unsigned'(idx));
      end
    end
    for (int idx = NumWbb - 1; idx >= 0; idx--) begin
      if (wbb_avail[idx]) begin
        look.wbb_free_idx = WbbIdxW'(unsigned'(idx));
      end
    end
    look.over_threshold = (MshrCountW + 1)'(mshr_busy_count_i) + (MshrCountW + 1)'(s4_valid_i) >=
        (MshrCountW + 1)'(cfg_i.mshr_threshold);

    is_write = s3_i.sreq.req.op == ReqWrite;
    plain = s3_i.src == SrcNew || s3_i.src == SrcReplay || s3_i.src == SrcEccRetry;
    look.tag_write = s3_valid_i && (
        s3_i.src == SrcDone || s3_i.src == SrcEccInval ||
        (|parity_err_i) ||
        (plain && is_write && look.hit && !hit_dirty) ||
        (plain && !look.hit && !s3_i.mshr_hit && !s3_i.wbb_hit && !s3_i.wpt_hit));
  end

  // VICTIM
  // The victim is chosen for both answers of the quota check, which then
  // picks one, so that the answer stays off the choice.
  logic                   found_any;
  logic                   found_own;
  way_t                   way_any;
  way_t                   way_own;
  logic [Cfg.NumWays-1:0] pick_any;
  logic [Cfg.NumWays-1:0] pick_own;
  logic                   clear_any;
  logic                   clear_own;

  mxl_victim_sel #(
      .Cfg(Cfg)
  ) u_victim (
      .allowed_i   (allowed_any),
      .valid_i     (valid_bits(tag_row_i) & ~parity_err_i),
      .ref_i       (nru_row_i.ref_bits),
      .found_o     (found_any),
      .way_o       (way_any),
      .pick_o      (pick_any),
      .clear_refs_o(clear_any)
  );

  mxl_victim_sel #(
      .Cfg(Cfg)
  ) u_victim_own (
      .allowed_i   (allowed_own),
      .valid_i     (valid_bits(tag_row_i) & ~parity_err_i),
      .ref_i       (nru_row_i.ref_bits),
      .found_o     (found_own),
      .way_o       (way_own),
      .pick_o      (pick_own),
      .clear_refs_o(clear_own)
  );

  assign victim_found = at_quota_i ? found_own : found_any;
  assign victim_way   = at_quota_i ? way_own : way_any;
  assign victim_pick  = at_quota_i ? pick_own : pick_any;
  assign clear_refs   = at_quota_i ? clear_own : clear_any;

  // The victim's entry and the dirty bits are read through one-hot ways. At
  // most one way hits, because no line is valid in two ways.
  always_comb begin
    tag_entry_t victim;
    victim = '0;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      if (victim_pick[way]) begin
        victim = victim | tag_row_i[way];
      end
    end
    look_o = look;
    look_o.victim_found = victim_found;
    look_o.victim_way = victim_way;
    look_o.victim_pick = victim_pick;
    look_o.clear_refs = clear_refs;
    look_o.victim = victim;
    look_o.victim_dirty =
        |(victim_pick & valid_bits(tag_row_i) & dirty_bits(tag_row_i) & ~parity_err_i);
    look_o.hit_dirty = hit_dirty;
    // Precombined here so that the decision in S4 reads single bits
    look_o.pf_no_alloc = !cfg_i.pf_enable || look.over_threshold || look.at_quota ||
        !victim_found || !look.mshr_free || (look_o.victim_dirty && !look.wbb_free);
    look_o.victim_waits = victim_found && look_o.victim_dirty && !look.wbb_free;
    look_o.verdict_valid = verdict_valid_i;
    look_o.verdict_pass = verdict_pass_i;
  end

endmodule
