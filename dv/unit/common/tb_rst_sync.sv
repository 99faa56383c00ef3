// Testbench top for the reset synchronizer and a three-stage data synchronizer.
module tb_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    input  logic d_i,
    output logic q_o
);

  mxl_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  mxl_sync_cell #(
      .Stages    (3),
      .ResetValue(1'b1)
  ) u_sync_cell (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (q_o)
  );

endmodule
