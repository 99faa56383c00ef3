module mxl_netlist_dut (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [447:0] s_axi_req_i,
    output logic [273:0] s_axi_rsp_o,
    output logic [449:0] m_axi_req_o,
    input  logic [275:0] m_axi_rsp_i,
    input  logic [ 53:0] apb_req_i,
    output logic [ 33:0] apb_rsp_o,
    output logic         irq_o,
    output logic [  3:0] pwr_down_o
);

  // The testbench lays out the ports from the specification, so every width
  // is checked against the package.
  if ($bits(
          mxl_pkg::axi_s_req_t
      ) != 448 || $bits(
          mxl_pkg::axi_s_rsp_t
      ) != 274 || $bits(
          mxl_pkg::axi_m_req_t
      ) != 450 || $bits(
          mxl_pkg::axi_m_rsp_t
      ) != 276 || $bits(
          mxl_pkg::apb_req_t
      ) != 54 || $bits(
          mxl_pkg::apb_rsp_t
      ) != 34 || mxl_pkg::PwrGroups != 4) begin : g_layout
    $error("mxl_netlist_dut: port widths differ from the layout build");
  end

  mxl_pkg::axi_s_req_t s_axi_req[1];
  mxl_pkg::axi_s_rsp_t s_axi_rsp[1];
  mxl_pkg::axi_m_req_t m_axi_req[1];
  mxl_pkg::axi_m_rsp_t m_axi_rsp[1];

  assign s_axi_req[0] = s_axi_req_i;
  assign s_axi_rsp_o  = s_axi_rsp[0];
  assign m_axi_req_o  = m_axi_req[0];
  assign m_axi_rsp[0] = m_axi_rsp_i;

  mxl_top u_top (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .s_axi_req_i(s_axi_req),
      .s_axi_rsp_o(s_axi_rsp),
      .m_axi_req_o(m_axi_req),
      .m_axi_rsp_i(m_axi_rsp),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .irq_o      (irq_o),
      .pwr_down_o (pwr_down_o)
  );

endmodule
