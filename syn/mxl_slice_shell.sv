// Synthesis stand-in for a slice in the block run, around the slice's timing model.
module mxl_slice #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned SliceIdx = 0,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type wdata_t = mxl_pkg::wdata_t,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type xbar_rsp_t = mxl_pkg::xbar_rsp_t,
    parameter type mem_req_t = mxl_pkg::mem_req_t,
    parameter type mem_wbeat_t = mxl_pkg::mem_wbeat_t,
    parameter type mem_rsp_t = mxl_pkg::mem_rsp_t,
    parameter type excl_verdict_t = mxl_pkg::excl_verdict_t,
    parameter type maint_cmd_t = mxl_pkg::maint_cmd_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cfg_bcast_t                       cfg_i,
    output logic                             init_done_o,
    // REQUESTS AND WRITE DATA
    input  logic                             req_valid_i,
    input  line_req_t                        req_i,
    output logic                             req_ready_o,
    input  logic                             wdata_valid_i,
    input  wdata_t                           wdata_i,
    output logic                             wdata_ready_o,
    // RESPONSES
    output logic                             rsp_valid_o,
    output xbar_rsp_t                        rsp_o,
    input  logic          [Cfg.NumPorts-1:0] rsp_credit_i,
    // EXCLUSIVE VERDICTS
    input  logic                             excl_verdict_valid_i,
    input  excl_verdict_t                    excl_verdict_i,
    // MEMORY
    output logic                             mem_req_valid_o,
    output mem_req_t                         mem_req_o,
    input  logic                             mem_req_ready_i,
    input  logic                             mem_wpull_i,
    output logic                             mem_wbeat_valid_o,
    output mem_wbeat_t                       mem_wbeat_o,
    input  logic                             mem_wbeat_ready_i,
    input  logic                             mem_rsp_valid_i,
    input  mem_rsp_t                         mem_rsp_i,
    // MAINTENANCE
    input  logic                             maint_valid_i,
    input  maint_cmd_t                       maint_i,
    output logic                             maint_ready_o,
    output logic                             maint_done_o,
    output logic                             maint_wb_err_o,
    output logic                             maint_drain_o,
    // EVENTS AND ERRORS
    output event_t                           event_o,
    output logic                             err_valid_o,
    output err_t                             err_o
);


  // The model is a Liberty cell read by the flow, so its ports are the slice's
  // own ports as flat vectors and its instance takes no type parameters.
  mxl_slice_model u_model (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .init_done_o         (init_done_o),
      .req_valid_i         (req_valid_i),
      .req_i               (req_i),
      .req_ready_o         (req_ready_o),
      .wdata_valid_i       (wdata_valid_i),
      .wdata_i             (wdata_i),
      .wdata_ready_o       (wdata_ready_o),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_o               (rsp_o),
      .rsp_credit_i        (rsp_credit_i),
      .excl_verdict_valid_i(excl_verdict_valid_i),
      .excl_verdict_i      (excl_verdict_i),
      .mem_req_valid_o     (mem_req_valid_o),
      .mem_req_o           (mem_req_o),
      .mem_req_ready_i     (mem_req_ready_i),
      .mem_wpull_i         (mem_wpull_i),
      .mem_wbeat_valid_o   (mem_wbeat_valid_o),
      .mem_wbeat_o         (mem_wbeat_o),
      .mem_wbeat_ready_i   (mem_wbeat_ready_i),
      .mem_rsp_valid_i     (mem_rsp_valid_i),
      .mem_rsp_i           (mem_rsp_i),
      .maint_valid_i       (maint_valid_i),
      .maint_i             (maint_i),
      .maint_ready_o       (maint_ready_o),
      .maint_done_o        (maint_done_o),
      .maint_wb_err_o      (maint_wb_err_o),
      .maint_drain_o       (maint_drain_o),
      .event_o             (event_o),
      .err_valid_o         (err_valid_o),
      .err_o               (err_o)
  );

endmodule
