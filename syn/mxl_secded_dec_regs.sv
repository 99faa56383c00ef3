// SECDED decoder between two register stages, for timing the decoder alone.
module mxl_secded_dec_regs
  import mxl_secded_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    output logic                  valid_o,
    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] syndrome_o,
    output logic                  err_corr_o,
    output logic                  err_uncorr_o
);

  logic                  valid_q;
  logic [ DataWidth-1:0] data_q;
  logic [CheckWidth-1:0] check_q;
  logic [ DataWidth-1:0] dec_data;
  logic [CheckWidth-1:0] dec_syndrome;
  logic                  dec_corr;
  logic                  dec_uncorr;

  // INPUT STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_q  <= data_i;
      check_q <= check_i;
    end
  end

  // DECODE
  mxl_secded_dec u_dec (
      .data_i      (data_q),
      .check_i     (check_q),
      .data_o      (dec_data),
      .syndrome_o  (dec_syndrome),
      .err_corr_o  (dec_corr),
      .err_uncorr_o(dec_uncorr)
  );

  // OUTPUT STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o      <= 1'b0;
      err_corr_o   <= 1'b0;
      err_uncorr_o <= 1'b0;
    end else begin
      valid_o      <= valid_q;
      err_corr_o   <= valid_q && dec_corr;
      err_uncorr_o <= valid_q && dec_uncorr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      data_o     <= dec_data;
      syndrome_o <= dec_syndrome;
    end
  end

endmodule
