// Fill engine: MSHR memory returns turned into installs, read forwards and write acknowledgements.
module mxl_mshr_fill #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type micro_t = mxl_slice_pkg::micro_t,
    parameter int unsigned NumStore = mxl_slice_pkg::NumMergeTargets,  // merged-write store
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned IdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned SetW = $clog2(Cfg.NumSets)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // MEMORY RETURNS
    input  logic                                      event_valid_i,
    input  mxl_slice_pkg::fill_event_t                event_i,
    // ENTRY VIEWS: THE NEXT EVENT'S MSHR AND THE CURRENT ONE
    output logic                           [IdxW-1:0] head_idx_o,
    // Each view is read for the fields its own step needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mxl_slice_pkg::mshr_fill_view_t            head_view_i,
    input  mxl_slice_pkg::mshr_fill_view_t            cur_view_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           [IdxW-1:0] cur_idx_o,
    input  logic                                      s3_match_i,
    input  logic                           [IdxW-1:0] s3_match_idx_i,
    // FILL WORK TO THE DATA PIPELINE
    output logic                                      fill_valid_o,
    output micro_t                                    fill_micro_o,
    input  logic                                      fill_ready_i,
    // END OF AN EVENT
    output logic                                      finish_o,
    output logic                                      finish_half_o,
    output logic                                      finish_bresp_o,
    output logic                                      finish_other_done_o,  // both halves are done
    output logic                                      ack_pop_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  // Step 0 installs a fill half, then two steps per read target. The last
  // step acknowledges the merged writes, one a cycle, and lasts until the
  // entry's list is empty.
  localparam int unsigned AckStep = 1 + 2 * NumReadTargets;
  localparam int unsigned Steps = AckStep + 1;
  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);

  // FILL EVENTS
  fill_event_t                            event_head;
  logic                                   event_valid;
  logic                                   event_pop;

  logic                                   event_in_ready;
  // Queue occupancy is bounded by the MSHR count and not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(2*NumMshrs+1)-1:0] event_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mxl_fifo #(
      .T    (fill_event_t),
      .Depth(2 * NumMshrs)
  ) u_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (event_valid_i),
      .in_ready_o (event_in_ready),
      .in_data_i  (event_i),
      .out_valid_o(event_valid),
      .out_ready_i(event_pop),
      .out_data_o (event_head),
      .count_o    (event_count)
  );

  // FILL ENGINE
  // An event starts only when no request for its MSHR is deciding in S3 and
  // merged write data has landed.
  logic                    cur_valid_q;
  fill_event_t             cur_q;
  logic                    cur_other_done_q;
  logic        [Steps-1:0] todo_q;
  logic        [Steps-1:0] todo_start;
  logic                    start;
  logic        [Steps-1:0] step_onehot;
  logic                    cur_finish;

  // A start reads only the targets and the fill state of the view.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [Steps-1:0] steps_of(mshr_fill_view_t view, logic half, logic bresp,
                                                logic half_other_done);
    logic [Steps-1:0] todo;
    todo = '0;
    if (bresp) begin
      todo[AckStep] = view.ack_pending;
    end else begin
      todo[0] = view.has_way && view.half_resp[half] == RespOkay;
      for (int unsigned t = 0; t < NumReadTargets; t++) begin
        logic [1:0] halves;
        logic       crit;
        logic       both;
        logic       first;
        halves = view.targets[t].halves;
        crit   = view.targets[t].crit;
        both   = &halves;
        first  = halves[crit] ? crit : !crit;
        if (view.tvalid[t] && halves[half]) begin
          todo[1+2*t] = (first == half) || half_other_done;
          todo[2+2*t] = (first == half) && both && half_other_done;
        end
      end
      // Merged writes are acknowledged once both halves have installed.
      if (half_other_done && view.has_way && view.half_resp[half] == RespOkay &&
          view.half_resp[!half] == RespOkay) begin
        todo[AckStep] = view.ack_pending;
      end
    end
    return todo;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign start = event_valid && (!cur_valid_q || cur_finish) &&
      !(s3_match_i && s3_match_idx_i == event_head.idx) && !head_view_i.merge_pending;
  // The other half may be finishing in this very cycle.
  logic other_done;
  assign other_done = head_view_i.half_done[!event_head.half] ||
      (cur_finish && !cur_q.bresp && cur_q.idx == event_head.idx && cur_q.half != event_head.half);

  assign event_pop = start;
  assign todo_start = steps_of(head_view_i, event_head.half, event_head.bresp, other_done);

  always_comb begin
    step_onehot = '0;
    for (int step = Steps - 1; step >= 0; step--) begin
      if (todo_q[step]) begin
        step_onehot = '0;
        step_onehot[step] = 1'b1;
      end
    end
  end

  // The acknowledgement step ends with the entry's last merged write.
  logic step_ends;
  assign step_ends = !step_onehot[AckStep] || cur_view_i.ack_last;
  assign cur_finish = cur_valid_q &&
      ((todo_q == '0) || (fill_ready_i && todo_q == step_onehot && step_ends));
  assign ack_pop_o = fill_valid_o && fill_ready_i && step_onehot[AckStep];

  // Micro-operation of the lowest pending step.
  always_comb begin
    target_t                 target;
    logic                    half;
    logic                    last;
    logic                    both;
    logic                    first;
    axi_resp_e               resp;
    int unsigned             tidx;
    logic        [LineW-1:0] line;
    fill_micro_o = '0;
    resp = RespOkay;
    both = 1'b0;
    first = 1'b0;
    tidx = 0;
    half = cur_q.half;
    last = 1'b1;
    line = cur_view_i.line;
    for (int unsigned t = 0; t < NumReadTargets; t++) begin
      if (step_onehot[1+2*t] || step_onehot[2+2*t]) begin
        tidx = t;
      end
    end
    target                   = cur_view_i.targets[tidx];
    fill_micro_o.op.set      = line[NumSliceBits+:SetW];
    fill_micro_o.op.line     = line;
    fill_micro_o.op.way      = cur_view_i.way;
    fill_micro_o.op.mshr_idx = cur_q.idx;
    if (step_onehot[AckStep]) begin
      target = cur_view_i.ack_target;
      resp   = cur_q.bresp ? cur_view_i.b_resp : RespOkay;
      if (resp == RespOkay && target.excl) begin
        resp = RespExokay;
      end
      fill_micro_o.kind       = MicroAck;
      fill_micro_o.rsp        = 1'b1;
      fill_micro_o.rsp_last   = 1'b1;
      fill_micro_o.op.kind    = OpAck;
      fill_micro_o.op.port    = target.port;
      fill_micro_o.op.rsp_tag = target.rsp_tag;
      fill_micro_o.op.resp    = resp;
    end else if (step_onehot[0]) begin
      fill_micro_o.kind   = MicroFill;
      fill_micro_o.half   = half;
      fill_micro_o.merged = cur_view_i.mb_halves[half];
    end else begin
      both  = &target.halves;
      first = target.halves[target.crit] ? target.crit : !target.crit;
      if (step_onehot[2+2*tidx]) begin
        half = !cur_q.half;
      end
      last = !both || (half != first);
      resp = cur_view_i.half_resp[half];
      if (target.poison[half]) begin
        resp = RespSlverr;
      end
      if (resp == RespOkay && target.excl) begin
        resp = RespExokay;
      end
      fill_micro_o.kind       = MicroFwd;
      fill_micro_o.half       = half;
      fill_micro_o.rsp        = 1'b1;
      fill_micro_o.rsp_last   = last;
      fill_micro_o.op.kind    = OpRead;
      fill_micro_o.op.port    = target.port;
      fill_micro_o.op.rsp_tag = target.rsp_tag;
      fill_micro_o.op.resp    = resp;
      fill_micro_o.op.poison  = target.poison;
    end
  end

  assign fill_valid_o = cur_valid_q && (todo_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q      <= 1'b0;
      cur_q            <= '0;
      cur_other_done_q <= 1'b0;
      todo_q           <= '0;
    end else begin
      if (start) begin
        cur_valid_q      <= 1'b1;
        cur_q            <= event_head;
        cur_other_done_q <= other_done;
        todo_q           <= todo_start;
      end else if (cur_finish) begin
        cur_valid_q <= 1'b0;
        todo_q      <= '0;
      end else if (fill_valid_o && fill_ready_i && step_ends) begin
        todo_q <= todo_q & ~step_onehot;
      end
    end
  end

  assign head_idx_o          = event_head.idx;
  assign cur_idx_o           = cur_q.idx;
  assign finish_o            = cur_finish;
  assign finish_half_o       = cur_q.half;
  assign finish_bresp_o      = cur_q.bresp;
  assign finish_other_done_o = cur_other_done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_events_room :
  assert property (event_valid_i |-> event_in_ready);
  // The data side checks the offer of the last cycle in place of this one.
  a_fill_held_until_taken :
  assert property (fill_valid_o && !fill_ready_i |=> fill_valid_o && fill_micro_o.kind == $past(
      fill_micro_o.kind
  ) && fill_micro_o.half == $past(
      fill_micro_o.half
  ) && fill_micro_o.rsp == $past(
      fill_micro_o.rsp
  ) && fill_micro_o.op.set == $past(
      fill_micro_o.op.set
  ) && fill_micro_o.op.way == $past(
      fill_micro_o.op.way
  ) && fill_micro_o.op.port == $past(
      fill_micro_o.op.port
  ) && fill_micro_o.op.mshr_idx == $past(
      fill_micro_o.op.mshr_idx
  ));
  a_ack_has_target :
  assert property (fill_valid_o && step_onehot[AckStep] |-> cur_view_i.ack_pending);

  // An event acknowledges the entry's own target and at most the whole store.
  localparam int unsigned AcksW = $clog2(NumStore + 3);

  logic [AcksW-1:0] acks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acks_q <= '0;
    end else if (start) begin
      acks_q <= '0;
    end else if (ack_pop_o && acks_q != '1) begin
      acks_q <= acks_q + 1'b1;
    end
  end

  a_acks_per_event :
  assert property (acks_q <= AcksW'(NumStore + 1));
`endif

endmodule
