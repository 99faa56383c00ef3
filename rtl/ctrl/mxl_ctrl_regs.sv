// Control registers, partition table and the configuration broadcast.
module mxl_ctrl_regs #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type maint_req_t = mxl_pkg::maint_req_t
) (
    input  logic                                            clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Mapped and not refused
    input  logic                                            write_i,
    input  mxl_ctrl_pkg::reg_addr_t                         addr_i,
    input  mxl_ctrl_pkg::reg_data_t                         wdata_i,
    output mxl_ctrl_pkg::reg_data_t                         rdata_o,
    output cfg_bcast_t                                      cfg_o,
    output logic                    [      Cfg.NumWays-1:0] way_disable_o,
    output logic                                            start_o,
    output maint_req_t                                      start_req_o,
    output logic                                            ways_off_o,
    output logic                    [      Cfg.NumWays-1:0] ways_new_o,
    output logic                    [Cfg.NumPartitions-1:0] shrink_o,
    // Broadcast pf_enable low while set, PF_CTRL.ENABLE unchanged
    input  logic                                            pf_hold_i
);

  import mxl_pkg::*;
  import mxl_ctrl_pkg::*;

  localparam int unsigned NumParts = Cfg.NumPartitions;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned PartQuotaW = $clog2(Cfg.NumSets * Cfg.NumWays + 1);
  localparam int unsigned PartSetW = $clog2(Cfg.NumSets);
  localparam int unsigned PartWayW = $clog2(Cfg.NumWays);
  localparam int unsigned SliceIdxW = (Cfg.NumSlices > 1) ? $clog2(Cfg.NumSlices) : 1;
  localparam int unsigned MshrFieldW = 6;

  // RESET VALUES
  localparam logic [3:0] AgeLimitReset = 4'd4;
  localparam logic [7:0] PfDistanceReset = 8'd112;
  localparam logic [MshrFieldW-1:0] MshrThresholdReset = 6'd47;
  localparam logic [7:0] WrHighReset = 8'd16;
  localparam logic [7:0] WrLowReset = 8'd8;
  localparam logic [11:0] WrAgeReset = 12'd512;
  localparam logic [19:0] ScrubIntervalReset = 20'd4096;
  localparam logic [15:0] PwrWakeReset = 16'd16;
  localparam logic [PartQuotaW-1:0] QuotaReset = PartQuotaW'(Cfg.NumSets * Cfg.NumWays);

  // WRITE DECODE
  logic             start_write;
  logic             start_malformed;
  logic [PartW-1:0] part_sel;
  logic             sel_part;

  assign start_write     = write_i && (addr_i == RegMaintCtrl) && wdata_i[MaintStartBit];
  assign start_malformed = (wdata_i[1:0] == 2'd0) || (wdata_i[6:4] > 3'd3);
  assign part_sel        = addr_i[3+:PartW];
  assign sel_part        = (addr_i[11:7] == RegPartBase[11:7]) && (32'(addr_i[6:3]) < NumParts);

  // CONTROL REGISTERS
  logic                  hash_plain_q;
  logic [           3:0] age_limit_q;
  logic                  pf_enable_q;
  logic [           7:0] pf_distance_q;
  logic [MshrFieldW-1:0] mshr_threshold_q;
  logic [           7:0] wr_high_q;
  logic [           7:0] wr_low_q;
  logic [          11:0] wr_age_q;
  logic                  scrub_enable_q;
  logic [          19:0] scrub_interval_q;
  logic [   NumWays-1:0] way_disable_q;
  logic [          15:0] pwr_wake_q;
  logic [           1:0] maint_op_q;
  logic [           2:0] maint_scope_q;
  logic [          25:0] maint_first_lo_q;
  logic [           7:0] maint_first_hi_q;
  logic [          25:0] maint_last_lo_q;
  logic [           7:0] maint_last_hi_q;
  logic [     PartW-1:0] maint_part_q;
  logic [  PartSetW-1:0] maint_set_q;
  logic [  PartWayW-1:0] maint_way_q;
  logic [ SliceIdxW-1:0] maint_slice_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_plain_q     <= 1'b0;
      age_limit_q      <= AgeLimitReset;
      pf_enable_q      <= 1'b1;
      pf_distance_q    <= PfDistanceReset;
      mshr_threshold_q <= MshrThresholdReset;
      wr_high_q        <= WrHighReset;
      wr_low_q         <= WrLowReset;
      wr_age_q         <= WrAgeReset;
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= ScrubIntervalReset;
      way_disable_q    <= '0;
      pwr_wake_q       <= PwrWakeReset;
      maint_op_q       <= '0;
      maint_scope_q    <= '0;
      maint_first_lo_q <= '0;
      maint_first_hi_q <= '0;
      maint_last_lo_q  <= '0;
      maint_last_hi_q  <= '0;
      maint_part_q     <= '0;
      maint_set_q      <= '0;
      maint_way_q      <= '0;
      maint_slice_q    <= '0;
    end else if (write_i) begin
      case (addr_i)
        RegCtrl:          hash_plain_q <= wdata_i[0];
        RegXbarCtrl:      age_limit_q <= wdata_i[3:0];
        RegPfCtrl: begin
          pf_enable_q   <= wdata_i[0];
          pf_distance_q <= wdata_i[15:8];
        end
        RegMshrThreshold: mshr_threshold_q <= wdata_i[MshrFieldW-1:0];
        RegWrWatermark: begin
          wr_high_q <= wdata_i[7:0];
          wr_low_q  <= wdata_i[15:8];
        end
        RegWrAge:         wr_age_q <= wdata_i[11:0];
        RegScrubCtrl:     scrub_enable_q <= wdata_i[0];
        RegScrubInterval: scrub_interval_q <= wdata_i[19:0];
        RegWayDisable:    way_disable_q <= wdata_i[NumWays-1:0];
        RegPwrWake:       pwr_wake_q <= wdata_i[15:0];
        // A START with no operation or an unknown scope is ignored whole
        RegMaintCtrl: begin
          if (!(wdata_i[MaintStartBit] && start_malformed)) begin
            maint_op_q    <= wdata_i[1:0];
            maint_scope_q <= wdata_i[6:4];
          end
        end
        RegMaintFirstLo:  maint_first_lo_q <= wdata_i[31:6];
        RegMaintFirstHi:  maint_first_hi_q <= wdata_i[7:0];
        RegMaintLastLo:   maint_last_lo_q <= wdata_i[31:6];
        RegMaintLastHi:   maint_last_hi_q <= wdata_i[7:0];
        RegMaintPart:     maint_part_q <= wdata_i[PartW-1:0];
        RegMaintSetWay: begin
          maint_set_q   <= wdata_i[PartSetW-1:0];
          maint_way_q   <= wdata_i[16+:PartWayW];
          maint_slice_q <= wdata_i[24+:SliceIdxW];
        end
        default:          ;
      endcase
    end
  end

  // MAINTENANCE START
  // The operands are copied into the request, so software may rewrite them
  // while the operation runs.
  always_comb begin
    start_req_o       = '0;
    start_req_o.op    = maint_op_e'(wdata_i[1:0]);
    start_req_o.scope = maint_scope_e'(wdata_i[6:4]);
    start_req_o.first = {maint_first_hi_q, maint_first_lo_q};
    start_req_o.last  = {maint_last_hi_q, maint_last_lo_q};
    start_req_o.part  = maint_part_q;
    start_req_o.slice = maint_slice_q;
    start_req_o.set   = maint_set_q;
    start_req_o.way   = maint_way_q;
  end

  assign start_o = start_write && !start_malformed;

  // WAY DISABLE
  assign ways_new_o    = wdata_i[NumWays-1:0] & ~way_disable_q;
  assign ways_off_o    = write_i && (addr_i == RegWayDisable) && (ways_new_o != '0);
  assign way_disable_o = way_disable_q;

  // PARTITION TABLE
  logic [   NumWays-1:0] part_ways_q  [NumParts];
  logic [PartQuotaW-1:0] part_quota_q [NumParts];
  logic [           1:0] part_insert_q[NumParts];

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    logic write_ways;
    logic write_cfg;

    assign write_ways = write_i && sel_part && (32'(part_sel) == p) && !addr_i[2];
    assign write_cfg = write_i && sel_part && (32'(part_sel) == p) && addr_i[2];

    // Clearing a mask bit or lowering the quota needs a trim walk
    assign shrink_o[p] = (write_ways && (part_ways_q[p] & ~wdata_i[NumWays-1:0]) != '0) ||
        (write_cfg && wdata_i[PartQuotaW-1:0] < part_quota_q[p]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        part_ways_q[p]   <= '1;
        part_quota_q[p]  <= QuotaReset;
        part_insert_q[p] <= '0;
      end else begin
        if (write_ways) begin
          part_ways_q[p] <= wdata_i[NumWays-1:0];
        end
        if (write_cfg) begin
          part_quota_q[p]  <= wdata_i[PartQuotaW-1:0];
          part_insert_q[p] <= wdata_i[17:16];
        end
      end
    end
  end

  // READ DATA
  always_comb begin
    rdata_o = '0;
    case (addr_i)
      RegCtrl: rdata_o[0] = hash_plain_q;
      RegXbarCtrl: rdata_o[3:0] = age_limit_q;
      RegPfCtrl: begin
        rdata_o[0]    = pf_enable_q;
        rdata_o[15:8] = pf_distance_q;
      end
      RegMshrThreshold: rdata_o[MshrFieldW-1:0] = mshr_threshold_q;
      RegWrWatermark: rdata_o[15:0] = {wr_low_q, wr_high_q};
      RegWrAge: rdata_o[11:0] = wr_age_q;
      RegScrubCtrl: rdata_o[0] = scrub_enable_q;
      RegScrubInterval: rdata_o[19:0] = scrub_interval_q;
      RegWayDisable: rdata_o[NumWays-1:0] = way_disable_q;
      RegPwrWake: rdata_o[15:0] = pwr_wake_q;
      RegMaintCtrl: begin
        rdata_o[1:0] = maint_op_q;
        rdata_o[6:4] = maint_scope_q;
      end
      RegMaintFirstLo: rdata_o[31:6] = maint_first_lo_q;
      RegMaintFirstHi: rdata_o[7:0] = maint_first_hi_q;
      RegMaintLastLo: rdata_o[31:6] = maint_last_lo_q;
      RegMaintLastHi: rdata_o[7:0] = maint_last_hi_q;
      RegMaintPart: rdata_o[PartW-1:0] = maint_part_q;
      RegMaintSetWay: begin
        rdata_o[PartSetW-1:0]  = maint_set_q;
        rdata_o[16+:PartWayW]  = maint_way_q;
        rdata_o[24+:SliceIdxW] = maint_slice_q;
      end
      default: begin
        if (sel_part && !addr_i[2]) begin
          rdata_o[NumWays-1:0] = part_ways_q[part_sel];
        end else if (sel_part) begin
          rdata_o[PartQuotaW-1:0] = part_quota_q[part_sel];
          rdata_o[17:16]          = part_insert_q[part_sel];
        end
      end
    endcase
  end

  // CONFIGURATION BROADCAST
  // Registered once more here, because the broadcast fans out to every unit.
  cfg_bcast_t cfg_d;
  cfg_bcast_t cfg_q;

  always_comb begin
    cfg_d                = '0;
    cfg_d.hash_plain     = hash_plain_q;
    cfg_d.way_disable    = way_disable_q;
    cfg_d.pf_enable      = pf_enable_q && !pf_hold_i;
    cfg_d.pf_distance    = pf_distance_q;
    cfg_d.wr_high        = wr_high_q;
    cfg_d.wr_low         = wr_low_q;
    cfg_d.wr_age         = wr_age_q;
    cfg_d.scrub_enable   = scrub_enable_q;
    cfg_d.scrub_interval = scrub_interval_q;
    cfg_d.age_limit      = age_limit_q;
    cfg_d.pwr_wake       = pwr_wake_q;

    // A threshold above what the broadcast field holds can never be reached
    if (32'(mshr_threshold_q) > 2 ** $bits(cfg_d.mshr_threshold) - 1) begin
      cfg_d.mshr_threshold = '1;
    end else begin
      cfg_d.mshr_threshold = mshr_threshold_q[$bits(cfg_d.mshr_threshold)-1:0];
    end

    for (int unsigned p = 0; p < NumParts; p++) begin
      cfg_d.part[p].way_mask = part_ways_q[p];
      cfg_d.part[p].quota = part_quota_q[p];
      cfg_d.part[p].insert   = (part_insert_q[p] == 2'd3) ? InsertDuel :
          insert_policy_e'(part_insert_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  assign cfg_o = cfg_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_requests_need_write :
  assert property ((start_o || ways_off_o || shrink_o != '0) |-> write_i);
  a_one_request_kind :
  assert property ($onehot0({start_o, ways_off_o, shrink_o != '0}));
  a_ways_off_adds :
  assert property (ways_off_o |=> (way_disable_q & ~$past(way_disable_q)) == $past(ways_new_o));
`endif

endmodule
