// Write queues, drain policy and write issue of a memory port.
module mxl_mem_write #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type mem_req_t = mxl_pkg::mem_req_t,
    parameter type mem_wbeat_t = mxl_pkg::mem_wbeat_t,
    parameter type axi_m_ax_t = mxl_pkg::axi_m_ax_t,
    localparam int unsigned Slices = Cfg.NumSlices / Cfg.NumMemPorts
) (
    input  logic       clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the write age and watermarks are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       drain_i,
    input  logic       read_waiting_i,
    output logic       read_hold_o,

    // Slices
    input logic [Slices-1:0] wr_push_i,
    input mem_req_t wr_req_i[Slices],
    output logic [Slices-1:0] wr_room_o,
    output logic [Slices-1:0] wpull_o,
    input logic [Slices-1:0] wbeat_valid_i,
    input mem_wbeat_t wbeat_i[Slices],
    output logic [Slices-1:0] wbeat_ready_o,
    input logic [Slices-1:0] b_room_i,  // the slice's B queue can take one more write
    output logic [Slices-1:0] issue_o,

    // Memory
    output logic       aw_valid_o,
    output axi_m_ax_t  aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output mem_wbeat_t w_o,
    input  logic       w_ready_i
);

  localparam int unsigned SliceIdxW = mxl_pkg::MemSliceW;
  localparam int unsigned WrCountW = $clog2(Cfg.MemWrDepth + 1);
  localparam int unsigned WaitingW = $clog2(Slices * Cfg.MemWrDepth + 1);
  localparam int unsigned AgeW = $bits(cfg_i.wr_age);
  localparam int unsigned StampW = AgeW + 1;  // one spare bit so an age of wr_age never wraps
  localparam int unsigned WorderDepth = 8;  // AW bursts ahead of their W beats
  localparam logic [2:0] SizeHalf = 3'd5;  // 32 bytes per beat
  localparam logic [7:0] LenLine = 8'd1;  // two beats per line
  localparam logic [3:0] CacheNormal = 4'b0010;  // non-bufferable, so every B is from memory

  typedef logic [SliceIdxW-1:0] slice_idx_t;
  typedef logic [StampW-1:0] stamp_t;

  typedef struct packed {
    mem_req_t req;
    stamp_t   stamp;
  } wr_entry_t;

  typedef struct packed {
    slice_idx_t slice;
    stamp_t     stamp;
  } worder_t;

  typedef struct packed {
    mem_wbeat_t beat;
    stamp_t     stamp;
  } wout_t;

  // WRITE AGE CLOCK
  stamp_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // A write stamped on arrival has waited its age once the clock is that far on
  function automatic logic past_age(stamp_t now, stamp_t stamp, logic [AgeW-1:0] age);
    stamp_t waited;
    waited = now - stamp;
    return waited >= StampW'(age);
  endfunction

  // SLICE QUEUES
  logic      [  Slices-1:0] wr_head_valid;
  wr_entry_t                wr_head       [Slices];
  logic      [  Slices-1:0] wr_pop;
  logic      [  Slices-1:0] wr_aged_q;
  logic      [WrCountW-1:0] wr_count      [Slices];

  for (genvar s = 0; s < Slices; s++) begin : g_slice_queue
    wr_entry_t wr_new;

    assign wr_new.req   = wr_req_i[s];
    assign wr_new.stamp = now_q;

    mxl_fifo #(
        .T    (wr_entry_t),
        .Depth(Cfg.MemWrDepth)
    ) u_wr_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (wr_push_i[s]),
        .in_ready_o (wr_room_o[s]),
        .in_data_i  (wr_new),
        .out_valid_o(wr_head_valid[s]),
        .out_ready_i(wr_pop[s]),
        .out_data_o (wr_head[s]),
        .count_o    (wr_count[s])
    );

    // Head age, registered
    // The flag is cleared in the cycle the head leaves, so it never applies
    // to the entry behind it.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_aged_q[s] <= 1'b0;
      end else begin
        wr_aged_q[s] <= wr_head_valid[s] && !wr_pop[s] &&
            past_age(now_q, wr_head[s].stamp, cfg_i.wr_age);
      end
    end
  end

  // DRAIN POLICY
  logic [WaitingW-1:0] wr_waiting;
  logic                drain_q;
  logic                watermark_q;
  logic                watermark;
  logic                write_go;

  always_comb begin
    wr_waiting = '0;
    for (int unsigned s = 0; s < Slices; s++) begin
      wr_waiting += WaitingW'(wr_count[s]);
    end
  end

  // Drain from the high watermark down to the low one
  // The count is compared in the cycle it changes, so a drain stops with
  // exactly the low watermark left waiting.
  assign watermark = (32'(wr_waiting) >= 32'(cfg_i.wr_high)) ||
      (watermark_q && (32'(wr_waiting) > 32'(cfg_i.wr_low)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q     <= 1'b0;
      watermark_q <= 1'b0;
    end else begin
      drain_q     <= drain_i;
      watermark_q <= watermark;
    end
  end

  assign write_go = drain_q || watermark || !read_waiting_i;

  // WRITE ISSUE
  logic       [Slices-1:0] wr_ready;
  logic       [Slices-1:0] wr_candidates;
  logic       [Slices-1:0] wr_grant;
  slice_idx_t              wr_grant_idx;
  logic                    wr_grant_valid;
  logic                    aw_room;
  logic                    worder_room;
  logic                    wr_accept;
  axi_m_ax_t               aw_new;
  logic       [Slices-1:0] wpull_q;

  assign wr_ready = wr_head_valid & b_room_i;

  // An aged write goes even while reads wait, ahead of any younger one.
  always_comb begin
    if ((wr_ready & wr_aged_q) != '0) begin
      wr_candidates = wr_ready & wr_aged_q;
    end else if (write_go) begin
      wr_candidates = wr_ready;
    end else begin
      wr_candidates = '0;
    end
  end

  mxl_rr_arb #(
      .N       (Slices),
      .AgeWidth(1)
  ) u_wr_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wr_candidates),
      .age_limit_i  (1'b0),
      .ack_i        (wr_accept),
      .grant_o      (wr_grant),
      .grant_idx_o  (wr_grant_idx),
      .grant_valid_o(wr_grant_valid)
  );

  assign wr_accept = wr_grant_valid && aw_room && worder_room;
  assign wr_pop    = wr_accept ? wr_grant : '0;
  assign issue_o   = wr_pop;

  // Writes start at the line base
  always_comb begin
    aw_new       = '0;
    aw_new.id    = {wr_grant_idx, wr_head[wr_grant_idx].req.src, wr_head[wr_grant_idx].req.idx};
    aw_new.addr  = {wr_head[wr_grant_idx].req.line, 6'd0};
    aw_new.len   = LenLine;
    aw_new.size  = SizeHalf;
    aw_new.burst = mxl_pkg::BurstIncr;
    aw_new.cache = CacheNormal;
  end

  mxl_skid #(
      .T(axi_m_ax_t)
  ) u_aw_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_accept),
      .in_ready_o (aw_room),
      .in_data_i  (aw_new),
      .out_valid_o(aw_valid_o),
      .out_ready_i(aw_ready_i),
      .out_data_o (aw_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wpull_q <= '0;
    end else begin
      wpull_q <= wr_pop;
    end
  end

  assign wpull_o = wpull_q;

  // WRITE DATA
  // W beats follow the order of the AW bursts, so the slice of every issued
  // write is queued until its last beat is sent.
  worder_t                             worder_new;
  worder_t                             worder_head;
  logic                                worder_valid;
  logic                                worder_pop;
  logic                                w_room;
  logic                                w_in_valid;
  wout_t                               w_in;
  wout_t                               w_out;

  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(WorderDepth+1)-1:0] worder_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign worder_new.slice = wr_grant_idx;
  assign worder_new.stamp = wr_head[wr_grant_idx].stamp;

  mxl_fifo #(
      .T    (worder_t),
      .Depth(WorderDepth)
  ) u_worder_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wr_accept),
      .in_ready_o (worder_room),
      .in_data_i  (worder_new),
      .out_valid_o(worder_valid),
      .out_ready_i(worder_pop),
      .out_data_o (worder_head),
      .count_o    (worder_count)
  );

  assign w_in_valid = worder_valid && wbeat_valid_i[worder_head.slice];
  assign w_in.beat  = wbeat_i[worder_head.slice];
  assign w_in.stamp = worder_head.stamp;
  assign worder_pop = w_in_valid && w_room && w_in.beat.last;

  for (genvar s = 0; s < Slices; s++) begin : g_wbeat_ready
    assign wbeat_ready_o[s] = worder_valid && (worder_head.slice == slice_idx_t'(s)) && w_room;
  end

  mxl_skid #(
      .T(wout_t)
  ) u_w_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_room),
      .in_data_i  (w_in),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o (w_out)
  );

  assign w_o = w_out.beat;

  // ISSUED WRITE AGE
  // A write keeps its age until memory takes its last beat, and the oldest
  // issued write is either in the W register or at the head of the AW order.
  logic worder_aged;
  logic wout_aged;
  logic issued_aged_q;

  assign worder_aged = worder_valid && !worder_pop && past_age(
      now_q, worder_head.stamp, cfg_i.wr_age
  );
  assign wout_aged = w_valid_o && !(w_ready_i && w_out.beat.last) && past_age(
      now_q, w_out.stamp, cfg_i.wr_age
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_aged_q <= 1'b0;
    end else begin
      issued_aged_q <= worder_aged || wout_aged;
    end
  end

  // No read is issued while an aged write still has data to send. A memory
  // that gives R the shared data path would otherwise hold its W beats off for
  // as long as reads keep arriving.
  assign read_hold_o = issued_aged_q || ((wr_aged_q & wr_ready) != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_push_with_room :
  assert property ((wr_push_i & ~wr_room_o) == '0);

  for (genvar s = 0; s < Slices; s++) begin : g_assert_slice
    a_wbeat_only_after_pull :
    assert property (wbeat_valid_i[s] && wbeat_ready_o[s] |-> worder_valid);
  end
`endif

endmodule
