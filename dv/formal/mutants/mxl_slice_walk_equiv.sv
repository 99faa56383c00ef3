// Miter of the slice walk against its mutant copy, for the formal tools only.
module mxl_slice_walk_equiv #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned NumWbb = Cfg.NumWbb,
    localparam int unsigned NumWpt = Cfg.NumWpt,
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned WptIdxW = $clog2(Cfg.NumWpt)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              cmd_valid_i,
    input mxl_pkg::maint_cmd_t               cmd_i,
    input logic                              pass_take_i,
    input logic                              result_valid_i,
    input logic                              result_again_i,
    input logic                [ NumWbb-1:0] wbb_unsent_i,
    input logic                              wbb_alloc_i,
    input logic                [WbbIdxW-1:0] wbb_alloc_idx_i,
    input logic                              wbb_sent_i,
    input logic                [WbbIdxW-1:0] wbb_sent_idx_i,
    input logic                [WptIdxW-1:0] wpt_reserve_idx_i,
    input logic                [ NumWpt-1:0] wpt_pending_i,
    input logic                              wpt_b_i,
    input logic                [WptIdxW-1:0] wpt_b_idx_i,
    input logic                              wpt_b_err_i
);

  import mxl_slice_pkg::walk_pass_t;

  // OUTPUTS OF BOTH COPIES
  logic       ref_cmd_ready;
  logic       ref_done;
  logic       ref_wb_err;
  logic       ref_drain;
  logic       ref_pass_valid;
  walk_pass_t ref_pass;
  logic       mut_cmd_ready;
  logic       mut_done;
  logic       mut_wb_err;
  logic       mut_drain;
  logic       mut_pass_valid;
  walk_pass_t mut_pass;

  mxl_slice_walk #(
      .Cfg(Cfg)
  ) u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .cmd_ready_o      (ref_cmd_ready),
      .done_o           (ref_done),
      .wb_err_o         (ref_wb_err),
      .drain_o          (ref_drain),
      .pass_valid_o     (ref_pass_valid),
      .pass_o           (ref_pass),
      .pass_take_i      (pass_take_i),
      .result_valid_i   (result_valid_i),
      .result_again_i   (result_again_i),
      .wbb_unsent_i     (wbb_unsent_i),
      .wbb_alloc_i      (wbb_alloc_i),
      .wbb_alloc_idx_i  (wbb_alloc_idx_i),
      .wbb_sent_i       (wbb_sent_i),
      .wbb_sent_idx_i   (wbb_sent_idx_i),
      .wpt_reserve_idx_i(wpt_reserve_idx_i),
      .wpt_pending_i    (wpt_pending_i),
      .wpt_b_i          (wpt_b_i),
      .wpt_b_idx_i      (wpt_b_idx_i),
      .wpt_b_err_i      (wpt_b_err_i)
  );

  mxl_slice_walk_mutant #(
      .Cfg(Cfg)
  ) u_mut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_i            (cmd_i),
      .cmd_ready_o      (mut_cmd_ready),
      .done_o           (mut_done),
      .wb_err_o         (mut_wb_err),
      .drain_o          (mut_drain),
      .pass_valid_o     (mut_pass_valid),
      .pass_o           (mut_pass),
      .pass_take_i      (pass_take_i),
      .result_valid_i   (result_valid_i),
      .result_again_i   (result_again_i),
      .wbb_unsent_i     (wbb_unsent_i),
      .wbb_alloc_i      (wbb_alloc_i),
      .wbb_alloc_idx_i  (wbb_alloc_idx_i),
      .wbb_sent_i       (wbb_sent_i),
      .wbb_sent_idx_i   (wbb_sent_idx_i),
      .wpt_reserve_idx_i(wpt_reserve_idx_i),
      .wpt_pending_i    (wpt_pending_i),
      .wpt_b_i          (wpt_b_i),
      .wpt_b_idx_i      (wpt_b_idx_i),
      .wpt_b_err_i      (wpt_b_err_i)
  );

  // START IN RESET
  // Both copies start from arbitrary flop values, so the first cycle is held
  // in reset to give their control state the same start.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // LEGAL COMMANDS
  // The step goes to a unique case, so an undefined step would let each copy
  // take its own arbitrary branch.
  always_comb begin
    assume (cmd_i.step inside {mxl_pkg::MaintBegin, mxl_pkg::MaintLine, mxl_pkg::MaintEnd});
  end

  // EQUAL OUTPUTS
  // The pass line is compared only while a pass is open (hold_line or
  // block_set), because the slice reads it at no other time and an idle walk
  // shows a stale set there.
  walk_pass_t ref_fields;
  walk_pass_t mut_fields;

  always_comb begin
    ref_fields      = ref_pass;
    mut_fields      = mut_pass;
    ref_fields.line = '0;
    mut_fields.line = '0;
  end

  always_comb begin
    assert (ref_cmd_ready == mut_cmd_ready);
    assert (ref_done == mut_done);
    assert (ref_wb_err == mut_wb_err);
    assert (ref_drain == mut_drain);
    assert (ref_pass_valid == mut_pass_valid);
    assert (ref_fields == mut_fields);
    if (ref_pass.hold_line || ref_pass.block_set) assert (ref_pass.line == mut_pass.line);
  end

  // STATE TIES
  // Every register but set_q matches between the copies, and set_q matches
  // while a set pass is open. These make the output checks inductive.
  always_comb begin
    assert (u_ref.state_q == u_mut.state_q);
    assert (u_ref.op_q == u_mut.op_q);
    assert (u_ref.line_op_q == u_mut.line_op_q);
    assert (u_ref.line_q == u_mut.line_q);
    assert (u_ref.ways_q == u_mut.ways_q);
    assert (u_ref.match_part_q == u_mut.match_part_q);
    assert (u_ref.trim_q == u_mut.trim_q);
    assert (u_ref.part_q == u_mut.part_q);
    assert (u_ref.last_set_q == u_mut.last_set_q);
    assert (u_ref.gap_q == u_mut.gap_q);
    assert (u_ref.watch_wbb_q == u_mut.watch_wbb_q);
    assert (u_ref.watch_wpt_q == u_mut.watch_wpt_q);
    assert (u_ref.err_q == u_mut.err_q);
    if (ref_pass.block_set) assert (u_ref.set_q == u_mut.set_q);
  end

  // COMMAND QUEUE TIES
  // A slot is compared only while it holds a command, because the queue
  // storage has no reset.
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);

  always_comb begin
    assert (u_ref.u_cmd_queue.count_q == u_mut.u_cmd_queue.count_q);
    assert (u_ref.u_cmd_queue.rd_ptr_q == u_mut.u_cmd_queue.rd_ptr_q);
    assert (u_ref.u_cmd_queue.wr_ptr_q == u_mut.u_cmd_queue.wr_ptr_q);
    assert (u_ref.u_cmd_queue.count_q <= QueueDepth);
    assert (u_ref.u_cmd_queue.wr_ptr_q ==
            QueuePtrW'(u_ref.u_cmd_queue.rd_ptr_q + u_ref.u_cmd_queue.count_q));
    for (int slot = 0; slot < QueueDepth; slot++) begin
      if (QueuePtrW'(slot - u_ref.u_cmd_queue.rd_ptr_q) < u_ref.u_cmd_queue.count_q) begin
        assert (u_ref.u_cmd_queue.mem_q[slot] == u_mut.u_cmd_queue.mem_q[slot]);
        assert (u_ref.u_cmd_queue.mem_q[slot].step inside {mxl_pkg::MaintBegin, mxl_pkg::MaintLine,
                                                           mxl_pkg::MaintEnd});
      end
    end
  end

endmodule
