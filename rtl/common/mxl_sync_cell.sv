// Flop chain synchronizer, the cell that a library synchronizer replaces.
module mxl_sync_cell #(
    parameter int unsigned Stages = 2,
    parameter logic ResetValue = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  if (Stages < 2) begin : g_too_short
    $error("mxl_sync_cell needs at least two stages");
  end

  logic [Stages-1:0] chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= {Stages{ResetValue}};
    end else begin
      chain_q <= {chain_q[Stages-2:0], d_i};
    end
  end

  assign q_o = chain_q[Stages-1];

endmodule
