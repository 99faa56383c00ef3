module mxl_slice_tb
  import mxl_pkg::*;
#(
    parameter int unsigned SliceIdx = (MxlCfg.NumSlices > 5) ? 5 : MxlCfg.NumSlices - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // CONFIGURATION
    input logic                                           cfg_hash_plain_i,
    input logic [                     MxlCfg.NumWays-1:0] cfg_way_disable_i,
    input logic [MxlCfg.NumPartitions*MxlCfg.NumWays-1:0] cfg_way_mask_i,
    input logic [            MxlCfg.NumPartitions*16-1:0] cfg_quota_i,
    input logic [             MxlCfg.NumPartitions*2-1:0] cfg_insert_i,
    input logic [                           MshrCntW-1:0] cfg_mshr_threshold_i,
    input logic                                           cfg_pf_enable_i,
    input logic                                           cfg_scrub_enable_i,
    input logic [                                   19:0] cfg_scrub_interval_i,

    // BUILD CONSTANTS
    output logic [ 7:0] slice_idx_o,
    output logic [ 7:0] num_ports_o,
    output logic [ 7:0] num_ways_o,
    output logic [15:0] num_sets_o,
    output logic [ 7:0] rsp_tag_bits_o,
    output logic [ 7:0] num_mshrs_o,
    output logic [ 7:0] num_wbb_o,
    output logic [ 7:0] num_wpt_o,
    output logic [ 7:0] rsp_depth_o,
    output logic [ 7:0] replay_depth_o,

    output logic init_done_o,

    // LINE REQUEST
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  logic [             1:0] req_op_i,
    input  logic [       LineW-1:0] req_line_i,
    input  logic [       PortW-1:0] req_port_i,
    input  logic [     RspTagW-1:0] req_tag_i,
    input  logic                    req_crit_half_i,
    input  logic [BytesPerLine-1:0] req_mask_i,
    input  logic [       PartW-1:0] req_part_i,
    input  logic                    req_alloc_i,
    input  logic                    req_excl_i,
    input  logic [         IdW-1:0] req_axi_id_i,

    // WRITE DATA
    input  logic             wdata_valid_i,
    output logic             wdata_ready_o,
    input  logic [PortW-1:0] wdata_port_i,
    input  logic             wdata_half_i,
    input  logic             wdata_last_i,
    input  logic [StrbW-1:0] wdata_strb_i,
    input  logic [DataW-1:0] wdata_data_i,

    // RESPONSE
    output logic                       rsp_valid_o,
    output logic [          PortW-1:0] rsp_port_o,
    output logic                       rsp_kind_o,
    output logic [        RspTagW-1:0] rsp_tag_o,
    output logic                       rsp_half_o,
    output logic                       rsp_last_o,
    output logic [                1:0] rsp_resp_o,
    output logic [          DataW-1:0] rsp_data_o,
    input  logic [MxlCfg.NumPorts-1:0] rsp_credit_i,

    // EXCLUSIVE VERDICT
    input logic excl_verdict_valid_i,
    input logic excl_verdict_pass_i,

    // MEMORY REQUESTS
    output logic               mem_rd_req_valid_o,
    input  logic               mem_rd_req_ready_i,
    output logic               mem_rd_req_write_o,
    output logic [  LineW-1:0] mem_rd_req_line_o,
    output logic               mem_rd_req_crit_half_o,
    output logic               mem_rd_req_src_o,
    output logic [MemIdxW-1:0] mem_rd_req_idx_o,
    output logic               mem_wr_req_valid_o,
    input  logic               mem_wr_req_ready_i,
    output logic               mem_wr_req_write_o,
    output logic [  LineW-1:0] mem_wr_req_line_o,
    output logic               mem_wr_req_src_o,
    output logic [MemIdxW-1:0] mem_wr_req_idx_o,

    // MEMORY WRITE DATA
    input  logic             mem_wpull_i,
    output logic             mem_wbeat_valid_o,
    input  logic             mem_wbeat_ready_i,
    output logic [DataW-1:0] mem_wbeat_data_o,
    output logic [StrbW-1:0] mem_wbeat_strb_o,
    output logic             mem_wbeat_last_o,

    // MEMORY RETURN
    input logic               mem_rsp_valid_i,
    input logic               mem_rsp_write_i,
    input logic               mem_rsp_src_i,
    input logic [MemIdxW-1:0] mem_rsp_idx_i,
    input logic [        1:0] mem_rsp_resp_i,
    input logic               mem_rsp_last_i,
    input logic [  DataW-1:0] mem_rsp_data_i,

    // EVENTS AND ERRORS
    output logic             event_hit_o,
    output logic             event_miss_o,
    output logic             event_prefetch_o,
    output logic             event_pf_hit_o,
    output logic [PartW-1:0] event_part_o,
    output logic             event_evict_o,
    output logic [PartW-1:0] event_evict_part_o,
    output logic             err_valid_o,
    output logic [      3:0] err_kind_o,
    output logic [LineW-1:0] err_line_o,
    output logic [ SetW-1:0] err_set_o,
    output logic [ WayW-1:0] err_way_o,
    output logic             err_half_o,
    output logic [      1:0] err_resp_o,
    output logic [ EccW-1:0] err_syndrome_o,

    // QUOTA COUNTS
    output logic [MxlCfg.NumPartitions*16-1:0] quota_count_o,

    // VERDICT TABLE
    output logic verdict_full_o,

    // NEW REQUESTS TAKEN BY S0
    output logic             s0_new_o,
    output logic [PortW-1:0] s0_new_port_o,
    output logic [LineW-1:0] s0_new_line_o,

    // DATA STORE ACTIVITY
    output logic ds_read_write_o,  // one half read while the other is written
    output logic ds_paired_o,      // two accesses issued in one cycle
    output logic ds_paired_rmw_o,  // a full half of a partial write issued beside a read
    output logic ds_paired_last_o  // the last half of the op behind the head issued beside a read
);

  cfg_bcast_t cfg;
  line_req_t  req;
  wdata_t     wdata;
  xbar_rsp_t  rsp;
  mem_req_t   mem_rd_req;
  mem_req_t   mem_wr_req;
  mem_wbeat_t mem_wbeat;
  mem_rsp_t   mem_rsp;
  maint_cmd_t maint;
  event_t     slice_event;
  err_t       err;
  logic       maint_ready;
  logic       maint_done;
  logic       maint_wb_err;
  logic       maint_drain;

  // CONSTANTS
  assign slice_idx_o    = 8'(SliceIdx);
  assign num_ports_o    = 8'(MxlCfg.NumPorts);
  assign num_ways_o     = 8'(MxlCfg.NumWays);
  assign num_sets_o     = 16'(MxlCfg.NumSets);
  assign rsp_tag_bits_o = 8'(RspTagW);
  assign num_mshrs_o    = 8'(MxlCfg.NumMshrs);
  assign num_wbb_o      = 8'(MxlCfg.NumWbb);
  assign num_wpt_o      = 8'(MxlCfg.NumWpt);
  assign rsp_depth_o    = 8'(MxlCfg.XbarRspDepth);
  assign replay_depth_o = 8'(MxlCfg.ReplayDepth);

  // CONFIGURATION BROADCAST
  always_comb begin
    cfg             = '0;
    cfg.hash_plain  = cfg_hash_plain_i;
    cfg.way_disable = cfg_way_disable_i;
    for (int p = 0; p < MxlCfg.NumPartitions; p++) begin
      cfg.part[p].way_mask = cfg_way_mask_i[p*MxlCfg.NumWays+:MxlCfg.NumWays];
      cfg.part[p].quota    = QuotaW'(cfg_quota_i[p*16+:16]);
      cfg.part[p].insert   = insert_policy_e'(cfg_insert_i[p*2+:2]);
    end
    cfg.pf_enable      = cfg_pf_enable_i;
    cfg.pf_distance    = 8'd96;
    cfg.mshr_threshold = cfg_mshr_threshold_i;
    cfg.wr_high        = 8'd16;
    cfg.wr_low         = 8'd8;
    cfg.wr_age         = 12'd512;
    cfg.scrub_enable   = cfg_scrub_enable_i;
    cfg.scrub_interval = cfg_scrub_interval_i;
    cfg.age_limit      = 4'd4;
  end

  // REQUEST AND WRITE DATA
  always_comb begin
    req           = '0;
    req.op        = req_op_e'(req_op_i);
    req.line      = req_line_i;
    req.port      = req_port_i;
    req.rsp_tag   = req_tag_i;
    req.crit_half = req_crit_half_i;
    req.mask      = req_mask_i;
    req.part      = req_part_i;
    req.alloc     = req_alloc_i;
    req.excl      = req_excl_i;
    req.axi_id    = req_axi_id_i;
  end

  assign wdata.port = wdata_port_i;
  assign wdata.half = wdata_half_i;
  assign wdata.last = wdata_last_i;
  assign wdata.strb = wdata_strb_i;
  assign wdata.data = wdata_data_i;

  // MEMORY RETURN
  always_comb begin
    mem_rsp       = '0;
    mem_rsp.write = mem_rsp_write_i;
    mem_rsp.src   = mem_src_e'(mem_rsp_src_i);
    mem_rsp.idx   = mem_rsp_idx_i;
    mem_rsp.resp  = axi_resp_e'(mem_rsp_resp_i);
    mem_rsp.last  = mem_rsp_last_i;
    mem_rsp.data  = mem_rsp_data_i;
  end

  assign maint = '0;

  mxl_slice #(
      .Cfg(MxlCfg),
      .SliceIdx(SliceIdx)
  ) u_slice (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg),
      .init_done_o         (init_done_o),
      .req_valid_i         (req_valid_i),
      .req_i               (req),
      .req_ready_o         (req_ready_o),
      .wdata_valid_i       (wdata_valid_i),
      .wdata_i             (wdata),
      .wdata_ready_o       (wdata_ready_o),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_o               (rsp),
      .rsp_credit_i        (rsp_credit_i),
      .excl_verdict_valid_i(excl_verdict_valid_i),
      .excl_verdict_i      (excl_verdict_t'(excl_verdict_pass_i)),
      .mem_rd_req_valid_o  (mem_rd_req_valid_o),
      .mem_rd_req_o        (mem_rd_req),
      .mem_rd_req_ready_i  (mem_rd_req_ready_i),
      .mem_wr_req_valid_o  (mem_wr_req_valid_o),
      .mem_wr_req_o        (mem_wr_req),
      .mem_wr_req_ready_i  (mem_wr_req_ready_i),
      .mem_wpull_i         (mem_wpull_i),
      .mem_wbeat_valid_o   (mem_wbeat_valid_o),
      .mem_wbeat_o         (mem_wbeat),
      .mem_wbeat_ready_i   (mem_wbeat_ready_i),
      .mem_rsp_valid_i     (mem_rsp_valid_i),
      .mem_rsp_i           (mem_rsp),
      .maint_valid_i       (1'b0),
      .maint_i             (maint),
      .maint_ready_o       (maint_ready),
      .maint_done_o        (maint_done),
      .maint_wb_err_o      (maint_wb_err),
      .maint_drain_o       (maint_drain),
      .event_o             (slice_event),
      .err_valid_o         (err_valid_o),
      .err_o               (err)
  );

  // RESPONSE AND MEMORY OUTPUTS
  assign rsp_port_o             = rsp.port;
  assign rsp_kind_o             = rsp.rsp.kind;
  assign rsp_tag_o              = rsp.rsp.rsp_tag;
  assign rsp_half_o             = rsp.rsp.half;
  assign rsp_last_o             = rsp.rsp.last;
  assign rsp_resp_o             = rsp.rsp.resp;
  assign rsp_data_o             = rsp.rsp.data;

  assign mem_rd_req_write_o     = mem_rd_req.write;
  assign mem_rd_req_line_o      = mem_rd_req.line;
  assign mem_rd_req_crit_half_o = mem_rd_req.crit_half;
  assign mem_rd_req_src_o       = mem_rd_req.src;
  assign mem_rd_req_idx_o       = mem_rd_req.idx;
  assign mem_wr_req_write_o     = mem_wr_req.write;
  assign mem_wr_req_line_o      = mem_wr_req.line;
  assign mem_wr_req_src_o       = mem_wr_req.src;
  assign mem_wr_req_idx_o       = mem_wr_req.idx;

  assign mem_wbeat_data_o       = mem_wbeat.data;
  assign mem_wbeat_strb_o       = mem_wbeat.strb;
  assign mem_wbeat_last_o       = mem_wbeat.last;

  assign event_hit_o            = slice_event.hit;
  assign event_miss_o           = slice_event.miss;
  assign event_prefetch_o       = slice_event.prefetch;
  assign event_pf_hit_o         = slice_event.pf_hit;
  assign event_part_o           = slice_event.part;
  assign event_evict_o          = slice_event.evict;
  assign event_evict_part_o     = slice_event.evict_part;
  assign err_kind_o             = err.kind;
  assign err_line_o             = err.line;
  assign err_set_o              = err.set;
  assign err_way_o              = err.way;
  assign err_half_o             = err.half;
  assign err_resp_o             = err.resp;
  assign err_syndrome_o         = err.syndrome;

  always_comb begin
    for (int p = 0; p < MxlCfg.NumPartitions; p++) begin
      quota_count_o[p*16+:16] = 16'(u_slice.u_pipe.u_intake.u_quota.count_q[p]);
    end
  end

  assign verdict_full_o = u_slice.u_pipe.u_intake.u_verdicts.full_o;

  assign s0_new_o       = u_slice.u_pipe.u_intake.head_take;
  assign s0_new_port_o  = u_slice.u_pipe.u_intake.head.port;
  assign s0_new_line_o  = u_slice.u_pipe.u_intake.head.line;

  // DATA STORE ACTIVITY
  logic [1:0] ds_req;
  logic [1:0] ds_we;

  assign ds_req          = u_slice.u_data_side.u_data.req_i;
  assign ds_we           = u_slice.u_data_side.u_data.we_i;
  assign ds_read_write_o = ((ds_req & ~ds_we) != '0) && ((ds_req & ds_we) != '0);
  assign ds_paired_o     = u_slice.u_data_side.u_sched.side_issue;

  // The write lane takes a half of a partial write only as the op behind the head
  mxl_slice_pkg::micro_t second_micro;

  assign second_micro = u_slice.u_data_side.u_sched.second_micro;
  assign ds_paired_rmw_o = u_slice.u_data_side.u_sched.second_go &&
      (second_micro.op.halves & ~second_micro.op.full) != '0;
  assign ds_paired_last_o = u_slice.u_data_side.u_sched.second_go &&
      u_slice.u_data_side.u_sched.second_started_q;

endmodule
