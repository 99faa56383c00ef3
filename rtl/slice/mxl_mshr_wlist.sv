// Response targets of merged writes: the oldest in its MSHR, later ones linked in a shared store.
module mxl_mshr_wlist #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type target_t = mxl_slice_pkg::target_t,
    parameter int unsigned NumStore = mxl_slice_pkg::NumMergeTargets,
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned IdxW = $clog2(Cfg.NumMshrs)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // UPDATES
    input  logic                   alloc_i,
    input  logic    [    IdxW-1:0] alloc_idx_i,
    input  logic                   merge_i,
    input  logic    [    IdxW-1:0] merge_idx_i,
    input  target_t                merge_target_i,
    input  logic                   pop_i,           // oldest target of cur_idx_i sent
    // STATE
    output logic    [NumMshrs-1:0] pending_o,       // targets waiting, per MSHR
    output logic                   store_low_o,     // under two entries free after this cycle
    input  logic    [    IdxW-1:0] cur_idx_i,
    output logic                   cur_last_o,
    output target_t                cur_target_o
);

  localparam int unsigned StoreW = $clog2(NumStore);
  localparam int unsigned CountW = $clog2(NumStore + 1);

  // PER MSHR
  logic    [NumMshrs-1:0] first_valid_q;
  target_t                first_q       [NumMshrs];
  logic    [NumMshrs-1:0] list_valid_q;
  logic    [  StoreW-1:0] head_q        [NumMshrs];
  logic    [  StoreW-1:0] tail_q        [NumMshrs];

  // SHARED STORE
  logic    [NumStore-1:0] free_q;
  logic    [  CountW-1:0] free_count_q;
  logic    [  StoreW-1:0] next_q        [NumStore];
  target_t                target_q      [NumStore];

  // A merge goes into its MSHR when none is waiting there, else into the
  // lowest free store entry, linked behind the MSHR's tail.
  logic                   merge_first;
  logic                   merge_store;
  logic    [  StoreW-1:0] pick;
  logic    [  StoreW-1:0] cur_head;
  logic                   pop_store;

  assign merge_first = merge_i && ((alloc_i && alloc_idx_i == merge_idx_i) ||
                                   !first_valid_q[merge_idx_i]);
  assign merge_store = merge_i && !merge_first;

  always_comb begin
    pick = '0;
    for (int s = NumStore - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        pick = StoreW'(unsigned'(s));
      end
    end
  end

  // The MSHR's own target is always the oldest. A pop refills it from the
  // list head, so that the store's read stays off the path to the data
  // pipeline.
  assign cur_head     = head_q[cur_idx_i];
  assign pop_store    = pop_i && list_valid_q[cur_idx_i];
  assign cur_last_o   = !list_valid_q[cur_idx_i];
  assign cur_target_o = first_q[cur_idx_i];

  assign pending_o    = first_valid_q;
  logic [CountW-1:0] free_count_next;

  assign free_count_next = free_count_q - CountW'(merge_store) + CountW'(pop_store);
  assign store_low_o = free_count_next < CountW'(unsigned'(2));

  // LISTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= '0;
      list_valid_q  <= '0;
      free_q        <= '1;
      free_count_q  <= CountW'(NumStore);
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        head_q[idx] <= '0;
        tail_q[idx] <= '0;
      end
      for (int unsigned s = 0; s < NumStore; s++) begin
        next_q[s] <= '0;
      end
    end else begin
      if (alloc_i) begin
        first_valid_q[alloc_idx_i] <= 1'b0;
        list_valid_q[alloc_idx_i]  <= 1'b0;
      end

      if (merge_first) begin
        first_valid_q[merge_idx_i] <= 1'b1;
      end
      if (merge_store) begin
        free_q[pick]        <= 1'b0;
        tail_q[merge_idx_i] <= pick;
        if (list_valid_q[merge_idx_i]) begin
          next_q[tail_q[merge_idx_i]] <= pick;
        end else begin
          list_valid_q[merge_idx_i] <= 1'b1;
          head_q[merge_idx_i]       <= pick;
        end
      end

      if (pop_i && !list_valid_q[cur_idx_i]) begin
        first_valid_q[cur_idx_i] <= 1'b0;
      end
      if (pop_store) begin
        free_q[cur_head] <= 1'b1;
        if (cur_head == tail_q[cur_idx_i]) begin
          list_valid_q[cur_idx_i] <= 1'b0;
        end else begin
          head_q[cur_idx_i] <= next_q[cur_head];
        end
      end

      free_count_q <= free_count_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_first) begin
      first_q[merge_idx_i] <= merge_target_i;
    end
    if (merge_store) begin
      target_q[pick] <= merge_target_i;
    end
    if (pop_store) begin
      first_q[cur_idx_i] <= target_q[cur_head];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_store_room :
  assert property (merge_store |-> free_q[pick]);
  a_store_count :
  assert property (free_count_q == CountW'(unsigned'($countones(free_q))));
  a_pop_pending :
  assert property (pop_i |-> pending_o[cur_idx_i]);
  a_alloc_empty :
  assert property (alloc_i |-> !pending_o[alloc_idx_i]);
  a_pop_not_merging :
  assert property (pop_i && merge_i |-> cur_idx_i != merge_idx_i);
  a_list_behind_first :
  assert property ((list_valid_q & ~first_valid_q) == '0);
`endif

endmodule
