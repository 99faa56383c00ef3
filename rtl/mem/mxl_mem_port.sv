// AXI4 memory manager shared by two slices, reads first and writes drained between watermarks.
module mxl_mem_port #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned PortIdx = 0,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type mem_req_t = mxl_pkg::mem_req_t,
    parameter type mem_wbeat_t = mxl_pkg::mem_wbeat_t,
    parameter type mem_rsp_t = mxl_pkg::mem_rsp_t,
    parameter type axi_m_ax_t = mxl_pkg::axi_m_ax_t,
    parameter type axi_m_req_t = mxl_pkg::axi_m_req_t,
    parameter type axi_m_rsp_t = mxl_pkg::axi_m_rsp_t,
    localparam int unsigned Slices = Cfg.NumSlices / Cfg.NumMemPorts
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
    input logic       drain_i,

    // Slices
    input  logic       [Slices-1:0] slice_rd_req_valid_i,
    input  mem_req_t                slice_rd_req_i      [Slices],
    output logic       [Slices-1:0] slice_rd_req_ready_o,
    input  logic       [Slices-1:0] slice_wr_req_valid_i,
    input  mem_req_t                slice_wr_req_i      [Slices],
    output logic       [Slices-1:0] slice_wr_req_ready_o,
    output logic       [Slices-1:0] slice_wpull_o,
    input  logic       [Slices-1:0] slice_wbeat_valid_i,
    input  mem_wbeat_t              slice_wbeat_i       [Slices],
    output logic       [Slices-1:0] slice_wbeat_ready_o,
    output logic       [Slices-1:0] slice_rsp_valid_o,
    output mem_rsp_t                slice_rsp_o         [Slices],

    // Memory
    output axi_m_req_t axi_req_o,
    input  axi_m_rsp_t axi_rsp_i
);

  localparam int unsigned SliceIdxW = mxl_pkg::MemSliceW;
  localparam int unsigned WrCountW = $clog2(Cfg.MemWrDepth + 1);
  localparam int unsigned ReadDepth = 2;
  localparam logic [2:0] SizeHalf = 3'd5;  // 32 bytes per beat
  localparam logic [7:0] LenLine = 8'd1;  // two beats per line
  localparam logic [3:0] CacheNormal = 4'b0010;  // non-bufferable, so every B is from memory

  if (PortIdx >= Cfg.NumMemPorts) begin : g_bad_port
    $error("mxl_mem_port: PortIdx out of range");
  end

  typedef logic [SliceIdxW-1:0] slice_idx_t;

  typedef struct packed {
    mxl_pkg::mem_src_e src;
    logic [mxl_pkg::MemIdxW-1:0] idx;
    mxl_pkg::axi_resp_e resp;
  } b_entry_t;

  // OUT OF RESET
  // R and B are taken in every cycle once reset has ended.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end
  // READ QUEUES
  logic     [Slices-1:0] rd_head_valid;
  mem_req_t              rd_head       [Slices];
  logic     [Slices-1:0] rd_pop;
  logic     [Slices-1:0] wr_room;
  logic     [Slices-1:0] wr_push;

  for (genvar s = 0; s < Slices; s++) begin : g_slice_queue
    logic rd_room;
    logic rd_push;

    // Occupancy of the read queue is not needed beyond its ready.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(ReadDepth+1)-1:0] rd_count;
    /* verilator lint_on UNUSEDSIGNAL */

    // Each channel's ready is its own queue's room, a register
    assign slice_rd_req_ready_o[s] = rd_room;
    assign slice_wr_req_ready_o[s] = wr_room[s];
    assign rd_push = slice_rd_req_valid_i[s] && rd_room;
    assign wr_push[s] = slice_wr_req_valid_i[s] && wr_room[s];

    mxl_fifo #(
        .T    (mem_req_t),
        .Depth(ReadDepth)
    ) u_rd_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (rd_push),
        .in_ready_o (rd_room),
        .in_data_i  (slice_rd_req_i[s]),
        .out_valid_o(rd_head_valid[s]),
        .out_ready_i(rd_pop[s]),
        .out_data_o (rd_head[s]),
        .count_o    (rd_count)
    );
  end

  // READ ISSUE
  logic                    read_hold;
  logic       [Slices-1:0] rd_requests;
  logic       [Slices-1:0] rd_grant;
  slice_idx_t              rd_grant_idx;
  logic                    rd_grant_valid;
  logic                    ar_room;
  logic                    rd_accept;
  axi_m_ax_t               ar_new;
  axi_m_ax_t               ar_out;
  logic                    ar_valid;

  assign rd_requests = read_hold ? '0 : rd_head_valid;

  mxl_rr_arb #(
      .N       (Slices),
      .AgeWidth(1)
  ) u_rd_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (rd_requests),
      .age_limit_i  (1'b0),
      .ack_i        (rd_accept),
      .grant_o      (rd_grant),
      .grant_idx_o  (rd_grant_idx),
      .grant_valid_o(rd_grant_valid)
  );

  assign rd_accept = rd_grant_valid && ar_room;
  assign rd_pop    = rd_accept ? rd_grant : '0;

  // Reads wrap from the critical half
  always_comb begin
    ar_new       = '0;
    ar_new.id    = {rd_grant_idx, rd_head[rd_grant_idx].src, rd_head[rd_grant_idx].idx};
    ar_new.addr  = {rd_head[rd_grant_idx].line, rd_head[rd_grant_idx].crit_half, 5'd0};
    ar_new.len   = LenLine;
    ar_new.size  = SizeHalf;
    ar_new.burst = mxl_pkg::BurstWrap;
    ar_new.cache = CacheNormal;
  end

  mxl_skid #(
      .T(axi_m_ax_t)
  ) u_ar_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_grant_valid),
      .in_ready_o (ar_room),
      .in_data_i  (ar_new),
      .out_valid_o(ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (ar_out)
  );

  // WRITES
  logic                    read_waiting;
  logic       [Slices-1:0] wr_pop;
  logic       [Slices-1:0] wr_room_out;  // B queue can take one more write
  logic                    aw_valid;
  axi_m_ax_t               aw_out;
  logic                    w_valid;
  mem_wbeat_t              w_out;

  assign read_waiting = (rd_head_valid != '0) || ar_valid;

  mxl_mem_write #(
      .Cfg        (Cfg),
      .cfg_bcast_t(cfg_bcast_t),
      .mem_req_t  (mem_req_t),
      .mem_wbeat_t(mem_wbeat_t),
      .axi_m_ax_t (axi_m_ax_t)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .drain_i       (drain_i),
      .read_waiting_i(read_waiting),
      .read_hold_o   (read_hold),
      .wr_push_i     (wr_push),
      .wr_req_i      (slice_wr_req_i),
      .wr_room_o     (wr_room),
      .wpull_o       (slice_wpull_o),
      .wbeat_valid_i (slice_wbeat_valid_i),
      .wbeat_i       (slice_wbeat_i),
      .wbeat_ready_o (slice_wbeat_ready_o),
      .b_room_i      (wr_room_out),
      .issue_o       (wr_pop),
      .aw_valid_o    (aw_valid),
      .aw_o          (aw_out),
      .aw_ready_i    (axi_rsp_i.aw_ready),
      .w_valid_o     (w_valid),
      .w_o           (w_out),
      .w_ready_i     (axi_rsp_i.w_ready)
  );

  // AXI REQUEST
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar_out;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.aw       = aw_out;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w.data   = w_out.data;
    axi_req_o.w.strb   = w_out.strb;
    axi_req_o.w.last   = w_out.last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.r_ready  = ready_q;
    axi_req_o.b_ready  = ready_q;
  end

  // RETURN ROUTING
  // A B that meets an R beat for the same slice waits in a queue sized for
  // every write that slice can have outstanding, because B is never stalled.
  slice_idx_t r_slice;
  slice_idx_t b_slice;
  logic       r_fire;
  logic       b_fire;

  assign r_fire  = axi_rsp_i.r_valid && ready_q;
  assign b_fire  = axi_rsp_i.b_valid && ready_q;
  assign r_slice = axi_rsp_i.r.id[mxl_pkg::MemIdW-1-:SliceIdxW];
  assign b_slice = axi_rsp_i.b.id[mxl_pkg::MemIdW-1-:SliceIdxW];

  for (genvar s = 0; s < Slices; s++) begin : g_return
    localparam slice_idx_t SliceId = slice_idx_t'(s);

    logic                    r_here;
    logic                    b_push;
    logic                    b_pop;
    b_entry_t                b_new;
    logic                    b_head_valid;
    b_entry_t                b_head;
    logic                    b_room;
    logic     [WrCountW-1:0] outstanding_q;
    logic                    rsp_valid_q;
    mem_rsp_t                rsp_q;

    /* verilator lint_off UNUSEDSIGNAL */
    logic     [WrCountW-1:0] b_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign r_here     = r_fire && (r_slice == SliceId);
    assign b_push     = b_fire && (b_slice == SliceId);
    assign b_pop      = b_head_valid && !r_here;
    assign b_new.src  = mxl_pkg::mem_src_e'(axi_rsp_i.b.id[mxl_pkg::MemIdxW]);
    assign b_new.idx  = axi_rsp_i.b.id[mxl_pkg::MemIdxW-1:0];
    assign b_new.resp = axi_rsp_i.b.resp;

    mxl_fifo #(
        .T    (b_entry_t),
        .Depth(Cfg.MemWrDepth)
    ) u_b_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (b_push),
        .in_ready_o (b_room),
        .in_data_i  (b_new),
        .out_valid_o(b_head_valid),
        .out_ready_i(b_pop),
        .out_data_o (b_head),
        .count_o    (b_count)
    );

    // Writes issued and not yet answered to the slice
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
      end else if (wr_pop[s] && !b_pop) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (b_pop && !wr_pop[s]) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end

    assign wr_room_out[s] = (32'(outstanding_q) < Cfg.MemWrDepth);

    // Response register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_valid_q <= 1'b0;
      end else begin
        rsp_valid_q <= r_here || b_head_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (r_here) begin
        rsp_q.write <= 1'b0;
        rsp_q.src   <= mxl_pkg::mem_src_e'(axi_rsp_i.r.id[mxl_pkg::MemIdxW]);
        rsp_q.idx   <= axi_rsp_i.r.id[mxl_pkg::MemIdxW-1:0];
        rsp_q.resp  <= axi_rsp_i.r.resp;
        rsp_q.last  <= axi_rsp_i.r.last;
        rsp_q.data  <= axi_rsp_i.r.data;
      end else if (b_head_valid) begin
        rsp_q.write <= 1'b1;
        rsp_q.src   <= b_head.src;
        rsp_q.idx   <= b_head.idx;
        rsp_q.resp  <= b_head.resp;
        rsp_q.last  <= 1'b1;
      end
    end

    assign slice_rsp_valid_o[s] = rsp_valid_q;
    assign slice_rsp_o[s]       = rsp_q;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  // AXI4 manager rules
  a_ar_held :
  assert property (axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  a_aw_held :
  assert property (axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  a_w_held :
  assert property (axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  a_valid_known :
  assert property (!$isunknown(
      {
        axi_req_o.ar_valid,
        axi_req_o.aw_valid,
        axi_req_o.w_valid,
        axi_req_o.r_ready,
        axi_req_o.b_ready
      }
  ));
  a_r_known :
  assert property (axi_rsp_i.r_valid |-> !$isunknown({axi_rsp_i.r.id, axi_rsp_i.r.last}));
  a_b_known :
  assert property (axi_rsp_i.b_valid |-> !$isunknown(axi_rsp_i.b.id));
  a_r_slice_in_range :
  assert property (axi_rsp_i.r_valid |-> 32'(r_slice) < Slices);
  a_b_slice_in_range :
  assert property (axi_rsp_i.b_valid |-> 32'(b_slice) < Slices);

  // Every write is two beats, and the slice marks the second as last
  logic w_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_second_q <= 1'b0;
    end else if (axi_req_o.w_valid && axi_rsp_i.w_ready) begin
      w_second_q <= !w_second_q;
    end
  end

  a_w_last_on_second_beat :
  assert property (axi_req_o.w_valid |-> axi_req_o.w.last == w_second_q);

  // Unique IDs among outstanding transactions, reads and writes together
  localparam int unsigned NumIds = 2 ** mxl_pkg::MemIdW;
  logic [NumIds-1:0] id_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
    end else begin
      if (axi_req_o.ar_valid && axi_rsp_i.ar_ready) begin
        id_busy_q[axi_req_o.ar.id] <= 1'b1;
      end
      if (axi_req_o.aw_valid && axi_rsp_i.aw_ready) begin
        id_busy_q[axi_req_o.aw.id] <= 1'b1;
      end
      if (axi_rsp_i.r_valid && axi_rsp_i.r.last) begin
        id_busy_q[axi_rsp_i.r.id] <= 1'b0;
      end
      if (axi_rsp_i.b_valid) begin
        id_busy_q[axi_rsp_i.b.id] <= 1'b0;
      end
    end
  end

  a_ar_id_unique :
  assert property (axi_req_o.ar_valid && axi_rsp_i.ar_ready |-> !id_busy_q[axi_req_o.ar.id]);
  a_aw_id_unique :
  assert property (axi_req_o.aw_valid && axi_rsp_i.aw_ready |-> !id_busy_q[axi_req_o.aw.id]);
  a_ar_aw_distinct :
  assert property (axi_req_o.ar_valid && axi_rsp_i.ar_ready &&
                   axi_req_o.aw_valid && axi_rsp_i.aw_ready |->
                   axi_req_o.ar.id != axi_req_o.aw.id);
  a_r_expected :
  assert property (axi_rsp_i.r_valid |-> id_busy_q[axi_rsp_i.r.id]);
  a_b_expected :
  assert property (axi_rsp_i.b_valid |-> id_busy_q[axi_rsp_i.b.id]);

  // Aged writes go ahead of reads
  a_read_held :
  assert property (read_hold |-> !rd_accept);

  // Slice handshakes
  for (genvar s = 0; s < Slices; s++) begin : g_assert_slice
    a_slice_rd_req_kind :
    assert property (slice_rd_req_valid_i[s] |-> slice_rd_req_i[s].write === 1'b0);
    a_slice_wr_req_kind :
    assert property (slice_wr_req_valid_i[s] |-> slice_wr_req_i[s].write === 1'b1);
    a_b_queue_room :
    assert property (g_return[s].b_push |-> g_return[s].b_room);
    a_outstanding_bounds_queue :
    assert property (32'(g_return[s].b_count) <= 32'(g_return[s].outstanding_q));
  end
`endif

endmodule
