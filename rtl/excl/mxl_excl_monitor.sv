// Exclusive-access monitor, fed by the taps of every slice input.
module mxl_excl_monitor #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type excl_tap_t = mxl_pkg::excl_tap_t,
    parameter type excl_verdict_t = mxl_pkg::excl_verdict_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic          [Cfg.NumSlices-1:0] tap_valid_i,
    input  excl_tap_t                         tap_i          [Cfg.NumSlices],
    output logic          [Cfg.NumSlices-1:0] verdict_valid_o,
    output excl_verdict_t                     verdict_o      [Cfg.NumSlices]
);

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumExcl = Cfg.NumExcl;
  // One cycle of new reservations always finds a free slot next to a full
  // table, so allocation never waits for the end-of-cycle replacement.
  localparam int unsigned NumSlots = NumExcl + NumSlices;
  localparam int unsigned LineBits = $bits(tap_i[0].line);
  localparam int unsigned PairBits = $bits(tap_i[0].port) + $bits(tap_i[0].axi_id);
  localparam int unsigned SlotCountW = $clog2(NumSlots + 1);
  localparam int unsigned TapCountW = $clog2(NumSlices + 1);
  localparam int unsigned AgeBits = NumSlots * (NumSlots - 1) / 2;
  localparam int unsigned Latency = 3;  // tap in to verdict out

  typedef logic [NumSlices-1:0] slice_vec_t;
  typedef logic [NumSlots-1:0] slot_vec_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [PairBits-1:0] pair_t;

  // Bit of the age triangle that orders slots first and second (first < second)
  function automatic int unsigned age_index(int unsigned first, int unsigned second);
    return first * NumSlots - (first * (first + 1)) / 2 + (second - first - 1);
  endfunction

  if (NumSlices > NumExcl) begin : g_size_check
    $error("mxl_excl_monitor needs at least as many reservations as slices");
  end

  // TABLE
  slot_vec_t               slot_valid_q;
  line_t                   slot_line_q  [NumSlots];
  pair_t                   slot_pair_q  [NumSlots];
  logic      [AgeBits-1:0] age_q;
  slot_vec_t               older        [NumSlots];  // older[e][f]: slot e set before slot f

  for (genvar e = 0; e < NumSlots; e++) begin : g_older_row
    for (genvar f = 0; f < NumSlots; f++) begin : g_older_col
      if (e < f) begin : g_upper
        assign older[e][f] = age_q[age_index(e, f)];
      end else if (e > f) begin : g_lower
        assign older[e][f] = !age_q[age_index(f, e)];
      end else begin : g_diag
        assign older[e][f] = 1'b0;
      end
    end
  end

  // INPUT REGISTER
  // The taps cross the die from the slice inputs, so they are registered here
  // before any logic.
  slice_vec_t in_valid_q;
  excl_tap_t  in_tap_q   [NumSlices];
  pair_t      in_pair    [NumSlices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
    end else begin
      in_valid_q <= tap_valid_i;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_in
    always_ff @(posedge clk_i) begin
      if (tap_valid_i[s]) begin
        in_tap_q[s] <= tap_i[s];
      end
    end

    assign in_pair[s] = {in_tap_q[s].port, in_tap_q[s].axi_id};
  end

  // COMPARE STAGE
  // Taps are compared with the table as it stands before the update stage
  // writes it, and with the taps in the update stage. For a slot that those
  // taps rewrite, the second result is registered instead, so the update
  // stage reads its matches straight from flops.
  slice_vec_t upd_valid_q;
  excl_tap_t  upd_tap_q       [NumSlices];
  pair_t      upd_pair        [NumSlices];
  slot_vec_t  line_match      [NumSlices];
  slot_vec_t  pair_match      [NumSlices];
  slice_vec_t fwd_line_match;
  slice_vec_t fwd_pair_match  [NumSlices];
  slice_vec_t same_pair_match [NumSlices];  // [s][t]: earlier tap t has the pair of tap s
  slot_vec_t  upd_line_match_q[NumSlices];
  slot_vec_t  upd_pair_match_q[NumSlices];
  slice_vec_t upd_same_pair_q [NumSlices];

  for (genvar s = 0; s < NumSlices; s++) begin : g_cmp
    assign upd_pair[s] = {upd_tap_q[s].port, upd_tap_q[s].axi_id};

    for (genvar e = 0; e < NumSlots; e++) begin : g_slot
      assign line_match[s][e] = (slot_line_q[e] == in_tap_q[s].line);
      assign pair_match[s][e] = (slot_pair_q[e] == in_pair[s]);
    end

    // A line belongs to one slice, so only the same slice's tap can forward it.
    assign fwd_line_match[s] = (upd_tap_q[s].line == in_tap_q[s].line);

    for (genvar t = 0; t < NumSlices; t++) begin : g_tap
      assign fwd_pair_match[s][t] = (upd_pair[t] == in_pair[s]);
      if (t < s) begin : g_earlier
        assign same_pair_match[s][t] = (in_pair[t] == in_pair[s]);
      end else begin : g_later
        assign same_pair_match[s][t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= '0;
    end else begin
      upd_valid_q <= in_valid_q;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_cmp_reg
    always_ff @(posedge clk_i) begin
      if (in_valid_q[s]) begin
        upd_tap_q[s] <= in_tap_q[s];
      end
      upd_same_pair_q[s] <= same_pair_match[s];
    end
  end

  // UPDATE STAGE
  // Tap kinds
  slice_vec_t excl_any;
  slice_vec_t excl_read;
  slice_vec_t excl_write;
  slice_vec_t plain_write;

  for (genvar s = 0; s < NumSlices; s++) begin : g_kind
    assign excl_any[s]    = upd_valid_q[s] && upd_tap_q[s].excl;
    assign excl_read[s]   = excl_any[s] && !upd_tap_q[s].write;
    assign excl_write[s]  = excl_any[s] && upd_tap_q[s].write;
    assign plain_write[s] = upd_valid_q[s] && !upd_tap_q[s].excl && upd_tap_q[s].write;
  end

  // Live slots holding each tap's line and pair
  slot_vec_t held_line[NumSlices];
  slot_vec_t held_pair[NumSlices];

  for (genvar s = 0; s < NumSlices; s++) begin : g_held
    assign held_line[s] = slot_valid_q & upd_line_match_q[s];
    assign held_pair[s] = slot_valid_q & upd_pair_match_q[s];
  end

  // Verdicts and reservations, taken in slice order
  slice_vec_t earlier_excl;
  slice_vec_t later_excl;
  slice_vec_t pass;
  slice_vec_t clear_line;
  slice_vec_t settle;  // exclusive read whose reservation stands at the end of the cycle
  slice_vec_t need_slot;

  for (genvar s = 0; s < NumSlices; s++) begin : g_decide
    slice_vec_t later_same;

    for (genvar t = 0; t < NumSlices; t++) begin : g_later
      assign later_same[t] = upd_same_pair_q[t][s];
    end

    assign earlier_excl[s] = |(upd_same_pair_q[s] & excl_any);
    assign later_excl[s]   = |(later_same & excl_any);
    assign pass[s]         = excl_write[s] && !earlier_excl[s] && |(held_line[s] & held_pair[s]);
    assign clear_line[s]   = plain_write[s] || pass[s];
    assign settle[s]       = excl_read[s] && !later_excl[s];
    assign need_slot[s]    = settle[s] && !(|held_pair[s]);
  end

  // Slots left by line clears and by their own pair
  slot_vec_t slot_keep;

  for (genvar e = 0; e < NumSlots; e++) begin : g_keep
    slice_vec_t line_cleared;
    slice_vec_t pair_touched;

    for (genvar s = 0; s < NumSlices; s++) begin : g_tap
      assign line_cleared[s] = clear_line[s] && held_line[s][e];
      assign pair_touched[s] = excl_any[s] && held_pair[s][e];
    end

    assign slot_keep[e] = slot_valid_q[e] && !(|line_cleared) && !(|pair_touched);
  end

  // Slot allocation
  // The k-th tap that needs a slot takes the k-th slot that was free at the
  // start of the cycle, so allocation does not wait for this cycle's clears.
  logic       [SlotCountW-1:0] free_rank[ NumSlots];
  logic       [ TapCountW-1:0] need_rank[NumSlices];
  slot_vec_t                   write_sel[NumSlices];
  slice_vec_t                  write_src[ NumSlots];

  for (genvar e = 0; e < NumSlots; e++) begin : g_free_rank
    if (e == 0) begin : g_first
      assign free_rank[e] = '0;
    end else begin : g_rest
      assign free_rank[e] = SlotCountW'(unsigned'($countones(~slot_valid_q[e-1:0])));
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_alloc
    if (s == 0) begin : g_first
      assign need_rank[s] = '0;
    end else begin : g_rest
      assign need_rank[s] = TapCountW'(unsigned'($countones(need_slot[s-1:0])));
    end

    for (genvar e = 0; e < NumSlots; e++) begin : g_slot
      assign write_sel[s][e] = (settle[s] && held_pair[s][e]) ||
          (need_slot[s] && !slot_valid_q[e] && (free_rank[e] == SlotCountW'(need_rank[s])));
      assign write_src[e][s] = write_sel[s][e];
    end
  end

  // Matches of the next taps
  for (genvar s = 0; s < NumSlices; s++) begin : g_match_reg
    for (genvar e = 0; e < NumSlots; e++) begin : g_slot
      logic line_match_d;
      logic pair_match_d;

      assign line_match_d = (|write_src[e]) ? (write_src[e][s] && fwd_line_match[s]) : line_match[s][e];
      assign pair_match_d = (|write_src[e]) ? |(write_src[e] & fwd_pair_match[s]) : pair_match[s][e];

      always_ff @(posedge clk_i) begin
        upd_line_match_q[s][e] <= line_match_d;
        upd_pair_match_q[s][e] <= pair_match_d;
      end
    end
  end

  // Replacement of the oldest
  // Kept slots beyond the table size lose their oldest. The new reservations
  // are younger than every kept one, so they are never the ones replaced.
  logic      [ TapCountW-1:0] new_count;
  logic      [SlotCountW-1:0] evict_below;
  slot_vec_t                  slot_evict;

  assign new_count   = TapCountW'(unsigned'($countones(settle)));
  assign evict_below = SlotCountW'(NumExcl) - SlotCountW'(new_count);

  for (genvar e = 0; e < NumSlots; e++) begin : g_evict
    logic [SlotCountW-1:0] younger_kept;

    assign younger_kept  = SlotCountW'(unsigned'($countones(slot_keep & older[e])));
    assign slot_evict[e] = slot_keep[e] && (younger_kept >= evict_below);
  end

  // Next table
  slot_vec_t               slot_valid_d;
  line_t                   slot_line_d  [NumSlots];
  pair_t                   slot_pair_d  [NumSlots];
  logic      [AgeBits-1:0] age_d;

  for (genvar e = 0; e < NumSlots; e++) begin : g_next
    assign slot_valid_d[e] = (|write_src[e]) || (slot_keep[e] && !slot_evict[e]);

    always_comb begin
      slot_line_d[e] = '0;
      slot_pair_d[e] = '0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        slot_line_d[e] |= write_src[e][s] ? upd_tap_q[s].line : '0;
        slot_pair_d[e] |= write_src[e][s] ? upd_pair[s] : '0;
      end
    end

    // A rewritten slot becomes younger than every other, and slots rewritten
    // together are ordered by slice.
    for (genvar f = e + 1; f < NumSlots; f++) begin : g_age
      always_comb begin
        case ({
          |write_src[e], |write_src[f]
        })
          2'b11:   age_d[age_index(e, f)] = |(write_src[e] & (write_src[f] - 1'b1));
          2'b10:   age_d[age_index(e, f)] = 1'b0;
          2'b01:   age_d[age_index(e, f)] = 1'b1;
          default: age_d[age_index(e, f)] = age_q[age_index(e, f)];
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      age_q        <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      age_q        <= age_d;
    end
  end

  for (genvar e = 0; e < NumSlots; e++) begin : g_slot_reg
    always_ff @(posedge clk_i) begin
      if (|write_src[e]) begin
        slot_line_q[e] <= slot_line_d[e];
        slot_pair_q[e] <= slot_pair_d[e];
      end
    end
  end

  // VERDICT OUTPUT
  slice_vec_t    verdict_valid_q;
  excl_verdict_t verdict_q       [NumSlices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q <= '0;
    end else begin
      verdict_valid_q <= excl_write;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_verdict
    always_ff @(posedge clk_i) begin
      if (excl_write[s]) begin
        verdict_q[s].pass <= pass[s];
      end
    end

    assign verdict_o[s] = verdict_q[s];
  end

  assign verdict_valid_o = verdict_valid_q;

`ifndef SYNTHESIS
  // Taps of one cycle come from different slices, so never share a line.
  for (genvar s = 0; s < NumSlices; s++) begin : g_assert_tap
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tap_valid_i[s] |-> tap_i[s].write || tap_i[s].excl);
    assert property (@(posedge clk_i) disable iff (!rst_ni) tap_valid_i[s] |-> !$isunknown(
        tap_i[s]
    ));
    for (genvar t = s + 1; t < NumSlices; t++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          tap_valid_i[s] && tap_valid_i[t] |-> tap_i[s].line != tap_i[t].line);
    end
  end

  // Verdict order per slice
  // Every exclusive write gets its verdict exactly Latency cycles after its
  // tap and nothing else does, so a slice sees verdicts in tap order.
  slice_vec_t tap_excl_write;

  for (genvar s = 0; s < NumSlices; s++) begin : g_assert_verdict
    assign tap_excl_write[s] = tap_valid_i[s] && tap_i[s].write && tap_i[s].excl;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tap_excl_write[s] |-> ##Latency verdict_valid_o[s]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid_o[s] |-> $past(
        tap_excl_write[s], Latency
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid_o[s] |-> !$isunknown(
        verdict_o[s].pass
    ));
  end

  // Table occupancy
  logic [SlotCountW-1:0] held_count;

  assign held_count = SlotCountW'(unsigned'($countones(slot_valid_q)));

  assert property (@(posedge clk_i) disable iff (!rst_ni) held_count <= SlotCountW'(NumExcl));

  // One reservation per pair, and one slot for each new one
  for (genvar e = 0; e < NumSlots; e++) begin : g_assert_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_src[e]));
    for (genvar f = e + 1; f < NumSlots; f++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          slot_valid_q[e] && slot_valid_q[f] |-> slot_pair_q[e] != slot_pair_q[f]);
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_assert_alloc
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(held_pair[s]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) settle[s] |-> $onehot(write_sel[s]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) !settle[s] |-> write_sel[s] == '0);
  end
`endif

endmodule
