// Cover point of one harness event.
module mxl_cov_event (
    input logic clk_i,
    input logic rst_ni,
    input logic event_i
);

  hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) event_i);

endmodule
