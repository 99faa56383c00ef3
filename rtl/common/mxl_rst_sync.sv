// Reset synchronizer, asserted asynchronously and released on the clock.
module mxl_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  mxl_sync_cell #(
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (1'b1),
      .q_o   (rst_no)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_asserted_with_input :
  assert property (!rst_ni |-> !rst_no);
  a_not_released_at_first_edge :
  assert property ($rose(rst_ni) |-> !rst_no ##1 !rst_no);
  a_released_at_second_edge :
  assert property (rst_ni && $past(rst_ni) && $past(rst_ni, 2) |-> rst_no);
`endif

endmodule
