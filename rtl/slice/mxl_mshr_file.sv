// MSHR file: outstanding misses, their read targets, merge buffers and the fill path.
module mxl_mshr_file #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type mem_rsp_t = mxl_pkg::mem_rsp_t,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter type micro_t = mxl_slice_pkg::micro_t,
    parameter int unsigned NumStore = mxl_slice_pkg::NumMergeTargets,  // merged-write store
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned IdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned CountW = $clog2(Cfg.NumMshrs + 1),
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned StrbW = Cfg.DataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,
    // LOOKUP IN S0
    input logic [LineW-1:0] cam_line_i,
    output logic cam_hit_o,
    output logic [IdxW-1:0] cam_idx_o,
    input logic [SetW-1:0] cam_set_i,
    output logic [Cfg.NumWays-1:0] reserved_ways_o,
    output logic [NumMshrs-1:0] busy_o,
    output logic [CountW-1:0] busy_count_o,
    // ENTRY VIEW FOR S3, NAMED IN S2
    input logic [IdxW-1:0] view_idx_i,
    output mxl_slice_pkg::mshr_kind_e view_kind_o,
    output logic view_closed_o,
    output logic view_wmerged_o,
    output logic view_targets_full_o,
    output logic view_has_way_o,
    output logic [WayW-1:0] view_way_o,
    output logic view_fill_err_o,
    output logic view_wtargets_full_o,
    // UPDATES FROM S3
    input logic alloc_i,
    input logic [IdxW-1:0] alloc_idx_i,
    input logic [LineW-1:0] alloc_line_i,
    input mxl_slice_pkg::mshr_kind_e alloc_kind_i,
    input logic alloc_has_way_i,
    input logic [WayW-1:0] alloc_way_i,
    input logic alloc_crit_i,
    input logic target_i,  // add a read target
    input logic [IdxW-1:0] target_idx_i,
    input target_t target_read_i,
    input logic wmerge_i,  // a write merges or writes through
    input logic [IdxW-1:0] wmerge_idx_i,
    input target_t wmerge_target_i,
    input logic [1:0] wmerge_halves_i,
    input logic pass_i,  // tag pass of a finished MSHR
    input logic [IdxW-1:0] pass_idx_i,
    input logic s3_match_i,  // S3 holds a request matching
    input logic [IdxW-1:0] s3_match_idx_i,
    input logic [NumMshrs-1:0] pin_i,
    // TAG PASSES WAITING FOR S0
    output logic done_valid_o,
    output logic [IdxW-1:0] done_idx_o,
    output logic [LineW-1:0] done_line_o,
    input logic done_take_i,
    // MERGE-BUFFER WRITE FROM THE DATA PIPELINE
    input logic mb_wr_i,
    input logic [IdxW-1:0] mb_wr_idx_i,
    input logic mb_wr_half_i,
    input logic [DataW-1:0] mb_wr_data_i,
    input logic [StrbW-1:0] mb_wr_mask_i,
    input logic mb_wr_last_i,
    // MERGED BYTES ALREADY IN THE BUFFER, NAMED IN D1 FOR A MERGE IN D2
    input logic [IdxW-1:0] mb_held_idx_i,
    input logic mb_held_half_i,
    output logic mb_held_o,
    // READS FROM THE DATA PIPELINE (D0) AND THE WRITE-BEAT ENGINE
    input logic fill_rd_i,
    input logic [IdxW-1:0] fill_rd_idx_i,
    input logic fill_rd_half_i,
    output logic [DataW-1:0] fill_rd_data_o,
    input logic mb_rd_i,
    input logic [IdxW-1:0] mb_rd_idx_i,
    input logic mb_rd_half_i,
    input logic beat_rd_i,
    input logic [IdxW-1:0] beat_rd_idx_i,
    input logic beat_rd_half_i,
    output logic beat_rd_gnt_o,
    output logic [DataW-1:0] mb_rd_data_o,
    output logic [StrbW-1:0] mb_rd_mask_o,
    output logic [1:0] beat_halves_o,  // halves holding write data
    // FILL WORK TO THE DATA PIPELINE
    output logic fill_valid_o,
    output micro_t fill_micro_o,
    input logic fill_ready_i,
    // MEMORY REQUESTS
    output logic [NumMshrs-1:0] fetch_pending_o,
    output logic [NumMshrs-1:0] wthru_pending_o,
    input logic fetch_issued_i,
    input logic wthru_issued_i,
    input logic [IdxW-1:0] issued_idx_i,
    input logic [IdxW-1:0] mem_view_idx_i,
    output logic [LineW-1:0] mem_view_line_o,
    output logic mem_view_crit_o,
    // MEMORY RETURNS
    input logic mem_rsp_valid_i,
    input mem_rsp_t mem_rsp_i,
    // FREED ENTRIES AND ERRORS
    output logic [NumMshrs-1:0] free_o,
    output logic err_take_o,  // a failed response, logged or not
    output logic err_valid_o,
    output mxl_pkg::err_kind_e err_kind_o,
    output logic [LineW-1:0] err_line_o,
    output mxl_pkg::axi_resp_e err_resp_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);

  // ENTRY STATE
  logic [NumMshrs-1:0] valid_q;
  logic [LineW-1:0] line_q[NumMshrs];
  mshr_kind_e kind_q[NumMshrs];
  logic [NumMshrs-1:0] has_way_q;
  logic [WayW-1:0] way_q[NumMshrs];
  logic [NumMshrs-1:0] crit_q;
  logic [NumMshrs-1:0] closed_q;  // fill data arrived
  logic [NumMshrs-1:0] wmerged_q;
  logic [NumMshrs-1:0][1:0] mb_halves;
  logic [NumMshrs-1:0] mb_pending;  // merges not yet written
  logic [NumMshrs-1:0] fetch_done_q;
  logic [NumMshrs-1:0] wthru_done_q;
  logic [1:0] half_done_q[NumMshrs];
  axi_resp_e [1:0] half_resp_q[NumMshrs];
  axi_resp_e b_resp_q[NumMshrs];
  logic [NumMshrs-1:0] free_pend_q;
  logic [NumReadTargets-1:0] tvalid_q[NumMshrs];
  target_t [NumReadTargets-1:0] targets_q[NumMshrs];
  logic [NumMshrs-1:0] wpending;

  // LOOKUP
  always_comb begin
    cam_hit_o       = 1'b0;
    cam_idx_o       = '0;
    reserved_ways_o = '0;
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      if (valid_q[idx] && !free_o[idx] && line_q[idx] == cam_line_i) begin
        cam_hit_o = 1'b1;
        cam_idx_o = IdxW'(idx);
      end
      if (valid_q[idx] && has_way_q[idx] && line_q[idx][NumSliceBits+:SetW] == cam_set_i) begin
        reserved_ways_o[way_q[idx]] = 1'b1;
      end
    end
  end

  assign busy_o = valid_q;
  assign busy_count_o = CountW'(unsigned'($countones(valid_q)));

  // VIEWS
  assign mem_view_line_o = line_q[mem_view_idx_i];
  assign mem_view_crit_o = crit_q[mem_view_idx_i];

  assign fetch_pending_o = valid_q & ~fetch_done_q;
  always_comb begin
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      wthru_pending_o[idx] = valid_q[idx] && kind_q[idx] == MshrWriteThru &&
          !mb_pending[idx] && !wthru_done_q[idx];
    end
  end

  // MEMORY RETURNS
  logic        [IdxW-1:0] rsp_idx;
  logic                   rsp_mine;
  logic                   rbeat;
  logic                   bbeat;
  logic                   rbeat_half;
  fill_event_t            event_in;

  assign rsp_idx        = mem_rsp_i.idx[IdxW-1:0];
  assign rsp_mine       = mem_rsp_valid_i && mem_rsp_i.src == MemSrcMshr;
  assign rbeat          = rsp_mine && !mem_rsp_i.write;
  assign bbeat          = rsp_mine && mem_rsp_i.write;
  // The critical half returns first.
  assign rbeat_half     = crit_q[rsp_idx] ^ mem_rsp_i.last;

  assign event_in.idx   = rsp_idx;
  assign event_in.half  = rbeat_half;
  assign event_in.bresp = bbeat;

  mxl_ram_1r1w #(
      .Depth (2 * NumMshrs),
      .Width (DataW),
      .CmdReg(1'b1)
  ) u_fill_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (fill_rd_i),
      .rd_addr_i({fill_rd_idx_i, fill_rd_half_i}),
      .rd_data_o(fill_rd_data_o),
      .wr_req_i (rbeat),
      .wr_addr_i({rsp_idx, rbeat_half}),
      .wr_data_i(mem_rsp_i.data)
  );

  // S3 VIEW
  // The entry of the request in S2 is registered from its next state, so S3
  // reads it from flops and folds it into the decision that S4 registers. The
  // same-set interlock keeps every update of S2 to S4 off that entry except
  // the fill beats and the shared store. A first beat that arrives while the
  // request is in S3 is not seen, so the request may still target or merge in
  // S4. Its event cannot start before the cycle after S4, because the event
  // queue has no bypass and an S4 match holds the start.
  logic            view_beat;
  logic [IdxW-1:0] view_idx_q;
  logic            wstore_low_next;

  assign view_beat = rbeat && rsp_idx == view_idx_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_idx_q           <= '0;
      view_kind_o          <= MshrRead;
      view_closed_o        <= 1'b0;
      view_wmerged_o       <= 1'b0;
      view_targets_full_o  <= 1'b0;
      view_has_way_o       <= 1'b0;
      view_way_o           <= '0;
      view_fill_err_o      <= 1'b0;
      view_wtargets_full_o <= 1'b0;
    end else begin
      view_idx_q <= view_idx_i;
      view_kind_o <= kind_q[view_idx_i];
      view_closed_o <= closed_q[view_idx_i] || view_beat;
      view_wmerged_o <= wmerged_q[view_idx_i];
      view_targets_full_o <= &tvalid_q[view_idx_i];
      view_has_way_o <= has_way_q[view_idx_i];
      view_way_o <= way_q[view_idx_i];
      view_fill_err_o     <= (half_resp_q[view_idx_i][0] != RespOkay) ||
          (half_resp_q[view_idx_i][1] != RespOkay) ||
          (view_beat && mem_rsp_i.resp != RespOkay);
      view_wtargets_full_o <= wpending[view_idx_i] && wstore_low_next;
    end
  end

  // MERGE BUFFER
  mxl_mshr_merge_buf #(
      .NumMshrs(NumMshrs),
      .NumStore(NumStore),
      .DataW   (DataW)
  ) u_merge_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc_i),
      .alloc_idx_i   (alloc_idx_i),
      .merge_i       (wmerge_i),
      .merge_idx_i   (wmerge_idx_i),
      .merge_halves_i(wmerge_halves_i),
      .wr_i          (mb_wr_i),
      .wr_idx_i      (mb_wr_idx_i),
      .wr_half_i     (mb_wr_half_i),
      .wr_data_i     (mb_wr_data_i),
      .wr_mask_i     (mb_wr_mask_i),
      .wr_last_i     (mb_wr_last_i),
      .held_idx_i    (mb_held_idx_i),
      .held_half_i   (mb_held_half_i),
      .held_o        (mb_held_o),
      .rd_i          (mb_rd_i),
      .rd_idx_i      (mb_rd_idx_i),
      .rd_half_i     (mb_rd_half_i),
      .beat_rd_i     (beat_rd_i),
      .beat_rd_idx_i (beat_rd_idx_i),
      .beat_rd_half_i(beat_rd_half_i),
      .beat_rd_gnt_o (beat_rd_gnt_o),
      .rd_data_o     (mb_rd_data_o),
      .rd_mask_o     (mb_rd_mask_o),
      .beat_halves_o (beat_halves_o),
      .halves_o      (mb_halves),
      .pending_o     (mb_pending)
  );

  // FILL ENGINE
  logic                       finish;
  logic                       finish_half;
  logic                       finish_bresp;
  logic                       finish_other_done;
  logic            [IdxW-1:0] head_idx;
  logic            [IdxW-1:0] cur_idx;
  logic                       ack_pop;
  mshr_fill_view_t            cur_view;
  logic                       ack_last;
  target_t                    ack_target;

  function automatic mshr_fill_view_t view_of(logic [IdxW-1:0] idx);
    mshr_fill_view_t view;
    view.line          = line_q[idx];
    view.way           = way_q[idx];
    view.has_way       = has_way_q[idx];
    view.half_resp     = half_resp_q[idx];
    view.b_resp        = b_resp_q[idx];
    view.mb_halves     = mb_halves[idx];
    view.half_done     = half_done_q[idx];
    view.merge_pending = mb_pending[idx];
    view.tvalid        = tvalid_q[idx];
    view.targets       = targets_q[idx];
    view.ack_pending   = wpending[idx];
    view.ack_last      = 1'b0;
    view.ack_target    = '0;
    return view;
  endfunction

  mxl_mshr_fill #(
      .Cfg     (Cfg),
      .micro_t (micro_t),
      .NumStore(NumStore)
  ) u_fill (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .event_valid_i      (rbeat || bbeat),
      .event_i            (event_in),
      .head_idx_o         (head_idx),
      .head_view_i        (view_of(head_idx)),
      .cur_view_i         (cur_view),
      .cur_idx_o          (cur_idx),
      .s3_match_i         (s3_match_i),
      .s3_match_idx_i     (s3_match_idx_i),
      .fill_valid_o       (fill_valid_o),
      .fill_micro_o       (fill_micro_o),
      .fill_ready_i       (fill_ready_i),
      .finish_o           (finish),
      .finish_half_o      (finish_half),
      .finish_bresp_o     (finish_bresp),
      .finish_other_done_o(finish_other_done),
      .ack_pop_o          (ack_pop)
  );

  // Only the current entry's view carries its oldest merged write.
  always_comb begin
    cur_view            = view_of(cur_idx);
    cur_view.ack_last   = ack_last;
    cur_view.ack_target = ack_target;
  end

  // MERGED WRITES
  mxl_mshr_wlist #(
      .Cfg     (Cfg),
      .target_t(target_t),
      .NumStore(NumStore)
  ) u_wlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc_i),
      .alloc_idx_i   (alloc_idx_i),
      .merge_i       (wmerge_i),
      .merge_idx_i   (wmerge_idx_i),
      .merge_target_i(wmerge_target_i),
      .pop_i         (ack_pop),
      .pending_o     (wpending),
      .store_low_o   (wstore_low_next),
      .cur_idx_i     (cur_idx),
      .cur_last_o    (ack_last),
      .cur_target_o  (ack_target)
  );

  // COMPLETION
  // After the second half, an MSHR whose line must change state takes a tag
  // pass; every other one is freed once no request in S0 to S3 holds it.
  logic finish_fill;
  logic finish_b;
  logic need_pass;

  assign finish_fill = finish && !finish_bresp && finish_other_done;
  assign finish_b = finish && finish_bresp;
  assign need_pass   = has_way_q[cur_idx] &&
      (wmerged_q[cur_idx] || half_resp_q[cur_idx][0] != RespOkay ||
       half_resp_q[cur_idx][1] != RespOkay);

  logic            done_in_ready;
  logic [IdxW-1:0] done_load_idx;

  mxl_mshr_done #(
      .NumMshrs(NumMshrs),
      .LineW   (LineW)
  ) u_done (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (finish_fill && need_pass),
      .push_ready_o(done_in_ready),
      .push_idx_i  (cur_idx),
      .load_idx_o  (done_load_idx),
      .load_line_i (line_q[done_load_idx]),
      .done_valid_o(done_valid_o),
      .done_idx_o  (done_idx_o),
      .done_line_o (done_line_o),
      .done_take_i (done_take_i)
  );

  // A pass converts a failed fill with merged write data into a write-through.
  logic pass_to_wthru;
  assign pass_to_wthru = pass_i && wmerged_q[pass_idx_i] &&
      (half_resp_q[pass_idx_i][0] != RespOkay || half_resp_q[pass_idx_i][1] != RespOkay);

  assign free_o = free_pend_q & ~pin_i;

  // Slot of a new read target; an entry allocated in the same cycle starts at zero.
  logic [$clog2(NumReadTargets)-1:0] target_slot;
  always_comb begin
    target_slot = '0;
    if (!(alloc_i && alloc_idx_i == target_idx_i)) begin
      for (int t = NumReadTargets - 1; t >= 0; t--) begin
        if (!tvalid_q[target_idx_i][t]) begin
          target_slot = ($clog2(NumReadTargets))'(unsigned'(t));
        end
      end
    end
  end

  // ENTRY UPDATES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      has_way_q    <= '0;
      crit_q       <= '0;
      closed_q     <= '0;
      wmerged_q    <= '0;
      fetch_done_q <= '0;
      wthru_done_q <= '0;
      free_pend_q  <= '0;
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        kind_q[idx]      <= MshrRead;
        half_done_q[idx] <= '0;
        half_resp_q[idx] <= {RespOkay, RespOkay};
        b_resp_q[idx]    <= RespOkay;
        tvalid_q[idx]    <= '0;
      end
    end else begin
      valid_q     <= valid_q & ~free_o;
      free_pend_q <= free_pend_q & ~free_o;

      if (alloc_i) begin
        valid_q[alloc_idx_i]      <= 1'b1;
        kind_q[alloc_idx_i]       <= alloc_kind_i;
        has_way_q[alloc_idx_i]    <= alloc_has_way_i;
        crit_q[alloc_idx_i]       <= alloc_crit_i;
        closed_q[alloc_idx_i]     <= 1'b0;
        wmerged_q[alloc_idx_i]    <= 1'b0;
        fetch_done_q[alloc_idx_i] <= (alloc_kind_i == MshrWriteThru);
        wthru_done_q[alloc_idx_i] <= 1'b0;
        half_done_q[alloc_idx_i]  <= '0;
        half_resp_q[alloc_idx_i]  <= {RespOkay, RespOkay};
        b_resp_q[alloc_idx_i]     <= RespOkay;
        tvalid_q[alloc_idx_i]     <= '0;
      end

      if (target_i) begin
        if (alloc_i && alloc_idx_i == target_idx_i) begin
          tvalid_q[target_idx_i] <= NumReadTargets'(1);
        end else begin
          tvalid_q[target_idx_i][target_slot] <= 1'b1;
        end
      end

      if (wmerge_i) begin
        wmerged_q[wmerge_idx_i] <= 1'b1;
      end

      if (fetch_issued_i) begin
        fetch_done_q[issued_idx_i] <= 1'b1;
      end
      if (wthru_issued_i) begin
        wthru_done_q[issued_idx_i] <= 1'b1;
      end

      // The first fill beat closes the entry. A request accepted after that
      // must not take this fill's data or error, so it replays instead.
      if (rbeat) begin
        closed_q[rsp_idx] <= 1'b1;
      end
      if (rbeat && mem_rsp_i.resp != RespOkay) begin
        half_resp_q[rsp_idx][rbeat_half] <= mem_rsp_i.resp;
      end
      if (bbeat) begin
        b_resp_q[rsp_idx] <= mem_rsp_i.resp;
      end

      if (finish && !finish_bresp) begin
        half_done_q[cur_idx][finish_half] <= 1'b1;
      end

      if ((finish_fill && !need_pass) || finish_b) begin
        free_pend_q[cur_idx] <= 1'b1;
      end
      if (pass_i) begin
        if (pass_to_wthru) begin
          kind_q[pass_idx_i] <= MshrWriteThru;
        end else begin
          free_pend_q[pass_idx_i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[alloc_idx_i] <= alloc_line_i;
      way_q[alloc_idx_i]  <= alloc_way_i;
    end
    if (target_i) begin
      targets_q[target_idx_i][target_slot] <= target_read_i;
    end
  end

  // ERRORS
  // A failed prefetch fill is logged only for a demand read on the entry. A
  // read can still merge in the cycle after the first beat (see the S3 view),
  // so every failed response is logged a cycle after it arrives, once such a
  // read has been counted. Both beats of a fill are then logged alike.
  logic                 err_beat_q;
  logic                 err_write_q;
  logic      [IdxW-1:0] err_idx_q;
  axi_resp_e            err_resp_q;
  logic                 err_logged;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_beat_q <= 1'b0;
    end else begin
      err_beat_q <= rsp_mine && mem_rsp_i.resp != RespOkay;
    end
  end

  always_ff @(posedge clk_i) begin
    err_write_q <= bbeat;
    err_idx_q   <= rsp_idx;
    err_resp_q  <= mem_rsp_i.resp;
  end

  assign err_logged = err_write_q || kind_q[err_idx_q] != MshrPrefetch ||
      (|tvalid_q[err_idx_q]) || (target_i && target_idx_i == err_idx_q);

  assign err_take_o = err_beat_q;
  assign err_valid_o = err_beat_q && err_logged;
  assign err_kind_o = err_write_q ? ErrWriteThruResp : ErrFillResp;
  assign err_line_o = line_q[err_idx_q];
  assign err_resp_o = err_resp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_done_room :
  assert property (finish_fill && need_pass |-> done_in_ready);
  a_alloc_free :
  assert property (alloc_i |-> !valid_q[alloc_idx_i]);
  a_rsp_owner :
  assert property (rsp_mine |-> valid_q[rsp_idx]);
  // A target or merge may land in the cycle after the first beat, never later.
  logic [NumMshrs-1:0] closed_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_before_q <= '0;
    end else begin
      closed_before_q <= closed_q;
    end
  end

  a_merge_open :
  assert property (wmerge_i && !alloc_i |-> valid_q[wmerge_idx_i] &&
                   !closed_before_q[wmerge_idx_i] && half_done_q[wmerge_idx_i] == '0);
  a_target_open :
  assert property (target_i && !alloc_i |-> valid_q[target_idx_i] &&
                   !closed_before_q[target_idx_i] && half_done_q[target_idx_i] == '0 &&
                   !(&tvalid_q[target_idx_i]));
  a_done_line :
  assert property (done_valid_o |-> valid_q[done_idx_o] && done_line_o == line_q[done_idx_o]);

  // The view that S3 read still holds when its request reaches S4, but for
  // a first beat of the S3 cycle.
  logic [IdxW-1:0] view_s4_idx_q;

  always_ff @(posedge clk_i) begin
    view_s4_idx_q <= view_idx_q;
  end

  a_view_settled :
  assert property (s3_match_i && s3_match_idx_i == view_s4_idx_q |-> $past(
      view_wmerged_o
  ) == wmerged_q[view_s4_idx_q] && $past(
      view_kind_o
  ) == kind_q[view_s4_idx_q] && $past(
      view_has_way_o
  ) == has_way_q[view_s4_idx_q] && $past(
      view_targets_full_o
  ) == (&tvalid_q[view_s4_idx_q]) && $past(
      view_way_o
  ) == way_q[view_s4_idx_q] && ($past(
      view_closed_o
  ) == closed_q[view_s4_idx_q] || !closed_before_q[view_s4_idx_q]));
  // Ownership, acknowledgement and progress properties are in the MSHR
  // checker that the slice testbench binds here and the hazard proof runs.
`endif

endmodule
