// Tag passes of finished MSHRs, queued for S0.
module mxl_mshr_done #(
    parameter int unsigned NumMshrs = 48,
    parameter int unsigned LineW = 34,
    localparam int unsigned IdxW = $clog2(NumMshrs)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // FINISHED ENTRIES
    input  logic             push_i,
    output logic             push_ready_o,
    input  logic [ IdxW-1:0] push_idx_i,
    // LINE OF THE QUEUE HEAD
    output logic [ IdxW-1:0] load_idx_o,
    input  logic [LineW-1:0] load_line_i,
    // OFFER TO S0
    output logic             done_valid_o,
    output logic [ IdxW-1:0] done_idx_o,
    output logic [LineW-1:0] done_line_o,
    input  logic             done_take_i
);

  logic                          fifo_valid;
  logic [              IdxW-1:0] fifo_idx;
  // Queue occupancy is bounded by the MSHR count and not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(NumMshrs+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          load;

  mxl_fifo #(
      .T    (logic [IdxW-1:0]),
      .Depth(NumMshrs)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (push_ready_o),
      .in_data_i  (push_idx_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(load),
      .out_data_o (fifo_idx),
      .count_o    (fifo_count)
  );

  // OFFER REGISTER
  // The head pass and its line are offered from registers. An entry waiting
  // for its pass is never freed, so its line stays put.
  assign load       = fifo_valid && (!done_valid_o || done_take_i);
  assign load_idx_o = fifo_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_idx_o   <= '0;
    end else if (!done_valid_o || done_take_i) begin
      done_valid_o <= fifo_valid;
      done_idx_o   <= fifo_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      done_line_o <= load_line_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_push_room :
  assert property (push_i |-> push_ready_o);
  a_take_offered :
  assert property (done_take_i |-> done_valid_o);
`endif

endmodule
