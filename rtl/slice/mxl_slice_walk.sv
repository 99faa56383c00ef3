// Maintenance source of a slice: set walks, range lines and the wait for write-backs.
module mxl_slice_walk #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned SliceIdx = 0,
    parameter type maint_cmd_t = mxl_pkg::maint_cmd_t,
    parameter type walk_pass_t = mxl_slice_pkg::walk_pass_t,
    localparam int unsigned NumWbb = Cfg.NumWbb,
    localparam int unsigned NumWpt = Cfg.NumWpt,
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned WptIdxW = $clog2(Cfg.NumWpt)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // ENGINE
    input  logic                     cmd_valid_i,
    input  maint_cmd_t               cmd_i,
    output logic                     cmd_ready_o,
    output logic                     done_o,
    output logic                     wb_err_o,
    output logic                     drain_o,
    // PIPELINE
    output logic                     pass_valid_o,
    output walk_pass_t               pass_o,
    input  logic                     pass_take_i,
    input  logic                     result_valid_i,
    input  logic                     result_again_i,
    // WRITE-BACKS
    input  logic       [ NumWbb-1:0] wbb_unsent_i,
    input  logic                     wbb_alloc_i,
    input  logic       [WbbIdxW-1:0] wbb_alloc_idx_i,
    input  logic                     wbb_sent_i,
    input  logic       [WbbIdxW-1:0] wbb_sent_idx_i,
    input  logic       [WptIdxW-1:0] wpt_reserve_idx_i,
    input  logic       [ NumWpt-1:0] wpt_pending_i,
    input  logic                     wpt_b_i,
    input  logic       [WptIdxW-1:0] wpt_b_idx_i,
    input  logic                     wpt_b_err_i
);

  import mxl_pkg::*;
  localparam int unsigned CmdDepth = 4;
  // A pass that must be repeated waits this long, so that a set waiting for a
  // fill or a free WBB entry does not take every other S0 slot meanwhile.
  localparam int unsigned RetryGap = 15;

  typedef enum logic [1:0] {
    StIdle,
    StPass,
    StFlight,
    StDrain
  } state_e;

  // COMMANDS
  logic                                head_valid;
  // A set-and-way command arrives with its way already in the way mask.
  /* verilator lint_off UNUSEDSIGNAL */
  maint_cmd_t                          head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                head_take;
  // Queue occupancy is not needed beyond its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(CmdDepth+1)-1:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mxl_fifo #(
      .T    (maint_cmd_t),
      .Depth(CmdDepth)
  ) u_cmd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready_o),
      .in_data_i  (cmd_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_take),
      .out_data_o (head),
      .count_o    (cmd_count)
  );

  // STATE
  state_e                       state_q;
  maint_op_e                    op_q;
  logic                         line_op_q;
  line_addr_t                   line_q;
  logic       [Cfg.NumWays-1:0] ways_q;
  logic                         match_part_q;
  logic                         trim_q;
  logic                         range_q;
  line_addr_t                   first_q;
  line_addr_t                   last_q;
  part_t                        part_q;
  set_t                         set_q;
  set_t                         last_set_q;
  logic       [     NumWbb-1:0] watch_wbb_q;
  logic       [     NumWpt-1:0] watch_wpt_q;
  logic                         err_q;
  logic       [            3:0] gap_q;

  logic                         head_begin;
  logic                         head_end;
  logic                         head_clean;
  logic                         head_walks;
  logic                         record;
  logic                         drained;

  assign head_take = state_q == StIdle && head_valid;
  assign head_begin = head_take && head.step == MaintBegin;
  assign head_end = head_take && head.step == MaintEnd;
  assign head_clean = head.op != MaintInvalidate;
  assign head_walks = head.scope inside {ScopePartition, ScopeAll, ScopeWayDisable, ScopeTrim, ScopeRange} ||
      (head.scope == ScopeSetWay && head.slice == slice_t'(SliceIdx));
  assign record = (head_begin || head_end) && head_clean;
  assign drained = watch_wbb_q == '0 && watch_wpt_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      op_q         <= MaintClean;
      line_op_q    <= 1'b0;
      line_q       <= '0;
      ways_q       <= '0;
      match_part_q <= 1'b0;
      trim_q       <= 1'b0;
      range_q      <= 1'b0;
      first_q      <= '0;
      last_q       <= '0;
      part_q       <= '0;
      set_q        <= '0;
      last_set_q   <= '0;
      gap_q        <= '0;
    end else begin
      if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      unique case (state_q)
        StIdle: begin
          if (head_take) begin
            unique case (head.step)
              MaintBegin: begin
                op_q         <= head.op;
                line_op_q    <= 1'b0;
                ways_q       <= head.ways;
                match_part_q <= head.scope inside {ScopePartition, ScopeTrim};
                trim_q       <= head.scope == ScopeTrim;
                range_q      <= head.scope == ScopeRange;
                first_q      <= head.line;
                last_q       <= head.last;
                part_q       <= head.part;
                set_q        <= (head.scope == ScopeSetWay) ? head.set : '0;
                last_set_q   <= (head.scope == ScopeSetWay) ? head.set : set_t'(Cfg.NumSets - 1);
                state_q      <= head_walks ? StPass : StIdle;
              end
              MaintLine: begin
                op_q      <= head.op;
                line_op_q <= 1'b1;
                line_q    <= head.line;
                state_q   <= StPass;
              end
              MaintEnd: state_q <= StDrain;
            endcase
          end
        end
        StPass: begin
          if (pass_take_i) begin
            state_q <= StFlight;
          end
        end
        StFlight: begin
          if (result_valid_i) begin
            if (result_again_i) begin
              state_q <= StPass;
              gap_q   <= 4'(RetryGap);
            end else if (line_op_q || set_q == last_set_q) begin
              state_q <= StIdle;
            end else begin
              set_q   <= set_q + 1'b1;
              state_q <= StPass;
            end
          end
        end
        StDrain: begin
          if (drained) begin
            state_q <= StIdle;
          end
        end
      endcase
    end
  end

  assign done_o   = state_q == StDrain && drained;
  assign wb_err_o = done_o && err_q;
  assign drain_o  = state_q == StDrain;

  // PASS
  always_comb begin
    pass_o            = '0;
    pass_o.op         = op_q;
    pass_o.line_op    = line_op_q;
    pass_o.ways       = ways_q;
    pass_o.match_part = match_part_q;
    pass_o.trim       = trim_q;
    pass_o.part       = part_q;
    pass_o.range      = range_q && !line_op_q;
    pass_o.first      = first_q;
    pass_o.last       = last_q;
    if (line_op_q) begin
      pass_o.line = line_q;
    end else begin
      pass_o.line[SliceW+:SetW] = set_q;
    end
    pass_o.hold_line = line_op_q && state_q inside {StPass, StFlight};
    pass_o.block_set = !line_op_q && state_q inside {StPass, StFlight};
  end
  assign pass_valid_o = state_q == StPass && gap_q == '0;

  // WRITE-BACK WATCH
  // Entries occupied at Begin and at End, and the victims of the walk's own
  // passes, are followed from the WBB to their write-pending entry and kept
  // until their B returns.
  logic [NumWbb-1:0] wbb_seen;
  logic [NumWbb-1:0] wbb_sent;
  logic [NumWpt-1:0] wpt_seen;
  logic [NumWpt-1:0] wpt_b;
  logic              moved;

  always_comb begin
    wbb_seen = watch_wbb_q;
    if (record) wbb_seen = wbb_seen | wbb_unsent_i;
    if (result_valid_i && wbb_alloc_i) wbb_seen[wbb_alloc_idx_i] = 1'b1;
    wbb_sent = '0;
    if (wbb_sent_i) wbb_sent[wbb_sent_idx_i] = 1'b1;
    moved    = wbb_sent_i && wbb_seen[wbb_sent_idx_i];
    wpt_seen = watch_wpt_q;
    if (record) wpt_seen = wpt_seen | wpt_pending_i;
    if (moved) wpt_seen[wpt_reserve_idx_i] = 1'b1;
    wpt_b = '0;
    if (wpt_b_i) wpt_b[wpt_b_idx_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_wbb_q <= '0;
      watch_wpt_q <= '0;
      err_q       <= 1'b0;
    end else begin
      watch_wbb_q <= wbb_seen & ~wbb_sent;
      watch_wpt_q <= wpt_seen & ~wpt_b;
      if (head_begin) begin
        err_q <= 1'b0;
      end else if (wpt_b_i && watch_wpt_q[wpt_b_idx_i] && wpt_b_err_i) begin
        err_q <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_pass_held :
  assert property (pass_valid_o && !pass_take_i |=> pass_valid_o && $stable(pass_o));
  a_result_in_flight :
  assert property (result_valid_i |-> state_q == StFlight);
  a_take_offered :
  assert property (pass_take_i |-> pass_valid_o);
  a_watch_unsent :
  assert property ((watch_wbb_q & ~wbb_unsent_i) == '0);
`endif

endmodule
