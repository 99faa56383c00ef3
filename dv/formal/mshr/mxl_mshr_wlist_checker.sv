// Scoreboard of the merged-write lists: every target leaves once, in merge order, from its own MSHR.
module mxl_mshr_wlist_checker #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter int unsigned NumStore = mxl_slice_pkg::NumMergeTargets,
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned IdxW = $clog2(Cfg.NumMshrs)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   alloc_i,
    input logic    [    IdxW-1:0] alloc_idx_i,
    input logic                   merge_i,
    input logic    [    IdxW-1:0] merge_idx_i,
    input target_t                merge_target_i,
    input logic                   pop_i,
    input logic    [NumMshrs-1:0] pending_o,
    input logic    [    IdxW-1:0] cur_idx_i,
    input logic                   cur_last_o,
    input target_t                cur_target_o
);

  // An MSHR holds its own target and at most the whole store
  localparam int unsigned Depth = NumStore + 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // REFERENCE QUEUES
  // One queue per MSHR, oldest target in entry 0.
  logic    [NumMshrs-1:0][CountW-1:0] count_q;
  target_t [NumMshrs-1:0][ Depth-1:0] queue_q;
  logic    [NumMshrs-1:0]             push;
  logic    [NumMshrs-1:0]             pop;
  logic    [NumMshrs-1:0]             clear;
  target_t                            oldest;
  logic    [  CountW-1:0]             cur_count;

  always_comb begin
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      push[idx]  = merge_i && 32'(merge_idx_i) == idx;
      pop[idx]   = pop_i && 32'(cur_idx_i) == idx && count_q[idx] != '0;
      clear[idx] = alloc_i && 32'(alloc_idx_i) == idx;
    end
    oldest    = queue_q[cur_idx_i][0];
    cur_count = count_q[cur_idx_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        count_q[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        if (clear[idx]) begin
          count_q[idx] <= CountW'(push[idx]);
        end else if (count_q[idx] != CountW'(Depth) || pop[idx]) begin
          count_q[idx] <= count_q[idx] + CountW'(push[idx]) - CountW'(pop[idx]);
        end
      end
    end
  end

  // Entries past the count are never read, so the queue needs no reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      if (clear[idx]) begin
        if (push[idx]) begin
          queue_q[idx][0] <= merge_target_i;
        end
      end else begin
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (push[idx] && 32'(count_q[idx]) - 32'(pop[idx]) == entry) begin
            queue_q[idx][entry] <= merge_target_i;
          end else if (pop[idx] && entry + 1 < Depth) begin
            queue_q[idx][entry] <= queue_q[idx][entry+1];
          end
        end
      end
    end
  end

  // PROPERTIES
  a_list_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cur_count == '0 || cur_target_o == oldest);
  a_list_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cur_count == '0 || cur_last_o == (cur_count == CountW'(1)));
  a_list_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !merge_i || count_q[merge_idx_i] != CountW'(Depth) ||
                   (alloc_i && alloc_idx_i == merge_idx_i));
  a_list_pop_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || cur_count != '0);
  a_list_alloc_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_i || count_q[alloc_idx_i] == '0);

  for (genvar idx = 0; idx < NumMshrs; idx++) begin : g_mshr
    a_list_pending_each :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_o[idx] == (count_q[idx] != '0));
  end

endmodule
