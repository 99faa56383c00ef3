// Testbench top for the register block, with the APB, broadcast and error structs split into plain ports.
module tb_ctrl
  import mxl_pkg::*;
#(
    localparam int unsigned NumSlices = MxlCfg.NumSlices,
    localparam int unsigned NumParts = MxlCfg.NumPartitions,
    localparam int unsigned NumWays = MxlCfg.NumWays,
    localparam int unsigned EventW = $bits(event_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // BUILD CONSTANTS
    output logic [7:0] layout_o,
    output logic [7:0] num_slices_o,
    output logic [7:0] num_parts_o,
    output logic [7:0] num_ways_o,
    output logic [7:0] quota_width_o,
    output logic [7:0] mshr_count_width_o,
    output logic [7:0] line_width_o,
    output logic [7:0] set_width_o,
    output logic [7:0] way_width_o,
    output logic [7:0] slice_width_o,
    output logic [7:0] event_width_o,
    output logic [7:0] pwr_groups_o,

    // APB
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [         2:0] pprot_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o,

    // CONFIGURATION BROADCAST
    output logic                        hash_plain_o,
    output logic [         NumWays-1:0] way_disable_o,
    output logic [NumParts*NumWays-1:0] part_way_mask_o,
    output logic [ NumParts*QuotaW-1:0] part_quota_o,
    output logic [      NumParts*2-1:0] part_insert_o,
    output logic                        pf_enable_o,
    output logic [                 7:0] pf_distance_o,
    output logic [        MshrCntW-1:0] mshr_threshold_o,
    output logic [                 7:0] wr_high_o,
    output logic [                 7:0] wr_low_o,
    output logic [                11:0] wr_age_o,
    output logic                        scrub_enable_o,
    output logic [                19:0] scrub_interval_o,
    output logic [                 3:0] age_limit_o,
    output logic [                15:0] pwr_wake_o,

    // MAINTENANCE ENGINE
    output logic                 maint_req_valid_o,
    output logic [          1:0] maint_req_op_o,
    output logic [          2:0] maint_req_scope_o,
    output logic [    LineW-1:0] maint_req_first_o,
    output logic [    LineW-1:0] maint_req_last_o,
    output logic [    PartW-1:0] maint_req_part_o,
    output logic [   SliceW-1:0] maint_req_slice_o,
    output logic [     SetW-1:0] maint_req_set_o,
    output logic [     WayW-1:0] maint_req_way_o,
    output logic [  NumWays-1:0] maint_req_ways_o,
    input  logic                 maint_req_ready_i,
    input  logic                 maint_busy_i,
    input  logic                 maint_done_i,
    input  logic                 maint_wb_error_i,
    input  logic                 maint_trim_busy_i,
    input  logic [  NumWays-1:0] maint_ways_walked_i,
    input  logic [PwrGroups-1:0] maint_pwr_down_i,

    // STATUS, EVENTS AND ERRORS
    input  logic                             init_done_i,
    input  logic [NumSlices-1:0][EventW-1:0] event_i,
    input  logic [NumSlices-1:0]             err_valid_i,
    input  logic [NumSlices-1:0][       3:0] err_kind_i,
    input  logic [NumSlices-1:0][ LineW-1:0] err_line_i,
    input  logic [NumSlices-1:0][  SetW-1:0] err_set_i,
    input  logic [NumSlices-1:0][  WayW-1:0] err_way_i,
    input  logic [NumSlices-1:0]             err_half_i,
    input  logic [NumSlices-1:0][       1:0] err_resp_i,
    input  logic [NumSlices-1:0][  EccW-1:0] err_syndrome_i,
    output logic                             irq_o
);

  apb_req_t      apb_req;
  apb_rsp_t      apb_rsp;
  cfg_bcast_t    cfg;
  maint_req_t    maint_req;
  maint_status_t maint_status;
  event_t     event_in[NumSlices];
  err_t       err     [NumSlices];

`ifdef MXL_LAYOUT
  assign layout_o = 8'd1;
`else
  assign layout_o = 8'd0;
`endif
  assign num_slices_o       = 8'(NumSlices);
  assign num_parts_o        = 8'(NumParts);
  assign num_ways_o         = 8'(NumWays);
  assign quota_width_o      = 8'(QuotaW);
  assign mshr_count_width_o = 8'(MshrCntW);
  assign line_width_o       = 8'(LineW);
  assign set_width_o        = 8'(SetW);
  assign way_width_o        = 8'(WayW);
  assign slice_width_o      = 8'(SliceW);
  assign event_width_o      = 8'(EventW);
  assign pwr_groups_o       = 8'(PwrGroups);

  // APB PACKING
  assign apb_req.paddr      = paddr_i;
  assign apb_req.pprot      = pprot_i;
  assign apb_req.psel       = psel_i;
  assign apb_req.penable    = penable_i;
  assign apb_req.pwrite     = pwrite_i;
  assign apb_req.pwdata     = pwdata_i;
  assign apb_req.pstrb      = pstrb_i;
  assign pready_o           = apb_rsp.pready;
  assign prdata_o           = apb_rsp.prdata;
  assign pslverr_o          = apb_rsp.pslverr;

  // BROADCAST UNPACKING
  assign hash_plain_o       = cfg.hash_plain;
  assign way_disable_o      = cfg.way_disable;
  assign pf_enable_o        = cfg.pf_enable;
  assign pf_distance_o      = cfg.pf_distance;
  assign mshr_threshold_o   = cfg.mshr_threshold;
  assign wr_high_o          = cfg.wr_high;
  assign wr_low_o           = cfg.wr_low;
  assign wr_age_o           = cfg.wr_age;
  assign scrub_enable_o     = cfg.scrub_enable;
  assign scrub_interval_o   = cfg.scrub_interval;
  assign age_limit_o        = cfg.age_limit;
  assign pwr_wake_o         = cfg.pwr_wake;

  // MAINTENANCE PACKING
  assign maint_req_op_o     = maint_req.op;
  assign maint_req_scope_o  = maint_req.scope;
  assign maint_req_first_o  = maint_req.first;
  assign maint_req_last_o   = maint_req.last;
  assign maint_req_part_o   = maint_req.part;
  assign maint_req_slice_o  = maint_req.slice;
  assign maint_req_set_o    = maint_req.set;
  assign maint_req_way_o    = maint_req.way;
  assign maint_req_ways_o   = maint_req.ways;

  assign maint_status.busy        = maint_busy_i;
  assign maint_status.done        = maint_done_i;
  assign maint_status.wb_error    = maint_wb_error_i;
  assign maint_status.trim_busy   = maint_trim_busy_i;
  assign maint_status.ways_walked = maint_ways_walked_i;
  assign maint_status.pwr_down    = maint_pwr_down_i;

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    assign part_way_mask_o[p*NumWays+:NumWays] = cfg.part[p].way_mask;
    assign part_quota_o[p*QuotaW+:QuotaW]      = cfg.part[p].quota;
    assign part_insert_o[p*2+:2]               = cfg.part[p].insert;
  end

  // ERROR AND EVENT PACKING
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign event_in[s]     = event_t'(event_i[s]);
    assign err[s].kind     = err_kind_e'(err_kind_i[s]);
    assign err[s].line     = err_line_i[s];
    assign err[s].set      = err_set_i[s];
    assign err[s].way      = err_way_i[s];
    assign err[s].half     = err_half_i[s];
    assign err[s].resp     = axi_resp_e'(err_resp_i[s]);
    assign err[s].syndrome = err_syndrome_i[s];
  end

  mxl_ctrl #(
      .Cfg           (MxlCfg),
      .apb_req_t     (apb_req_t),
      .apb_rsp_t     (apb_rsp_t),
      .cfg_bcast_t   (cfg_bcast_t),
      .event_t       (event_t),
      .err_t         (err_t),
      .maint_req_t   (maint_req_t),
      .maint_status_t(maint_status_t)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .cfg_o            (cfg),
      .init_done_i      (init_done_i),
      .event_i          (event_in),
      .err_valid_i      (err_valid_i),
      .err_i            (err),
      .irq_o            (irq_o),
      .maint_req_valid_o(maint_req_valid_o),
      .maint_req_o      (maint_req),
      .maint_req_ready_i(maint_req_ready_i),
      .maint_status_i   (maint_status)
  );

  // ASSERTIONS
  logic        setup_phase;
  logic        access_phase;
  logic        waiting;
  logic [51:0] request;  // every requester signal that must hold through an access
  logic [ 1:0] wait_states;  // access cycles so far with pready low

  assign setup_phase  = psel_i && !penable_i;
  assign access_phase = psel_i && penable_i;
  assign waiting      = access_phase && !pready_o;
  assign request      = {paddr_i, pwrite_i, pwdata_i, pstrb_i, pprot_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_states <= '0;
    end else if (waiting) begin
      wait_states <= (wait_states == 2'd3) ? wait_states : wait_states + 2'd1;
    end else begin
      wait_states <= '0;
    end
  end

  // Requester side: these hold the bench's own driver to APB4
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_phase |=> access_phase)
  else $error("APB setup phase not followed by an access phase");

  a_penable_needs_psel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("APB penable without psel");

  a_setup_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_phase |=> $stable(request))
  else $error("APB request changed between setup and access");

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> access_phase && $stable(
      request
  ))
  else $error("APB request changed or dropped while waiting for pready");

  // Completer side
  a_wait_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |-> wait_states < 2'd2)
  else $error("APB access took more than two wait states");

  a_reset_outputs :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o && !irq_o && !maint_req_valid_o)
  else $error("pready, irq_o or a maintenance request high during reset");

endmodule
