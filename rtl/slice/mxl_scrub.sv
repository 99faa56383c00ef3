// Scrubber walk: visits at the programmed interval over a few sets at a time, and the pass that recounts quotas.
module mxl_scrub #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Only the scrub fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t            cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // VISIT OFFERED TO S0
    output logic                  visit_valid_o,
    output logic                  visit_urgent_o,  // goes ahead of a new request
    output logic       [SetW-1:0] visit_set_o,
    output logic       [WayW-1:0] visit_way_o,     // first way to look at
    input  logic                  take_i,
    // PASS AT ITS DECISION
    input  logic                  decide_valid_i,
    input  logic                  decide_visit_i,  // the pass is a scrub visit
    input  logic       [SetW-1:0] decide_set_i,
    input  logic                  found_i,         // a way was booked for a scrub
    input  logic       [WayW-1:0] found_way_i,
    input  logic       [SetW-1:0] count_set_i,     // set of the tag write that moves the counts
    // QUOTA RECOUNT
    output logic                  count_row_o,     // first visit of its set in this pass
    output logic                  counted_o,       // the set of the tag write is already counted
    output logic                  pass_end_o
);

  localparam int unsigned Slots = 8;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam logic [WayW-1:0] LastWay = WayW'(Cfg.NumWays - 1);
  localparam logic [SetW-1:0] LastSet = SetW'(Cfg.NumSets - 1);

  if (Cfg.NumSets < 2 * Slots) begin : g_sets_check
    $error("mxl_scrub: too few sets for the scrub slots");
  end

  // INTERVAL
  // Credits count owed visits. The second one marks a visit that has waited
  // a whole interval, which then goes ahead of a new request.
  logic [19:0] timer_q;
  logic [ 1:0] credit_q;
  logic        won_q;
  logic        tick;
  logic [19:0] interval_q;
  logic        enable_q;

  // The settings are registered, so that the configuration reaches the
  // interval compare from a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      interval_q <= 20'd1;
    end else begin
      enable_q   <= cfg_i.scrub_enable;
      interval_q <= (cfg_i.scrub_interval == '0) ? 20'd1 : cfg_i.scrub_interval;
    end
  end

  assign tick = enable_q && (timer_q + 1'b1 >= interval_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q  <= '0;
      credit_q <= '0;
      won_q    <= 1'b0;
    end else begin
      won_q <= take_i && visit_urgent_o;
      if (!enable_q) begin
        timer_q  <= '0;
        credit_q <= '0;
      end else begin
        timer_q <= tick ? '0 : timer_q + 1'b1;
        if (tick && !take_i && credit_q != 2'd2) begin
          credit_q <= credit_q + 1'b1;
        end else if (!tick && take_i) begin
          credit_q <= credit_q - 1'b1;
        end
      end
    end
  end

  // SLOTS
  // Each slot works through the ways of one set. Sets are handed out in
  // order, and a slot that finishes its set takes the next one at once.
  logic [Slots-1:0]           live_q;
  logic [Slots-1:0]           flight_q;
  logic [Slots-1:0]           first_q;  // the set has not been counted in this pass
  logic [Slots-1:0][SetW-1:0] set_q;
  logic [Slots-1:0][WayW-1:0] way_q;
  logic [ SetW-1:0]           next_set_q;
  logic                       closing_q;  // every set handed out, counts not yet replaced

  logic                       offer_valid_q;
  logic [SlotW-1:0]           offer_slot_q;
  logic [ SetW-1:0]           offer_set_q;
  logic [ WayW-1:0]           offer_way_q;

  logic [Slots-1:0]           done_hit;
  logic                       done;
  logic [SlotW-1:0]           done_slot;
  logic                       finish;
  logic [Slots-1:0]           holds_next;
  logic                       hand_ok;
  logic                       refill;
  logic [SlotW-1:0]           refill_slot;
  logic                       hand;

  always_comb begin
    done_slot = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      done_hit[slot]   = live_q[slot] && flight_q[slot] && set_q[slot] == decide_set_i;
      holds_next[slot] = live_q[slot] && set_q[slot] == next_set_q;
      if (done_hit[slot]) done_slot = done_slot | SlotW'(slot);
    end
  end

  assign done = decide_valid_i && decide_visit_i;
  assign finish = !found_i || found_way_i == LastWay;

  // One slot takes a set per cycle, the finishing one first.
  assign hand_ok = !closing_q && holds_next == '0;

  always_comb begin
    refill      = 1'b0;
    refill_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!live_q[slot]) begin
        refill      = 1'b1;
        refill_slot = SlotW'(unsigned'(slot));
      end
    end
  end

  assign hand = hand_ok && ((done && finish) || refill);

  // NEXT STATE
  logic [Slots-1:0]           live_d;
  logic [Slots-1:0]           flight_kept;  // when the offer is not taken
  logic [Slots-1:0]           flight_d;
  logic [Slots-1:0]           offered;
  logic [Slots-1:0]           first_d;
  logic [Slots-1:0][SetW-1:0] set_d;
  logic [Slots-1:0][WayW-1:0] way_d;
  logic [SlotW-1:0]           hand_slot;

  assign hand_slot = (done && finish) ? done_slot : refill_slot;

  always_comb begin
    live_d      = live_q;
    flight_kept = flight_q;
    first_d     = first_q;
    set_d       = set_q;
    way_d       = way_q;
    if (done) begin
      flight_kept[done_slot] = 1'b0;
      first_d[done_slot] = 1'b0;
      if (finish) begin
        live_d[done_slot] = 1'b0;
      end else begin
        way_d[done_slot] = found_way_i + 1'b1;
      end
    end
    if (hand) begin
      live_d[hand_slot]  = 1'b1;
      first_d[hand_slot] = 1'b1;
      set_d[hand_slot]   = next_set_q;
      way_d[hand_slot]   = '0;
    end
  end

  always_comb begin
    offered               = '0;
    offered[offer_slot_q] = 1'b1;
  end

  assign flight_d = flight_kept | (take_i ? offered : '0);

  // OFFER
  // The next visit is chosen a cycle ahead, so that S0 sees it from
  // registers. Slots go in turn from the one after the last taken. The take
  // comes late from S0, so the choice is made for both outcomes and the take
  // only selects one of them.
  typedef struct packed {
    logic             valid;
    logic [SlotW-1:0] slot;
    logic [SlotW-1:0] next;   // offer slot register, also with nothing ready
  } pick_t;

  function automatic pick_t pick_from(logic [Slots-1:0] ready, logic [SlotW-1:0] turn);
    pick_t result;
    result.valid = 1'b0;
    result.slot  = '0;
    for (int unsigned step = Slots; step >= 1; step--) begin
      logic [SlotW-1:0] slot;
      slot = turn + SlotW'(step);
      if (ready[slot]) begin
        result.valid = 1'b1;
        result.slot  = slot;
      end
    end
    result.next = result.valid ? result.slot : turn + 1'b1;
    return result;
  endfunction

  logic  [Slots-1:0] ready_kept;
  pick_t             pick_kept;
  pick_t             pick_taken;

  assign ready_kept = live_d & ~flight_kept;
  assign pick_kept  = pick_from(ready_kept, offer_slot_q - 1'b1);
  assign pick_taken = pick_from(ready_kept & ~offered, offer_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q        <= '1;
      flight_q      <= '0;
      first_q       <= '1;
      next_set_q    <= SetW'(Slots);
      closing_q     <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_slot_q  <= '0;
      way_q         <= '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        set_q[slot] <= SetW'(slot);
      end
    end else begin
      live_q        <= live_d;
      flight_q      <= flight_d;
      first_q       <= first_d;
      set_q         <= set_d;
      way_q         <= way_d;
      offer_valid_q <= take_i ? pick_taken.valid : pick_kept.valid;
      offer_slot_q  <= take_i ? pick_taken.next : pick_kept.next;
      if (hand) begin
        next_set_q <= next_set_q + 1'b1;
        if (next_set_q == LastSet) begin
          closing_q <= 1'b1;
        end
      end
      if (pass_end_o) begin
        closing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    offer_set_q <= take_i ? set_d[pick_taken.slot] : set_d[pick_kept.slot];
    offer_way_q <= take_i ? way_d[pick_taken.slot] : way_d[pick_kept.slot];
  end

  assign visit_valid_o  = credit_q != '0 && offer_valid_q;
  assign visit_urgent_o = visit_valid_o && credit_q == 2'd2 && !won_q;
  assign visit_set_o    = offer_set_q;
  assign visit_way_o    = offer_way_q;

  // RECOUNT
  // A pass counts each set at its first visit. A set is counted once it has
  // been handed out in this pass and its first visit has been decided.
  logic [Slots-1:0] uncounted;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      uncounted[slot] = live_q[slot] && first_q[slot] && set_q[slot] == count_set_i;
    end
  end

  assign count_row_o = done && first_q[done_slot];
  assign counted_o   = (closing_q || count_set_i < next_set_q) && uncounted == '0;
  assign pass_end_o  = closing_q && (live_q & first_q) == '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_take_offered :
  assert property (take_i |-> visit_valid_o);
  a_done_in_flight :
  assert property (done |-> $onehot(done_hit));
  a_found_from_start :
  assert property (done && found_i |-> found_way_i >= way_q[done_slot]);
  a_offer_ready :
  assert property (offer_valid_q |-> live_q[offer_slot_q] && !flight_q[offer_slot_q] &&
                   set_q[offer_slot_q] == offer_set_q && way_q[offer_slot_q] == offer_way_q);
  for (genvar a = 0; a < Slots; a++) begin : g_distinct
    for (genvar b = a + 1; b < Slots; b++) begin : g_pair
      a_sets_distinct :
      assert property (live_q[a] && live_q[b] |-> set_q[a] != set_q[b]);
    end
  end
`endif

endmodule
