// Ownership, acknowledgement and progress properties of the MSHR file for simulation and proof.
module mxl_mshr_checker #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type mem_rsp_t = mxl_pkg::mem_rsp_t,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter type micro_t = mxl_slice_pkg::micro_t,
    parameter int unsigned NumStore = mxl_slice_pkg::NumMergeTargets,
    parameter int unsigned ProgressBound = 4096,  // cycles from the end of memory traffic to free, 0 for none
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned IdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned WayW = $clog2(Cfg.NumWays)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    // ENTRIES
    input logic     [NumMshrs-1:0] valid_q,
    input logic     [   LineW-1:0] line_q         [NumMshrs],
    input logic     [NumMshrs-1:0] has_way_q,
    input logic     [    WayW-1:0] way_q          [NumMshrs],
    input logic     [NumMshrs-1:0] free_o,
    input logic     [NumMshrs-1:0] pin_i,
    input logic     [NumMshrs-1:0] mb_pending,
    input logic     [NumMshrs-1:0] fetch_pending_o,
    input logic     [NumMshrs-1:0] wthru_pending_o,
    // UPDATES
    input logic                    alloc_i,
    input logic     [    IdxW-1:0] alloc_idx_i,
    input logic                    wmerge_i,
    input logic     [    IdxW-1:0] wmerge_idx_i,
    // MEMORY
    input logic                    fetch_issued_i,
    input logic                    wthru_issued_i,
    input logic     [    IdxW-1:0] issued_idx_i,
    input logic                    mem_rsp_valid_i,
    input mem_rsp_t                mem_rsp_i,
    // MERGED WRITES AND FILL ENGINE
    input logic     [NumMshrs-1:0] wpending,
    input logic                    ack_pop,
    input logic     [    IdxW-1:0] cur_idx,
    input target_t                 ack_target,
    input logic                    fill_valid_o,
    input micro_t                  fill_micro_o,
    input logic                    fill_ready_i,
    input logic                    fill_may_start,
    input logic                    fill_start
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
