// Testbench top with arbiters of several sizes, each in its own byte of the vectors.
module tb_arb #(
    localparam int unsigned NumArbs = 5
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [NumArbs-1:0][7:0] req_i,
    input  logic [NumArbs-1:0][3:0] age_limit_i,
    input  logic [NumArbs-1:0]      ack_i,
    output logic [NumArbs-1:0][7:0] grant_o,
    output logic [NumArbs-1:0][3:0] grant_idx_o,
    output logic [NumArbs-1:0]      grant_valid_o
);

  localparam int unsigned Sizes[NumArbs] = '{1, 3, 4, 8, 5};
  localparam int unsigned AgeWidths[NumArbs] = '{4, 4, 4, 4, 2};

  for (genvar a = 0; a < NumArbs; a++) begin : g_arb
    localparam int unsigned N = Sizes[a];
    localparam int unsigned AgeWidth = AgeWidths[a];
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

    logic [       N-1:0] grant;
    logic [IdxWidth-1:0] grant_idx;

    mxl_rr_arb #(
        .N       (N),
        .AgeWidth(AgeWidth)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (req_i[a][N-1:0]),
        .age_limit_i  (age_limit_i[a][AgeWidth-1:0]),
        .ack_i        (ack_i[a]),
        .grant_o      (grant),
        .grant_idx_o  (grant_idx),
        .grant_valid_o(grant_valid_o[a])
    );

    always_comb begin
      grant_o[a] = '0;
      grant_o[a][N-1:0] = grant;
      grant_idx_o[a] = '0;
      grant_idx_o[a][IdxWidth-1:0] = grant_idx;
    end
  end

endmodule
