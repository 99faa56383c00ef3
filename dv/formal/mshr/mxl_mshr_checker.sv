// Ownership, acknowledgement and progress properties of the MSHR file for simulation and proof.
module mxl_mshr_checker #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type mem_rsp_t = mxl_pkg::mem_rsp_t,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter type micro_t = mxl_slice_pkg::micro_t,
    parameter int unsigned NumStore = mxl_slice_pkg::NumMergeTargets,
    parameter int unsigned ProgressBound = 4096,  // cycles from the end of memory traffic to free, 0 for none
    parameter bit Invariants = 1'b1,  // state invariants, off in the bounded proofs
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned IdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned StoreW = $clog2(NumStore),
    localparam int unsigned StoreCountW = $clog2(NumStore + 1),
    localparam int unsigned PtrW = (NumMshrs > 1) ? $clog2(NumMshrs) : 1,
    localparam int unsigned CountW = $clog2(NumMshrs + 1),
    localparam int unsigned EvPtrW = $clog2(2 * NumMshrs),
    localparam int unsigned EvCountW = $clog2(2 * NumMshrs + 1),
    localparam int unsigned NumTargets = mxl_slice_pkg::NumReadTargets,
    localparam int unsigned AckStep = 1 + 2 * NumTargets
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    // ENTRIES
    input logic                       [   NumMshrs-1:0] valid_q,
    input logic                       [      LineW-1:0] line_q          [  NumMshrs],
    input logic                       [   NumMshrs-1:0] has_way_q,
    input logic                       [       WayW-1:0] way_q           [  NumMshrs],
    input logic                       [   NumMshrs-1:0] free_o,
    input logic                       [   NumMshrs-1:0] pin_i,
    input logic                       [   NumMshrs-1:0] mb_pending,
    input logic                       [   NumMshrs-1:0] fetch_pending_o,
    input logic                       [   NumMshrs-1:0] wthru_pending_o,
    // UPDATES
    input logic                                         alloc_i,
    input logic                       [       IdxW-1:0] alloc_idx_i,
    input logic                                         wmerge_i,
    input logic                       [       IdxW-1:0] wmerge_idx_i,
    input logic                                         target_i,
    input logic                       [       IdxW-1:0] target_idx_i,
    input logic                       [ NumTargets-1:0] tvalid_q        [  NumMshrs],
    // MEMORY
    input logic                                         fetch_issued_i,
    input logic                                         wthru_issued_i,
    input logic                       [       IdxW-1:0] issued_idx_i,
    input logic                                         mem_rsp_valid_i,
    input mem_rsp_t                                     mem_rsp_i,
    input logic                                         err_valid_o,
    // MERGED WRITES AND FILL ENGINE
    input logic                       [   NumMshrs-1:0] wpending,
    input logic                                         ack_pop,
    input logic                       [       IdxW-1:0] cur_idx,
    input target_t                                      ack_target,
    input logic                                         fill_valid_o,
    input micro_t                                       fill_micro_o,
    input logic                                         fill_ready_i,
    input logic                                         fill_may_start,
    input logic                                         fill_start,
    // MERGED-WRITE LISTS
    input logic                       [   NumMshrs-1:0] wfirst_valid,
    input logic                       [   NumMshrs-1:0] wlist_valid,
    input logic                       [     StoreW-1:0] whead           [  NumMshrs],
    input logic                       [     StoreW-1:0] wtail           [  NumMshrs],
    input logic                       [     StoreW-1:0] wnext           [  NumStore],
    input logic                       [   NumStore-1:0] wfree,
    input logic                       [StoreCountW-1:0] wfree_count,
    // ENTRY PROGRESS
    input mxl_slice_pkg::mshr_kind_e                    kind_q          [  NumMshrs],
    input logic                       [   NumMshrs-1:0] fetch_done_q,
    input logic                       [   NumMshrs-1:0] wthru_done_q,
    input logic                       [   NumMshrs-1:0] wmerged_q,
    input mxl_pkg::axi_resp_e         [            1:0] half_resp_q     [  NumMshrs],
    // TAG PASSES
    input logic                       [   NumMshrs-1:0] free_pend_q,
    input logic                                         done_valid_o,
    input logic                       [       IdxW-1:0] done_idx_o,
    input logic                       [      LineW-1:0] done_line_o,
    input logic                       [       IdxW-1:0] done_queue      [  NumMshrs],
    input logic                       [       PtrW-1:0] done_rd_ptr,
    input logic                       [       PtrW-1:0] done_wr_ptr,
    input logic                       [     CountW-1:0] done_count,
    // FILL EVENTS
    input logic                       [   NumMshrs-1:0] closed_q,
    input logic                       [            1:0] half_done_q     [  NumMshrs],
    input mxl_slice_pkg::fill_event_t                   event_queue     [2*NumMshrs],
    input logic                       [     EvPtrW-1:0] event_rd_ptr,
    input logic                       [     EvPtrW-1:0] event_wr_ptr,
    input logic                       [   EvCountW-1:0] event_count,
    input logic                                         cur_valid_q,
    input mxl_slice_pkg::fill_event_t                   cur_event,
    input logic                                         cur_other_done_q,
    input logic                       [      AckStep:0] todo_q
);

  import mxl_pkg::MshrW;
  import mxl_slice_pkg::*;

  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned SetW = $clog2(Cfg.NumSets);
  localparam int unsigned AckW = $clog2(NumStore + 2);
  localparam int unsigned WaitW = $clog2(ProgressBound + 2);
  // One cycle per fill step and per merged write past the first
  localparam int unsigned MaxSteps = 2 + 2 * NumReadTargets + NumStore;
  localparam int unsigned TakenW = $clog2(MaxSteps + 2);

  // PIN HISTORY
  logic [NumMshrs-1:0] pin_q;
  logic [   LineW-1:0] pinned_line_q[NumMshrs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q <= '0;
    end else begin
      pin_q <= pin_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pinned_line_q <= line_q;
  end

  // ACKNOWLEDGEMENTS OWED
  // Each merged write owes one acknowledgement. An entry holds its own
  // target and at most the whole store.
  logic [    AckW-1:0] owed_q   [NumMshrs];
  logic [NumMshrs-1:0] merge_in;
  logic [NumMshrs-1:0] ack_out;
  logic [NumMshrs-1:0] alloc_at;

  always_comb begin
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      merge_in[idx] = wmerge_i && 32'(wmerge_idx_i) == idx;
      ack_out[idx]  = ack_pop && 32'(cur_idx) == idx;
      alloc_at[idx] = alloc_i && 32'(alloc_idx_i) == idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        owed_q[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        if (alloc_at[idx]) begin
          owed_q[idx] <= AckW'(merge_in[idx]);
        end else begin
          owed_q[idx] <= owed_q[idx] + AckW'(merge_in[idx]) - AckW'(ack_out[idx]);
        end
      end
    end
  end

  // MEMORY TRAFFIC IN FLIGHT
  // A fetch returns two beats, the second with last, and a write-through one B.
  logic [NumMshrs-1:0] read_out_q;
  logic [NumMshrs-1:0] write_out_q;
  logic [NumMshrs-1:0] issued_at;
  logic [NumMshrs-1:0] rsp_at;
  logic                rsp_mine;

  assign rsp_mine = mem_rsp_valid_i && mem_rsp_i.src == mxl_pkg::MemSrcMshr;

  always_comb begin
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      issued_at[idx] = 32'(issued_idx_i) == idx;
      rsp_at[idx]    = rsp_mine && 32'(mem_rsp_i.idx[IdxW-1:0]) == idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_out_q  <= '0;
      write_out_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        if (fetch_issued_i && issued_at[idx]) begin
          read_out_q[idx] <= 1'b1;
        end else if (rsp_at[idx] && !mem_rsp_i.write && mem_rsp_i.last) begin
          read_out_q[idx] <= 1'b0;
        end
        if (wthru_issued_i && issued_at[idx]) begin
          write_out_q[idx] <= 1'b1;
        end else if (rsp_at[idx] && mem_rsp_i.write) begin
          write_out_q[idx] <= 1'b0;
        end
      end
    end
  end

  // DEMAND READS
  // An entry has a reader once a read target is added, at its allocation or
  // later.
  logic [NumMshrs-1:0] reader_q;
  logic [NumMshrs-1:0] target_at;

  always_comb begin
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      target_at[idx] = target_i && 32'(target_idx_i) == idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        if (alloc_at[idx]) begin
          reader_q[idx] <= target_at[idx];
        end else if (target_at[idx]) begin
          reader_q[idx] <= 1'b1;
        end
      end
    end
  end

  // Every failed beat is logged a cycle after it arrives, except a fill beat
  // of a prefetch that no read has merged into by that cycle.
  logic            rsp_failed;
  logic            err_beat_q;
  logic            err_write_q;
  logic [IdxW-1:0] err_idx_q;
  logic            err_expected;

  assign rsp_failed = rsp_mine && mem_rsp_i.resp != mxl_pkg::RespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_beat_q  <= 1'b0;
      err_write_q <= 1'b0;
      err_idx_q   <= '0;
    end else begin
      err_beat_q  <= rsp_failed;
      err_write_q <= mem_rsp_i.write;
      err_idx_q   <= mem_rsp_i.idx[IdxW-1:0];
    end
  end

  assign err_expected = err_beat_q && (err_write_q || kind_q[err_idx_q] != MshrPrefetch ||
                                       reader_q[err_idx_q] || target_at[err_idx_q]);

  // FILL ENGINE PACE
  // An event that may start waits at most one cycle, and a started event
  // ends after a bounded number of accepted steps.
  logic              held_back_q;
  logic [TakenW-1:0] taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_back_q <= 1'b0;
      taken_q     <= '0;
    end else begin
      held_back_q <= fill_may_start && !fill_start;
      if (fill_start) begin
        taken_q <= '0;
      end else if (fill_valid_o && fill_ready_i && taken_q <= TakenW'(MaxSteps)) begin
        taken_q <= taken_q + 1'b1;
      end
    end
  end

  // PROGRESS
  // An entry whose memory traffic is over and whose merged bytes are written
  // waits for the fill engine and its tag pass only.
  logic [NumMshrs-1:0] settled;

  assign settled = valid_q & ~free_o & ~fetch_pending_o & ~wthru_pending_o & ~read_out_q &
      ~write_out_q & ~mb_pending;

  if (ProgressBound != 0) begin : g_progress
    logic [WaitW-1:0] wait_q[NumMshrs];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
          wait_q[idx] <= '0;
        end
      end else begin
        for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
          if (settled[idx]) begin
            wait_q[idx] <= wait_q[idx] + WaitW'(wait_q[idx] != WaitW'(ProgressBound));
          end else begin
            wait_q[idx] <= '0;
          end
        end
      end
    end

    for (genvar i = 0; i < NumMshrs; i++) begin : g_entry
      a_progress :
      assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[i] < WaitW'(ProgressBound));
    end
  end

  // ACKNOWLEDGEMENT MICRO-OPERATION
  logic ack_taken;

  assign ack_taken = fill_valid_o && fill_ready_i && fill_micro_o.kind == MicroAck;

  // PROPERTIES
  // Yosys proves a clocked assertion of one expression, so each property is
  // written as one, over the registered history above.
  a_pinned_not_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_o & pin_i) == '0);
  a_pinned_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pin_i & ~valid_q) == '0);
  a_pinned_not_reused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_i || !pin_i[alloc_idx_i]);
  a_acked_before_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_o & wpending) == '0);
  a_ack_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ack_pop || owed_q[cur_idx] != '0);
  a_alloc_owes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_i || owed_q[alloc_idx_i] == '0);
  a_ack_names_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !ack_taken || (ack_pop && fill_micro_o.op.mshr_idx == MshrW'(cur_idx) &&
                                  fill_micro_o.op.port == ack_target.port &&
                                  fill_micro_o.op.rsp_tag == ack_target.rsp_tag));
  a_memory_quiet_at_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_o & (read_out_q | write_out_q)) == '0);
  a_start_waits_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(held_back_q && fill_may_start) || fill_start);
  a_event_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q <= TakenW'(MaxSteps));
  a_fill_error_logged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o == err_expected);

  // STATE INVARIANTS
  // Each list is walked once from its head, so a broken link shows as a
  // length past the store.
  int unsigned                list_lengths [NumMshrs];
  logic        [NumStore-1:0] store_used;
  logic                       store_shared;

  always_comb begin
    logic [NumStore-1:0] members;
    logic [StoreW-1:0] at;
    logic walking;
    store_used   = '0;
    store_shared = 1'b0;
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      members = '0;
      list_lengths[idx] = 0;
      at = whead[idx];
      walking = wlist_valid[idx];
      for (int unsigned step = 0; step < NumStore; step++) begin
        if (walking) begin
          members[at] = 1'b1;
          list_lengths[idx]++;
          walking = at != wtail[idx];
          at = wnext[at];
        end
      end
      if (walking) list_lengths[idx] = NumStore + 2;
      store_shared = store_shared || (store_used & members) != '0;
      store_used   = store_used | members;
    end
  end

  // Times each entry is named by the offer register and the queue behind it
  logic [1:0] queued_times[NumMshrs];

  always_comb begin
    int unsigned at;
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      queued_times[idx] = 2'(done_valid_o && 32'(done_idx_o) == idx);
    end
    for (int unsigned slot = 0; slot < NumMshrs; slot++) begin
      at = 32'(done_rd_ptr) + slot;
      if (at >= NumMshrs) at = at - NumMshrs;
      if (slot < 32'(done_count) && 32'(done_queue[at]) < NumMshrs &&
          queued_times[done_queue[at]] != 2'd3) begin
        queued_times[done_queue[at]] = queued_times[done_queue[at]] + 1'b1;
      end
    end
  end

  logic [PtrW:0] done_wr_expect;

  assign done_wr_expect = {1'b0, done_rd_ptr} + (PtrW + 1)'(done_count);

  // Fill events of each entry, queued or current, by half, with a B as half 2
  logic [1:0] pending_times   [NumMshrs][3];
  logic       events_in_range;

  function automatic int unsigned kind_of(mxl_slice_pkg::fill_event_t event_in);
    return event_in.bresp ? 2 : 32'(event_in.half);
  endfunction

  always_comb begin
    int unsigned at;
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      for (int unsigned half = 0; half < 3; half++) begin
        pending_times[idx][half] = '0;
      end
    end
    events_in_range = !cur_valid_q || 32'(cur_event.idx) < NumMshrs;
    if (cur_valid_q && 32'(cur_event.idx) < NumMshrs) begin
      pending_times[cur_event.idx][kind_of(cur_event)] = 2'd1;
    end
    for (int unsigned slot = 0; slot < 2 * NumMshrs; slot++) begin
      at = 32'(event_rd_ptr) + slot;
      if (at >= 2 * NumMshrs) at = at - 2 * NumMshrs;
      if (slot < 32'(event_count)) begin
        if (32'(event_queue[at].idx) >= NumMshrs) begin
          events_in_range = 1'b0;
        end else if (pending_times[event_queue[at].idx][kind_of(event_queue[at])] != 2'd3) begin
          pending_times[event_queue[at].idx][kind_of(event_queue[at])] =
              pending_times[event_queue[at].idx][kind_of(event_queue[at])] + 1'b1;
        end
      end
    end
  end

  logic [EvPtrW:0] event_wr_expect;

  assign event_wr_expect = {1'b0, event_rd_ptr} + (EvPtrW + 1)'(event_count);

  // Steps still to come in the current event
  logic [TakenW:0] steps_left;

  logic [TakenW:0] fill_steps_left;
  logic [TakenW:0] ack_steps_left;

  always_comb begin
    fill_steps_left = '0;
    for (int unsigned step = 0; step < AckStep; step++) begin
      fill_steps_left = fill_steps_left + (TakenW + 1)'(todo_q[step]);
    end
    ack_steps_left = todo_q[AckStep] ? (TakenW + 1)'(owed_q[cur_idx]) : '0;
  end

  assign steps_left = fill_steps_left + ack_steps_left;

  logic store_counted;

  assign store_counted = 32'(wfree_count) == unsigned'($countones(wfree));

  // A tag pass after a clean fill has nothing left to acknowledge
  function automatic logic pass_ready(int unsigned idx);
    return half_done_q[idx] == 2'b11 && has_way_q[idx] && kind_q[idx] != MshrWriteThru &&
        (owed_q[idx] == '0 || half_resp_q[idx][0] != mxl_pkg::RespOkay ||
         half_resp_q[idx][1] != mxl_pkg::RespOkay);
  endfunction

  if (Invariants) begin : g_invariants
    a_store_accounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !store_shared && store_used == ~wfree && store_counted &&
                     (wlist_valid & ~wfirst_valid) == '0);
    a_b_acks_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(cur_valid_q && cur_event.bresp) || todo_q[AckStep-1:0] == '0);
    a_ack_step_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(cur_valid_q && todo_q[AckStep]) || (owed_q[cur_idx] != '0 && valid_q[cur_idx]));
    a_ack_on_second_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(cur_valid_q && !cur_event.bresp && todo_q[AckStep]) || cur_other_done_q);
    a_acks_scheduled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(cur_valid_q && !cur_event.bresp && cur_other_done_q && has_way_q[cur_idx] &&
                       half_resp_q[cur_idx][0] == mxl_pkg::RespOkay &&
                       half_resp_q[cur_idx][1] == mxl_pkg::RespOkay && owed_q[cur_idx] != '0) ||
                     todo_q[AckStep]);
    a_current_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !cur_valid_q || !mb_pending[cur_idx]);
    a_idle_no_steps :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cur_valid_q || todo_q == '0);
    a_steps_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !cur_valid_q || (TakenW + 1)'(taken_q) + steps_left <= (TakenW + 1)'(MaxSteps));
    a_event_pointers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(event_wr_ptr) == (event_wr_expect >= (EvPtrW + 1)'(2 * NumMshrs) ?
                                           32'(event_wr_expect) - 2 * NumMshrs :
                                           32'(event_wr_expect)));
    a_events_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     events_in_range && 32'(event_count) <= 2 * NumMshrs &&
                     32'(done_count) <= NumMshrs);
    a_other_half_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(cur_valid_q && !cur_event.bresp) ||
                     cur_other_done_q == half_done_q[cur_event.idx[IdxW-1:0]][!cur_event.half]);

    a_done_pointers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(done_wr_ptr) == (done_wr_expect >= (PtrW + 1)'(NumMshrs) ?
                                          32'(done_wr_expect) - NumMshrs : 32'(done_wr_expect)));
    a_offer_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o || done_count <= 1);
    a_done_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !done_valid_o || line_q[done_idx_o] == done_line_o);

    for (genvar i = 0; i < NumMshrs; i++) begin : g_entry
      logic ready;

      assign ready = pass_ready(i);

      a_owed_is_list :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       32'(owed_q[i]) == 32'(wfirst_valid[i]) + list_lengths[i]);
      a_queued_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       queued_times[i] == '0 || (queued_times[i] == 2'd1 && valid_q[i] &&
                                                 !free_pend_q[i]));
      a_free_pend_quiet :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !free_pend_q[i] || (valid_q[i] && !fetch_pending_o[i] &&
                                           !wthru_pending_o[i] && !read_out_q[i] &&
                                           !write_out_q[i] && !mb_pending[i] && owed_q[i] == '0 &&
                                           (kind_q[i] == MshrWriteThru || half_done_q[i] == 2'b11)));
      a_half_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (pending_times[i][0] == '0 || (pending_times[i][0] == 2'd1 &&
                                                      !half_done_q[i][0] && closed_q[i])) &&
                       (pending_times[i][1] == '0 || (pending_times[i][1] == 2'd1 &&
                                                      !half_done_q[i][1] && closed_q[i])));
      a_half_owner :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (pending_times[i][0] == '0 && pending_times[i][1] == '0 &&
                        pending_times[i][2] == '0) || (valid_q[i] && !free_pend_q[i]));
      a_b_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       pending_times[i][2] == '0 ||
                       (pending_times[i][2] == 2'd1 && !write_out_q[i] && wthru_done_q[i] &&
                        kind_q[i] == MshrWriteThru && !read_out_q[i] &&
                        pending_times[i][0] == '0 && pending_times[i][1] == '0));
      a_read_events_read :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (pending_times[i][0] == '0 && pending_times[i][1] == '0) ||
                       kind_q[i] != MshrWriteThru);
      a_queued_filled :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       queued_times[i] == '0 || (ready && !read_out_q[i] &&
                                                 pending_times[i][0] == '0 &&
                                                 pending_times[i][1] == '0));
      a_closed_fetched :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !closed_q[i] || fetch_done_q[i] || !valid_q[i]);
      a_open_unfilled :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !valid_q[i] || closed_q[i] || (half_done_q[i] == '0 &&
                                                      pending_times[i][0] == '0 &&
                                                      pending_times[i][1] == '0));
      a_kind_known :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       kind_q[i] inside {MshrRead, MshrPrefetch, MshrWriteThru});
      a_reader_targets :
      assert property (@(posedge clk_i) disable iff (!rst_ni) reader_q[i] == (|tvalid_q[i]));
      a_write_through_fetched :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       kind_q[i] != MshrWriteThru || fetch_done_q[i]);
      a_written_before_issue :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[i] && kind_q[i] == MshrWriteThru && wthru_done_q[i]) ||
                       !mb_pending[i]);
      a_merged_has_home :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[i] && wmerged_q[i]) || has_way_q[i] || kind_q[i] == MshrWriteThru);
      a_issued_write_through :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[i] && wthru_done_q[i]) || kind_q[i] == MshrWriteThru);
      a_filled_written :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[i] && half_done_q[i] != '0) || !mb_pending[i]);
      a_owed_merged :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (owed_q[i] == '0 && !mb_pending[i]) || wmerged_q[i]);
      a_idle_empty :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       valid_q[i] || (owed_q[i] == '0 && !wfirst_valid[i] && !wlist_valid[i] &&
                                      !mb_pending[i] && !free_pend_q[i]));
      a_read_out_issued :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !read_out_q[i] || (valid_q[i] && fetch_done_q[i] &&
                                          kind_q[i] != MshrWriteThru));
      a_write_out_issued :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !write_out_q[i] || (valid_q[i] && wthru_done_q[i] &&
                                           kind_q[i] == MshrWriteThru));
    end
  end

  for (genvar i = 0; i < NumMshrs; i++) begin : g_entry
    a_acks_done_at_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !free_o[i] || owed_q[i] == '0);
    a_pinned_line_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(pin_q[i] && pin_i[i]) || line_q[i] == pinned_line_q[i]);

    // One owner per line and per reserved way
    for (genvar j = i + 1; j < NumMshrs; j++) begin : g_pair
      a_line_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[i] && valid_q[j] && line_q[i] == line_q[j]));
      a_way_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[i] && valid_q[j] && has_way_q[i] && has_way_q[j] &&
                         line_q[i][NumSliceBits+:SetW] == line_q[j][NumSliceBits+:SetW] &&
                         way_q[i] == way_q[j]));
    end
  end

endmodule
