// Single-error correction and double-error detection for the (266,256) SECDED code.
module mxl_secded_dec
  import mxl_secded_pkg::*;
(
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] syndrome_o,
    output logic                  err_corr_o,
    output logic                  err_uncorr_o
);

  logic [CheckWidth-1:0] expected_check;
  logic [CheckWidth-1:0] syndrome;
  logic [ DataWidth-1:0] data_flip;
  logic [CheckWidth-1:0] check_flip;

  // SYNDROME
  mxl_secded_enc u_enc (
      .data_i (data_i),
      .check_o(expected_check)
  );

  assign syndrome = expected_check ^ check_i;

  // ERROR POSITION
  for (genvar i = 0; i < DataWidth; i++) begin : g_data_match
    assign data_flip[i] = (syndrome == DataColumn[i]);
  end

  for (genvar j = 0; j < CheckWidth; j++) begin : g_check_match
    assign check_flip[j] = (syndrome == CheckWidth'(1'b1) << j);
  end

  // CORRECTION
  // An odd syndrome that matches no column comes from three or more errors and
  // is reported as uncorrectable.
  assign data_o       = data_i ^ data_flip;
  assign syndrome_o   = syndrome;
  assign err_corr_o   = (data_flip != '0) || (check_flip != '0);
  assign err_uncorr_o = (syndrome != '0) && !err_corr_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    a_single_match : assert ($onehot0({data_flip, check_flip}));
  end
`endif

endmodule
