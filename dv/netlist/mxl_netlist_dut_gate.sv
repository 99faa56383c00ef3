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

  // The synthesized top keeps the port names, with each port flattened to
  // one vector in the bit order of the specification.
  mxl_top u_top (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .s_axi_req_i(s_axi_req_i),
      .s_axi_rsp_o(s_axi_rsp_o),
      .m_axi_req_o(m_axi_req_o),
      .m_axi_rsp_i(m_axi_rsp_i),
      .apb_req_i  (apb_req_i),
      .apb_rsp_o  (apb_rsp_o),
      .irq_o      (irq_o),
      .pwr_down_o (pwr_down_o)
  );

endmodule
