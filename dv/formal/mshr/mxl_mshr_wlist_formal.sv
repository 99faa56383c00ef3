// Proof harness of the merged-write lists at a small configuration.
module mxl_mshr_wlist_formal #(
    parameter int unsigned NumMshrs = 2,
    parameter int unsigned NumStore = 3,
    localparam int unsigned IdxW = $clog2(NumMshrs)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            alloc_i,
    input logic [IdxW-1:0] alloc_idx_i,
    input logic            merge_i,
    input logic [IdxW-1:0] merge_idx_i,
    input logic [     1:0] merge_target_i,
    input logic            pop_i,
    input logic [IdxW-1:0] cur_idx_i
);

  function automatic mxl_pkg::mxl_cfg_t small_cfg();
    mxl_pkg::mxl_cfg_t cfg;
    cfg          = mxl_pkg::MxlLayoutCfg;
    cfg.NumMshrs = NumMshrs;
    return cfg;
  endfunction

  localparam mxl_pkg::mxl_cfg_t Cfg = small_cfg();

  // Two bits of target tell neighbours in a list apart
  typedef logic [1:0] target_t;

  // DESIGN
  logic    [NumMshrs-1:0] pending;
  logic                   store_low;
  logic                   cur_last;
  target_t                cur_target;

  mxl_mshr_wlist #(
      .Cfg     (Cfg),
      .target_t(target_t),
      .NumStore(NumStore)
  ) u_wlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc_i),
      .alloc_idx_i   (alloc_idx_i),
      .merge_i       (merge_i),
      .merge_idx_i   (merge_idx_i),
      .merge_target_i(merge_target_i),
      .pop_i         (pop_i),
      .pending_o     (pending),
      .store_low_o   (store_low),
      .cur_idx_i     (cur_idx_i),
      .cur_last_o    (cur_last),
      .cur_target_o  (cur_target)
  );

  mxl_mshr_wlist_checker #(
      .Cfg     (Cfg),
      .target_t(target_t),
      .NumStore(NumStore)
  ) u_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc_i),
      .alloc_idx_i   (alloc_idx_i),
      .merge_i       (merge_i),
      .merge_idx_i   (merge_idx_i),
      .merge_target_i(merge_target_i),
      .pop_i         (pop_i),
      .pending_o     (pending),
      .cur_idx_i     (cur_idx_i),
      .cur_last_o    (cur_last),
      .cur_target_o  (cur_target)
  );

  // START IN RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // MSHR FILE CONTRACT
  // The file pops only a pending list, frees only an MSHR whose list is
  // empty, never merges into the list it pops, and merges past the first
  // target only while the store has a free entry. The slice tests check each
  // of these at the list's own assertions.
  always_comb begin
    if (rst_ni) begin
      assume (!pop_i || pending[cur_idx_i]);
      assume (!alloc_i || !pending[alloc_idx_i]);
      assume (!(pop_i && merge_i) || cur_idx_i != merge_idx_i);
      assume (!u_wlist.merge_store || u_wlist.free_q != '0);
    end
  end

endmodule
