// Per-partition event counters with a two-cycle read path and the LO/HI capture.
module mxl_ctrl_counters #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type event_t = mxl_pkg::event_t
) (
    input  logic                                   clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  event_t                                 event_i       [Cfg.NumSlices],
    input  logic                                   clear_i,
    // Counter named by the APB address, held through the access
    input  logic   [$clog2(Cfg.NumPartitions)-1:0] read_part_i,
    input  logic   [                          2:0] read_counter_i,
    // CNT_LO read data taken
    input  logic                                   capture_i,
    output logic   [                         31:0] read_lo_o,
    output logic   [                         15:0] read_hi_o
);

  import mxl_ctrl_pkg::*;

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumParts = Cfg.NumPartitions;
  localparam int unsigned PartIdxW = $clog2(NumParts);
  localparam int unsigned IncW = $clog2(NumSlices + 1);
  localparam int unsigned LowW = 16;
  localparam int unsigned HighW = CounterW - LowW;

  // EVENT INPUT REGISTER
  // Events come from every slice across the die, so they are registered first.
  event_t event_q[NumSlices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        event_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        event_q[s] <= event_i[s];
      end
    end
  end

  // PER-PARTITION SUMS
  logic [IncW-1:0] inc_q[NumParts][NumCounters];

  for (genvar p = 0; p < NumParts; p++) begin : g_sum
    for (genvar c = 0; c < NumCounters; c++) begin : g_kind
      logic [NumSlices-1:0] hits;
      logic [     IncW-1:0] sum;

      always_comb begin
        for (int unsigned s = 0; s < NumSlices; s++) begin
          case (c)
            CntHit:      hits[s] = event_q[s].hit && (32'(event_q[s].part) == p);
            CntMiss:     hits[s] = event_q[s].miss && (32'(event_q[s].part) == p);
            CntEvict:    hits[s] = event_q[s].evict && (32'(event_q[s].evict_part) == p);
            CntPrefetch: hits[s] = event_q[s].prefetch && (32'(event_q[s].part) == p);
            default:     hits[s] = event_q[s].pf_hit && (32'(event_q[s].part) == p);
          endcase
        end
        sum = '0;
        for (int unsigned s = 0; s < NumSlices; s++) begin
          sum += IncW'(hits[s]);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          inc_q[p][c] <= '0;
        end else begin
          inc_q[p][c] <= sum;
        end
      end
    end
  end

  // COUNTERS
  // The low part carries into the high part one cycle later, so a counter's
  // value is {high + carry, low}. The read path adds the carry back in.
  logic [ LowW-1:0] low_q  [NumParts][NumCounters];
  logic             carry_q[NumParts][NumCounters];
  logic [HighW-1:0] high_q [NumParts][NumCounters];

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    for (genvar c = 0; c < NumCounters; c++) begin : g_counter
      logic [LowW:0] low_sum;

      assign low_sum = {1'b0, low_q[p][c]} + (LowW + 1)'(inc_q[p][c]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          low_q[p][c]   <= '0;
          carry_q[p][c] <= 1'b0;
          high_q[p][c]  <= '0;
        end else if (clear_i) begin
          low_q[p][c]   <= '0;
          carry_q[p][c] <= 1'b0;
          high_q[p][c]  <= '0;
        end else begin
          low_q[p][c]   <= low_sum[LowW-1:0];
          carry_q[p][c] <= low_sum[LowW];
          high_q[p][c]  <= high_q[p][c] + HighW'(carry_q[p][c]);
        end
      end
    end
  end

  // READ PATH
  logic [PartIdxW-1:0] pick_part;
  logic [         2:0] pick_counter;
  logic [    LowW-1:0] pick_low_q;
  logic                pick_carry_q;
  logic [   HighW-1:0] pick_high_q;
  logic [PartIdxW+2:0] pick_sel_q;
  logic [CounterW-1:0] value;

  assign pick_part    = read_part_i;
  assign pick_counter = (32'(read_counter_i) < NumCounters) ? read_counter_i : 3'd0;

  // Counter pick, every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_low_q   <= '0;
      pick_carry_q <= 1'b0;
      pick_high_q  <= '0;
      pick_sel_q   <= '0;
    end else begin
      pick_low_q   <= low_q[pick_part][pick_counter];
      pick_carry_q <= carry_q[pick_part][pick_counter];
      pick_high_q  <= high_q[pick_part][pick_counter];
      pick_sel_q   <= {pick_part, pick_counter};
    end
  end

  assign value = {pick_high_q + HighW'(pick_carry_q), pick_low_q};

  // LO/HI CAPTURE
  logic                 capture_valid_q;
  logic [ PartIdxW+2:0] capture_sel_q;
  logic [CounterW-33:0] capture_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_sel_q   <= '0;
      capture_hi_q    <= '0;
    end else if (clear_i) begin
      capture_valid_q <= 1'b0;
    end else if (capture_i) begin
      capture_valid_q <= 1'b1;
      capture_sel_q   <= pick_sel_q;
      capture_hi_q    <= value[CounterW-1:32];
    end
  end

  assign read_lo_o = value[31:0];
  assign read_hi_o = (capture_valid_q && capture_sel_q == pick_sel_q) ? capture_hi_q :
      value[CounterW-1:32];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  for (genvar p = 0; p < NumParts; p++) begin : g_sva
    for (genvar c = 0; c < NumCounters; c++) begin : g_counter
      a_sum_bounded :
      assert property (32'(inc_q[p][c]) <= NumSlices);
      a_clear_empties :
      assert property (clear_i |=> low_q[p][c] == '0 && high_q[p][c] == '0 && !carry_q[p][c]);
      a_carry_from_wrap :
      assert property (carry_q[p][c] |-> 32'(low_q[p][c]) < NumSlices);
    end
  end

  a_capture_in_range :
  assert property (capture_valid_q |-> 32'(capture_sel_q[2:0]) < NumCounters);
`endif

endmodule
