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
    output logic [NumParts-1:0] over_o  // more lines than the quota
);

  // DECISION REGISTERS
  logic                               add_q;
  logic [      PartW-1:0]             add_part_q;
  logic [Cfg.NumWays-1:0]             remove_q;
  logic [Cfg.NumWays-1:0][ PartW-1:0] remove_part_q;
  logic [Cfg.NumWays-1:0]             row_valid_q;
  logic                               count_row_q;
  logic                               counted_q;
  logic                               pass_end_q;
  logic [   NumParts-1:0][CountW-1:0] count_q;
  logic [   NumParts-1:0][CountW-1:0] shadow_q;
  logic                               at_quota_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_q       <= 1'b0;
      remove_q    <= '0;
      count_row_q <= 1'b0;
      counted_q   <= 1'b0;
      pass_end_q  <= 1'b0;
    end else begin
      add_q       <= add_i;
      remove_q    <= remove_i & ~bad_i;
      count_row_q <= count_row_i;
      counted_q   <= counted_i;
      pass_end_q  <= pass_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    add_part_q    <= add_part_i;
    remove_part_q <= remove_part_i;
    row_valid_q   <= row_valid_i & ~bad_i;
  end

  // COUNT UPDATE
  // More than one removal in a write comes only from a walk, so each
  // partition counts its own removals in one step. An entry with bad parity
  // is never removed from a count, because its valid and partition bits
  // cannot be trusted. The count may then stay high until the scrub pass
  // recount replaces it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      shadow_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        logic [CountW:0] removed;
        logic [CountW:0] row;
        logic [CountW:0] added;
        logic [CountW:0] next;
        logic [CountW:0] recount;
        removed = '0;
        row     = '0;
        for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
          removed = removed + (CountW + 1)'(remove_q[way] && remove_part_q[way] == PartW'(part));
          row = row + (CountW + 1)'(row_valid_q[way] && remove_part_q[way] == PartW'(part));
        end
        added = (CountW + 1)'(add_q && add_part_q == PartW'(part));

        next = (CountW + 1)'(count_q[part]) + added;
        next = (next > removed) ? next - removed : '0;

        // The recount follows only the sets it has already counted.
        recount = (CountW + 1)'(shadow_q[part]) + (count_row_q ? row : '0) +
            (counted_q ? added : '0);
        if (counted_q) begin
          recount = (recount > removed) ? recount - removed : '0;
        end

        if (pass_end_q) begin
          count_q[part]  <= CountW'(recount);
          shadow_q[part] <= '0;
        end else begin
          count_q[part]  <= CountW'(next);
          shadow_q[part] <= CountW'(recount);
        end
      end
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
  // The quotas are registered for this check, which reaches the decision of
  // a trim pass. A trim starts well after the partition-table write that
  // lowers a quota.
  logic [NumParts-1:0][mxl_pkg::QuotaW-1:0] quota_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_q <= '0;
    end else begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        quota_q[part] <= cfg_i.part[part].quota;
      end
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < NumParts; part++) begin
      over_o[part] = count_q[part] > quota_q[part];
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
    a_count_in_range :
    assert property (count_q[part] <= CountW'(Cfg.NumSets * Cfg.NumWays));
  end
`endif

endmodule
