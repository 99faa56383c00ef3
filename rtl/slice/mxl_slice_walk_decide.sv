// Decision of a maintenance pass: which ways of the row are cleaned or invalidated.
module mxl_slice_walk_decide #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned SliceIdx = 0,
    parameter type walk_pass_t = mxl_slice_pkg::walk_pass_t,
    parameter type stage_t = mxl_slice_pkg::stage_t,
    parameter type lookup_t = mxl_slice_pkg::lookup_t,
    parameter type op_t = mxl_slice_pkg::op_t,
    localparam int unsigned NumWays = Cfg.NumWays,
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes))
) (
    input logic valid_i,
    input logic hash_plain_i,
    input logic over_quota_i,  // the pass's partition, in this slice
    // The pass reads only the fields it needs from these.
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_pass_t pass_i,
    input stage_t stage_i,
    input lookup_t look_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic tag_wr_o,
    output mxl_slice_pkg::tag_row_t tag_row_o,
    output logic wbb_alloc_o,
    output logic [LineW-1:0] wbb_line_o,
    output logic op_valid_o,
    output op_t op_o,
    output logic [NumWays-1:0] remove_o,  // valid entries the row write clears
    output logic again_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  set_t                     set;
  logic                     clean;
  logic                     invalidate;
  logic                     line_wait;
  logic       [NumWays-1:0] in_range;
  logic       [NumWays-1:0] scope;
  logic       [NumWays-1:0] quota_scope;
  logic       [NumWays-1:0] quota_pick;
  logic       [NumWays-1:0] act;
  logic       [NumWays-1:0] dirty;
  logic       [NumWays-1:0] victim_pick;
  logic                     victim_found;
  way_t                     victim_way;
  // Only the tag and partition of the victim are read.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t               victim;
  /* verilator lint_on UNUSEDSIGNAL */

  // The lowest set bit alone
  function automatic logic [NumWays-1:0] lowest(logic [NumWays-1:0] ways);
    logic [NumWays-1:0] pick;
    logic               below;
    below = 1'b0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      pick[way] = ways[way] && !below;
      below     = below || ways[way];
    end
    return pick;
  endfunction

  assign set        = pass_i.line[SliceW+:SetW];
  assign clean      = pass_i.op != MaintInvalidate;
  assign invalidate = pass_i.op != MaintClean;
  // A line waits for older requests of its line in the replay queue and for
  // its pending miss, so it is acted on after them.
  assign line_wait  = pass_i.line_op && ((|stage_i.rq_match) || stage_i.mshr_hit);

  // RANGE OF A RANGE WALK
  // The line of each way is rebuilt from its tag. The bounds come from the
  // walk's registers.
  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      line_addr_t line;
      line = mxl_line_of(look_i.row[way].tag, set, slice_t'(SliceIdx), hash_plain_i);
      in_range[way] = !pass_i.range || (line >= pass_i.first && line <= pass_i.last);
    end
  end

  // WAYS IN SCOPE
  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (pass_i.line_op) begin
        scope[way] = look_i.hit && look_i.hit_way == way_t'(way);
      end else begin
        scope[way] = look_i.row[way].valid && !look_i.parity_err[way] && pass_i.ways[way] &&
            (!pass_i.match_part || look_i.row[way].part == pass_i.part) && in_range[way];
      end
      dirty[way] = look_i.row[way].dirty;
    end
  end

  // A trim takes one more line of its partition per pass while the slice
  // holds more than the quota. The count follows the row write within a few
  // cycles, well inside the retry gap.
  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      quota_scope[way] = pass_i.trim && over_quota_i && look_i.row[way].valid &&
          !look_i.parity_err[way] && look_i.row[way].part == pass_i.part && !scope[way] &&
          !stage_i.reserved[way];
    end
    quota_pick = lowest(quota_scope);
    act = (line_wait || !valid_i) ? '0 : (scope & ~stage_i.reserved) | quota_pick;
  end

  // One dirty line per pass moves to the WBB, the lowest way first. Every way
  // in the pass's action is valid with good parity, so a clean keeps the
  // entry and flips its dirty bit. The way is kept one-hot, so the row write
  // needs no mux on its index.
  always_comb begin
    victim_pick  = lowest(clean ? (act & dirty) : '0);
    victim_found = |victim_pick;
    victim_way   = '0;
    victim       = '0;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (victim_pick[way]) begin
        victim_way = victim_way | way_t'(way);
        victim     = victim | look_i.row[way];
      end
    end
  end

  assign wbb_alloc_o = victim_found && look_i.wbb_free;
  assign wbb_line_o  = mxl_line_of(victim.tag, set, slice_t'(SliceIdx), hash_plain_i);

  // TAG ROW
  always_comb begin
    tag_row_o = look_i.row;
    for (int unsigned way = 0; way < NumWays; way++) begin
      if (look_i.parity_err[way]) begin
        tag_row_o[way] = '0;
      end else if (wbb_alloc_o && victim_pick[way]) begin
        tag_row_o[way] = invalidate ? '0 : tag_entry_flip_dirty(look_i.row[way]);
      end else if (act[way] && (!clean || !dirty[way]) && invalidate) begin
        tag_row_o[way] = '0;
      end
    end
  end

  assign tag_wr_o = valid_i;

  always_comb begin
    for (int unsigned way = 0; way < NumWays; way++) begin
      remove_o[way] = valid_i && look_i.row[way].valid && !look_i.parity_err[way] &&
          !tag_row_o[way].valid;
    end
  end

  // Another pass is needed while a line of the scope is reserved by an MSHR,
  // or while dirty lines remain.
  always_comb begin
    logic [NumWays-1:0] dirty_left;
    dirty_left = clean ? (act & dirty) : '0;
    if (wbb_alloc_o) begin
      dirty_left = dirty_left & ~victim_pick;
    end
    again_o = line_wait || (scope & stage_i.reserved) != '0 || dirty_left != '0 ||
        (quota_scope & ~quota_pick) != '0;
  end

  // VICTIM MOVE
  always_comb begin
    op_o         = '0;
    op_o.kind    = OpVictim;
    op_o.victim  = 1'b1;
    op_o.set     = set;
    op_o.way     = victim_way;
    op_o.line    = wbb_line_o;
    op_o.dirty   = 1'b1;
    op_o.part    = victim.part;
    op_o.wbb_idx = look_i.wbb_free_idx;
    op_valid_o   = wbb_alloc_o;
  end

endmodule
