// System cache top level: ingress ports, crossbar, slices, memory ports and control.
module mxl_top #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type axi_s_req_t = mxl_pkg::axi_s_req_t,
    parameter type axi_s_rsp_t = mxl_pkg::axi_s_rsp_t,
    parameter type axi_s_ax_t = mxl_pkg::axi_s_ax_t,
    parameter type axi_s_r_t = mxl_pkg::axi_s_r_t,
    parameter type axi_s_b_t = mxl_pkg::axi_s_b_t,
    parameter type axi_m_ax_t = mxl_pkg::axi_m_ax_t,
    parameter type axi_m_req_t = mxl_pkg::axi_m_req_t,
    parameter type axi_m_rsp_t = mxl_pkg::axi_m_rsp_t,
    parameter type apb_req_t = mxl_pkg::apb_req_t,
    parameter type apb_rsp_t = mxl_pkg::apb_rsp_t,
    parameter type xbar_req_t = mxl_pkg::xbar_req_t,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type xbar_wdata_t = mxl_pkg::xbar_wdata_t,
    parameter type wdata_t = mxl_pkg::wdata_t,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type xbar_rsp_t = mxl_pkg::xbar_rsp_t,
    parameter type mem_req_t = mxl_pkg::mem_req_t,
    parameter type mem_wbeat_t = mxl_pkg::mem_wbeat_t,
    parameter type mem_rsp_t = mxl_pkg::mem_rsp_t,
    parameter type excl_tap_t = mxl_pkg::excl_tap_t,
    parameter type excl_verdict_t = mxl_pkg::excl_verdict_t,
    parameter type maint_cmd_t = mxl_pkg::maint_cmd_t,
    parameter type maint_req_t = mxl_pkg::maint_req_t,
    parameter type maint_status_t = mxl_pkg::maint_status_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type pf_train_t = mxl_pkg::pf_train_t,
    parameter type pf_req_t = mxl_pkg::pf_req_t,
    localparam int unsigned PwrGroups = Cfg.NumWays / Cfg.PwrGroupWays
) (
    input  logic                       clk_i,
    // The synchronizer's own assertions read the raw reset on the clock
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  axi_s_req_t                 s_axi_req_i[   Cfg.NumPorts],
    output axi_s_rsp_t                 s_axi_rsp_o[   Cfg.NumPorts],
    output axi_m_req_t                 m_axi_req_o[Cfg.NumMemPorts],
    input  axi_m_rsp_t                 m_axi_rsp_i[Cfg.NumMemPorts],
    input  apb_req_t                   apb_req_i,
    output apb_rsp_t                   apb_rsp_o,
    output logic                       irq_o,
    output logic       [PwrGroups-1:0] pwr_down_o
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumMemPorts = Cfg.NumMemPorts;
  localparam int unsigned SlicesPerMemPort = NumSlices / NumMemPorts;

  if (NumSlices != NumMemPorts * SlicesPerMemPort) begin : g_bad_mem_ports
    $error("mxl_top: slices must divide evenly among the memory ports");
  end

  // RESET
  logic rst_n;

  mxl_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CONTROL
  cfg_bcast_t                    cfg;
  logic          [NumSlices-1:0] init_done;
  logic                          enable_q;
  event_t                        slice_event     [NumSlices];
  logic          [NumSlices-1:0] slice_err_valid;
  err_t                          slice_err       [NumSlices];

  logic                          maint_req_valid;
  maint_req_t                    maint_req;
  logic                          maint_req_ready;
  maint_status_t                 maint_status;

  mxl_ctrl #(
      .Cfg           (Cfg),
      .apb_req_t     (apb_req_t),
      .apb_rsp_t     (apb_rsp_t),
      .cfg_bcast_t   (cfg_bcast_t),
      .event_t       (event_t),
      .err_t         (err_t),
      .maint_req_t   (maint_req_t),
      .maint_status_t(maint_status_t)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .cfg_o            (cfg),
      .init_done_i      (enable_q),
      .event_i          (slice_event),
      .err_valid_i      (slice_err_valid),
      .err_i            (slice_err),
      .irq_o            (irq_o),
      .maint_req_valid_o(maint_req_valid),
      .maint_req_o      (maint_req),
      .maint_req_ready_i(maint_req_ready),
      .maint_status_i   (maint_status)
  );

  // Ingress opens once every slice has cleared its tags
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= &init_done;
    end
  end

  // Prefetches that allocated in any slice, for the prefetchers' throttle
  typedef logic [$clog2(NumSlices+1)-1:0] alloc_count_t;

  alloc_count_t pf_alloc;
  alloc_count_t pf_alloc_q;

  always_comb begin
    pf_alloc = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      pf_alloc = pf_alloc + alloc_count_t'(slice_event[s].prefetch);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pf_alloc_q <= '0;
    end else begin
      pf_alloc_q <= pf_alloc;
    end
  end

  // MAINTENANCE
  logic       [  NumSlices-1:0] maint_valid;
  maint_cmd_t                   maint_cmd;
  logic       [  NumSlices-1:0] maint_ready;
  logic       [  NumSlices-1:0] maint_done;
  logic       [  NumSlices-1:0] maint_wb_err;
  logic       [  NumSlices-1:0] maint_drain;
  logic       [Cfg.NumWays-1:0] way_hold;
  cfg_bcast_t                   slice_cfg;

  mxl_maint #(
      .Cfg           (Cfg),
      .maint_req_t   (maint_req_t),
      .maint_status_t(maint_status_t),
      .maint_cmd_t   (maint_cmd_t),
      .cfg_bcast_t   (cfg_bcast_t)
  ) u_maint (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .req_valid_i   (maint_req_valid),
      .req_i         (maint_req),
      .req_ready_o   (maint_req_ready),
      .status_o      (maint_status),
      .slice_valid_o (maint_valid),
      .slice_cmd_o   (maint_cmd),
      .slice_ready_i (maint_ready),
      .slice_done_i  (maint_done),
      .slice_wb_err_i(maint_wb_err),
      .way_hold_o    (way_hold),
      .pwr_down_o    (pwr_down_o)
  );

  // Ways that are powering up stay out of allocation in every slice.
  always_comb begin
    slice_cfg             = cfg;
    slice_cfg.way_disable = cfg.way_disable | way_hold;
  end

  // INGRESS PORTS
  logic        [ NumPorts-1:0] xbar_req_valid;
  xbar_req_t                   xbar_req         [NumPorts];
  logic        [NumSlices-1:0] xbar_req_credit  [NumPorts];
  logic        [ NumPorts-1:0] xbar_wdata_valid;
  xbar_wdata_t                 xbar_wdata       [NumPorts];
  logic        [NumSlices-1:0] xbar_wdata_credit[NumPorts];
  logic        [ NumPorts-1:0] port_rsp_valid;
  rsp_t                        port_rsp         [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_ingress
    logic      pf_train_valid;
    pf_train_t pf_train;
    logic      pf_valid;
    pf_req_t   pf;
    logic      pf_ready;
    logic      pf_sent;

    mxl_ingress #(
        .Cfg         (Cfg),
        .PortIdx     (p),
        .axi_s_req_t (axi_s_req_t),
        .axi_s_rsp_t (axi_s_rsp_t),
        .axi_s_ax_t  (axi_s_ax_t),
        .axi_s_r_t   (axi_s_r_t),
        .axi_s_b_t   (axi_s_b_t),
        .line_req_t  (line_req_t),
        .wdata_t     (wdata_t),
        .xbar_req_t  (xbar_req_t),
        .xbar_wdata_t(xbar_wdata_t),
        .rsp_t       (rsp_t),
        .cfg_bcast_t (cfg_bcast_t),
        .pf_train_t  (pf_train_t),
        .pf_req_t    (pf_req_t)
    ) u_ingress (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .enable_i           (enable_q),
        .cfg_i              (cfg),
        .axi_req_i          (s_axi_req_i[p]),
        .axi_rsp_o          (s_axi_rsp_o[p]),
        .xbar_req_valid_o   (xbar_req_valid[p]),
        .xbar_req_o         (xbar_req[p]),
        .xbar_req_credit_i  (xbar_req_credit[p]),
        .xbar_wdata_valid_o (xbar_wdata_valid[p]),
        .xbar_wdata_o       (xbar_wdata[p]),
        .xbar_wdata_credit_i(xbar_wdata_credit[p]),
        .rsp_valid_i        (port_rsp_valid[p]),
        .rsp_i              (port_rsp[p]),
        .pf_train_valid_o   (pf_train_valid),
        .pf_train_o         (pf_train),
        .pf_valid_i         (pf_valid),
        .pf_i               (pf),
        .pf_ready_o         (pf_ready),
        .pf_sent_o          (pf_sent)
    );

    mxl_prefetch #(
        .Cfg        (Cfg),
        .pf_train_t (pf_train_t),
        .pf_req_t   (pf_req_t),
        .cfg_bcast_t(cfg_bcast_t)
    ) u_prefetch (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .cfg_i        (cfg),
        .train_valid_i(pf_train_valid),
        .train_i      (pf_train),
        .pf_valid_o   (pf_valid),
        .pf_o         (pf),
        .pf_ready_i   (pf_ready),
        .pf_sent_i    (pf_sent),
        .alloc_i      (pf_alloc_q)
    );
  end

  // CROSSBAR
  logic      [NumSlices-1:0] slice_req_valid;
  line_req_t                 slice_req         [NumSlices];
  logic      [NumSlices-1:0] slice_req_ready;
  logic      [NumSlices-1:0] slice_wdata_valid;
  wdata_t                    slice_wdata       [NumSlices];
  logic      [NumSlices-1:0] slice_wdata_ready;
  logic      [NumSlices-1:0] slice_rsp_valid;
  xbar_rsp_t                 slice_rsp         [NumSlices];
  logic      [ NumPorts-1:0] slice_rsp_credit  [NumSlices];
  logic      [NumSlices-1:0] excl_tap_valid;
  excl_tap_t                 excl_tap          [NumSlices];

  mxl_xbar #(
      .Cfg         (Cfg),
      .cfg_bcast_t (cfg_bcast_t),
      .xbar_req_t  (xbar_req_t),
      .line_req_t  (line_req_t),
      .xbar_wdata_t(xbar_wdata_t),
      .wdata_t     (wdata_t),
      .xbar_rsp_t  (xbar_rsp_t),
      .rsp_t       (rsp_t),
      .excl_tap_t  (excl_tap_t)
  ) u_xbar (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .req_valid_i        (xbar_req_valid),
      .req_i              (xbar_req),
      .req_credit_o       (xbar_req_credit),
      .wdata_valid_i      (xbar_wdata_valid),
      .wdata_i            (xbar_wdata),
      .wdata_credit_o     (xbar_wdata_credit),
      .rsp_valid_o        (port_rsp_valid),
      .rsp_o              (port_rsp),
      .slice_req_valid_o  (slice_req_valid),
      .slice_req_o        (slice_req),
      .slice_req_ready_i  (slice_req_ready),
      .slice_wdata_valid_o(slice_wdata_valid),
      .slice_wdata_o      (slice_wdata),
      .slice_wdata_ready_i(slice_wdata_ready),
      .slice_rsp_valid_i  (slice_rsp_valid),
      .slice_rsp_i        (slice_rsp),
      .slice_rsp_credit_o (slice_rsp_credit),
      .excl_tap_valid_o   (excl_tap_valid),
      .excl_tap_o         (excl_tap)
  );

  // SLICES
  logic          [NumSlices-1:0] mem_rd_req_valid;
  mem_req_t                      mem_rd_req         [NumSlices];
  logic          [NumSlices-1:0] mem_rd_req_ready;
  logic          [NumSlices-1:0] mem_wr_req_valid;
  mem_req_t                      mem_wr_req         [NumSlices];
  logic          [NumSlices-1:0] mem_wr_req_ready;
  logic          [NumSlices-1:0] mem_wpull;
  logic          [NumSlices-1:0] mem_wbeat_valid;
  mem_wbeat_t                    mem_wbeat          [NumSlices];
  logic          [NumSlices-1:0] mem_wbeat_ready;
  logic          [NumSlices-1:0] mem_rsp_valid;
  mem_rsp_t                      mem_rsp            [NumSlices];

  // EXCLUSIVE MONITOR
  logic          [NumSlices-1:0] excl_verdict_valid;
  excl_verdict_t                 excl_verdict       [NumSlices];

  mxl_excl_monitor #(
      .Cfg           (Cfg),
      .excl_tap_t    (excl_tap_t),
      .excl_verdict_t(excl_verdict_t)
  ) u_excl_monitor (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tap_valid_i    (excl_tap_valid),
      .tap_i          (excl_tap),
      .verdict_valid_o(excl_verdict_valid),
      .verdict_o      (excl_verdict)
  );

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    mxl_slice #(
        .Cfg           (Cfg),
        .SliceIdx      (s),
        .line_req_t    (line_req_t),
        .wdata_t       (wdata_t),
        .rsp_t         (rsp_t),
        .xbar_rsp_t    (xbar_rsp_t),
        .mem_req_t     (mem_req_t),
        .mem_wbeat_t   (mem_wbeat_t),
        .mem_rsp_t     (mem_rsp_t),
        .excl_verdict_t(excl_verdict_t),
        .maint_cmd_t   (maint_cmd_t),
        .cfg_bcast_t   (cfg_bcast_t),
        .event_t       (event_t),
        .err_t         (err_t)
    ) u_slice (
        .clk_i               (clk_i),
        .rst_ni              (rst_n),
        .cfg_i               (slice_cfg),
        .init_done_o         (init_done[s]),
        .req_valid_i         (slice_req_valid[s]),
        .req_i               (slice_req[s]),
        .req_ready_o         (slice_req_ready[s]),
        .wdata_valid_i       (slice_wdata_valid[s]),
        .wdata_i             (slice_wdata[s]),
        .wdata_ready_o       (slice_wdata_ready[s]),
        .rsp_valid_o         (slice_rsp_valid[s]),
        .rsp_o               (slice_rsp[s]),
        .rsp_credit_i        (slice_rsp_credit[s]),
        .excl_verdict_valid_i(excl_verdict_valid[s]),
        .excl_verdict_i      (excl_verdict[s]),
        .mem_rd_req_valid_o  (mem_rd_req_valid[s]),
        .mem_rd_req_o        (mem_rd_req[s]),
        .mem_rd_req_ready_i  (mem_rd_req_ready[s]),
        .mem_wr_req_valid_o  (mem_wr_req_valid[s]),
        .mem_wr_req_o        (mem_wr_req[s]),
        .mem_wr_req_ready_i  (mem_wr_req_ready[s]),
        .mem_wpull_i         (mem_wpull[s]),
        .mem_wbeat_valid_o   (mem_wbeat_valid[s]),
        .mem_wbeat_o         (mem_wbeat[s]),
        .mem_wbeat_ready_i   (mem_wbeat_ready[s]),
        .mem_rsp_valid_i     (mem_rsp_valid[s]),
        .mem_rsp_i           (mem_rsp[s]),
        .maint_valid_i       (maint_valid[s]),
        .maint_i             (maint_cmd),
        .maint_ready_o       (maint_ready[s]),
        .maint_done_o        (maint_done[s]),
        .maint_wb_err_o      (maint_wb_err[s]),
        .maint_drain_o       (maint_drain[s]),
        .event_o             (slice_event[s]),
        .err_valid_o         (slice_err_valid[s]),
        .err_o               (slice_err[s])
    );
  end

  // MEMORY PORTS
  for (genvar m = 0; m < NumMemPorts; m++) begin : g_mem_port
    localparam int unsigned First = m * SlicesPerMemPort;

    logic       [SlicesPerMemPort-1:0] rd_req_valid;
    mem_req_t                          rd_req       [SlicesPerMemPort];
    logic       [SlicesPerMemPort-1:0] wr_req_valid;
    mem_req_t                          wr_req       [SlicesPerMemPort];
    logic       [SlicesPerMemPort-1:0] wbeat_valid;
    mem_wbeat_t                        wbeat        [SlicesPerMemPort];
    mem_rsp_t                          rsp          [SlicesPerMemPort];

    for (genvar j = 0; j < SlicesPerMemPort; j++) begin : g_local
      assign rd_req_valid[j]  = mem_rd_req_valid[First+j];
      assign rd_req[j]        = mem_rd_req[First+j];
      assign wr_req_valid[j]  = mem_wr_req_valid[First+j];
      assign wr_req[j]        = mem_wr_req[First+j];
      assign wbeat_valid[j]   = mem_wbeat_valid[First+j];
      assign wbeat[j]         = mem_wbeat[First+j];
      assign mem_rsp[First+j] = rsp[j];
    end

    mxl_mem_port #(
        .Cfg        (Cfg),
        .PortIdx    (m),
        .cfg_bcast_t(cfg_bcast_t),
        .mem_req_t  (mem_req_t),
        .mem_wbeat_t(mem_wbeat_t),
        .mem_rsp_t  (mem_rsp_t),
        .axi_m_ax_t (axi_m_ax_t),
        .axi_m_req_t(axi_m_req_t),
        .axi_m_rsp_t(axi_m_rsp_t)
    ) u_mem_port (
        .clk_i               (clk_i),
        .rst_ni              (rst_n),
        .cfg_i               (cfg),
        .drain_i             (|maint_drain[First+:SlicesPerMemPort]),
        .slice_rd_req_valid_i(rd_req_valid),
        .slice_rd_req_i      (rd_req),
        .slice_rd_req_ready_o(mem_rd_req_ready[First+:SlicesPerMemPort]),
        .slice_wr_req_valid_i(wr_req_valid),
        .slice_wr_req_i      (wr_req),
        .slice_wr_req_ready_o(mem_wr_req_ready[First+:SlicesPerMemPort]),
        .slice_wpull_o       (mem_wpull[First+:SlicesPerMemPort]),
        .slice_wbeat_valid_i (wbeat_valid),
        .slice_wbeat_i       (wbeat),
        .slice_wbeat_ready_o (mem_wbeat_ready[First+:SlicesPerMemPort]),
        .slice_rsp_valid_o   (mem_rsp_valid[First+:SlicesPerMemPort]),
        .slice_rsp_o         (rsp),
        .axi_req_o           (m_axi_req_o[m]),
        .axi_rsp_i           (m_axi_rsp_i[m])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_n);
  // verilog_format: on

  a_no_ingress_before_init :
  assert property (!enable_q |-> xbar_req_valid == '0 && xbar_wdata_valid == '0);
  a_irq_known :
  assert property (!$isunknown(irq_o));

  // The slices read the broadcast in S3 without a register, and a walk pass
  // enters S0 only while the engine is busy, so no prefetch is looked up with
  // prefetching on during an invalidating walk of every set.
  a_walk_all_holds_prefetch :
  assert property (maint_status.busy && maint_cmd.scope == mxl_pkg::ScopeAll &&
                   maint_cmd.op inside {mxl_pkg::MaintInvalidate, mxl_pkg::MaintCleanInvalidate} |->
                   !cfg.pf_enable);

  // Checked from the second cycle of reset, because at power-up the flops
  // hold random values until the first rising edge under reset.
  for (genvar m = 0; m < NumMemPorts; m++) begin : g_assert_mem
    a_no_request_in_reset :
    assert property (@(posedge clk_i) disable iff (1'b0) !rst_n ##1 !rst_n |->
                     !m_axi_req_o[m].ar_valid && !m_axi_req_o[m].aw_valid &&
                     !m_axi_req_o[m].w_valid);
  end
`endif

endmodule
