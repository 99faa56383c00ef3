// Per-partition event counters kept in a register file, with a fold service and the LO/HI capture.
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
    // Counter read start, then the counter named by the APB address
    input  logic                                   read_i,
    input  logic   [$clog2(Cfg.NumPartitions)-1:0] read_part_i,
    input  logic   [                          2:0] read_counter_i,
    output logic                                   read_valid_o,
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
  localparam int unsigned AddrW = PartIdxW + 3;  // {partition, counter}
  localparam int unsigned Depth = 2 ** AddrW;

  // A counter read takes the read port for one cycle in three at most, so
  // the service reaches every counter within this many cycles.
  localparam int unsigned ServiceGap = 3 * NumParts * NumCounters / 2;
  localparam int unsigned LowW = $clog2(NumSlices * ServiceGap + 1);
  localparam int unsigned SplitW = CounterW / 2;  // fold add, low and high halves

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [LowW-1:0] low_t;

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

  // SERVICE POINTER
  // A counter read takes the RAM read port in its first cycle, and the
  // service waits for it.
  logic                read_go;
  logic                fold_go;
  logic [PartIdxW-1:0] service_part_q;
  logic [         2:0] service_counter_q;

  assign fold_go = !read_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      service_part_q    <= '0;
      service_counter_q <= '0;
    end else if (fold_go) begin
      if (32'(service_counter_q) == NumCounters - 1) begin
        service_counter_q <= '0;
        service_part_q    <= (32'(service_part_q) == NumParts - 1) ? '0 : service_part_q + 1'b1;
      end else begin
        service_counter_q <= service_counter_q + 3'd1;
      end
    end
  end

  // FOLD PIPELINE
  // F0 reads the RAM word, F1 takes the low part and restarts it, F2 adds
  // the low half, F3 adds the high half and writes. A clear drops every fold
  // in flight, and the word written in the clear cycle stays hidden by its
  // zero flag, so no count from before the clear survives.
  logic                 f1_valid_q;
  addr_t                f1_addr_q;
  logic                 f2_valid_q;
  addr_t                f2_addr_q;
  low_t                 f2_low_q;
  logic                 f3_valid_q;
  addr_t                f3_addr_q;
  low_t                 f3_low_q;
  logic  [  SplitW-1:0] f3_sum_q;
  logic                 f3_carry_q;
  logic  [  SplitW-1:0] f3_high_q;
  logic                 read_busy;
  logic                 read_r1_q;
  addr_t                read_addr_q;
  addr_t                pick_addr;
  low_t                 pick_low;
  logic  [    SplitW:0] fold_sum;
  logic  [CounterW-1:0] ram_rd_data;
  logic  [CounterW-1:0] fold_base;
  logic                 zero_q      [NumParts][NumCounters];

  assign fold_base = zero_q[f2_addr_q[AddrW-1:3]][f2_addr_q[2:0]] ? '0 : ram_rd_data;
  assign fold_sum  = {1'b0, fold_base[SplitW-1:0]} + (SplitW + 1)'(f2_low_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f1_addr_q  <= '0;
      f2_valid_q <= 1'b0;
      f2_addr_q  <= '0;
      f2_low_q   <= '0;
      f3_valid_q <= 1'b0;
      f3_addr_q  <= '0;
      f3_low_q   <= '0;
      f3_sum_q   <= '0;
      f3_carry_q <= 1'b0;
      f3_high_q  <= '0;
    end else begin
      f1_valid_q <= fold_go && !clear_i;
      f1_addr_q  <= {service_part_q, service_counter_q};
      f2_valid_q <= f1_valid_q && !clear_i;
      f2_addr_q  <= f1_addr_q;
      f2_low_q   <= pick_low;
      f3_valid_q <= f2_valid_q && !clear_i;
      f3_addr_q  <= f2_addr_q;
      f3_low_q   <= f2_low_q;
      f3_sum_q   <= fold_sum[SplitW-1:0];
      f3_carry_q <= fold_sum[SplitW];
      f3_high_q  <= fold_base[CounterW-1:SplitW];
    end
  end

  // LOW PARTS
  // The low part mux serves F1, except in the cycle after a read starts,
  // which has no fold in F1 and lends the mux to the read.
  low_t low_q[NumParts][NumCounters];

  assign pick_addr = read_r1_q ? read_addr_q : f1_addr_q;
  assign pick_low  = low_q[pick_addr[AddrW-1:3]][pick_addr[2:0]];

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    for (genvar c = 0; c < NumCounters; c++) begin : g_counter
      logic take;

      assign take = f1_valid_q && f1_addr_q == addr_t'(p * 8 + c);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          low_q[p][c]  <= '0;
          zero_q[p][c] <= 1'b1;
        end else if (clear_i) begin
          low_q[p][c]  <= '0;
          zero_q[p][c] <= 1'b1;
        end else begin
          low_q[p][c] <= (take ? '0 : low_q[p][c]) + LowW'(inc_q[p][c]);
          if (f3_valid_q && f3_addr_q == addr_t'(p * 8 + c)) begin
            zero_q[p][c] <= 1'b0;
          end
        end
      end
    end
  end

  // COUNTER STORE
  // A word is valid only once its zero flag is clear. The flags reset and
  // clear every counter at once, and the RAM keeps whatever it held.
  addr_t read_addr;

  assign read_addr = {read_part_i, (32'(read_counter_i) < NumCounters) ? read_counter_i : 3'd0};

  mxl_ram_1r1w #(
      .Depth (Depth),
      .Width (CounterW),
      .CmdReg(1'b1)
  ) u_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (1'b1),
      .rd_addr_i(read_go ? read_addr : addr_t'({service_part_q, service_counter_q})),
      .rd_data_o(ram_rd_data),
      .wr_req_i (f3_valid_q),
      .wr_addr_i(f3_addr_q),
      .wr_data_i({f3_high_q + SplitW'(f3_carry_q), f3_sum_q})
  );

  // READ PATH
  // R0 reads the word and takes the zero flag and any low part that a fold
  // in flight has removed but not yet written. R1 adds the live low part,
  // and R2 adds the total to the word.
  logic                 read_r2_q;
  logic                 read_zero_q;
  low_t                 read_forward_q;
  logic [       LowW:0] read_pending_q;
  logic [ CounterW-1:0] read_base;
  logic [         16:0] value_low;
  logic [CounterW-17:0] value_high;
  logic [ CounterW-1:0] value;

  assign read_busy = read_r1_q || read_r2_q;
  assign read_go   = read_i && !read_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_r1_q      <= 1'b0;
      read_r2_q      <= 1'b0;
      read_addr_q    <= '0;
      read_zero_q    <= 1'b0;
      read_forward_q <= '0;
      read_pending_q <= '0;
    end else begin
      read_r1_q <= read_go;
      read_r2_q <= read_r1_q;
      if (read_go) begin
        read_addr_q <= read_addr;
        read_zero_q <= zero_q[read_part_i][read_addr[2:0]];
        if (f1_valid_q && f1_addr_q == read_addr) begin
          read_forward_q <= pick_low;
        end else if (f2_valid_q && f2_addr_q == read_addr) begin
          read_forward_q <= f2_low_q;
        end else if (f3_valid_q && f3_addr_q == read_addr) begin
          read_forward_q <= f3_low_q;
        end else begin
          read_forward_q <= '0;
        end
      end
      if (read_r1_q) begin
        read_pending_q <= {1'b0, pick_low} + {1'b0, read_forward_q};
      end
    end
  end

  // The upper bits take the carry by a select, so no add is longer than 32 bits
  assign read_base    = read_zero_q ? '0 : ram_rd_data;
  assign value_low    = {1'b0, read_base[15:0]} + 17'(read_pending_q);
  assign value_high   = value_low[16] ? read_base[CounterW-1:16] + 1'b1 : read_base[CounterW-1:16];
  assign value        = {value_high, value_low[15:0]};

  assign read_valid_o = read_r2_q;

  // LO/HI CAPTURE
  logic                  capture_valid_q;
  addr_t                 capture_addr_q;
  logic  [CounterW-33:0] capture_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_addr_q  <= '0;
      capture_hi_q    <= '0;
    end else if (clear_i) begin
      capture_valid_q <= 1'b0;
    end else if (capture_i) begin
      capture_valid_q <= 1'b1;
      capture_addr_q  <= read_addr_q;
      capture_hi_q    <= value[CounterW-1:32];
    end
  end

  assign read_lo_o = value[31:0];
  assign read_hi_o = (capture_valid_q && capture_addr_q == read_addr_q) ? capture_hi_q :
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
      a_low_no_overflow :
      assert property (32'(low_q[p][c]) + 32'(inc_q[p][c]) < 2 ** LowW);
      a_clear_empties :
      assert property (clear_i |=> low_q[p][c] == '0 && zero_q[p][c]);
    end
  end

  a_read_not_busy :
  assert property (read_i |-> !read_busy);
  a_fold_addr_in_range :
  assert property (f1_valid_q |-> 32'(f1_addr_q[2:0]) < NumCounters);
  a_one_fold_per_counter :
  assert property (f1_valid_q |-> !(f2_valid_q && f2_addr_q == f1_addr_q) &&
                   !(f3_valid_q && f3_addr_q == f1_addr_q));
  a_capture_in_range :
  assert property (capture_valid_q |-> 32'(capture_addr_q[2:0]) < NumCounters);
  a_capture_after_read :
  assert property (capture_i |-> read_r2_q);
`endif

endmodule
