// Cover points of a level rising and falling.
module mxl_cov_edge (
    input logic clk_i,
    input logic rst_ni,
    input logic level_i
);

  logic level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= 1'b0;
    end else begin
      level_q <= level_i;
    end
  end

  rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) level_i && !level_q);
  fall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !level_i && level_q);

endmodule
