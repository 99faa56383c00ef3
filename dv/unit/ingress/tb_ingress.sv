// Flat-port shell around one ingress port for the C++ testbench.
module tb_ingress
  import mxl_pkg::*;
#(
    localparam int unsigned PortIdx   = 2,
    localparam int unsigned NumSlices = MxlCfg.NumSlices
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 enable_i,
    input  logic                 hash_plain_i,
    input  logic                 pf_enable_i,
    input  logic                 aw_valid_i,
    input  logic [      IdW-1:0] aw_id_i,
    input  logic [    AddrW-1:0] aw_addr_i,
    input  logic [          7:0] aw_len_i,
    input  logic [          2:0] aw_size_i,
    input  logic [          1:0] aw_burst_i,
    input  logic                 aw_lock_i,
    input  logic [          3:0] aw_cache_i,
    input  logic [    UserW-1:0] aw_user_i,
    output logic                 aw_ready_o,
    input  logic                 w_valid_i,
    input  logic [    DataW-1:0] w_data_i,
    input  logic [    StrbW-1:0] w_strb_i,
    input  logic                 w_last_i,
    output logic                 w_ready_o,
    output logic                 b_valid_o,
    output logic [      IdW-1:0] b_id_o,
    output logic [          1:0] b_resp_o,
    input  logic                 b_ready_i,
    input  logic                 ar_valid_i,
    input  logic [      IdW-1:0] ar_id_i,
    input  logic [    AddrW-1:0] ar_addr_i,
    input  logic [          7:0] ar_len_i,
    input  logic [          2:0] ar_size_i,
    input  logic [          1:0] ar_burst_i,
    input  logic                 ar_lock_i,
    input  logic [          3:0] ar_cache_i,
    input  logic [    UserW-1:0] ar_user_i,
    output logic                 ar_ready_o,
    output logic                 r_valid_o,
    output logic [      IdW-1:0] r_id_o,
    output logic [    DataW-1:0] r_data_o,
    output logic [          1:0] r_resp_o,
    output logic                 r_last_o,
    input  logic                 r_ready_i,
    output logic                 req_valid_o,
    output logic [   SliceW-1:0] req_slice_o,
    output logic [          1:0] req_op_o,
    output logic [    LineW-1:0] req_line_o,
    output logic [    PortW-1:0] req_port_o,
    output logic [  RspTagW-1:0] req_tag_o,
    output logic                 req_crit_o,
    output logic [         63:0] req_mask_o,
    output logic [    PartW-1:0] req_part_o,
    output logic                 req_alloc_o,
    output logic                 req_excl_o,
    output logic [      IdW-1:0] req_axi_id_o,
    input  logic [NumSlices-1:0] req_credit_i,
    output logic                 wdata_valid_o,
    output logic [   SliceW-1:0] wdata_slice_o,
    output logic [    PortW-1:0] wdata_port_o,
    output logic                 wdata_half_o,
    output logic                 wdata_last_o,
    output logic [    StrbW-1:0] wdata_strb_o,
    output logic [    DataW-1:0] wdata_data_o,
    input  logic [NumSlices-1:0] wdata_credit_i,
    input  logic                 rsp_valid_i,
    input  logic                 rsp_write_i,
    input  logic [  RspTagW-1:0] rsp_tag_i,
    input  logic                 rsp_half_i,
    input  logic                 rsp_last_i,
    input  logic [          1:0] rsp_resp_i,
    input  logic [    DataW-1:0] rsp_data_i,
    input  logic                 pf_valid_i,
    input  logic [    LineW-1:0] pf_line_i,
    input  logic [    PartW-1:0] pf_part_i,
    output logic                 pf_ready_o,
    output logic                 pf_sent_o,
    output logic                 pf_train_valid_o,
    output logic [    LineW-1:0] pf_train_line_o,
    output logic [    PartW-1:0] pf_train_part_o,
    output logic [      IdW-1:0] pf_train_id_o
);

  cfg_bcast_t  cfg;
  axi_s_req_t  axi_req;
  axi_s_rsp_t  axi_rsp;
  xbar_req_t   xbar_req;
  pf_req_t     pf;
  pf_train_t   pf_train;
  xbar_wdata_t xbar_wdata;
  rsp_t        rsp;

  always_comb begin
    cfg              = '0;
    cfg.hash_plain   = hash_plain_i;
    cfg.pf_enable    = pf_enable_i;

    axi_req          = '0;
    axi_req.aw_valid = aw_valid_i;
    axi_req.aw.id    = aw_id_i;
    axi_req.aw.addr  = aw_addr_i;
    axi_req.aw.len   = aw_len_i;
    axi_req.aw.size  = aw_size_i;
    axi_req.aw.burst = axi_burst_e'(aw_burst_i);
    axi_req.aw.lock  = aw_lock_i;
    axi_req.aw.cache = aw_cache_i;
    axi_req.aw.user  = aw_user_i;
    axi_req.w_valid  = w_valid_i;
    axi_req.w.data   = w_data_i;
    axi_req.w.strb   = w_strb_i;
    axi_req.w.last   = w_last_i;
    axi_req.b_ready  = b_ready_i;
    axi_req.ar_valid = ar_valid_i;
    axi_req.ar.id    = ar_id_i;
    axi_req.ar.addr  = ar_addr_i;
    axi_req.ar.len   = ar_len_i;
    axi_req.ar.size  = ar_size_i;
    axi_req.ar.burst = axi_burst_e'(ar_burst_i);
    axi_req.ar.lock  = ar_lock_i;
    axi_req.ar.cache = ar_cache_i;
    axi_req.ar.user  = ar_user_i;
    axi_req.r_ready  = r_ready_i;

    rsp.kind         = rsp_write_i ? RspWrite : RspRead;
    rsp.rsp_tag      = rsp_tag_i;
    rsp.half         = rsp_half_i;
    rsp.last         = rsp_last_i;
    rsp.resp         = axi_resp_e'(rsp_resp_i);
    rsp.data         = rsp_data_i;
  end

  mxl_ingress #(
      .PortIdx(PortIdx)
  ) u_ingress (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .cfg_i              (cfg),
      .axi_req_i          (axi_req),
      .axi_rsp_o          (axi_rsp),
      .xbar_req_valid_o   (req_valid_o),
      .xbar_req_o         (xbar_req),
      .xbar_req_credit_i  (req_credit_i),
      .xbar_wdata_valid_o (wdata_valid_o),
      .xbar_wdata_o       (xbar_wdata),
      .xbar_wdata_credit_i(wdata_credit_i),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_i              (rsp),
      .pf_train_valid_o   (pf_train_valid_o),
      .pf_train_o         (pf_train),
      .pf_valid_i         (pf_valid_i),
      .pf_i               (pf),
      .pf_ready_o         (pf_ready_o),
      .pf_sent_o          (pf_sent_o)
  );

  assign pf.line         = pf_line_i;
  assign pf.part         = pf_part_i;
  assign pf_train_line_o = pf_train.line;
  assign pf_train_part_o = pf_train.part;
  assign pf_train_id_o   = pf_train.axi_id;

  assign aw_ready_o      = axi_rsp.aw_ready;
  assign w_ready_o       = axi_rsp.w_ready;
  assign b_valid_o       = axi_rsp.b_valid;
  assign b_id_o          = axi_rsp.b.id;
  assign b_resp_o        = axi_rsp.b.resp;
  assign ar_ready_o      = axi_rsp.ar_ready;
  assign r_valid_o       = axi_rsp.r_valid;
  assign r_id_o          = axi_rsp.r.id;
  assign r_data_o        = axi_rsp.r.data;
  assign r_resp_o        = axi_rsp.r.resp;
  assign r_last_o        = axi_rsp.r.last;

  assign req_slice_o     = xbar_req.slice;
  assign req_op_o        = xbar_req.req.op;
  assign req_line_o      = xbar_req.req.line;
  assign req_port_o      = xbar_req.req.port;
  assign req_tag_o       = xbar_req.req.rsp_tag;
  assign req_crit_o      = xbar_req.req.crit_half;
  assign req_mask_o      = xbar_req.req.mask;
  assign req_part_o      = xbar_req.req.part;
  assign req_alloc_o     = xbar_req.req.alloc;
  assign req_excl_o      = xbar_req.req.excl;
  assign req_axi_id_o    = xbar_req.req.axi_id;

  assign wdata_slice_o   = xbar_wdata.slice;
  assign wdata_port_o    = xbar_wdata.wdata.port;
  assign wdata_half_o    = xbar_wdata.wdata.half;
  assign wdata_last_o    = xbar_wdata.wdata.last;
  assign wdata_strb_o    = xbar_wdata.wdata.strb;
  assign wdata_data_o    = xbar_wdata.wdata.data;

endmodule
