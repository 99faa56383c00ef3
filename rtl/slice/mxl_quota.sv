// Lines held by each partition in one slice, kept from the pipeline's tag writes.
module mxl_quota #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    localparam int unsigned NumParts = Cfg.NumPartitions,
    localparam int unsigned PartW = $clog2(Cfg.NumPartitions),
    localparam int unsigned CountW = $clog2(Cfg.NumSets * Cfg.NumWays + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the quotas are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_bcast_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // QUERY, ANSWERED A CYCLE LATER
    input logic [PartW-1:0] query_part_i,
    input logic s2_valid_i,
    input logic [PartW-1:0] s2_part_i,
    input logic s3_valid_i,
    input logic [PartW-1:0] s3_part_i,
    output logic at_quota_o,
    // TAG WRITE
    input logic add_i,
    input logic [PartW-1:0] add_part_i,
    input logic [Cfg.NumWays-1:0] remove_i,  // valid entries cleared or replaced
    input logic [Cfg.NumWays-1:0][PartW-1:0] remove_part_i,  // the row's partitions
    input logic [Cfg.NumWays-1:0] row_valid_i,
    input logic [Cfg.NumWays-1:0] bad_i,  // entries with bad parity
    // RECOUNT BY THE SCRUB PASS
    input logic count_row_i,
    input logic counted_i,
    input logic pass_end_i,
    // TRIM
    input logic [PartW-1:0] over_part_i,  // partition of the maintenance pass
    output logic over_o  // it holds more lines than its quota
);

  localparam int unsigned HitsW = $clog2(Cfg.NumWays + 1);
  localparam int unsigned SumW = CountW + 2;  // two's complement, a count plus or minus a row

  // DECISION REGISTERS
  // A recount row comes only from a scrub visit, which neither allocates nor
  // removes a line, so the row and the removals share one mask and one sum
  // per partition.
  logic                               add_q;
  logic [      PartW-1:0]             add_part_q;
  logic [Cfg.NumWays-1:0]             mask_q;
  logic [Cfg.NumWays-1:0][ PartW-1:0] mask_part_q;
  logic                               count_row_q;
  logic                               counted_q;
  logic                               pass_end_q;
  logic [   NumParts-1:0][CountW-1:0] count_q;
  logic [   NumParts-1:0][CountW-1:0] shadow_q;
  logic                               at_quota_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_q       <= 1'b0;
      mask_q      <= '0;
      count_row_q <= 1'b0;
      counted_q   <= 1'b0;
      pass_end_q  <= 1'b0;
    end else begin
      add_q       <= add_i;
      mask_q      <= (count_row_i ? row_valid_i : remove_i) & ~bad_i;
      count_row_q <= count_row_i;
      counted_q   <= counted_i;
      pass_end_q  <= pass_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    add_part_q  <= add_part_i;
    mask_part_q <= remove_part_i;
  end

  // COUNT UPDATE
  // More than one removal in a write comes only from a walk, so each
  // partition counts its own removals in one step. An entry with bad parity
  // is never removed from a count, because its valid and partition bits
  // cannot be trusted. The count may then stay high until the scrub pass
  // recount replaces it.
  function automatic logic [CountW-1:0] floored(logic [SumW-1:0] sum);
    return sum[SumW-1] ? '0 : CountW'(sum);
  endfunction

  logic [NumParts-1:0][CountW-1:0] count_next;
  logic [NumParts-1:0][CountW-1:0] shadow_next;

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      logic [HitsW-1:0] hits;
      logic [ SumW-1:0] change;
      logic [ SumW-1:0] count_sum;
      logic [ SumW-1:0] shadow_sum;
      hits = '0;
      for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
        hits = hits + HitsW'(mask_q[way] && mask_part_q[way] == PartW'(part));
      end
      change = SumW'(add_q && add_part_q == PartW'(part)) - SumW'(hits);

      count_sum = SumW'(count_q[part]) + (count_row_q ? '0 : change);

      // The recount follows only the sets it has already counted.
      shadow_sum = SumW'(shadow_q[part]);
      if (count_row_q) begin
        shadow_sum = shadow_sum + SumW'(hits);
      end else if (counted_q) begin
        shadow_sum = shadow_sum + change;
      end

      if (pass_end_q) begin
        count_next[part]  = floored(shadow_sum);
        shadow_next[part] = '0;
      end else begin
        count_next[part]  = floored(count_sum);
        shadow_next[part] = floored(shadow_sum);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      shadow_q <= '0;
    end else begin
      count_q  <= count_next;
      shadow_q <= shadow_next;
    end
  end

  // QUOTA CHECK
  // Requests in the two stages behind the query of the same partition count
  // as allocations, and the decision registers hold the last decision not
  // yet in the count.
  logic [CountW+1:0] taken;

  always_comb begin
    taken = (CountW + 2)'(count_q[query_part_i]) + (CountW + 2)'(add_q && add_part_q == query_part_i) +
        (CountW + 2)'(s2_valid_i && s2_part_i == query_part_i) +
        (CountW + 2)'(s3_valid_i && s3_part_i == query_part_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_quota_q <= 1'b0;
    end else begin
      at_quota_q <= taken >= (CountW + 2)'(cfg_i.part[query_part_i].quota);
    end
  end

  assign at_quota_o = at_quota_q;

  // TRIM CHECK
  // Every partition's verdict is registered from its next count, so the trim
  // decision reads a flop through the pass's partition select. The partition
  // and quota are a cycle old, which is safe because the partition is held for
  // the whole walk and a trim starts well after the partition-table write that
  // lowers a quota.
  logic [PartW-1:0] over_part_q;
  logic [NumParts-1:0] over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_part_q <= '0;
      over_q      <= '0;
    end else begin
      over_part_q <= over_part_i;
      for (int unsigned part = 0; part < NumParts; part++) begin
        over_q[part] <= count_next[part] > cfg_i.part[part].quota;
      end
    end
  end

  assign over_o = over_q[over_part_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  for (genvar part = 0; part < NumParts; part++) begin : g_part
    a_count_in_range :
    assert property (count_q[part] <= CountW'(Cfg.NumSets * Cfg.NumWays));
  end

  a_recount_row_alone :
  assert property (count_row_i |-> !add_i && (remove_i & ~bad_i) == '0 && !counted_i && !pass_end_i);
`endif

endmodule
