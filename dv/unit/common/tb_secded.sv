// Testbench top with the SECDED encoder and decoder side by side.
module tb_secded
  import mxl_secded_pkg::*;
(
    input  logic [ DataWidth-1:0] enc_data_i,
    output logic [CheckWidth-1:0] enc_check_o,
    input  logic [ DataWidth-1:0] dec_data_i,
    input  logic [CheckWidth-1:0] dec_check_i,
    output logic [ DataWidth-1:0] dec_data_o,
    output logic [CheckWidth-1:0] syndrome_o,
    output logic                  err_corr_o,
    output logic                  err_uncorr_o
);

  mxl_secded_enc u_enc (
      .data_i (enc_data_i),
      .check_o(enc_check_o)
  );

  mxl_secded_dec u_dec (
      .data_i      (dec_data_i),
      .check_i     (dec_check_i),
      .data_o      (dec_data_o),
      .syndrome_o  (syndrome_o),
      .err_corr_o  (err_corr_o),
      .err_uncorr_o(err_uncorr_o)
  );

endmodule
