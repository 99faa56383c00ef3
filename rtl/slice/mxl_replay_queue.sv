// Replay queue: blocked requests wait for their event and leave in arrival order per line.
module mxl_replay_queue #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type sreq_t = mxl_slice_pkg::sreq_t,
    parameter type wait_t = mxl_slice_pkg::wait_t,
    localparam int unsigned Depth = Cfg.ReplayDepth,
    localparam int unsigned SlotW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes))
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // CAM
    input  logic  [                     LineW-1:0] cam_line_i,
    output logic  [                     Depth-1:0] cam_match_o,
    output logic  [                    CountW-1:0] free_count_o,
    // INSERT FROM S4
    input  logic                                   ins_valid_i,
    input  logic                                   ins_requeue_i,    // same slot, new wait
    input  logic  [                     SlotW-1:0] ins_slot_i,
    input  sreq_t                                  ins_sreq_i,
    input  wait_t                                  ins_wait_i,
    input  logic                                   ins_ready_now_i,
    input  logic  [                     Depth-1:0] ins_older_i,
    input  logic                                   retire_valid_i,
    input  logic  [                     SlotW-1:0] retire_slot_i,
    // ISSUE TO S0
    output logic                                   out_valid_o,
    output logic  [                     SlotW-1:0] out_slot_o,
    output sreq_t                                  out_sreq_o,
    input  logic                                   out_take_i,
    // EVENTS
    input  logic  [              Cfg.NumMshrs-1:0] mshr_free_i,
    input  logic  [                Cfg.NumWbb-1:0] wbb_free_i,
    input  logic  [                Cfg.NumWpt-1:0] wpt_free_i,
    input  logic                                   any_mshr_free_i,
    input  logic                                   any_wbb_free_i,
    input  logic  [mxl_slice_pkg::NumVerdicts-1:0] verdict_valid_i
);

  import mxl_slice_pkg::*;

  logic  [Depth-1:0]            valid_q;
  logic  [Depth-1:0]            flight_q;  // issued and not yet back from S4
  logic  [Depth-1:0]            fired_q;
  wait_t                        wait_q                                       [Depth];
  sreq_t                        sreq_q                                       [Depth];
  logic  [Depth-1:0][Depth-1:0] older_q;  // older entries of the same line
  logic  [SlotW-1:0]            rr_q;
  logic  [Depth-1:0]            event_ok;
  logic  [Depth-1:0]            eligible;
  logic  [SlotW-1:0]            new_slot;
  logic                         have_free;
  logic  [Depth-1:0]            fire_now;

  // CAM AND COUNT
  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      cam_match_o[slot] = valid_q[slot] && (sreq_q[slot].req.line == cam_line_i);
    end
  end

  assign free_count_o = CountW'(Depth - unsigned'($countones(valid_q)));

  always_comb begin
    new_slot  = '0;
    have_free = 1'b0;
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        new_slot  = SlotW'(unsigned'(slot));
        have_free = 1'b1;
      end
    end
  end

  // EVENTS
  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      fire_now[slot] = 1'b0;
      event_ok[slot] = 1'b0;
      unique case (wait_q[slot].kind)
        WaitMshr:              fire_now[slot] = mshr_free_i[wait_q[slot].idx[mxl_pkg::MshrW-1:0]];
        WaitWbb:               fire_now[slot] = wbb_free_i[wait_q[slot].idx[mxl_pkg::WbbW-1:0]];
        WaitWpt:               fire_now[slot] = wpt_free_i[wait_q[slot].idx[mxl_pkg::WptW-1:0]];
        WaitFreeMshr:          fire_now[slot] = any_mshr_free_i;
        WaitFreeWbb:           fire_now[slot] = any_wbb_free_i;
        WaitNone, WaitVerdict: fire_now[slot] = 1'b0;
      endcase
      unique case (wait_q[slot].kind)
        WaitNone: event_ok[slot] = 1'b1;
        WaitVerdict: event_ok[slot] = verdict_valid_i[wait_q[slot].idx[VerdictW-1:0]];
        WaitMshr, WaitWbb, WaitWpt, WaitFreeMshr, WaitFreeWbb: event_ok[slot] = fired_q[slot];
      endcase
      eligible[slot] = valid_q[slot] && !flight_q[slot] && event_ok[slot] &&
          !(|(older_q[slot] & valid_q));
    end
  end

  // ISSUE
  // The offer to S0 is registered. An offered entry stays eligible until S0
  // takes it, because its event and its older entries only move towards it.
  logic              pick_valid;
  logic  [SlotW-1:0] pick_slot;
  logic  [Depth-1:0] candidates;
  logic  [Depth-1:0] after_last;
  logic              head_valid_q;
  logic  [SlotW-1:0] head_slot_q;
  sreq_t             head_sreq_q;
  logic              head_load;

  // Rotating priority from the slot after the last one offered
  always_comb begin
    candidates = eligible;
    if (head_valid_q) begin
      candidates[head_slot_q] = 1'b0;
    end
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      after_last[slot] = candidates[slot] && SlotW'(slot) > rr_q;
    end
    pick_valid = |candidates;
    pick_slot  = '0;
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (candidates[slot]) begin
        pick_slot = SlotW'(unsigned'(slot));
      end
    end
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (after_last[slot]) begin
        pick_slot = SlotW'(unsigned'(slot));
      end
    end
  end

  assign head_load   = !head_valid_q || out_take_i;
  assign out_valid_o = head_valid_q;
  assign out_slot_o  = head_slot_q;
  assign out_sreq_o  = head_sreq_q;

  // STATE
  logic [SlotW-1:0] ins_slot;

  assign ins_slot = ins_requeue_i ? ins_slot_i : new_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      flight_q     <= '0;
      fired_q      <= '0;
      older_q      <= '0;
      rr_q         <= '0;
      head_valid_q <= 1'b0;
      head_slot_q  <= '0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        wait_q[slot] <= '0;
      end
    end else begin
      fired_q <= fired_q | fire_now;

      if (out_take_i) begin
        flight_q[head_slot_q] <= 1'b1;
      end
      if (head_load) begin
        head_valid_q <= pick_valid;
        if (pick_valid) begin
          head_slot_q <= pick_slot;
          rr_q        <= pick_slot;
        end
      end

      if (retire_valid_i) begin
        valid_q[retire_slot_i]  <= 1'b0;
        flight_q[retire_slot_i] <= 1'b0;
      end

      if (ins_valid_i) begin
        valid_q[ins_slot]  <= 1'b1;
        flight_q[ins_slot] <= 1'b0;
        fired_q[ins_slot]  <= ins_ready_now_i;
        wait_q[ins_slot]   <= ins_wait_i;
        if (!ins_requeue_i) begin
          older_q[ins_slot] <= ins_older_i & valid_q;
          for (int unsigned other = 0; other < Depth; other++) begin
            older_q[other][ins_slot] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_valid_i) begin
      sreq_q[ins_slot] <= ins_sreq_i;
    end
    if (head_load && pick_valid) begin
      head_sreq_q <= sreq_q[pick_slot];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_room_for_insert :
  assert property (ins_valid_i && !ins_requeue_i |-> have_free);
  a_requeue_in_flight :
  assert property (ins_valid_i && ins_requeue_i |-> valid_q[ins_slot_i] && flight_q[ins_slot_i]);
  a_retire_in_flight :
  assert property (retire_valid_i |-> valid_q[retire_slot_i] && flight_q[retire_slot_i]);
  a_not_both :
  assert property (!(retire_valid_i && ins_valid_i && ins_requeue_i));
  a_take_valid :
  assert property (out_take_i |-> out_valid_o);
  a_flight_subset :
  assert property ((flight_q & ~valid_q) == '0);
  a_offer_eligible :
  assert property (head_valid_q |-> eligible[head_slot_q] && sreq_q[head_slot_q] == head_sreq_q);
`endif

endmodule
