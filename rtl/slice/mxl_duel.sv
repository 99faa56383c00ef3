// Insertion policy per partition: leader sets for each policy and a saturating selector.
module mxl_duel #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    localparam int unsigned NumParts = Cfg.NumPartitions,
    localparam int unsigned PartW = $clog2(Cfg.NumPartitions),
    localparam int unsigned SetW = $clog2(Cfg.NumSets)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Only the insertion policies are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // POLICY OF A LOOKUP
    input  logic       [PartW-1:0] query_part_i,
    input  logic       [ SetW-1:0] query_set_i,
    input  logic                   query_pf_i,    // the lookup is a prefetch
    output logic                   low_o,         // fill with the reference bit clear
    // DEMAND MISSES AT THEIR DECISION
    input  logic                   miss_i,
    input  logic       [PartW-1:0] miss_part_i,
    input  logic       [ SetW-1:0] miss_set_i
);

  import mxl_pkg::*;

  localparam int unsigned LeadW = SetW / 2;
  localparam int unsigned SelW = 10;
  // Followers start on low-priority insertion and turn to normal only after
  // the low leaders have missed 64 more times than the normal ones. A stream
  // with no prefetch misses evenly in both kinds of leader and, starting from
  // the midpoint, set the followers' policy by chance.
  localparam logic [SelW-1:0] SelReset = {1'b1, 3'b000, {(SelW - 4) {1'b1}}};

  // LEADER SETS
  // A set whose two low fields of LeadW bits are equal leads for normal
  // insertion, and one whose fields are complements leads for low priority.
  function automatic logic normal_leader(logic [SetW-1:0] set);
    return set[LeadW+:LeadW] == set[0+:LeadW];
  endfunction

  function automatic logic low_leader(logic [SetW-1:0] set);
    return set[LeadW+:LeadW] == ~set[0+:LeadW];
  endfunction

  // SELECTORS
  // A miss in a normal leader counts towards low-priority insertion, and a
  // miss in a low leader back towards normal.
  logic [NumParts-1:0][SelW-1:0] sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        sel_q[part] <= SelReset;
      end
    end else if (miss_i) begin
      if (normal_leader(miss_set_i) && sel_q[miss_part_i] != '1) begin
        sel_q[miss_part_i] <= sel_q[miss_part_i] + 1'b1;
      end else if (low_leader(miss_set_i) && sel_q[miss_part_i] != '0) begin
        sel_q[miss_part_i] <= sel_q[miss_part_i] - 1'b1;
      end
    end
  end

  // POLICY
  insert_policy_e policy;

  assign policy = cfg_i.part[query_part_i].insert;

  // The unnamed value 3 duels like InsertDuel. Under dueling a prefetch fill
  // outside the normal leaders is low priority whatever the selector says,
  // because a stream that the prefetcher covers makes almost no demand misses
  // and leaves the selector near its midpoint.
  always_comb begin
    if (policy == InsertNormal) begin
      low_o = 1'b0;
    end else if (policy == InsertLow) begin
      low_o = 1'b1;
    end else if (normal_leader(query_set_i)) begin
      low_o = 1'b0;
    end else if (low_leader(query_set_i) || query_pf_i) begin
      low_o = 1'b1;
    end else begin
      low_o = sel_q[query_part_i][SelW-1];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  for (genvar part = 0; part < NumParts; part++) begin : g_part
    a_no_wrap_up :
    assert property (sel_q[part] == '1 |=> sel_q[part] != '0);
    a_no_wrap_down :
    assert property (sel_q[part] == '0 |=> sel_q[part] != '1);
  end
`endif

endmodule
