// Maintenance requests to the engine, pending trims and the maintenance status registers.
module mxl_ctrl_maint #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type maint_req_t = mxl_pkg::maint_req_t,
    parameter type maint_status_t = mxl_pkg::maint_status_t
) (
    input  logic                                            clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Register writes, already checked against BUSY
    input  logic                                            start_i,
    input  maint_req_t                                      start_req_i,
    // WAY_DISABLE write that sets bits
    input  logic                                            ways_off_i,
    input  logic                    [      Cfg.NumWays-1:0] ways_new_i,
    input  logic                    [Cfg.NumPartitions-1:0] shrink_i,
    // WB_ERR and DONE written 1
    input  logic                    [                  1:0] status_clear_i,
    input  logic                    [      Cfg.NumWays-1:0] way_disable_i,
    input  mxl_ctrl_pkg::reg_addr_t                         addr_i,
    output mxl_ctrl_pkg::reg_data_t                         rdata_o,
    output logic                                            busy_o,
    output logic                                            done_event_o,
    output logic                                            pf_hold_o,
    // Engine
    output logic                                            maint_req_valid_o,
    output maint_req_t                                      maint_req_o,
    input  logic                                            maint_req_ready_i,
    input  maint_status_t                                   maint_status_i
);

  import mxl_pkg::*;
  import mxl_ctrl_pkg::*;

  localparam int unsigned NumParts = Cfg.NumPartitions;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned PartIdxW = $clog2(NumParts);

  // ENGINE STATUS REGISTER
  maint_status_t status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= maint_status_i;
    end
  end

  // PENDING TRIMS
  logic [NumParts-1:0] trim_pending_q;
  logic [NumParts-1:0] trim_pick;
  logic [PartIdxW-1:0] trim_pick_part;
  logic                trim_issue;

  always_comb begin
    trim_pick      = '0;
    trim_pick_part = '0;
    for (int unsigned p = NumParts; p > 0; p--) begin
      if (trim_pending_q[p-1]) begin
        trim_pick      = '0;
        trim_pick[p-1] = 1'b1;
        trim_pick_part = PartIdxW'(p - 1);
      end
    end
  end

  // REQUEST
  // One request at a time. The engine raises busy in the cycle after it takes
  // a request, and in_flight_q covers the cycles until its registered copy
  // shows it.
  logic                      req_valid_q;
  maint_req_t                req_q;
  logic                      req_trim_q;
  logic                      in_flight_q;
  logic                      engine_free;
  logic       [PartIdxW-1:0] trim_part_q;

  assign engine_free = !req_valid_q && !in_flight_q && !status_q.busy;
  assign trim_issue  = engine_free && (trim_pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_pending_q <= '0;
    end else begin
      trim_pending_q <= (trim_pending_q & ~(trim_issue ? trim_pick : '0)) | shrink_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      req_trim_q  <= 1'b0;
      in_flight_q <= 1'b0;
      trim_part_q <= '0;
    end else begin
      in_flight_q <= (in_flight_q && !status_q.busy) || (req_valid_q && maint_req_ready_i);
      if (req_valid_q && maint_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      if (start_i) begin
        req_valid_q <= 1'b1;
        req_q       <= start_req_i;
        req_q.ways  <= '0;
        req_trim_q  <= 1'b0;
      end else if (ways_off_i) begin
        req_valid_q <= 1'b1;
        req_q       <= '0;
        req_q.op    <= MaintCleanInvalidate;
        req_q.scope <= ScopeWayDisable;
        req_q.ways  <= ways_new_i;
        req_trim_q  <= 1'b0;
      end else if (trim_issue) begin
        req_valid_q <= 1'b1;
        req_q       <= '0;
        req_q.op    <= MaintCleanInvalidate;
        req_q.scope <= ScopeTrim;
        req_q.part  <= trim_pick_part;
        req_trim_q  <= 1'b1;
        trim_part_q <= trim_pick_part;
      end
    end
  end

  assign maint_req_valid_o = req_valid_q;
  assign maint_req_o       = req_q;

  // PREFETCH HOLD
  // An invalidating walk of every set holds the prefetches off from START to
  // its completion, because a prefetch that allocated in a set behind the
  // walk would leave a valid line after DONE. The hold reaches the slices'
  // S3 lookup through the broadcast register two cycles after the START
  // write. The engine offers Begin to the slices five cycles after it takes
  // the request, and a walk pass enters S0 three cycles after that, so the
  // first pass is no earlier than nine cycles after the write.
  logic pf_hold_q;
  logic hold_start;

  assign hold_start = start_i && start_req_i.scope == ScopeAll &&
      start_req_i.op inside {MaintInvalidate, MaintCleanInvalidate};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_hold_q <= 1'b0;
    end else begin
      pf_hold_q <= (pf_hold_q && !status_q.done) || hold_start;
    end
  end

  assign pf_hold_o = pf_hold_q;

  // STATUS BITS
  logic done_q;
  logic wb_error_q;
  logic trim_busy;

  // An event wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      wb_error_q <= 1'b0;
    end else begin
      done_q     <= (done_q && !status_clear_i[0]) || status_q.done;
      wb_error_q <= (wb_error_q && !status_clear_i[1]) || status_q.wb_error;
    end
  end

  assign busy_o = req_valid_q || in_flight_q || status_q.busy || (trim_pending_q != '0);
  assign trim_busy    = (trim_pending_q != '0) || ((req_valid_q || in_flight_q) && req_trim_q) ||
      status_q.trim_busy;
  assign done_event_o = status_q.done;

  // READ DATA
  always_comb begin
    rdata_o = '0;
    case (addr_i)
      RegMaintStatus: rdata_o[2:0] = {wb_error_q, done_q, busy_o};
      RegTrimStatus: begin
        rdata_o[0]           = trim_busy;
        rdata_o[4+:PartIdxW] = trim_part_q;
      end
      RegPwrStatus: begin
        rdata_o[NumWays-1:0]   = status_q.ways_walked & way_disable_i;
        rdata_o[16+:PwrGroups] = status_q.pwr_down;
      end
      default:        ;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_request_held :
  assert property (req_valid_q && !maint_req_ready_i |=> req_valid_q && $stable(req_q));
  a_one_at_a_time :
  assert property (req_valid_q |-> !in_flight_q && !status_q.busy);
  a_start_when_free :
  assert property ((start_i || ways_off_i) |-> !busy_o);
  a_single_source :
  assert property ($onehot0({start_i, ways_off_i}));
  a_hold_while_busy :
  assert property (pf_hold_q |-> busy_o);
  a_hold_ends_with_operation :
  assert property (pf_hold_q && status_q.done |=> !pf_hold_q);
`endif

endmodule
