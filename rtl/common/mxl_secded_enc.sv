// Check bits of the (266,256) SECDED code.
module mxl_secded_enc
  import mxl_secded_pkg::*;
(
    input  logic [ DataWidth-1:0] data_i,
    output logic [CheckWidth-1:0] check_o
);

  for (genvar j = 0; j < CheckWidth; j++) begin : g_check
    assign check_o[j] = ^(data_i & CheckRow[j]);
  end

endmodule
