// Test double of the top for harness bring-up: each port passes straight through to its memory port.
module mxl_tb_double
  import mxl_pkg::*;
#(
    parameter mxl_cfg_t Cfg = MxlCfg,
    parameter type axi_s_req_t = mxl_pkg::axi_s_req_t,
    parameter type axi_s_rsp_t = mxl_pkg::axi_s_rsp_t,
    parameter type axi_m_req_t = mxl_pkg::axi_m_req_t,
    parameter type axi_m_rsp_t = mxl_pkg::axi_m_rsp_t,
    parameter type apb_req_t = mxl_pkg::apb_req_t,
    parameter type apb_rsp_t = mxl_pkg::apb_rsp_t,
    parameter int unsigned InitCycles = 1024
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  axi_s_req_t                 s_axi_req_i[   Cfg.NumPorts],
    output axi_s_rsp_t                 s_axi_rsp_o[   Cfg.NumPorts],
    output axi_m_req_t                 m_axi_req_o[Cfg.NumMemPorts],
    input  axi_m_rsp_t                 m_axi_rsp_i[Cfg.NumMemPorts],
    input  apb_req_t                   apb_req_i,
    output apb_rsp_t                   apb_rsp_o,
    output logic                       irq_o,
    output logic       [PwrGroups-1:0] pwr_down_o
);

  logic rst_n;
  logic [$clog2(InitCycles+1)-1:0] init_count;
  logic open;
  logic [31:0] scratch;

  // RESET AND INITIALISATION
  mxl_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) init_count <= '0;
    else if (!open) init_count <= init_count + 1'b1;
  end

  assign open = (init_count == InitCycles[$bits(init_count)-1:0]);

  // PASS-THROUGH
  for (genvar p = 0; p < Cfg.NumPorts; p++) begin : g_port
    always_comb begin
      m_axi_req_o[p] = '0;
      m_axi_req_o[p].aw.id = MemIdW'(s_axi_req_i[p].aw.id);
      m_axi_req_o[p].aw.addr = s_axi_req_i[p].aw.addr;
      m_axi_req_o[p].aw.len = s_axi_req_i[p].aw.len;
      m_axi_req_o[p].aw.size = s_axi_req_i[p].aw.size;
      m_axi_req_o[p].aw.burst = s_axi_req_i[p].aw.burst;
      m_axi_req_o[p].aw_valid = open && s_axi_req_i[p].aw_valid;
      m_axi_req_o[p].w = s_axi_req_i[p].w;
      m_axi_req_o[p].w_valid = open && s_axi_req_i[p].w_valid;
      m_axi_req_o[p].b_ready = open && s_axi_req_i[p].b_ready;
      m_axi_req_o[p].ar.id = MemIdW'(s_axi_req_i[p].ar.id);
      m_axi_req_o[p].ar.addr = s_axi_req_i[p].ar.addr;
      m_axi_req_o[p].ar.len = s_axi_req_i[p].ar.len;
      m_axi_req_o[p].ar.size = s_axi_req_i[p].ar.size;
      m_axi_req_o[p].ar.burst = s_axi_req_i[p].ar.burst;
      m_axi_req_o[p].ar_valid = open && s_axi_req_i[p].ar_valid;
      m_axi_req_o[p].r_ready = open && s_axi_req_i[p].r_ready;

      s_axi_rsp_o[p] = '0;
      s_axi_rsp_o[p].aw_ready = open && m_axi_rsp_i[p].aw_ready;
      s_axi_rsp_o[p].w_ready = open && m_axi_rsp_i[p].w_ready;
      s_axi_rsp_o[p].ar_ready = open && m_axi_rsp_i[p].ar_ready;
      s_axi_rsp_o[p].b_valid = open && m_axi_rsp_i[p].b_valid;
      s_axi_rsp_o[p].b.id = m_axi_rsp_i[p].b.id[IdW-1:0];
      s_axi_rsp_o[p].b.resp = m_axi_rsp_i[p].b.resp;
      s_axi_rsp_o[p].r_valid = open && m_axi_rsp_i[p].r_valid;
      s_axi_rsp_o[p].r.id = m_axi_rsp_i[p].r.id[IdW-1:0];
      s_axi_rsp_o[p].r.data = m_axi_rsp_i[p].r.data;
      s_axi_rsp_o[p].r.resp = m_axi_rsp_i[p].r.resp;
      s_axi_rsp_o[p].r.last = m_axi_rsp_i[p].r.last;
    end
  end

  // SCRATCH REGISTER
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) scratch <= '0;
    else if (apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite) begin
      scratch <= apb_req_i.pwdata;
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = rst_n;
    apb_rsp_o.prdata = (apb_req_i.paddr == 12'h01C) ? {31'b0, open} : scratch;
  end

  // An export of its own makes Verilator link its DPI runtime, which the RAM
  // registry needs even though this double has no RAM to register
  function automatic int mxl_tb_double_probe();
    return 0;
  endfunction
  export "DPI-C" function mxl_tb_double_probe;

  assign irq_o = 1'b0;
  assign pwr_down_o = '0;

endmodule
