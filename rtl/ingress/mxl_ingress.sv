// AXI4 subordinate port that splits bursts into line requests for the slices.
module mxl_ingress #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned PortIdx = 0,
    parameter type axi_s_req_t = mxl_pkg::axi_s_req_t,
    parameter type axi_s_rsp_t = mxl_pkg::axi_s_rsp_t,
    parameter type axi_s_ax_t = mxl_pkg::axi_s_ax_t,
    parameter type axi_w_t = mxl_pkg::axi_w_t,
    parameter type axi_s_r_t = mxl_pkg::axi_s_r_t,
    parameter type axi_s_b_t = mxl_pkg::axi_s_b_t,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type wdata_t = mxl_pkg::wdata_t,
    parameter type xbar_req_t = mxl_pkg::xbar_req_t,
    parameter type xbar_wdata_t = mxl_pkg::xbar_wdata_t,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    parameter type pf_train_t = mxl_pkg::pf_train_t,
    parameter type pf_req_t = mxl_pkg::pf_req_t
) (
    input  logic                            clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            enable_i,
    // Only the hash mode and the prefetch enable are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  axi_s_req_t                      axi_req_i,
    output axi_s_rsp_t                      axi_rsp_o,
    output logic                            xbar_req_valid_o,
    output xbar_req_t                       xbar_req_o,
    input  logic        [Cfg.NumSlices-1:0] xbar_req_credit_i,
    output logic                            xbar_wdata_valid_o,
    output xbar_wdata_t                     xbar_wdata_o,
    input  logic        [Cfg.NumSlices-1:0] xbar_wdata_credit_i,
    input  logic                            rsp_valid_i,
    input  rsp_t                            rsp_i,
    output logic                            pf_train_valid_o,
    output pf_train_t                       pf_train_o,
    input  logic                            pf_valid_i,
    input  pf_req_t                         pf_i,
    output logic                            pf_ready_o,
    output logic                            pf_sent_o
);

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned AddrWidth = Cfg.AddrWidth;
  localparam int unsigned LineBytes = Cfg.LineBytes;
  localparam int unsigned OffsetWidth = unsigned'($clog2(Cfg.LineBytes));
  localparam int unsigned LineWidth = AddrWidth - OffsetWidth;
  localparam int unsigned SliceWidth = unsigned'($clog2(Cfg.NumSlices));
  localparam int unsigned SlotWidth = unsigned'($clog2(Cfg.RobLines));
  localparam int unsigned TrackWidth = unsigned'($clog2(Cfg.MaxTxns));
  localparam int unsigned BeatsWidth = 9;
  localparam int unsigned TxnCountWidth = unsigned'($clog2(Cfg.MaxTxns + 1));
  localparam int unsigned ReqCreditWidth = unsigned'($clog2(Cfg.XbarReqDepth + 1));
  localparam int unsigned LostWidth = 2;
  localparam int unsigned QueueCountWidth = unsigned'($clog2(Cfg.MaxTxns + 1));
  localparam int unsigned BusBytesLog = unsigned'($clog2(Cfg.DataWidth / 8));
  localparam logic [2:0] MaxSize = BusBytesLog[2:0];
  localparam logic [TxnCountWidth-1:0] MaxTxns = TxnCountWidth'(Cfg.MaxTxns);
  localparam logic [ReqCreditWidth-1:0] ReqDepth = ReqCreditWidth'(Cfg.XbarReqDepth);
  localparam logic [LostWidth-1:0] LostLimit = LostWidth'(2);

  typedef logic [SliceWidth-1:0] slice_t;
  typedef logic [TrackWidth-1:0] track_t;

  // Allocate hint of a modifiable access with either allocate bit set
  function automatic logic alloc_hint(logic [3:1] cache);
    return cache[1] && (cache[2] || cache[3]);
  endfunction

  // ACCEPTANCE
  // Ready is held low in reset, while the slices initialize, and at the
  // outstanding limit. The last free transaction goes to AR and AW in turn.
  // The enable is registered here, so that no path runs from it to the
  // ready outputs, and the port opens and closes a cycle after it.
  logic                         open_q;
  logic     [TxnCountWidth-1:0] txn_count_q;
  logic                         last_to_aw_q;
  logic                         at_last;
  logic                         ar_room;
  logic                         aw_room;
  logic                         ar_fifo_ready;
  logic                         aw_fifo_ready;
  logic                         ar_ready;
  logic                         aw_ready;
  logic                         w_ready;
  logic                         ar_fire;
  logic                         aw_fire;
  logic                         r_done;
  logic                         b_done;
  logic                         r_valid;
  axi_s_r_t                     r_beat;
  logic                         b_valid;
  axi_s_b_t                     b_resp;

  assign at_last  = (txn_count_q == MaxTxns - 1'b1);
  assign ar_room  = (txn_count_q < MaxTxns - 1'b1) || (at_last && !last_to_aw_q);
  assign aw_room  = (txn_count_q < MaxTxns - 1'b1) || (at_last && last_to_aw_q);
  assign ar_ready = open_q && ar_fifo_ready && ar_room;
  assign aw_ready = open_q && aw_fifo_ready && aw_room;
  assign ar_fire  = axi_req_i.ar_valid && ar_ready;
  assign aw_fire  = axi_req_i.aw_valid && aw_ready;
  assign r_done   = r_valid && axi_req_i.r_ready && r_beat.last;
  assign b_done   = b_valid && axi_req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      txn_count_q  <= '0;
      last_to_aw_q <= 1'b0;
    end else begin
      open_q <= enable_i;
      txn_count_q <= txn_count_q + TxnCountWidth'(ar_fire) + TxnCountWidth'(aw_fire)
                   - TxnCountWidth'(r_done) - TxnCountWidth'(b_done);
      if (at_last) begin
        last_to_aw_q <= !last_to_aw_q;
      end
    end
  end

  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready  = w_ready;
    axi_rsp_o.r_valid  = r_valid;
    axi_rsp_o.r        = r_beat;
    axi_rsp_o.b_valid  = b_valid;
    axi_rsp_o.b        = b_resp;
  end

  // CREDITS
  logic   [ReqCreditWidth-1:0] req_credit_q   [NumSlices];
  logic   [     NumSlices-1:0] req_credit_ok;
  logic                        req_credit_all;
  logic                        req_issue;
  slice_t                      req_slice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        req_credit_q[slice] <= ReqDepth;
      end
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        req_credit_q[slice] <= req_credit_q[slice]
            + ReqCreditWidth'(xbar_req_credit_i[slice])
            - ReqCreditWidth'(req_issue && (req_slice == slice_t'(slice)));
      end
    end
  end

  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      req_credit_ok[slice] = (req_credit_q[slice] != '0);
    end
  end

  assign req_credit_all = &req_credit_ok;

  // READ SPLIT
  // A burst that finds the AR queue empty is split straight from the AR
  // channel in its handshake cycle. It issues then only while every slice
  // has a credit, which keeps the address hash off the issue decision. It
  // enters the queue in any case, so that the queue write does not wait for
  // the splitter. A burst that left whole is dropped from the queue head in
  // the next cycle. The splitter registers load in every bypass cycle and
  // are read only if the first piece left.
  // The AR channel has a splitter of its own beside the one of the queue
  // head, so that no path runs from the AR inputs through a splitter into
  // the queue pop or the credit check of a queued burst.
  logic                            ar_queue_valid;
  logic                            ar_queue_empty;
  logic      [QueueCountWidth-1:0] ar_queue_count;
  logic                            ar_bypass;
  logic                            ar_push;
  logic                            ar_head_valid;
  // Protection, QoS and region are not used by the cache
  /* verilator lint_off UNUSEDSIGNAL */
  axi_s_ax_t                       ar_queue_head;
  axi_s_ax_t                       ar_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            ar_pop;
  logic                            rd_skip_q;  // the head burst left whole from the AR channel
  logic                            rd_started_q;
  logic      [      AddrWidth-1:0] rd_addr_q;
  logic      [     BeatsWidth-1:0] rd_rest_q;
  logic      [      AddrWidth-1:0] held_addr;  // queue head or started burst
  logic      [     BeatsWidth-1:0] held_rest;
  logic      [      LineWidth-1:0] held_line;
  logic      [    OffsetWidth-1:0] held_offset;
  logic      [    OffsetWidth-1:0] held_tail;
  logic      [    OffsetWidth-1:0] held_wrap;
  logic      [      LineBytes-1:0] held_mask;
  logic                            held_crit_half;
  logic                            held_last;
  logic      [      AddrWidth-1:0] held_next_addr;
  logic      [     BeatsWidth-1:0] held_next_rest;
  slice_t                          held_slice;
  logic      [      LineWidth-1:0] chan_line;  // burst on the AR channel
  logic      [    OffsetWidth-1:0] chan_offset;
  logic      [    OffsetWidth-1:0] chan_tail;
  logic      [    OffsetWidth-1:0] chan_wrap;
  logic      [      LineBytes-1:0] chan_mask;
  logic                            chan_crit_half;
  logic                            chan_last;
  logic      [      AddrWidth-1:0] chan_next_addr;
  logic      [     BeatsWidth-1:0] chan_next_rest;
  slice_t                          chan_slice;
  logic      [      LineWidth-1:0] rd_line;
  logic      [    OffsetWidth-1:0] rd_offset;
  logic      [    OffsetWidth-1:0] rd_tail;
  logic      [    OffsetWidth-1:0] rd_wrap;
  logic      [      LineBytes-1:0] rd_mask;
  logic                            rd_crit_half;
  logic                            rd_last;
  slice_t                          rd_slice;
  logic                            slot_free;
  logic      [      SlotWidth-1:0] slot;
  logic                            rd_credit;
  logic                            rd_ready;
  logic                            rd_grant;

  mxl_ingress_queue #(
      .T    (axi_s_ax_t),
      .Depth(Cfg.MaxTxns)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_push),
      .in_ready_o (ar_fifo_ready),
      .in_data_i  (axi_req_i.ar),
      .out_valid_o(ar_queue_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_queue_head),
      .empty_o    (ar_queue_empty),
      .count_o    (ar_queue_count)
  );

  assign ar_bypass     = ar_queue_empty;
  assign ar_head_valid = ar_bypass ? ar_fire : ar_queue_valid && !rd_skip_q;
  assign ar_head       = ar_bypass ? axi_req_i.ar : ar_queue_head;
  assign ar_push       = ar_fire;

  assign held_addr     = rd_started_q ? rd_addr_q : ar_queue_head.addr;
  assign held_rest     = rd_started_q ? rd_rest_q : BeatsWidth'(ar_queue_head.len);

  mxl_burst_split #(
      .Cfg(Cfg)
  ) u_rd_split (
      .addr_i     (held_addr),
      .rest_i     (held_rest),
      .len_i      (ar_queue_head.len),
      .size_i     (ar_queue_head.size),
      .burst_i    (ar_queue_head.burst),
      .line_o     (held_line),
      .offset_o   (held_offset),
      .tail_o     (held_tail),
      .wrap_o     (held_wrap),
      .mask_o     (held_mask),
      .crit_half_o(held_crit_half),
      .last_o     (held_last),
      .next_addr_o(held_next_addr),
      .next_rest_o(held_next_rest)
  );

  mxl_burst_split #(
      .Cfg(Cfg)
  ) u_ar_split (
      .addr_i     (axi_req_i.ar.addr),
      .rest_i     (BeatsWidth'(axi_req_i.ar.len)),
      .len_i      (axi_req_i.ar.len),
      .size_i     (axi_req_i.ar.size),
      .burst_i    (axi_req_i.ar.burst),
      .line_o     (chan_line),
      .offset_o   (chan_offset),
      .tail_o     (chan_tail),
      .wrap_o     (chan_wrap),
      .mask_o     (chan_mask),
      .crit_half_o(chan_crit_half),
      .last_o     (chan_last),
      .next_addr_o(chan_next_addr),
      .next_rest_o(chan_next_rest)
  );

  assign held_slice   = mxl_pkg::mxl_slice_of(held_line, cfg_i.hash_plain);
  assign chan_slice   = mxl_pkg::mxl_slice_of(chan_line, cfg_i.hash_plain);

  assign rd_line      = ar_bypass ? chan_line : held_line;
  assign rd_offset    = ar_bypass ? chan_offset : held_offset;
  assign rd_tail      = ar_bypass ? chan_tail : held_tail;
  assign rd_wrap      = ar_bypass ? chan_wrap : held_wrap;
  assign rd_mask      = ar_bypass ? chan_mask : held_mask;
  assign rd_crit_half = ar_bypass ? chan_crit_half : held_crit_half;
  assign rd_last      = ar_bypass ? chan_last : held_last;
  assign rd_slice     = ar_bypass ? chan_slice : held_slice;

  assign rd_credit    = ar_bypass ? req_credit_all : req_credit_ok[held_slice];
  assign rd_ready     = ar_head_valid && slot_free && rd_credit;
  assign ar_pop       = !ar_bypass && ((rd_grant && held_last) || rd_skip_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_skip_q    <= 1'b0;
      rd_started_q <= 1'b0;
      rd_addr_q    <= '0;
      rd_rest_q    <= '0;
    end else begin
      rd_skip_q <= ar_bypass && rd_grant && chan_last;
      if (ar_bypass) begin
        rd_started_q <= rd_grant && !chan_last;
        rd_addr_q    <= chan_next_addr;
        rd_rest_q    <= chan_next_rest;
      end else if (rd_grant) begin
        rd_started_q <= !held_last;
        rd_addr_q    <= held_next_addr;
        rd_rest_q    <= held_next_rest;
      end
    end
  end

  // WRITE INTAKE
  track_t    track;
  logic      wreq_valid;
  xbar_req_t wreq_head;
  logic      wreq_ready;
  logic      wr_grant;
  logic      piece_done;
  track_t    piece_track;
  logic      piece_sent;
  logic      beat_final;

  mxl_ingress_write #(
      .Cfg         (Cfg),
      .PortIdx     (PortIdx),
      .axi_s_ax_t  (axi_s_ax_t),
      .axi_w_t     (axi_w_t),
      .xbar_req_t  (xbar_req_t),
      .xbar_wdata_t(xbar_wdata_t),
      .cfg_bcast_t (cfg_bcast_t)
  ) u_write (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .accept_i           (open_q),
      .cfg_i              (cfg_i),
      .aw_valid_i         (aw_fire),
      .aw_i               (axi_req_i.aw),
      .aw_track_i         (track),
      .aw_ready_o         (aw_fifo_ready),
      .w_valid_i          (axi_req_i.w_valid),
      .w_i                (axi_req_i.w),
      .w_ready_o          (w_ready),
      .xbar_wdata_valid_o (xbar_wdata_valid_o),
      .xbar_wdata_o       (xbar_wdata_o),
      .xbar_wdata_credit_i(xbar_wdata_credit_i),
      .wreq_valid_o       (wreq_valid),
      .wreq_o             (wreq_head),
      .wreq_ready_i       (wr_grant),
      .piece_valid_o      (piece_done),
      .piece_track_o      (piece_track),
      .piece_sent_o       (piece_sent),
      .piece_final_o      (beat_final)
  );

  // PREFETCH INPUT
  // A prefetch waits here a cycle with its slice, so that pf_ready_o comes
  // from flops only. The prefetcher is a block of its own in the layout.
  // A prefetch taken while the prefetcher is disabled is dropped.
  // The held prefetch also sits out the cycle after two prefetch grants in a
  // row. Only this port sees when a prefetch that waited for its credit
  // leaves, so the limit on consecutive prefetches is kept here, and every
  // send is reported back on pf_sent_o for the prefetcher's throttle gap.
  // A prefetch leaves only once the credit of the port's last prefetch to its
  // slice has returned, so that prefetches alone never take the last credit
  // of a slice, and not while a waiting demand piece has already lost two
  // cycles to prefetches. It does not also wait for demand credits, which
  // would leave the prefetcher behind a stream that misses.
  logic pf_valid_q;
  pf_req_t pf_q;
  slice_t pf_slice_q;
  logic [1:0] pf_sent_q;  // prefetch grants of the last two cycles
  logic [NumSlices-1:0] pf_credit_q;  // a prefetch holds a credit of the slice
  logic [ReqCreditWidth-1:0] pf_ahead_q[NumSlices];  // older requests of the slice ahead of it
  logic [NumSlices-1:0] pf_slice_ok;
  logic [LostWidth-1:0] rd_lost_q;  // cycles the head read piece lost to prefetches
  logic [LostWidth-1:0] wr_lost_q;  // cycles the head write piece lost to prefetches
  logic pf_pause;
  logic pf_block;
  logic pf_grant;

  assign pf_pause = &pf_sent_q;
  assign pf_block = (rd_lost_q == LostLimit) || (wr_lost_q == LostLimit);

  assign pf_slice_ok = req_credit_ok & ~pf_credit_q;
  assign pf_grant = pf_valid_q && open_q && cfg_i.pf_enable && pf_slice_ok[pf_slice_q]
                 && !pf_pause && !pf_block;
  assign pf_ready_o = open_q && (!pf_valid_q || (pf_slice_ok[pf_slice_q] && !pf_pause && !pf_block));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_valid_q <= 1'b0;
    end else if (!cfg_i.pf_enable) begin
      pf_valid_q <= 1'b0;
    end else if (pf_ready_o) begin
      pf_valid_q <= pf_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_sent_q <= '0;
    end else begin
      pf_sent_q <= {pf_sent_q[0], pf_grant};
    end
  end

  assign pf_sent_o = pf_sent_q[0];

  // Credits of a slice return in the order sent, because every slice input
  // queue is first in first out, so a prefetch's credit is the one that
  // returns after those of the requests ahead of it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_credit_q <= '0;
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        pf_ahead_q[slice] <= '0;
      end
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        if (pf_grant && (pf_slice_q == slice_t'(slice))) begin
          pf_credit_q[slice] <= 1'b1;
          pf_ahead_q[slice]  <= ReqDepth - req_credit_q[slice]
                              - ReqCreditWidth'(xbar_req_credit_i[slice]);
        end else if (xbar_req_credit_i[slice]) begin
          if (pf_ahead_q[slice] == '0) begin
            pf_credit_q[slice] <= 1'b0;
          end else begin
            pf_ahead_q[slice] <= pf_ahead_q[slice] - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_valid_i && pf_ready_o) begin
      pf_q       <= pf_i;
      pf_slice_q <= mxl_pkg::mxl_slice_of(pf_i.line, cfg_i.hash_plain);
    end
  end

  // REQUEST ISSUE
  // A prefetch goes ahead of demand pieces, because demand of a hitting
  // stream takes every other cycle and a prefetcher that only had the idle
  // cycles could never gain on it. At most two go in a row, and none while a
  // head piece has lost two cycles to prefetches.
  // Reads and writes take turns when both are ready. A read also needs its
  // ROB slot, which is reserved in the cycle it issues.
  logic      prefer_wr_q;
  logic      xbar_req_valid_q;
  xbar_req_t xbar_req_q;
  xbar_req_t rd_req;
  xbar_req_t pf_req;

  assign wreq_ready = wreq_valid && req_credit_ok[wreq_head.slice];
  assign rd_grant   = rd_ready && !pf_grant && (!wreq_ready || !prefer_wr_q);
  assign wr_grant   = wreq_ready && !pf_grant && (!rd_ready || prefer_wr_q);
  assign req_issue  = rd_grant || wr_grant || pf_grant;
  assign req_slice  = rd_grant ? rd_slice : wr_grant ? wreq_head.slice : pf_slice_q;

  always_comb begin
    rd_req                            = '0;
    rd_req.slice                      = rd_slice;
    rd_req.req.op                     = mxl_pkg::ReqRead;
    rd_req.req.line                   = rd_line;
    rd_req.req.port                   = mxl_pkg::PortW'(PortIdx);
    rd_req.req.rsp_tag[SlotWidth-1:0] = slot;
    rd_req.req.crit_half              = rd_crit_half;
    rd_req.req.mask                   = rd_mask;
    rd_req.req.part                   = ar_head.user;
    rd_req.req.alloc                  = alloc_hint(ar_head.cache[3:1]);
    rd_req.req.excl                   = ar_head.lock && !rd_started_q && rd_last;
    rd_req.req.axi_id                 = ar_head.id;
  end

  always_comb begin
    pf_req           = '0;
    pf_req.slice     = pf_slice_q;
    pf_req.req.op    = mxl_pkg::ReqPrefetch;
    pf_req.req.line  = pf_q.line;
    pf_req.req.port  = mxl_pkg::PortW'(PortIdx);
    pf_req.req.mask  = '1;
    pf_req.req.part  = pf_q.part;
    pf_req.req.alloc = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_wr_q      <= 1'b0;
      xbar_req_valid_q <= 1'b0;
    end else begin
      if (rd_ready && wreq_ready && !pf_grant) begin
        prefer_wr_q <= rd_grant;
      end
      xbar_req_valid_q <= req_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_issue) begin
      xbar_req_q <= rd_grant ? rd_req : wr_grant ? wreq_head : pf_req;
    end
  end

  assign xbar_req_valid_o = xbar_req_valid_q;
  assign xbar_req_o       = xbar_req_q;

  // Every demand read line trains the prefetcher once it has issued
  assign pf_train_valid_o = xbar_req_valid_q && (xbar_req_q.req.op == mxl_pkg::ReqRead);
  always_comb begin
    pf_train_o        = '0;
    pf_train_o.line   = xbar_req_q.req.line;
    pf_train_o.part   = xbar_req_q.req.part;
    pf_train_o.axi_id = xbar_req_q.req.axi_id;
  end

  // DEMAND WAIT
  // A head piece that is otherwise ready loses a cycle when a prefetch goes
  // ahead of it, or when it lacks the credit of its slice while a prefetch
  // holds one. A read counts any slice without credit that holds a prefetch
  // credit, which keeps the address hash off the count.
  logic rd_waiting;
  logic wr_waiting;
  logic rd_short;
  logic wr_short;

  assign rd_waiting = ar_head_valid && slot_free && !rd_grant;
  assign wr_waiting = wreq_valid && !wr_grant;
  assign rd_short   = !rd_credit && |(~req_credit_ok & pf_credit_q);
  assign wr_short   = !req_credit_ok[wreq_head.slice] && pf_credit_q[wreq_head.slice];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lost_q <= '0;
      wr_lost_q <= '0;
    end else begin
      if (rd_grant) begin
        rd_lost_q <= '0;
      end else if (rd_waiting && (pf_grant || rd_short) && (rd_lost_q != LostLimit)) begin
        rd_lost_q <= rd_lost_q + 1'b1;
      end
      if (wr_grant) begin
        wr_lost_q <= '0;
      end else if (wr_waiting && (pf_grant || wr_short) && (wr_lost_q != LostLimit)) begin
        wr_lost_q <= wr_lost_q + 1'b1;
      end
    end
  end

  // REORDER BUFFER
  mxl_rob #(
      .Cfg      (Cfg),
      .rsp_t    (rsp_t),
      .axi_s_r_t(axi_s_r_t),
      .axi_s_b_t(axi_s_b_t)
  ) u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_free_o  (slot_free),
      .slot_o       (slot),
      .slot_alloc_i (rd_grant),
      .slot_id_i    (ar_head.id),
      .slot_offset_i(rd_offset),
      .slot_size_i  (ar_head.size),
      .slot_beats_i (rd_tail),
      .slot_wrap_i  (rd_wrap),
      .slot_last_i  (rd_last),
      .track_o      (track),
      .track_alloc_i(aw_fire),
      .track_id_i   (axi_req_i.aw.id),
      .piece_valid_i(piece_done),
      .piece_track_i(piece_track),
      .piece_sent_i (piece_sent),
      .piece_final_i(beat_final),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp_i),
      .r_valid_o    (r_valid),
      .r_o          (r_beat),
      .r_ready_i    (axi_req_i.r_ready),
      .b_valid_o    (b_valid),
      .b_o          (b_resp),
      .b_ready_i    (axi_req_i.b_ready)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  // Manager side of the AXI4 port
  a_ar_stable :
  assert property (axi_req_i.ar_valid && !ar_ready |=> axi_req_i.ar_valid && $stable(axi_req_i.ar));
  a_aw_stable :
  assert property (axi_req_i.aw_valid && !aw_ready |=> axi_req_i.aw_valid && $stable(axi_req_i.aw));
  a_w_stable :
  assert property (axi_req_i.w_valid && !w_ready |=> axi_req_i.w_valid && $stable(axi_req_i.w));
  a_ar_size :
  assert property (axi_req_i.ar_valid |-> axi_req_i.ar.size <= MaxSize);
  a_aw_size :
  assert property (axi_req_i.aw_valid |-> axi_req_i.aw.size <= MaxSize);
  a_ar_burst :
  assert property (axi_req_i.ar_valid |-> axi_req_i.ar.burst inside {mxl_pkg::BurstFixed, mxl_pkg::BurstIncr, mxl_pkg::BurstWrap});
  a_aw_burst :
  assert property (axi_req_i.aw_valid |-> axi_req_i.aw.burst inside {mxl_pkg::BurstFixed, mxl_pkg::BurstIncr, mxl_pkg::BurstWrap});
  a_ar_wrap_len :
  assert property (axi_req_i.ar_valid && axi_req_i.ar.burst == mxl_pkg::BurstWrap
                   |-> axi_req_i.ar.len inside {8'd1, 8'd3, 8'd7, 8'd15});
  a_aw_wrap_len :
  assert property (axi_req_i.aw_valid && axi_req_i.aw.burst == mxl_pkg::BurstWrap
                   |-> axi_req_i.aw.len inside {8'd1, 8'd3, 8'd7, 8'd15});

  // Subordinate side of the AXI4 port
  a_r_stable :
  assert property (r_valid && !axi_req_i.r_ready |=> r_valid && $stable(r_beat));
  a_b_stable :
  assert property (b_valid && !axi_req_i.b_ready |=> b_valid && $stable(b_resp));
  a_gate_ar :
  assert property (!enable_i |=> !ar_ready);
  a_gate_aw :
  assert property (!enable_i |=> !aw_ready);
  a_gate_w :
  assert property (!enable_i |=> !w_ready);
  a_gate_pf :
  assert property (!enable_i |=> !pf_ready_o && !pf_grant);

  // Outstanding bursts and credits
  a_txn_limit :
  assert property (txn_count_q <= MaxTxns);
  a_txn_no_underflow :
  assert property (txn_count_q == '0 |-> !r_done && !b_done);
  a_issue_with_slot :
  assert property (rd_grant |-> slot_free);
  a_rd_piece :
  assert property (rd_ready |-> (ar_bypass ? BeatsWidth'(chan_tail) <= BeatsWidth'(axi_req_i.ar.len)
                                           : BeatsWidth'(held_tail) <= held_rest));
  a_queue_room :
  assert property (ar_push |-> ar_fifo_ready);
  a_queue_holds_reads :
  assert property (ar_queue_count <= txn_count_q);
  a_bypass_not_started :
  assert property (ar_bypass |-> !rd_started_q);
  a_skip_on_queued_head :
  assert property (rd_skip_q |-> ar_queue_valid && !rd_started_q && !rd_grant);
  a_one_grant :
  assert property ($onehot0({rd_grant, wr_grant, pf_grant}));
  a_pf_first :
  assert property (pf_grant |-> !rd_grant && !wr_grant);
  a_pf_held :
  assert property (pf_valid_q && !pf_grant && cfg_i.pf_enable |=> pf_valid_q);
  a_pf_two_in_row :
  assert property (pf_grant && $past(pf_grant) |=> !pf_grant);
  a_pf_rd_wait_bound :
  assert property (rd_lost_q == LostLimit |-> !pf_grant);
  a_pf_wr_wait_bound :
  assert property (wr_lost_q == LostLimit |-> !pf_grant);
  a_rd_lost_head :
  assert property (rd_lost_q != '0 |-> ar_queue_valid && !rd_skip_q && slot_free);
  a_wr_lost_head :
  assert property (wr_lost_q != '0 |-> wreq_valid);
  a_pf_last_credit :
  assert property (pf_grant |-> !pf_credit_q[pf_slice_q] && req_credit_q[pf_slice_q] != '0);
  a_pf_sent :
  assert property (pf_sent_o == (xbar_req_valid_o && xbar_req_o.req.op == mxl_pkg::ReqPrefetch));
  a_pf_held_stable :
  assert property (pf_valid_q && !pf_grant && cfg_i.pf_enable |=> $stable({pf_q, pf_slice_q}));
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_credit
    a_req_credit_max :
    assert property (req_credit_q[slice] <= ReqDepth);
    a_pf_credit_out :
    assert property (pf_credit_q[slice] |-> ReqDepth - req_credit_q[slice] > pf_ahead_q[slice]);
    a_req_credit_used :
    assert property (req_issue && req_slice == slice_t'(slice) |-> req_credit_q[slice] != '0);
  end
`endif

endmodule
