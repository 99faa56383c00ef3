// Testbench wrapper that flattens the top's struct ports for the C++ harness.
`ifndef MXL_TB_DUT
`define MXL_TB_DUT mxl_top
`endif

module mxl_tb
  import mxl_pkg::*;
#(
    localparam int unsigned NumPorts = MxlCfg.NumPorts,
    localparam int unsigned NumMemPorts = MxlCfg.NumMemPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // SUBORDINATE PORTS
    input  logic             s_aw_valid[NumPorts],
    output logic             s_aw_ready[NumPorts],
    input  logic [  IdW-1:0] s_aw_id   [NumPorts],
    input  logic [AddrW-1:0] s_aw_addr [NumPorts],
    input  logic [      7:0] s_aw_len  [NumPorts],
    input  logic [      2:0] s_aw_size [NumPorts],
    input  logic [      1:0] s_aw_burst[NumPorts],
    input  logic             s_aw_lock [NumPorts],
    input  logic [      3:0] s_aw_cache[NumPorts],
    input  logic [      2:0] s_aw_prot [NumPorts],
    input  logic [UserW-1:0] s_aw_user [NumPorts],
    input  logic             s_w_valid [NumPorts],
    output logic             s_w_ready [NumPorts],
    input  logic [DataW-1:0] s_w_data  [NumPorts],
    input  logic [StrbW-1:0] s_w_strb  [NumPorts],
    input  logic             s_w_last  [NumPorts],
    output logic             s_b_valid [NumPorts],
    input  logic             s_b_ready [NumPorts],
    output logic [  IdW-1:0] s_b_id    [NumPorts],
    output logic [      1:0] s_b_resp  [NumPorts],
    input  logic             s_ar_valid[NumPorts],
    output logic             s_ar_ready[NumPorts],
    input  logic [  IdW-1:0] s_ar_id   [NumPorts],
    input  logic [AddrW-1:0] s_ar_addr [NumPorts],
    input  logic [      7:0] s_ar_len  [NumPorts],
    input  logic [      2:0] s_ar_size [NumPorts],
    input  logic [      1:0] s_ar_burst[NumPorts],
    input  logic             s_ar_lock [NumPorts],
    input  logic [      3:0] s_ar_cache[NumPorts],
    input  logic [      2:0] s_ar_prot [NumPorts],
    input  logic [UserW-1:0] s_ar_user [NumPorts],
    output logic             s_r_valid [NumPorts],
    input  logic             s_r_ready [NumPorts],
    output logic [  IdW-1:0] s_r_id    [NumPorts],
    output logic [DataW-1:0] s_r_data  [NumPorts],
    output logic [      1:0] s_r_resp  [NumPorts],
    output logic             s_r_last  [NumPorts],

    // MANAGER PORTS
    output logic              m_aw_valid[NumMemPorts],
    input  logic              m_aw_ready[NumMemPorts],
    output logic [MemIdW-1:0] m_aw_id   [NumMemPorts],
    output logic [ AddrW-1:0] m_aw_addr [NumMemPorts],
    output logic [       7:0] m_aw_len  [NumMemPorts],
    output logic [       2:0] m_aw_size [NumMemPorts],
    output logic [       1:0] m_aw_burst[NumMemPorts],
    output logic              m_aw_lock [NumMemPorts],
    output logic [       3:0] m_aw_cache[NumMemPorts],
    output logic [      14:0] m_aw_misc [NumMemPorts],  // prot, qos, region, user
    output logic              m_w_valid [NumMemPorts],
    input  logic              m_w_ready [NumMemPorts],
    output logic [ DataW-1:0] m_w_data  [NumMemPorts],
    output logic [ StrbW-1:0] m_w_strb  [NumMemPorts],
    output logic              m_w_last  [NumMemPorts],
    input  logic              m_b_valid [NumMemPorts],
    output logic              m_b_ready [NumMemPorts],
    input  logic [MemIdW-1:0] m_b_id    [NumMemPorts],
    input  logic [       1:0] m_b_resp  [NumMemPorts],
    output logic              m_ar_valid[NumMemPorts],
    input  logic              m_ar_ready[NumMemPorts],
    output logic [MemIdW-1:0] m_ar_id   [NumMemPorts],
    output logic [ AddrW-1:0] m_ar_addr [NumMemPorts],
    output logic [       7:0] m_ar_len  [NumMemPorts],
    output logic [       2:0] m_ar_size [NumMemPorts],
    output logic [       1:0] m_ar_burst[NumMemPorts],
    output logic              m_ar_lock [NumMemPorts],
    output logic [       3:0] m_ar_cache[NumMemPorts],
    output logic [      14:0] m_ar_misc [NumMemPorts],
    input  logic              m_r_valid [NumMemPorts],
    output logic              m_r_ready [NumMemPorts],
    input  logic [MemIdW-1:0] m_r_id    [NumMemPorts],
    input  logic [ DataW-1:0] m_r_data  [NumMemPorts],
    input  logic [       1:0] m_r_resp  [NumMemPorts],
    input  logic              m_r_last  [NumMemPorts],

    // APB AND SIDEBAND
    input  logic [ ApbAddrW-1:0] apb_paddr,
    input  logic                 apb_psel,
    input  logic                 apb_penable,
    input  logic                 apb_pwrite,
    input  logic [ ApbDataW-1:0] apb_pwdata,
    input  logic [          3:0] apb_pstrb,
    output logic                 apb_pready,
    output logic [ ApbDataW-1:0] apb_prdata,
    output logic                 apb_pslverr,
    output logic                 irq_o,
    output logic [PwrGroups-1:0] pwr_down_o
);

  axi_s_req_t s_req[NumPorts];
  axi_s_rsp_t s_rsp[NumPorts];
  axi_m_req_t m_req[NumMemPorts];
  axi_m_rsp_t m_rsp[NumMemPorts];
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  // SUBORDINATE SIDE
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    always_comb begin
      s_req[p] = '0;
      s_req[p].aw_valid = s_aw_valid[p];
      s_req[p].aw.id = s_aw_id[p];
      s_req[p].aw.addr = s_aw_addr[p];
      s_req[p].aw.len = s_aw_len[p];
      s_req[p].aw.size = s_aw_size[p];
      s_req[p].aw.burst = axi_burst_e'(s_aw_burst[p]);
      s_req[p].aw.lock = s_aw_lock[p];
      s_req[p].aw.cache = s_aw_cache[p];
      s_req[p].aw.prot = s_aw_prot[p];
      s_req[p].aw.user = s_aw_user[p];
      s_req[p].w_valid = s_w_valid[p];
      s_req[p].w.data = s_w_data[p];
      s_req[p].w.strb = s_w_strb[p];
      s_req[p].w.last = s_w_last[p];
      s_req[p].b_ready = s_b_ready[p];
      s_req[p].ar_valid = s_ar_valid[p];
      s_req[p].ar.id = s_ar_id[p];
      s_req[p].ar.addr = s_ar_addr[p];
      s_req[p].ar.len = s_ar_len[p];
      s_req[p].ar.size = s_ar_size[p];
      s_req[p].ar.burst = axi_burst_e'(s_ar_burst[p]);
      s_req[p].ar.lock = s_ar_lock[p];
      s_req[p].ar.cache = s_ar_cache[p];
      s_req[p].ar.prot = s_ar_prot[p];
      s_req[p].ar.user = s_ar_user[p];
      s_req[p].r_ready = s_r_ready[p];
    end

    assign s_aw_ready[p] = s_rsp[p].aw_ready;
    assign s_w_ready[p]  = s_rsp[p].w_ready;
    assign s_b_valid[p]  = s_rsp[p].b_valid;
    assign s_b_id[p]     = s_rsp[p].b.id;
    assign s_b_resp[p]   = s_rsp[p].b.resp;
    assign s_ar_ready[p] = s_rsp[p].ar_ready;
    assign s_r_valid[p]  = s_rsp[p].r_valid;
    assign s_r_id[p]     = s_rsp[p].r.id;
    assign s_r_data[p]   = s_rsp[p].r.data;
    assign s_r_resp[p]   = s_rsp[p].r.resp;
    assign s_r_last[p]   = s_rsp[p].r.last;
  end

  // MANAGER SIDE
  for (genvar m = 0; m < NumMemPorts; m++) begin : g_mem
    assign m_aw_valid[m] = m_req[m].aw_valid;
    assign m_aw_id[m] = m_req[m].aw.id;
    assign m_aw_addr[m] = m_req[m].aw.addr;
    assign m_aw_len[m] = m_req[m].aw.len;
    assign m_aw_size[m] = m_req[m].aw.size;
    assign m_aw_burst[m] = m_req[m].aw.burst;
    assign m_aw_lock[m] = m_req[m].aw.lock;
    assign m_aw_cache[m] = m_req[m].aw.cache;
    assign m_aw_misc[m] = 15'({
      m_req[m].aw.prot, m_req[m].aw.qos, m_req[m].aw.region, m_req[m].aw.user
    });
    assign m_w_valid[m] = m_req[m].w_valid;
    assign m_w_data[m] = m_req[m].w.data;
    assign m_w_strb[m] = m_req[m].w.strb;
    assign m_w_last[m] = m_req[m].w.last;
    assign m_b_ready[m] = m_req[m].b_ready;
    assign m_ar_valid[m] = m_req[m].ar_valid;
    assign m_ar_id[m] = m_req[m].ar.id;
    assign m_ar_addr[m] = m_req[m].ar.addr;
    assign m_ar_len[m] = m_req[m].ar.len;
    assign m_ar_size[m] = m_req[m].ar.size;
    assign m_ar_burst[m] = m_req[m].ar.burst;
    assign m_ar_lock[m] = m_req[m].ar.lock;
    assign m_ar_cache[m] = m_req[m].ar.cache;
    assign m_ar_misc[m] = 15'({
      m_req[m].ar.prot, m_req[m].ar.qos, m_req[m].ar.region, m_req[m].ar.user
    });
    assign m_r_ready[m] = m_req[m].r_ready;

    always_comb begin
      m_rsp[m] = '0;
      m_rsp[m].aw_ready = m_aw_ready[m];
      m_rsp[m].w_ready = m_w_ready[m];
      m_rsp[m].ar_ready = m_ar_ready[m];
      m_rsp[m].b_valid = m_b_valid[m];
      m_rsp[m].b.id = m_b_id[m];
      m_rsp[m].b.resp = axi_resp_e'(m_b_resp[m]);
      m_rsp[m].r_valid = m_r_valid[m];
      m_rsp[m].r.id = m_r_id[m];
      m_rsp[m].r.data = m_r_data[m];
      m_rsp[m].r.resp = axi_resp_e'(m_r_resp[m]);
      m_rsp[m].r.last = m_r_last[m];
    end
  end

  // APB
  always_comb begin
    apb_req = '0;
    apb_req.paddr = apb_paddr;
    apb_req.psel = apb_psel;
    apb_req.penable = apb_penable;
    apb_req.pwrite = apb_pwrite;
    apb_req.pwdata = apb_pwdata;
    apb_req.pstrb = apb_pstrb;
  end

  assign apb_pready  = apb_rsp.pready;
  assign apb_prdata  = apb_rsp.prdata;
  assign apb_pslverr = apb_rsp.pslverr;

  // DESIGN UNDER TEST
  `MXL_TB_DUT u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .s_axi_req_i(s_req),
      .s_axi_rsp_o(s_rsp),
      .m_axi_req_o(m_req),
      .m_axi_rsp_i(m_rsp),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .irq_o      (irq_o),
      .pwr_down_o (pwr_down_o)
  );

endmodule
