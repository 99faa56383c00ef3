// Testbench top for the memory port, with the AXI4 and slice channels split into fields.
module tb_mem_port
  import mxl_pkg::*;
#(
    localparam int unsigned Slices = MxlCfg.NumSlices / MxlCfg.NumMemPorts
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        drain_i,
    input logic [ 7:0] wr_high_i,
    input logic [ 7:0] wr_low_i,
    input logic [11:0] wr_age_i,

    // BUILD CONSTANTS
    output logic [15:0] slices_o,
    output logic [15:0] num_mshrs_o,
    output logic [15:0] num_wpt_o,
    output logic [15:0] wr_depth_o,
    output logic [15:0] idx_width_o,

    // SLICES
    input  logic [Slices-1:0]              rd_req_valid_i,
    input  logic [Slices-1:0][  LineW-1:0] rd_req_line_i,
    input  logic [Slices-1:0]              rd_req_crit_i,
    input  logic [Slices-1:0][MemIdxW-1:0] rd_req_idx_i,
    output logic [Slices-1:0]              rd_req_ready_o,
    input  logic [Slices-1:0]              wr_req_valid_i,
    input  logic [Slices-1:0][  LineW-1:0] wr_req_line_i,
    input  logic [Slices-1:0]              wr_req_src_i,
    input  logic [Slices-1:0][MemIdxW-1:0] wr_req_idx_i,
    output logic [Slices-1:0]              wr_req_ready_o,
    output logic [Slices-1:0]              wpull_o,
    input  logic [Slices-1:0]              wbeat_valid_i,
    input  logic [Slices-1:0][  DataW-1:0] wbeat_data_i,
    input  logic [Slices-1:0][  StrbW-1:0] wbeat_strb_i,
    input  logic [Slices-1:0]              wbeat_last_i,
    output logic [Slices-1:0]              wbeat_ready_o,
    output logic [Slices-1:0]              rsp_valid_o,
    output logic [Slices-1:0]              rsp_write_o,
    output logic [Slices-1:0]              rsp_src_o,
    output logic [Slices-1:0][MemIdxW-1:0] rsp_idx_o,
    output logic [Slices-1:0][        1:0] rsp_resp_o,
    output logic [Slices-1:0]              rsp_last_o,
    output logic [Slices-1:0][  DataW-1:0] rsp_data_o,

    // AXI4 MANAGER
    output logic              ar_valid_o,
    input  logic              ar_ready_i,
    output logic [MemIdW-1:0] ar_id_o,
    output logic [ AddrW-1:0] ar_addr_o,
    output logic [       7:0] ar_len_o,
    output logic [       2:0] ar_size_o,
    output logic [       1:0] ar_burst_o,
    output logic [       3:0] ar_cache_o,
    output logic              ar_other_o,
    output logic              aw_valid_o,
    input  logic              aw_ready_i,
    output logic [MemIdW-1:0] aw_id_o,
    output logic [ AddrW-1:0] aw_addr_o,
    output logic [       7:0] aw_len_o,
    output logic [       2:0] aw_size_o,
    output logic [       1:0] aw_burst_o,
    output logic [       3:0] aw_cache_o,
    output logic              aw_other_o,
    output logic              w_valid_o,
    input  logic              w_ready_i,
    output logic [ DataW-1:0] w_data_o,
    output logic [ StrbW-1:0] w_strb_o,
    output logic              w_last_o,
    input  logic              r_valid_i,
    output logic              r_ready_o,
    input  logic [MemIdW-1:0] r_id_i,
    input  logic [ DataW-1:0] r_data_i,
    input  logic [       1:0] r_resp_i,
    input  logic              r_last_i,
    input  logic              b_valid_i,
    output logic              b_ready_o,
    input  logic [MemIdW-1:0] b_id_i,
    input  logic [       1:0] b_resp_i
);

  assign slices_o    = 16'(Slices);
  assign num_mshrs_o = 16'(MxlCfg.NumMshrs);
  assign num_wpt_o   = 16'(MxlCfg.NumWpt);
  assign wr_depth_o  = 16'(MxlCfg.MemWrDepth);
  assign idx_width_o = 16'(MemIdxW);

  cfg_bcast_t cfg;
  mem_req_t   rd_req  [Slices];
  mem_req_t   wr_req  [Slices];
  mem_wbeat_t wbeat   [Slices];
  mem_rsp_t   rsp     [Slices];
  axi_m_req_t axi_req;
  axi_m_rsp_t axi_rsp;

  always_comb begin
    cfg         = '0;
    cfg.wr_high = wr_high_i;
    cfg.wr_low  = wr_low_i;
    cfg.wr_age  = wr_age_i;
  end

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    assign rd_req[s].write     = 1'b0;
    assign rd_req[s].line      = rd_req_line_i[s];
    assign rd_req[s].crit_half = rd_req_crit_i[s];
    assign rd_req[s].src       = MemSrcMshr;
    assign rd_req[s].idx       = rd_req_idx_i[s];
    assign wr_req[s].write     = 1'b1;
    assign wr_req[s].line      = wr_req_line_i[s];
    assign wr_req[s].crit_half = 1'b0;
    assign wr_req[s].src       = mem_src_e'(wr_req_src_i[s]);
    assign wr_req[s].idx       = wr_req_idx_i[s];
    assign wbeat[s].data       = wbeat_data_i[s];
    assign wbeat[s].strb       = wbeat_strb_i[s];
    assign wbeat[s].last       = wbeat_last_i[s];
    assign rsp_write_o[s]      = rsp[s].write;
    assign rsp_src_o[s]        = rsp[s].src;
    assign rsp_idx_o[s]        = rsp[s].idx;
    assign rsp_resp_o[s]       = rsp[s].resp;
    assign rsp_last_o[s]       = rsp[s].last;
    assign rsp_data_o[s]       = rsp[s].data;
  end

  assign ar_valid_o = axi_req.ar_valid;
  assign ar_id_o = axi_req.ar.id;
  assign ar_addr_o = axi_req.ar.addr;
  assign ar_len_o = axi_req.ar.len;
  assign ar_size_o = axi_req.ar.size;
  assign ar_burst_o = axi_req.ar.burst;
  assign ar_cache_o = axi_req.ar.cache;
  assign ar_other_o = |{axi_req.ar.lock, axi_req.ar.prot, axi_req.ar.qos, axi_req.ar.region,
                        axi_req.ar.user};
  assign aw_cache_o = axi_req.aw.cache;
  assign aw_other_o = |{axi_req.aw.lock, axi_req.aw.prot, axi_req.aw.qos, axi_req.aw.region,
                        axi_req.aw.user};
  assign aw_valid_o = axi_req.aw_valid;
  assign aw_id_o = axi_req.aw.id;
  assign aw_addr_o = axi_req.aw.addr;
  assign aw_len_o = axi_req.aw.len;
  assign aw_size_o = axi_req.aw.size;
  assign aw_burst_o = axi_req.aw.burst;
  assign w_valid_o = axi_req.w_valid;
  assign w_data_o = axi_req.w.data;
  assign w_strb_o = axi_req.w.strb;
  assign w_last_o = axi_req.w.last;
  assign r_ready_o = axi_req.r_ready;
  assign b_ready_o = axi_req.b_ready;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready  = w_ready_i;
    axi_rsp.r_valid  = r_valid_i;
    axi_rsp.r.id     = r_id_i;
    axi_rsp.r.data   = r_data_i;
    axi_rsp.r.resp   = axi_resp_e'(r_resp_i);
    axi_rsp.r.last   = r_last_i;
    axi_rsp.b_valid  = b_valid_i;
    axi_rsp.b.id     = b_id_i;
    axi_rsp.b.resp   = axi_resp_e'(b_resp_i);
  end

  mxl_mem_port #(
      .PortIdx(0)
  ) u_mem_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .drain_i             (drain_i),
      .slice_rd_req_valid_i(rd_req_valid_i),
      .slice_rd_req_i      (rd_req),
      .slice_rd_req_ready_o(rd_req_ready_o),
      .slice_wr_req_valid_i(wr_req_valid_i),
      .slice_wr_req_i      (wr_req),
      .slice_wr_req_ready_o(wr_req_ready_o),
      .slice_wpull_o       (wpull_o),
      .slice_wbeat_valid_i (wbeat_valid_i),
      .slice_wbeat_i       (wbeat),
      .slice_wbeat_ready_o (wbeat_ready_o),
      .slice_rsp_valid_o   (rsp_valid_o),
      .slice_rsp_o         (rsp),
      .axi_req_o           (axi_req),
      .axi_rsp_i           (axi_rsp)
  );

endmodule
