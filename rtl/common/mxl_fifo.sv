// Small first-in first-out queue in flops.
module mxl_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = unsigned'($clog2(Depth + 1))
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  T                      in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output T                      out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 1;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  typedef logic [PtrWidth-1:0] ptr_t;

  T                      mem_q    [Depth];
  ptr_t                  rd_ptr_q;
  ptr_t                  rd_ptr_d;
  ptr_t                  wr_ptr_q;
  ptr_t                  wr_ptr_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic                  push;
  logic                  pop;

  // STATUS
  assign in_ready_o  = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // POINTERS
  // A flush empties the queue and discards a push or pop of the same cycle.
  always_comb begin
    rd_ptr_d = rd_ptr_q;
    wr_ptr_d = wr_ptr_q;
    count_d  = count_q;

    if (push) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    if (flush_i) begin
      rd_ptr_d = '0;
      wr_ptr_d = '0;
      count_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      wr_ptr_q <= wr_ptr_d;
      count_q  <= count_d;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_no_push_when_full :
  assert property (push |-> count_q < FullCount);
  a_no_pop_when_empty :
  assert property (pop |-> count_q != '0);
  a_pointers_match_count :
  assert property (count_q == '0 || count_q == FullCount || rd_ptr_q != wr_ptr_q);
  a_output_held :
  assert property (out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(out_data_o));

  if (Depth != 2 ** PtrWidth) begin : g_ptr_range
    a_pointers_in_range :
    assert property (rd_ptr_q <= LastPtr && wr_ptr_q <= LastPtr);
  end

  if (Depth + 1 != 2 ** CountWidth) begin : g_count_range
    a_count_in_range :
    assert property (count_q <= FullCount);
  end
`endif

endmodule
