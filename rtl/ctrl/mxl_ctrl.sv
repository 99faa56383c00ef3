// APB4 register block: decode and access timing, interrupts, and the control sub-blocks.
module mxl_ctrl #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type apb_req_t = mxl_pkg::apb_req_t,
    parameter type apb_rsp_t = mxl_pkg::apb_rsp_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type maint_req_t = mxl_pkg::maint_req_t,
    parameter type maint_status_t = mxl_pkg::maint_status_t
) (
    input  logic                              clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // pprot and pstrb are ignored, as the register map states.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                          apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                          apb_rsp_o,
    output cfg_bcast_t                        cfg_o,
    input  logic                              init_done_i,
    input  event_t                            event_i          [Cfg.NumSlices],
    input  logic          [Cfg.NumSlices-1:0] err_valid_i,
    input  err_t                              err_i            [Cfg.NumSlices],
    output logic                              irq_o,
    output logic                              maint_req_valid_o,
    output maint_req_t                        maint_req_o,
    input  logic                              maint_req_ready_i,
    input  maint_status_t                     maint_status_i
);

  import mxl_pkg::*;
  import mxl_ctrl_pkg::*;

  localparam int unsigned NumParts = Cfg.NumPartitions;
  localparam int unsigned NumKinds = NumErrKinds;

  localparam reg_data_t IdValue = 32'h4D58_4C43;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // ADDRESS DECODE
  // Registers are words, and address bits 1:0 are ignored.
  reg_addr_t             addr;
  logic                  mapped;
  logic                  sel_err_count;
  logic                  sel_part;
  logic                  sel_cnt;
  logic      [PartW-1:0] cnt_part;
  logic      [      2:0] cnt_counter;

  assign addr = {apb_req_i.paddr[ApbAddrW-1:2], 2'b00};
  assign sel_err_count = (addr[11:6] == RegErrCount[11:6]) && (32'(addr[5:2]) < NumKinds);
  assign sel_part = (addr[11:7] == RegPartBase[11:7]) && (32'(addr[6:3]) < NumParts);
  assign cnt_part = addr[6+:PartW];
  assign cnt_counter = addr[5:3];
  assign sel_cnt       = (addr[11:10] == RegCntBase[11:10]) && (32'(cnt_counter) < NumCounters) &&
      (32'(addr[9:6]) < NumParts);

  always_comb begin
    case (addr)
      RegId, RegVersion, RegCfgPorts, RegCfgSlice, RegCfgTables, RegCfgIngress, RegCfgMisc,
      RegStatus, RegCtrl, RegXbarCtrl, RegPfCtrl, RegMshrThreshold, RegWrWatermark, RegWrAge,
      RegScrubCtrl, RegScrubInterval, RegWayDisable, RegPwrStatus, RegTrimStatus, RegMaintCtrl,
      RegMaintStatus, RegMaintFirstLo, RegMaintFirstHi, RegMaintLastLo, RegMaintLastHi,
      RegMaintPart, RegMaintSetWay, RegPwrWake, RegIrqStatus, RegIrqEnable, RegCntCtrl,
      RegErrStatus, RegErrAddrLo, RegErrAddrHi, RegErrLoc, RegErrInfo:
      mapped = 1'b1;
      default: mapped = sel_err_count || sel_part || sel_cnt;
    endcase
  end

  // APB ACCESS
  // A register read takes one wait state and a counter read two. The counter
  // read starts in the setup phase, because its RAM word takes two cycles.
  // If the setup phase fell in reset, the read answers 0 at once, which is
  // what reset leaves in every counter. The refusal is decided with the read
  // data, so that pslverr and the write agree.
  logic      access;
  logic      counter_read;
  logic      respond;
  logic      write_en;
  logic      refused;
  logic      ready_q;
  logic      counter_start;
  logic      counter_started_q;
  logic      counter_valid;
  reg_data_t read_data;
  reg_data_t counter_data;
  reg_data_t rdata_q;
  logic      slverr_q;
  reg_data_t wdata;
  logic      busy;

  assign wdata = apb_req_i.pwdata;
  assign access = apb_req_i.psel && apb_req_i.penable;
  assign counter_read = sel_cnt && !apb_req_i.pwrite;
  assign counter_start = apb_req_i.psel && !apb_req_i.penable && counter_read;
  assign respond = access && !ready_q && (!counter_read || counter_valid || !counter_started_q);
  assign write_en = access && ready_q && apb_req_i.pwrite && !slverr_q;

  assign refused = apb_req_i.pwrite && busy &&
      ((addr == RegMaintCtrl && wdata[MaintStartBit]) || addr == RegWayDisable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q           <= 1'b0;
      counter_started_q <= 1'b0;
      slverr_q          <= 1'b0;
      rdata_q           <= '0;
    end else begin
      ready_q           <= respond;
      counter_started_q <= (counter_started_q || counter_start) && !respond;
      if (respond) begin
        slverr_q <= !mapped || refused;
        if (apb_req_i.pwrite || !mapped) begin
          rdata_q <= '0;
        end else begin
          rdata_q <= counter_read ? counter_data : read_data;
        end
      end
    end
  end

  assign apb_rsp_o.pready  = ready_q;
  assign apb_rsp_o.prdata  = rdata_q;
  assign apb_rsp_o.pslverr = slverr_q;

  // CONTROL REGISTERS AND PARTITION TABLE
  reg_data_t                    regs_rdata;
  logic       [Cfg.NumWays-1:0] way_disable;
  logic                         start;
  maint_req_t                   start_req;
  logic                         ways_off;
  logic       [Cfg.NumWays-1:0] ways_new;
  logic       [   NumParts-1:0] shrink;
  logic                         pf_hold;

  mxl_ctrl_regs #(
      .Cfg        (Cfg),
      .cfg_bcast_t(cfg_bcast_t),
      .maint_req_t(maint_req_t)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (write_en),
      .addr_i       (addr),
      .wdata_i      (wdata),
      .rdata_o      (regs_rdata),
      .cfg_o        (cfg_o),
      .way_disable_o(way_disable),
      .start_o      (start),
      .start_req_o  (start_req),
      .ways_off_o   (ways_off),
      .ways_new_o   (ways_new),
      .shrink_o     (shrink),
      .pf_hold_i    (pf_hold)
  );

  // MAINTENANCE REQUESTS
  reg_data_t maint_rdata;
  logic      maint_done;

  mxl_ctrl_maint #(
      .Cfg           (Cfg),
      .maint_req_t   (maint_req_t),
      .maint_status_t(maint_status_t)
  ) u_maint (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .start_req_i      (start_req),
      .ways_off_i       (ways_off),
      .ways_new_i       (ways_new),
      .shrink_i         (shrink),
      .status_clear_i   ((write_en && addr == RegMaintStatus) ? wdata[2:1] : 2'b00),
      .way_disable_i    (way_disable),
      .addr_i           (addr),
      .rdata_o          (maint_rdata),
      .busy_o           (busy),
      .done_event_o     (maint_done),
      .pf_hold_o        (pf_hold),
      .maint_req_valid_o(maint_req_valid_o),
      .maint_req_o      (maint_req_o),
      .maint_req_ready_i(maint_req_ready_i),
      .maint_status_i   (maint_status_i)
  );

  // ERROR LOG
  reg_data_t                log_rdata;
  logic      [NumKinds-1:0] kind_seen;

  mxl_ctrl_errlog #(
      .Cfg  (Cfg),
      .err_t(err_t)
  ) u_errlog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .err_valid_i  (err_valid_i),
      .err_i        (err_i),
      .log_clear_i  (write_en && addr == RegErrStatus && wdata[0]),
      .count_clear_i(write_en && addr == RegErrStatus && wdata[31]),
      .addr_i       (addr),
      .rdata_o      (log_rdata),
      .kind_seen_o  (kind_seen)
  );

  // PER-PARTITION COUNTERS
  logic [31:0] cnt_lo;
  logic [15:0] cnt_hi;

  mxl_ctrl_counters #(
      .Cfg    (Cfg),
      .event_t(event_t)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .event_i       (event_i),
      .clear_i       (write_en && addr == RegCntCtrl && wdata[0]),
      .read_i        (counter_start),
      .read_part_i   (cnt_part),
      .read_counter_i(cnt_counter),
      .read_valid_o  (counter_valid),
      .capture_i     (respond && counter_read && counter_started_q && !addr[2]),
      .read_lo_o     (cnt_lo),
      .read_hi_o     (cnt_hi)
  );

  always_comb begin
    if (!counter_started_q) begin
      counter_data = '0;
    end else begin
      counter_data = addr[2] ? {16'd0, cnt_hi} : cnt_lo;
    end
  end

  // INTERRUPTS
  logic [NumKinds-1:0] irq_enable_q;
  logic                irq_maint_enable_q;
  logic [NumKinds-1:0] irq_status_q;
  logic                irq_maint_q;
  logic                irq_status_write;
  logic                irq_q;

  assign irq_status_write = write_en && addr == RegIrqStatus;

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q       <= '0;
      irq_maint_enable_q <= 1'b0;
      irq_status_q       <= '0;
      irq_maint_q        <= 1'b0;
      irq_q              <= 1'b0;
    end else begin
      if (write_en && addr == RegIrqEnable) begin
        irq_enable_q       <= wdata[NumKinds-1:0];
        irq_maint_enable_q <= wdata[IrqMaintBit];
      end
      irq_status_q <= (irq_status_q & ~(irq_status_write ? wdata[NumKinds-1:0] : '0)) | kind_seen;
      irq_maint_q <= (irq_maint_q && !(irq_status_write && wdata[IrqMaintBit])) || maint_done;
      irq_q <= ((irq_status_q & irq_enable_q) != '0) || (irq_maint_q && irq_maint_enable_q);
    end
  end

  assign irq_o = irq_q;

  // READ DATA
  reg_data_t local_rdata;

  always_comb begin
    local_rdata = '0;
    case (addr)
      RegId: local_rdata = IdValue;
      RegVersion: local_rdata = {16'd0, VersionMajor, VersionMinor};
      RegCfgPorts: begin
        local_rdata = {
          8'(Cfg.NumPartitions), 8'(Cfg.NumSlices), 8'(Cfg.NumMemPorts), 8'(Cfg.NumPorts)
        };
      end
      RegCfgSlice: local_rdata = {8'(Cfg.LineBytes), 8'(Cfg.NumWays), 16'(Cfg.NumSets)};
      RegCfgTables: begin
        local_rdata = {8'(Cfg.NumPoison), 8'(Cfg.NumWpt), 8'(Cfg.NumWbb), 8'(Cfg.NumMshrs)};
      end
      RegCfgIngress: begin
        local_rdata = {8'(Cfg.NumStreams), 8'(Cfg.RobLines), 8'(Cfg.MaxTxns), 8'(Cfg.NumIds)};
      end
      RegCfgMisc: local_rdata = {8'd0, 8'(Cfg.AddrWidth), 8'(Cfg.PwrGroupWays), 8'(Cfg.NumExcl)};
      RegStatus: local_rdata[0] = init_done_i;
      RegIrqStatus: begin
        local_rdata[NumKinds-1:0] = irq_status_q;
        local_rdata[IrqMaintBit]  = irq_maint_q;
      end
      RegIrqEnable: begin
        local_rdata[NumKinds-1:0] = irq_enable_q;
        local_rdata[IrqMaintBit]  = irq_maint_enable_q;
      end
      default: ;
    endcase
  end

  assign read_data = local_rdata | regs_rdata | maint_rdata | log_rdata;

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
  assert property (irq_o == $past(
      ((irq_status_q & irq_enable_q) != '0) || (irq_maint_q && irq_maint_enable_q)
  ));
  a_read_data_disjoint :
  assert property ((regs_rdata & (maint_rdata | log_rdata)) == '0 && (maint_rdata & log_rdata) == '0);
`endif

endmodule
