// Cover point of a WRAP burst that returns to the line it started in.
module mxl_cov_wrap #(
    parameter int unsigned LineW = 42
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             grant_i,  // a piece of the burst issues
    input logic             first_i,  // the piece is the burst's first
    input logic             wrap_i,
    input logic [LineW-1:0] line_i
);

  logic [LineW-1:0] first_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_line_q <= '0;
    end else if (grant_i && first_i) begin
      first_line_q <= line_i;
    end
  end

  cp_wrap_two_pieces :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i && !first_i && wrap_i && line_i == first_line_q);

endmodule
