// APB4 register block: configuration broadcast, partition table, error log and interrupt.
module mxl_ctrl #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type apb_req_t = mxl_pkg::apb_req_t,
    parameter type apb_rsp_t = mxl_pkg::apb_rsp_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t
) (
    input  logic                           clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // pprot and pstrb are ignored, as the register map states.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                       apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                       apb_rsp_o,
    output cfg_bcast_t                     cfg_o,
    input  logic                           init_done_i,
    // Per-partition counters are not built, so events are not read yet.
    /* verilator lint_off UNUSEDSIGNAL */
    input  event_t                         event_i    [Cfg.NumSlices],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [Cfg.NumSlices-1:0] err_valid_i,
    input  err_t                           err_i      [Cfg.NumSlices],
    output logic                           irq_o
);

  import mxl_pkg::*;

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumParts = Cfg.NumPartitions;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned PartQuotaW = $clog2(Cfg.NumSets * Cfg.NumWays + 1);
  localparam int unsigned PartSetW = $clog2(Cfg.NumSets);
  localparam int unsigned PartWayW = $clog2(Cfg.NumWays);
  localparam int unsigned SliceIdxW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned MshrFieldW = 6;
  localparam int unsigned NumKinds = 9;
  localparam int unsigned ErrCountW = 16;
  localparam int unsigned IrqMaintBit = 16;

  typedef logic [ApbAddrW-1:0] addr_t;
  typedef logic [ApbDataW-1:0] data_t;

  // REGISTER OFFSETS
  localparam addr_t RegId = 12'h000;
  localparam addr_t RegVersion = 12'h004;
  localparam addr_t RegCfgPorts = 12'h008;
  localparam addr_t RegCfgSlice = 12'h00C;
  localparam addr_t RegCfgTables = 12'h010;
  localparam addr_t RegCfgIngress = 12'h014;
  localparam addr_t RegCfgMisc = 12'h018;
  localparam addr_t RegStatus = 12'h01C;
  localparam addr_t RegCtrl = 12'h020;
  localparam addr_t RegXbarCtrl = 12'h024;
  localparam addr_t RegPfCtrl = 12'h028;
  localparam addr_t RegMshrThreshold = 12'h02C;
  localparam addr_t RegWrWatermark = 12'h030;
  localparam addr_t RegWrAge = 12'h034;
  localparam addr_t RegScrubCtrl = 12'h038;
  localparam addr_t RegScrubInterval = 12'h03C;
  localparam addr_t RegWayDisable = 12'h040;
  localparam addr_t RegPwrStatus = 12'h044;
  localparam addr_t RegTrimStatus = 12'h048;
  localparam addr_t RegMaintCtrl = 12'h050;
  localparam addr_t RegMaintStatus = 12'h054;
  localparam addr_t RegMaintFirstLo = 12'h058;
  localparam addr_t RegMaintFirstHi = 12'h05C;
  localparam addr_t RegMaintLastLo = 12'h060;
  localparam addr_t RegMaintLastHi = 12'h064;
  localparam addr_t RegMaintPart = 12'h068;
  localparam addr_t RegMaintSetWay = 12'h06C;
  localparam addr_t RegIrqStatus = 12'h080;
  localparam addr_t RegIrqEnable = 12'h084;
  localparam addr_t RegCntCtrl = 12'h088;
  localparam addr_t RegErrStatus = 12'h090;
  localparam addr_t RegErrAddrLo = 12'h094;
  localparam addr_t RegErrAddrHi = 12'h098;
  localparam addr_t RegErrLoc = 12'h09C;
  localparam addr_t RegErrInfo = 12'h0A0;
  localparam addr_t RegErrCount = 12'h0C0;  // nine words, one per kind
  localparam addr_t RegPartBase = 12'h100;  // WAYS and CFG per partition
  localparam addr_t RegCntBase = 12'h400;  // per-partition counters

  localparam data_t IdValue = 32'h4D58_4C43;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // RESET VALUES
  localparam logic [3:0] AgeLimitReset = 4'd4;
  localparam logic [7:0] PfDistanceReset = 8'd96;
  localparam logic [MshrFieldW-1:0] MshrThresholdReset = 6'd44;
  localparam logic [7:0] WrHighReset = 8'd16;
  localparam logic [7:0] WrLowReset = 8'd8;
  localparam logic [11:0] WrAgeReset = 12'd512;
  localparam logic [19:0] ScrubIntervalReset = 20'd4096;
  localparam logic [PartQuotaW-1:0] QuotaReset = PartQuotaW'(Cfg.NumSets * Cfg.NumWays);

  // Only the causes whose sources are built are logged. Poison-table
  // errors read as not built.
  localparam logic [NumKinds-1:0] BuiltKinds = 9'b1_1110_0111;

  function automatic logic kind_built(err_kind_e kind);
    return (32'(kind) < NumKinds) && BuiltKinds[kind];
  endfunction

  // APB ACCESS
  // Every access takes one wait state, so read data and the error flag come
  // from registers.
  logic  access;
  logic  ready_q;
  logic  write_en;
  logic  mapped;
  data_t read_data;
  data_t rdata_q;
  logic  slverr_q;
  addr_t addr;
  data_t wdata;

  // Registers are words, and address bits 1:0 are ignored.
  assign addr     = {apb_req_i.paddr[ApbAddrW-1:2], 2'b00};
  assign wdata    = apb_req_i.pwdata;
  assign access   = apb_req_i.psel && apb_req_i.penable;
  assign write_en = access && ready_q && apb_req_i.pwrite && mapped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      slverr_q <= 1'b0;
      rdata_q  <= '0;
    end else begin
      ready_q <= access && !ready_q;
      if (access && !ready_q) begin
        slverr_q <= !mapped;
        rdata_q  <= (apb_req_i.pwrite || !mapped) ? '0 : read_data;
      end
    end
  end

  assign apb_rsp_o.pready  = ready_q;
  assign apb_rsp_o.prdata  = rdata_q;
  assign apb_rsp_o.pslverr = slverr_q;

  // ADDRESS DECODE
  logic                        sel_err_count;
  logic                        sel_part;
  logic                        sel_cnt;
  logic [$clog2(NumKinds)-1:0] err_kind_sel;
  logic [           PartW-1:0] part_sel;

  assign err_kind_sel  = addr[2+:$clog2(NumKinds)];
  assign sel_err_count = (addr[11:6] == RegErrCount[11:6]) && (32'(addr[5:2]) < NumKinds);
  assign part_sel      = addr[3+:PartW];
  assign sel_part      = (addr[11:7] == RegPartBase[11:7]) && (32'(addr[6:3]) < NumParts);
  assign sel_cnt       = (addr[11:9] == RegCntBase[11:9]) && (32'(addr[8:5]) < NumParts);

  always_comb begin
    case (addr)
      RegId, RegVersion, RegCfgPorts, RegCfgSlice, RegCfgTables, RegCfgIngress, RegCfgMisc,
      RegStatus, RegCtrl, RegXbarCtrl, RegPfCtrl, RegMshrThreshold, RegWrWatermark, RegWrAge,
      RegScrubCtrl, RegScrubInterval, RegWayDisable, RegPwrStatus, RegTrimStatus, RegMaintCtrl,
      RegMaintStatus, RegMaintFirstLo, RegMaintFirstHi, RegMaintLastLo, RegMaintLastHi,
      RegMaintPart, RegMaintSetWay, RegIrqStatus, RegIrqEnable, RegCntCtrl, RegErrStatus,
      RegErrAddrLo, RegErrAddrHi, RegErrLoc, RegErrInfo:
      mapped = 1'b1;
      default: mapped = sel_err_count || sel_part || sel_cnt;
    endcase
  end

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
  logic [  NumKinds-1:0] irq_enable_q;
  logic                  irq_maint_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_plain_q       <= 1'b0;
      age_limit_q        <= AgeLimitReset;
      pf_enable_q        <= 1'b1;
      pf_distance_q      <= PfDistanceReset;
      mshr_threshold_q   <= MshrThresholdReset;
      wr_high_q          <= WrHighReset;
      wr_low_q           <= WrLowReset;
      wr_age_q           <= WrAgeReset;
      scrub_enable_q     <= 1'b0;
      scrub_interval_q   <= ScrubIntervalReset;
      way_disable_q      <= '0;
      maint_op_q         <= '0;
      maint_scope_q      <= '0;
      maint_first_lo_q   <= '0;
      maint_first_hi_q   <= '0;
      maint_last_lo_q    <= '0;
      maint_last_hi_q    <= '0;
      maint_part_q       <= '0;
      maint_set_q        <= '0;
      maint_way_q        <= '0;
      maint_slice_q      <= '0;
      irq_enable_q       <= '0;
      irq_maint_enable_q <= 1'b0;
    end else if (write_en) begin
      case (addr)
        RegCtrl:          hash_plain_q <= wdata[0];
        RegXbarCtrl:      age_limit_q <= wdata[3:0];
        RegPfCtrl: begin
          pf_enable_q   <= wdata[0];
          pf_distance_q <= wdata[15:8];
        end
        RegMshrThreshold: mshr_threshold_q <= wdata[MshrFieldW-1:0];
        RegWrWatermark: begin
          wr_high_q <= wdata[7:0];
          wr_low_q  <= wdata[15:8];
        end
        RegWrAge:         wr_age_q <= wdata[11:0];
        RegScrubCtrl:     scrub_enable_q <= wdata[0];
        RegScrubInterval: scrub_interval_q <= wdata[19:0];
        RegWayDisable:    way_disable_q <= wdata[NumWays-1:0];
        // A START with no operation or an unknown scope is ignored whole
        RegMaintCtrl: begin
          if (!(wdata[31] && (wdata[1:0] == 2'd0 || wdata[6:4] > 3'd3))) begin
            maint_op_q    <= wdata[1:0];
            maint_scope_q <= wdata[6:4];
          end
        end
        RegMaintFirstLo:  maint_first_lo_q <= wdata[31:6];
        RegMaintFirstHi:  maint_first_hi_q <= wdata[7:0];
        RegMaintLastLo:   maint_last_lo_q <= wdata[31:6];
        RegMaintLastHi:   maint_last_hi_q <= wdata[7:0];
        RegMaintPart:     maint_part_q <= wdata[PartW-1:0];
        RegMaintSetWay: begin
          maint_set_q   <= wdata[PartSetW-1:0];
          maint_way_q   <= wdata[16+:PartWayW];
          maint_slice_q <= wdata[24+:SliceIdxW];
        end
        RegIrqEnable: begin
          irq_enable_q       <= wdata[NumKinds-1:0];
          irq_maint_enable_q <= wdata[IrqMaintBit];
        end
        default:          ;
      endcase
    end
  end

  // PARTITION TABLE
  logic [   NumWays-1:0] part_ways_q  [NumParts];
  logic [PartQuotaW-1:0] part_quota_q [NumParts];
  logic [           1:0] part_insert_q[NumParts];

  for (genvar p = 0; p < NumParts; p++) begin : g_part
    logic write_ways;
    logic write_cfg;

    assign write_ways = write_en && sel_part && (32'(part_sel) == p) && !addr[2];
    assign write_cfg  = write_en && sel_part && (32'(part_sel) == p) && addr[2];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        part_ways_q[p]   <= '1;
        part_quota_q[p]  <= QuotaReset;
        part_insert_q[p] <= '0;
      end else begin
        if (write_ways) begin
          part_ways_q[p] <= wdata[NumWays-1:0];
        end
        if (write_cfg) begin
          part_quota_q[p]  <= wdata[PartQuotaW-1:0];
          part_insert_q[p] <= wdata[17:16];
        end
      end
    end
  end

  // ERROR INPUT REGISTER
  // Errors come from every slice across the die, so they are registered
  // before the log and the counts.
  logic [NumSlices-1:0] err_valid_q;
  err_t                 err_q       [NumSlices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        err_valid_q[s] <= err_valid_i[s] && kind_built(err_i[s].kind);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (err_valid_i[s]) begin
        err_q[s] <= err_i[s];
      end
    end
  end

  // ERROR LOG
  // The lowest-numbered slice wins when several report in one cycle.
  logic                      log_hit;
  logic      [SliceIdxW-1:0] log_slice;
  err_t                      log_err;
  logic                      log_clear;
  logic                      log_take;
  logic                      log_valid_q;
  err_kind_e                 log_kind_q;
  logic      [    AddrW-1:5] log_addr_q;  // address of the half
  logic      [     SetW-1:0] log_set_q;
  logic      [     WayW-1:0] log_way_q;
  logic      [SliceIdxW-1:0] log_slice_q;
  logic                      log_half_q;
  logic      [     EccW-1:0] log_syndrome_q;
  axi_resp_e                 log_resp_q;
  logic                      kind_ecc;
  logic                      kind_poison;
  logic                      kind_tag;
  logic                      kind_resp;

  always_comb begin
    log_hit   = 1'b0;
    log_slice = '0;
    log_err   = err_q[0];
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (err_valid_q[s] && !log_hit) begin
        log_hit   = 1'b1;
        log_slice = SliceIdxW'(s);
        log_err   = err_q[s];
      end
    end
  end

  assign kind_ecc = (log_err.kind inside {ErrEccCorrected, ErrEccCleanUncorr, ErrEccDirtyUncorr});
  assign kind_poison = (log_err.kind inside {ErrPoisonRead, ErrPoisonFull});
  assign kind_tag = (log_err.kind == ErrTagParity);
  assign kind_resp = (log_err.kind inside {ErrFillResp, ErrWriteThruResp, ErrWriteBackResp});

  assign log_clear = write_en && (addr == RegErrStatus) && wdata[0];
  assign log_take = log_hit && (!log_valid_q || log_clear);

  // Fields that a kind does not record read 0, and a clear empties the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q    <= 1'b0;
      log_kind_q     <= ErrEccCorrected;
      log_addr_q     <= '0;
      log_set_q      <= '0;
      log_way_q      <= '0;
      log_slice_q    <= '0;
      log_half_q     <= 1'b0;
      log_syndrome_q <= '0;
      log_resp_q     <= RespOkay;
    end else if (log_take) begin
      log_valid_q    <= 1'b1;
      log_kind_q     <= log_err.kind;
      log_addr_q     <= '0;
      log_slice_q    <= log_slice;
      log_set_q      <= log_err.set;
      log_way_q      <= (kind_ecc || kind_tag) ? log_err.way : '0;
      log_half_q     <= (kind_ecc || kind_poison) ? log_err.half : 1'b0;
      log_syndrome_q <= kind_ecc ? log_err.syndrome : '0;
      log_resp_q     <= kind_resp ? log_err.resp : RespOkay;
      if (kind_ecc || kind_poison) begin
        log_addr_q <= {log_err.line, log_err.half};
      end else if (kind_resp) begin
        log_addr_q <= {log_err.line, 1'b0};
      end
    end else if (log_clear) begin
      log_valid_q    <= 1'b0;
      log_kind_q     <= ErrEccCorrected;
      log_addr_q     <= '0;
      log_set_q      <= '0;
      log_way_q      <= '0;
      log_slice_q    <= '0;
      log_half_q     <= 1'b0;
      log_syndrome_q <= '0;
      log_resp_q     <= RespOkay;
    end
  end

  // ERROR COUNTS
  localparam logic [ErrCountW-1:0] CountMax = '1;

  logic [ErrCountW-1:0] err_count_q [NumKinds];
  logic                 count_clear;

  assign count_clear = write_en && (addr == RegErrStatus) && wdata[31];

  for (genvar k = 0; k < NumKinds; k++) begin : g_count
    logic [SliceIdxW:0] arrivals;
    logic [ErrCountW:0] sum;

    always_comb begin
      arrivals = '0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        arrivals += (SliceIdxW + 1)'(err_valid_q[s] && (32'(err_q[s].kind) == k));
      end
    end

    assign sum = (count_clear ? '0 : {1'b0, err_count_q[k]}) + (ErrCountW + 1)'(arrivals);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_count_q[k] <= '0;
      end else begin
        err_count_q[k] <= sum[ErrCountW] ? CountMax : sum[ErrCountW-1:0];
      end
    end
  end

  // INTERRUPTS
  logic [NumKinds-1:0] irq_status_q;
  logic [NumKinds-1:0] irq_set;
  logic [NumKinds-1:0] irq_clear;
  logic                irq_q;

  always_comb begin
    irq_set = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (err_valid_q[s]) begin
        irq_set[err_q[s].kind] = 1'b1;
      end
    end
  end

  assign irq_clear = (write_en && addr == RegIrqStatus) ? wdata[NumKinds-1:0] : '0;

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  assign irq_o = irq_q;

  // READ DATA
  always_comb begin
    read_data = '0;
    case (addr)
      RegId: read_data = IdValue;
      RegVersion: read_data = {16'd0, VersionMajor, VersionMinor};
      RegCfgPorts: begin
        read_data = {
          8'(Cfg.NumPartitions), 8'(Cfg.NumSlices), 8'(Cfg.NumMemPorts), 8'(Cfg.NumPorts)
        };
      end
      RegCfgSlice: read_data = {8'(Cfg.LineBytes), 8'(Cfg.NumWays), 16'(Cfg.NumSets)};
      RegCfgTables: begin
        read_data = {8'(Cfg.NumPoison), 8'(Cfg.NumWpt), 8'(Cfg.NumWbb), 8'(Cfg.NumMshrs)};
      end
      RegCfgIngress: begin
        read_data = {8'(Cfg.NumStreams), 8'(Cfg.RobLines), 8'(Cfg.MaxTxns), 8'(Cfg.NumIds)};
      end
      RegCfgMisc: read_data = {8'd0, 8'(Cfg.AddrWidth), 8'(Cfg.PwrGroupWays), 8'(Cfg.NumExcl)};
      RegStatus: read_data[0] = init_done_i;
      RegCtrl: read_data[0] = hash_plain_q;
      RegXbarCtrl: read_data[3:0] = age_limit_q;
      RegPfCtrl: begin
        read_data[0]    = pf_enable_q;
        read_data[15:8] = pf_distance_q;
      end
      RegMshrThreshold: read_data[MshrFieldW-1:0] = mshr_threshold_q;
      RegWrWatermark: read_data[15:0] = {wr_low_q, wr_high_q};
      RegWrAge: read_data[11:0] = wr_age_q;
      RegScrubCtrl: read_data[0] = scrub_enable_q;
      RegScrubInterval: read_data[19:0] = scrub_interval_q;
      RegWayDisable: read_data[NumWays-1:0] = way_disable_q;
      RegMaintCtrl: begin
        read_data[1:0] = maint_op_q;
        read_data[6:4] = maint_scope_q;
      end
      RegMaintFirstLo: read_data[31:6] = maint_first_lo_q;
      RegMaintFirstHi: read_data[7:0] = maint_first_hi_q;
      RegMaintLastLo: read_data[31:6] = maint_last_lo_q;
      RegMaintLastHi: read_data[7:0] = maint_last_hi_q;
      RegMaintPart: read_data[PartW-1:0] = maint_part_q;
      RegMaintSetWay: begin
        read_data[PartSetW-1:0]  = maint_set_q;
        read_data[16+:PartWayW]  = maint_way_q;
        read_data[24+:SliceIdxW] = maint_slice_q;
      end
      RegIrqStatus: read_data[NumKinds-1:0] = irq_status_q;
      RegIrqEnable: begin
        read_data[NumKinds-1:0] = irq_enable_q;
        read_data[IrqMaintBit]  = irq_maint_enable_q;
      end
      RegErrStatus: begin
        read_data[0]    = log_valid_q;
        read_data[11:8] = log_kind_q;
      end
      RegErrAddrLo: read_data[31:5] = log_addr_q[31:5];
      RegErrAddrHi: read_data[AddrW-33:0] = log_addr_q[AddrW-1:32];
      RegErrLoc: begin
        read_data[SetW-1:0]      = log_set_q;
        read_data[16+:WayW]      = log_way_q;
        read_data[24+:SliceIdxW] = log_slice_q;
        read_data[28]            = log_half_q;
      end
      RegErrInfo: begin
        read_data[EccW-1:0] = log_syndrome_q;
        read_data[17:16]    = log_resp_q;
      end
      default: begin
        if (sel_err_count) begin
          read_data[ErrCountW-1:0] = err_count_q[err_kind_sel];
        end else if (sel_part && !addr[2]) begin
          read_data[NumWays-1:0] = part_ways_q[part_sel];
        end else if (sel_part) begin
          read_data[PartQuotaW-1:0] = part_quota_q[part_sel];
          read_data[17:16]          = part_insert_q[part_sel];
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
    cfg_d.pf_enable      = pf_enable_q;
    cfg_d.pf_distance    = pf_distance_q;
    cfg_d.wr_high        = wr_high_q;
    cfg_d.wr_low         = wr_low_q;
    cfg_d.wr_age         = wr_age_q;
    cfg_d.scrub_enable   = scrub_enable_q;
    cfg_d.scrub_interval = scrub_interval_q;
    cfg_d.age_limit      = age_limit_q;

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

  a_ready_one_cycle :
  assert property (apb_rsp_o.pready |=> !apb_rsp_o.pready);
  a_ready_only_in_access :
  assert property (apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);
  a_setup_before_access :
  assert property (apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  a_request_held :
  assert property (apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=> $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata}
  ));
  a_irq_matches :
  assert property (irq_o == $past((irq_status_q & irq_enable_q) != '0));
  a_log_kind_built :
  assert property (log_valid_q |-> BuiltKinds[log_kind_q]);
`endif

endmodule
