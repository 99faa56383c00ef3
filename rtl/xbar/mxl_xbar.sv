// Crossbar between the ingress ports and the slices, with credits and aging arbitration.
module mxl_xbar #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type xbar_req_t = mxl_pkg::xbar_req_t,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type xbar_wdata_t = mxl_pkg::xbar_wdata_t,
    parameter type wdata_t = mxl_pkg::wdata_t,
    parameter type xbar_rsp_t = mxl_pkg::xbar_rsp_t,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type excl_tap_t = mxl_pkg::excl_tap_t
) (
    input logic       clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Every unit reads only its own fields of the broadcast.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_bcast_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ingress side
    input  logic        [ Cfg.NumPorts-1:0] req_valid_i,
    input  xbar_req_t                       req_i         [Cfg.NumPorts],
    output logic        [Cfg.NumSlices-1:0] req_credit_o  [Cfg.NumPorts],
    input  logic        [ Cfg.NumPorts-1:0] wdata_valid_i,
    input  xbar_wdata_t                     wdata_i       [Cfg.NumPorts],
    output logic        [Cfg.NumSlices-1:0] wdata_credit_o[Cfg.NumPorts],
    output logic        [ Cfg.NumPorts-1:0] rsp_valid_o,
    output rsp_t                            rsp_o         [Cfg.NumPorts],

    // Slice side
    output logic      [Cfg.NumSlices-1:0] slice_req_valid_o,
    output line_req_t                     slice_req_o        [Cfg.NumSlices],
    input  logic      [Cfg.NumSlices-1:0] slice_req_ready_i,
    output logic      [Cfg.NumSlices-1:0] slice_wdata_valid_o,
    output wdata_t                        slice_wdata_o      [Cfg.NumSlices],
    input  logic      [Cfg.NumSlices-1:0] slice_wdata_ready_i,
    input  logic      [Cfg.NumSlices-1:0] slice_rsp_valid_i,
    input  xbar_rsp_t                     slice_rsp_i        [Cfg.NumSlices],
    output logic      [ Cfg.NumPorts-1:0] slice_rsp_credit_o [Cfg.NumSlices],
    output logic      [Cfg.NumSlices-1:0] excl_tap_valid_o,
    output excl_tap_t                     excl_tap_o         [Cfg.NumSlices]
);

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  // The aging limit is programmed in units of four cycles.
  localparam int unsigned AgeW = $bits(cfg_i.age_limit) + 2;
  localparam int unsigned PortIdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned SliceIdxW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned ReqCountW = $clog2(Cfg.XbarReqDepth + 1);
  localparam int unsigned WdataCountW = $clog2(Cfg.XbarWdataDepth + 1);
  localparam int unsigned RspCountW = $clog2(Cfg.XbarRspDepth + 1);

  typedef logic [NumPorts-1:0] port_vec_t;
  typedef logic [NumSlices-1:0] slice_vec_t;

  logic [AgeW-1:0] age_limit;

  assign age_limit = {cfg_i.age_limit, 2'b00};

  // REQUEST NETWORK MIDPOINT
  // One register per port, so a flit crosses at most half the die in a cycle.
  logic        [NumPorts-1:0] req_mid_valid_q;
  xbar_req_t                  req_mid_q         [NumPorts];
  logic        [NumPorts-1:0] wdata_mid_valid_q;
  xbar_wdata_t                wdata_mid_q       [NumPorts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_mid_valid_q   <= '0;
      wdata_mid_valid_q <= '0;
    end else begin
      req_mid_valid_q   <= req_valid_i;
      wdata_mid_valid_q <= wdata_valid_i;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_req_mid
    always_ff @(posedge clk_i) begin
      if (req_valid_i[p]) begin
        req_mid_q[p] <= req_i[p];
      end
      if (wdata_valid_i[p]) begin
        wdata_mid_q[p] <= wdata_i[p];
      end
    end
  end

  // SLICE INPUTS
  // Each slice input holds a two-flit queue per source port. Requests and
  // write data are offered straight from the port choice, and a grant that
  // the slice has not taken is held, so the offer stays stable. A request
  // that finds its queue empty is offered as it arrives. The slice registers
  // a request before it decides on it, so the port choice ends there.
  port_vec_t req_push     [NumSlices];
  port_vec_t req_pop      [NumSlices];
  port_vec_t req_room     [NumSlices];
  port_vec_t wdata_push   [NumSlices];
  port_vec_t wdata_pop    [NumSlices];
  port_vec_t wdata_room   [NumSlices];
  port_vec_t req_freed_q  [NumSlices];
  port_vec_t wdata_freed_q[NumSlices];

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_in
    port_vec_t                req_head_valid;
    line_req_t                req_head           [NumPorts];
    port_vec_t                req_offer_valid;
    port_vec_t                req_enqueue;
    line_req_t                req_offer          [NumPorts];
    logic      [PortIdxW-1:0] req_grant_idx;
    logic                     req_grant_valid;
    logic                     req_accept;
    logic                     req_out_ready;
    port_vec_t                req_candidates;
    port_vec_t                req_grant;
    logic                     req_held_q;
    port_vec_t                req_held_grant_q;
    line_req_t                req_out;
    port_vec_t                wdata_head_valid;
    wdata_t                   wdata_head         [NumPorts];
    port_vec_t                wdata_candidates;
    logic      [PortIdxW-1:0] wdata_grant_idx;
    logic                     wdata_grant_valid;
    logic                     wdata_accept;
    port_vec_t                wdata_grant;
    logic                     wdata_held_q;
    port_vec_t                wdata_held_grant_q;
    wdata_t                   wdata_out;
    logic                     tap_valid_q;
    excl_tap_t                tap_q;
    logic                     admit;

    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      localparam logic [SliceIdxW-1:0] SliceId = SliceIdxW'(s);

      // Occupancy is bounded by the credits, so the counts are not needed.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [  ReqCountW-1:0] req_count;
      logic [WdataCountW-1:0] wdata_count;
      /* verilator lint_on UNUSEDSIGNAL */

      assign req_push[s][p]   = req_mid_valid_q[p] && (req_mid_q[p].slice == SliceId);
      assign wdata_push[s][p] = wdata_mid_valid_q[p] && (wdata_mid_q[p].slice == SliceId);

      mxl_fifo #(
          .T    (line_req_t),
          .Depth(Cfg.XbarReqDepth)
      ) u_req_fifo (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (req_enqueue[p]),
          .in_ready_o (req_room[s][p]),
          .in_data_i  (req_mid_q[p].req),
          .out_valid_o(req_head_valid[p]),
          .out_ready_i(req_pop[s][p]),
          .out_data_o (req_head[p]),
          .count_o    (req_count)
      );

      mxl_fifo #(
          .T    (wdata_t),
          .Depth(Cfg.XbarWdataDepth)
      ) u_wdata_fifo (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (wdata_push[s][p]),
          .in_ready_o (wdata_room[s][p]),
          .in_data_i  (wdata_mid_q[p].wdata),
          .out_valid_o(wdata_head_valid[p]),
          .out_ready_i(wdata_pop[s][p]),
          .out_data_o (wdata_head[p]),
          .count_o    (wdata_count)
      );

      assign req_pop[s][p]      = req_accept && req_grant[p];
      assign wdata_pop[s][p]    = wdata_accept && wdata_grant[p];

      // A request that finds its queue empty bypasses it
      assign req_offer_valid[p] = req_head_valid[p] || req_push[s][p];
      assign req_offer[p]       = req_head_valid[p] ? req_head[p] : req_mid_q[p].req;
      assign req_enqueue[p]     = req_push[s][p] && (req_head_valid[p] || !req_pop[s][p]);
    end

    // Request arbitration
    assign req_out_ready = slice_req_ready_i[s];
    assign req_accept = req_grant_valid && req_out_ready;
    assign req_candidates = req_held_q ? req_held_grant_q : req_offer_valid;

    mxl_rr_arb #(
        .N       (NumPorts),
        .AgeWidth(AgeW)
    ) u_req_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (req_candidates),
        .age_limit_i  (age_limit),
        .ack_i        (req_accept),
        .grant_o      (req_grant),
        .grant_idx_o  (req_grant_idx),
        .grant_valid_o(req_grant_valid)
    );

    assign req_out              = req_offer[req_grant_idx];
    assign slice_req_valid_o[s] = req_grant_valid;
    assign slice_req_o[s]       = req_out;

    // Request grant the slice has not taken yet
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_held_q       <= 1'b0;
        req_held_grant_q <= '0;
      end else begin
        req_held_q       <= req_grant_valid && !req_out_ready;
        req_held_grant_q <= req_grant;
      end
    end

    // Write-data arbitration
    assign wdata_candidates = wdata_held_q ? wdata_held_grant_q : wdata_head_valid;

    mxl_rr_arb #(
        .N       (NumPorts),
        .AgeWidth(AgeW)
    ) u_wdata_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (wdata_candidates),
        .age_limit_i  (age_limit),
        .ack_i        (wdata_accept),
        .grant_o      (wdata_grant),
        .grant_idx_o  (wdata_grant_idx),
        .grant_valid_o(wdata_grant_valid)
    );

    assign wdata_accept           = wdata_grant_valid && slice_wdata_ready_i[s];
    assign slice_wdata_valid_o[s] = wdata_grant_valid;
    assign wdata_out              = wdata_head[wdata_grant_idx];
    assign slice_wdata_o[s]       = wdata_out;

    // Write-data grant the slice has not taken yet
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wdata_held_q       <= 1'b0;
        wdata_held_grant_q <= '0;
      end else begin
        wdata_held_q       <= wdata_grant_valid && !slice_wdata_ready_i[s];
        wdata_held_grant_q <= wdata_grant;
      end
    end

    // Freed entries, first register of the credit return
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_freed_q[s]   <= '0;
        wdata_freed_q[s] <= '0;
      end else begin
        req_freed_q[s]   <= req_pop[s];
        wdata_freed_q[s] <= wdata_pop[s];
      end
    end

    // Exclusive-monitor tap
    // The tap follows the order in which the slice admits requests, which is
    // the order the monitor must see for each line.
    assign admit = slice_req_valid_o[s] && slice_req_ready_i[s] &&
        (slice_req_o[s].op == mxl_pkg::ReqWrite || slice_req_o[s].excl);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tap_valid_q <= 1'b0;
      end else begin
        tap_valid_q <= admit;
      end
    end

    always_ff @(posedge clk_i) begin
      if (admit) begin
        tap_q.write  <= (slice_req_o[s].op == mxl_pkg::ReqWrite);
        tap_q.excl   <= slice_req_o[s].excl;
        tap_q.port   <= slice_req_o[s].port;
        tap_q.axi_id <= slice_req_o[s].axi_id;
        tap_q.line   <= slice_req_o[s].line;
      end
    end

    assign excl_tap_valid_o[s] = tap_valid_q;
    assign excl_tap_o[s]       = tap_q;
  end

  // CREDIT RETURN TO THE PORTS
  logic [NumSlices-1:0] req_credit_q  [NumPorts];
  logic [NumSlices-1:0] wdata_credit_q[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_credit_ret
    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          req_credit_q[p][s]   <= 1'b0;
          wdata_credit_q[p][s] <= 1'b0;
        end else begin
          req_credit_q[p][s]   <= req_freed_q[s][p];
          wdata_credit_q[p][s] <= wdata_freed_q[s][p];
        end
      end
    end

    assign req_credit_o[p]   = req_credit_q[p];
    assign wdata_credit_o[p] = wdata_credit_q[p];
  end

  // RESPONSE NETWORK MIDPOINT
  slice_vec_t rsp_mid_valid_q;
  xbar_rsp_t  rsp_mid_q       [NumSlices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_mid_valid_q <= '0;
    end else begin
      rsp_mid_valid_q <= slice_rsp_valid_i;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_rsp_mid
    always_ff @(posedge clk_i) begin
      if (slice_rsp_valid_i[s]) begin
        rsp_mid_q[s] <= slice_rsp_i[s];
      end
    end
  end

  // PORT OUTPUTS
  // Each port end holds a two-flit queue per slice. A flit that finds its
  // queue empty is offered to the arbiter in the cycle it arrives and enters
  // the queue only if it loses. The arbiter output is registered on entry to
  // the reorder buffer, so it is not registered again here.
  slice_vec_t rsp_push   [NumPorts];
  slice_vec_t rsp_pop    [NumPorts];
  slice_vec_t rsp_room   [NumPorts];
  slice_vec_t rsp_freed_q[NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_out
    slice_vec_t                 rsp_head_valid;
    rsp_t                       rsp_head        [NumSlices];
    slice_vec_t                 rsp_grant;
    logic       [SliceIdxW-1:0] rsp_grant_idx;
    logic                       rsp_grant_valid;

    for (genvar s = 0; s < NumSlices; s++) begin : g_slice
      localparam logic [PortIdxW-1:0] PortId = PortIdxW'(p);

      logic rsp_arrive;
      logic rsp_queued;
      rsp_t rsp_queue_head;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [RspCountW-1:0] rsp_count;
      /* verilator lint_on UNUSEDSIGNAL */

      assign rsp_arrive = rsp_mid_valid_q[s] && (rsp_mid_q[s].port == PortId);
      assign rsp_push[p][s] = rsp_arrive && (rsp_queued || !rsp_grant[s]);

      mxl_fifo #(
          .T    (rsp_t),
          .Depth(Cfg.XbarRspDepth)
      ) u_rsp_fifo (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (rsp_push[p][s]),
          .in_ready_o (rsp_room[p][s]),
          .in_data_i  (rsp_mid_q[s].rsp),
          .out_valid_o(rsp_queued),
          .out_ready_i(rsp_pop[p][s]),
          .out_data_o (rsp_queue_head),
          .count_o    (rsp_count)
      );

      assign rsp_head_valid[s] = rsp_queued || rsp_arrive;
      assign rsp_head[s]       = rsp_queued ? rsp_queue_head : rsp_mid_q[s].rsp;
      assign rsp_pop[p][s]     = rsp_grant[s] && rsp_queued;
    end

    // The reorder buffer takes a beat every cycle, so a grant is a pop.
    mxl_rr_arb #(
        .N       (NumSlices),
        .AgeWidth(AgeW)
    ) u_rsp_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (rsp_head_valid),
        .age_limit_i  (age_limit),
        .ack_i        (rsp_grant_valid),
        .grant_o      (rsp_grant),
        .grant_idx_o  (rsp_grant_idx),
        .grant_valid_o(rsp_grant_valid)
    );

    assign rsp_valid_o[p] = rsp_grant_valid;
    assign rsp_o[p]       = rsp_head[rsp_grant_idx];

    // A bypassed flit frees its credit as a queued one does
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_freed_q[p] <= '0;
      end else begin
        rsp_freed_q[p] <= rsp_grant_valid ? rsp_grant : '0;
      end
    end
  end

  // CREDIT RETURN TO THE SLICES
  logic [NumPorts-1:0] rsp_credit_q[NumSlices];

  for (genvar s = 0; s < NumSlices; s++) begin : g_rsp_credit
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rsp_credit_q[s][p] <= 1'b0;
        end else begin
          rsp_credit_q[s][p] <= rsp_freed_q[p][s];
        end
      end
    end

    assign slice_rsp_credit_o[s] = rsp_credit_q[s];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  // A flit arrives only with a credit, so a full queue is never written.
  for (genvar s = 0; s < NumSlices; s++) begin : g_assert_slice
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      a_req_credit_respected :
      assert property (req_push[s][p] |-> req_room[s][p]);
      a_wdata_credit_respected :
      assert property (wdata_push[s][p] |-> wdata_room[s][p]);
      a_rsp_credit_respected :
      assert property (rsp_push[p][s] |-> rsp_room[p][s]);
    end

    a_slice_req_held :
    assert property (slice_req_valid_o[s] && !slice_req_ready_i[s] |=>
                     slice_req_valid_o[s] && $stable(
        g_slice_in[s].req_out
    ));
    a_slice_wdata_held :
    assert property (slice_wdata_valid_o[s] && !slice_wdata_ready_i[s] |=>
                     slice_wdata_valid_o[s] && $stable(
        g_slice_in[s].wdata_out
    ));
    a_slice_rsp_port_known :
    assert property (slice_rsp_valid_i[s] |-> !$isunknown(
        slice_rsp_i[s].port
    ) && 32'(slice_rsp_i[s].port) < NumPorts);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_assert_port
    a_req_slice_known :
    assert property (req_valid_i[p] |-> !$isunknown(
        req_i[p].slice
    ) && 32'(req_i[p].slice) < NumSlices);
    a_wdata_slice_known :
    assert property (wdata_valid_i[p] |-> !$isunknown(
        wdata_i[p].slice
    ) && 32'(wdata_i[p].slice) < NumSlices);
    a_rsp_valid_known :
    assert property (!$isunknown(rsp_valid_o[p]));
  end
`endif

endmodule
