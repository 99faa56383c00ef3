// Testbench top for the crossbar, with every payload flattened to raw bits.
module tb_xbar
  import mxl_pkg::*;
#(
    localparam int unsigned NumPorts = MxlCfg.NumPorts,
    localparam int unsigned NumSlices = MxlCfg.NumSlices,
    localparam int unsigned ReqW = $bits(line_req_t),
    localparam int unsigned WdataW = $bits(wdata_t),
    localparam int unsigned RspW = $bits(rsp_t)
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] age_limit_i,

    // BUILD CONSTANTS
    output logic [15:0] num_ports_o,
    output logic [15:0] num_slices_o,
    output logic [15:0] req_width_o,
    output logic [15:0] wdata_width_o,
    output logic [15:0] rsp_width_o,
    output logic [15:0] req_depth_o,
    output logic [15:0] wdata_depth_o,
    output logic [15:0] rsp_depth_o,

    // INGRESS SIDE
    input  logic [NumPorts-1:0]                req_valid_i,
    input  logic [NumPorts-1:0][   SliceW-1:0] req_slice_i,
    input  logic [NumPorts-1:0][     ReqW-1:0] req_raw_i,
    output logic [NumPorts-1:0][NumSlices-1:0] req_credit_o,
    input  logic [NumPorts-1:0]                wdata_valid_i,
    input  logic [NumPorts-1:0][   SliceW-1:0] wdata_slice_i,
    input  logic [NumPorts-1:0][   WdataW-1:0] wdata_raw_i,
    output logic [NumPorts-1:0][NumSlices-1:0] wdata_credit_o,
    output logic [NumPorts-1:0]                rsp_valid_o,
    output logic [NumPorts-1:0][     RspW-1:0] rsp_raw_o,

    // SLICE SIDE
    output logic [NumSlices-1:0]               slice_req_valid_o,
    output logic [NumSlices-1:0][    ReqW-1:0] slice_req_raw_o,
    input  logic [NumSlices-1:0]               slice_req_ready_i,
    output logic [NumSlices-1:0]               slice_wdata_valid_o,
    output logic [NumSlices-1:0][  WdataW-1:0] slice_wdata_raw_o,
    input  logic [NumSlices-1:0]               slice_wdata_ready_i,
    input  logic [NumSlices-1:0]               slice_rsp_valid_i,
    input  logic [NumSlices-1:0][   PortW-1:0] slice_rsp_port_i,
    input  logic [NumSlices-1:0][    RspW-1:0] slice_rsp_raw_i,
    output logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_credit_o,

    // Fields of each slice-bound request, decoded for the tap check
    output logic [NumSlices-1:0][      1:0] slice_req_op_o,
    output logic [NumSlices-1:0]            slice_req_excl_o,
    output logic [NumSlices-1:0][PortW-1:0] slice_req_port_o,
    output logic [NumSlices-1:0][  IdW-1:0] slice_req_axi_id_o,
    output logic [NumSlices-1:0][LineW-1:0] slice_req_line_o,

    // Exclusive taps
    output logic [NumSlices-1:0]            tap_valid_o,
    output logic [NumSlices-1:0]            tap_write_o,
    output logic [NumSlices-1:0]            tap_excl_o,
    output logic [NumSlices-1:0][PortW-1:0] tap_port_o,
    output logic [NumSlices-1:0][  IdW-1:0] tap_axi_id_o,
    output logic [NumSlices-1:0][LineW-1:0] tap_line_o
);

  assign num_ports_o   = 16'(NumPorts);
  assign num_slices_o  = 16'(NumSlices);
  assign req_width_o   = 16'(ReqW);
  assign wdata_width_o = 16'(WdataW);
  assign rsp_width_o   = 16'(RspW);
  assign req_depth_o   = 16'(MxlCfg.XbarReqDepth);
  assign wdata_depth_o = 16'(MxlCfg.XbarWdataDepth);
  assign rsp_depth_o   = 16'(MxlCfg.XbarRspDepth);

  cfg_bcast_t                  cfg;
  xbar_req_t                   req             [ NumPorts];
  logic        [NumSlices-1:0] req_credit      [ NumPorts];
  xbar_wdata_t                 wdata           [ NumPorts];
  logic        [NumSlices-1:0] wdata_credit    [ NumPorts];
  rsp_t                        rsp             [ NumPorts];
  line_req_t                   slice_req       [NumSlices];
  wdata_t                      slice_wdata     [NumSlices];
  xbar_rsp_t                   slice_rsp       [NumSlices];
  logic        [ NumPorts-1:0] slice_rsp_credit[NumSlices];
  excl_tap_t                   tap             [NumSlices];

  always_comb begin
    cfg           = '0;
    cfg.age_limit = age_limit_i;
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign req[p].slice      = req_slice_i[p];
    assign req[p].req        = line_req_t'(req_raw_i[p]);
    assign wdata[p].slice    = wdata_slice_i[p];
    assign wdata[p].wdata    = wdata_t'(wdata_raw_i[p]);
    assign req_credit_o[p]   = req_credit[p];
    assign wdata_credit_o[p] = wdata_credit[p];
    assign rsp_raw_o[p]      = rsp[p];
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign slice_req_raw_o[s]    = slice_req[s];
    assign slice_wdata_raw_o[s]  = slice_wdata[s];
    assign slice_rsp[s].port     = slice_rsp_port_i[s];
    assign slice_rsp[s].rsp      = rsp_t'(slice_rsp_raw_i[s]);
    assign slice_rsp_credit_o[s] = slice_rsp_credit[s];
    assign slice_req_op_o[s]     = slice_req[s].op;
    assign slice_req_excl_o[s]   = slice_req[s].excl;
    assign slice_req_port_o[s]   = slice_req[s].port;
    assign slice_req_axi_id_o[s] = slice_req[s].axi_id;
    assign slice_req_line_o[s]   = slice_req[s].line;
    assign tap_write_o[s]        = tap[s].write;
    assign tap_excl_o[s]         = tap[s].excl;
    assign tap_port_o[s]         = tap[s].port;
    assign tap_axi_id_o[s]       = tap[s].axi_id;
    assign tap_line_o[s]         = tap[s].line;
  end

  mxl_xbar u_xbar (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .req_valid_i        (req_valid_i),
      .req_i              (req),
      .req_credit_o       (req_credit),
      .wdata_valid_i      (wdata_valid_i),
      .wdata_i            (wdata),
      .wdata_credit_o     (wdata_credit),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_o              (rsp),
      .slice_req_valid_o  (slice_req_valid_o),
      .slice_req_o        (slice_req),
      .slice_req_ready_i  (slice_req_ready_i),
      .slice_wdata_valid_o(slice_wdata_valid_o),
      .slice_wdata_o      (slice_wdata),
      .slice_wdata_ready_i(slice_wdata_ready_i),
      .slice_rsp_valid_i  (slice_rsp_valid_i),
      .slice_rsp_i        (slice_rsp),
      .slice_rsp_credit_o (slice_rsp_credit),
      .excl_tap_valid_o   (tap_valid_o),
      .excl_tap_o         (tap)
  );

endmodule
