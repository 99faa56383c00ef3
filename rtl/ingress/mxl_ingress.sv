// AXI4 subordinate port that splits bursts into line requests for the slices.
module mxl_ingress #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned PortIdx = 0,
    parameter type axi_s_req_t = mxl_pkg::axi_s_req_t,
    parameter type axi_s_rsp_t = mxl_pkg::axi_s_rsp_t,
    parameter type axi_s_ax_t = mxl_pkg::axi_s_ax_t,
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
    // Only the hash mode of the broadcast is read here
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
    output logic                            pf_ready_o
);

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned AddrWidth = Cfg.AddrWidth;
  localparam int unsigned LineBytes = Cfg.LineBytes;
  localparam int unsigned HalfBytes = LineBytes / 2;
  localparam int unsigned OffsetWidth = unsigned'($clog2(Cfg.LineBytes));
  localparam int unsigned LaneWidth = OffsetWidth - 1;
  localparam int unsigned LineWidth = AddrWidth - OffsetWidth;
  localparam int unsigned DataWidth = Cfg.DataWidth;
  localparam int unsigned SliceWidth = unsigned'($clog2(Cfg.NumSlices));
  localparam int unsigned SlotWidth = unsigned'($clog2(Cfg.RobLines));
  localparam int unsigned TrackWidth = unsigned'($clog2(Cfg.MaxTxns));
  localparam int unsigned BeatsWidth = 9;
  localparam int unsigned PieceWidth = OffsetWidth + 1;
  localparam int unsigned TxnCountWidth = unsigned'($clog2(Cfg.MaxTxns + 1));
  localparam int unsigned ReqCreditWidth = unsigned'($clog2(Cfg.XbarReqDepth + 1));
  localparam int unsigned WdataCreditWidth = unsigned'($clog2(Cfg.XbarWdataDepth + 1));
  localparam int unsigned BurstFifoDepth = 2;
  localparam int unsigned WreqFifoDepth = 2;
  localparam int unsigned FifoCountWidth = unsigned'($clog2(BurstFifoDepth + 1));
  localparam int unsigned NumAsm = 2;  // write assembly buffers
  localparam logic [PieceWidth-1:0] OneBeat = 1;
  localparam int unsigned BusBytesLog = unsigned'($clog2(Cfg.DataWidth / 8));
  localparam logic [2:0] MaxSize = BusBytesLog[2:0];
  localparam logic [TxnCountWidth-1:0] MaxTxns = TxnCountWidth'(Cfg.MaxTxns);

  typedef logic [SliceWidth-1:0] slice_t;
  typedef logic [TrackWidth-1:0] track_t;

  typedef struct packed {
    axi_s_ax_t ax;
    track_t    track;
  } aw_entry_t;

  // A write piece from its first beat to its last flit
  typedef struct packed {
    logic [LineWidth-1:0] line;
    slice_t               slice;
    logic                 crit_half;
    logic                 excl;
    axi_s_ax_t            ax;
    track_t               track;
  } asm_info_t;

  // Byte lanes of one beat on the data bus
  function automatic logic [HalfBytes-1:0] beat_lanes(logic [LaneWidth-1:0] low, logic [2:0] size);
    logic [LaneWidth-1:0] size_mask;
    logic [  LaneWidth:0] high;
    size_mask = ~({LaneWidth{1'b1}} << size);
    high      = {1'b0, low & ~size_mask} + {1'b0, size_mask} + 1'b1;
    return ({HalfBytes{1'b1}} << low) & ~({HalfBytes{1'b1}} << high);
  endfunction

  // Next beat offset inside the line
  function automatic logic [OffsetWidth-1:0] step_offset(
      logic [OffsetWidth-1:0] offset, logic [2:0] size, logic [OffsetWidth-1:0] wrap);
    logic [OffsetWidth-1:0] size_mask;
    logic [OffsetWidth-1:0] stepped;
    size_mask = ~({OffsetWidth{1'b1}} << size);
    stepped   = (offset & ~size_mask) + size_mask + 1'b1;
    return (offset & ~wrap) | (stepped & wrap);
  endfunction

  // Allocate hint of a modifiable access with either allocate bit set
  function automatic logic alloc_hint(logic [3:1] cache);
    return cache[1] && (cache[2] || cache[3]);
  endfunction

  // ACCEPTANCE
  // Ready is held low in reset, while the slices initialize, and at the
  // outstanding limit. The last free transaction goes to AR and AW in turn.
  logic                         live_q;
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
  logic                         w_fire;
  logic                         r_done;
  logic                         b_done;
  logic                         r_valid;
  axi_s_r_t                     r_beat;
  logic                         b_valid;
  axi_s_b_t                     b_resp;

  assign at_last  = (txn_count_q == MaxTxns - 1'b1);
  assign ar_room  = (txn_count_q < MaxTxns - 1'b1) || (at_last && !last_to_aw_q);
  assign aw_room  = (txn_count_q < MaxTxns - 1'b1) || (at_last && last_to_aw_q);
  assign ar_ready = live_q && enable_i && ar_fifo_ready && ar_room;
  assign aw_ready = live_q && enable_i && aw_fifo_ready && aw_room;
  assign ar_fire  = axi_req_i.ar_valid && ar_ready;
  assign aw_fire  = axi_req_i.aw_valid && aw_ready;
  assign w_fire   = axi_req_i.w_valid && w_ready;
  assign r_done   = r_valid && axi_req_i.r_ready && r_beat.last;
  assign b_done   = b_valid && axi_req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q       <= 1'b0;
      txn_count_q  <= '0;
      last_to_aw_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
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
  logic   [  ReqCreditWidth-1:0] req_credit_q    [NumSlices];
  logic   [WdataCreditWidth-1:0] wdata_credit_q  [NumSlices];
  logic   [       NumSlices-1:0] req_credit_ok;
  logic   [       NumSlices-1:0] wdata_credit_ok;
  logic                          req_issue;
  slice_t                        req_slice;
  logic                          flit_send;
  slice_t                        flit_slice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        req_credit_q[slice]   <= ReqCreditWidth'(Cfg.XbarReqDepth);
        wdata_credit_q[slice] <= WdataCreditWidth'(Cfg.XbarWdataDepth);
      end
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        req_credit_q[slice] <= req_credit_q[slice]
            + ReqCreditWidth'(xbar_req_credit_i[slice])
            - ReqCreditWidth'(req_issue && (req_slice == slice_t'(slice)));
        wdata_credit_q[slice] <= wdata_credit_q[slice]
            + WdataCreditWidth'(xbar_wdata_credit_i[slice])
            - WdataCreditWidth'(flit_send && (flit_slice == slice_t'(slice)));
      end
    end
  end

  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      req_credit_ok[slice]   = (req_credit_q[slice] != '0);
      wdata_credit_ok[slice] = (wdata_credit_q[slice] != '0);
    end
  end

  // READ SPLIT
  logic                           ar_head_valid;
  logic      [FifoCountWidth-1:0] ar_fifo_count;
  // Protection, QoS and region are not used by the cache
  /* verilator lint_off UNUSEDSIGNAL */
  axi_s_ax_t                      ar_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           ar_pop;
  logic                           rd_started_q;
  logic      [     AddrWidth-1:0] rd_addr_q;
  logic      [    BeatsWidth-1:0] rd_left_q;
  logic      [     AddrWidth-1:0] rd_addr;
  logic      [    BeatsWidth-1:0] rd_left;
  logic      [     LineWidth-1:0] rd_line;
  logic      [   OffsetWidth-1:0] rd_offset;
  logic      [    PieceWidth-1:0] rd_beats;
  logic      [   OffsetWidth-1:0] rd_wrap;
  logic      [     LineBytes-1:0] rd_mask;
  logic                           rd_crit_half;
  logic                           rd_last;
  logic      [     AddrWidth-1:0] rd_next_addr;
  logic      [    BeatsWidth-1:0] rd_next_left;
  slice_t                         rd_slice;
  logic                           slot_free;
  logic      [     SlotWidth-1:0] slot;
  logic                           rd_ready;
  logic                           rd_grant;

  mxl_fifo #(
      .T    (axi_s_ax_t),
      .Depth(BurstFifoDepth)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_fire),
      .in_ready_o (ar_fifo_ready),
      .in_data_i  (axi_req_i.ar),
      .out_valid_o(ar_head_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_head),
      .count_o    (ar_fifo_count)
  );

  assign rd_addr = rd_started_q ? rd_addr_q : ar_head.addr;
  assign rd_left = rd_started_q ? rd_left_q : BeatsWidth'(ar_head.len) + 1'b1;

  mxl_burst_split #(
      .Cfg(Cfg)
  ) u_rd_split (
      .addr_i      (rd_addr),
      .beats_left_i(rd_left),
      .len_i       (ar_head.len),
      .size_i      (ar_head.size),
      .burst_i     (ar_head.burst),
      .line_o      (rd_line),
      .offset_o    (rd_offset),
      .beats_o     (rd_beats),
      .wrap_o      (rd_wrap),
      .mask_o      (rd_mask),
      .crit_half_o (rd_crit_half),
      .last_o      (rd_last),
      .next_addr_o (rd_next_addr),
      .next_left_o (rd_next_left)
  );

  assign rd_slice = mxl_pkg::mxl_slice_of(rd_line, cfg_i.hash_plain);
  assign rd_ready = ar_head_valid && slot_free && req_credit_ok[rd_slice];
  assign ar_pop   = rd_grant && rd_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_started_q <= 1'b0;
      rd_addr_q    <= '0;
      rd_left_q    <= '0;
    end else if (rd_grant) begin
      rd_started_q <= !rd_last;
      rd_addr_q    <= rd_next_addr;
      rd_left_q    <= rd_next_left;
    end
  end

  // WRITE SPLIT AND ASSEMBLY
  // W beats go straight into an assembly buffer, so a beat is only accepted
  // while the buffer of its piece is free.
  aw_entry_t aw_entry;
  logic aw_head_valid;
  logic [FifoCountWidth-1:0] aw_fifo_count;
  aw_entry_t aw_head;
  logic aw_pop;
  track_t track;
  logic wr_started_q;
  logic [AddrWidth-1:0] wr_addr_q;
  logic [BeatsWidth-1:0] wr_left_q;
  logic [AddrWidth-1:0] wr_addr;
  logic [BeatsWidth-1:0] wr_left;
  logic [LineWidth-1:0] wr_line;
  logic [OffsetWidth-1:0] wr_offset;
  logic [PieceWidth-1:0] wr_beats;
  logic [OffsetWidth-1:0] wr_wrap;
  logic [LineBytes-1:0] wr_mask;  // only checks the strobes
  logic wr_crit_half;
  logic wr_last;
  logic [AddrWidth-1:0] wr_next_addr;
  logic [BeatsWidth-1:0] wr_next_left;
  logic [PieceWidth-1:0] piece_left_q;  // beats still to come in the open piece
  logic [OffsetWidth-1:0] beat_offset_q;
  logic [OffsetWidth-1:0] piece_wrap_q;
  logic piece_final_q;
  logic piece_open;
  logic [OffsetWidth-1:0] beat_offset;
  logic [PieceWidth-1:0] beat_left;
  logic [OffsetWidth-1:0] beat_wrap;
  logic beat_final;
  logic beat_half;
  logic [HalfBytes-1:0] beat_strb;
  logic piece_done;
  logic [LineBytes-1:0] piece_strb;

  logic asm_wr_q;
  logic asm_rd_q;
  logic [NumAsm-1:0] asm_full_q;
  asm_info_t asm_info_q[NumAsm];
  logic [LineBytes-1:0] asm_strb_q[NumAsm];
  logic [DataWidth-1:0] asm_data_q[NumAsm][2];

  assign aw_entry = '{ax: axi_req_i.aw, track: track};

  mxl_fifo #(
      .T    (aw_entry_t),
      .Depth(BurstFifoDepth)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_fire),
      .in_ready_o (aw_fifo_ready),
      .in_data_i  (aw_entry),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .count_o    (aw_fifo_count)
  );

  assign wr_addr = wr_started_q ? wr_addr_q : aw_head.ax.addr;
  assign wr_left = wr_started_q ? wr_left_q : BeatsWidth'(aw_head.ax.len) + 1'b1;

  mxl_burst_split #(
      .Cfg(Cfg)
  ) u_wr_split (
      .addr_i      (wr_addr),
      .beats_left_i(wr_left),
      .len_i       (aw_head.ax.len),
      .size_i      (aw_head.ax.size),
      .burst_i     (aw_head.ax.burst),
      .line_o      (wr_line),
      .offset_o    (wr_offset),
      .beats_o     (wr_beats),
      .wrap_o      (wr_wrap),
      .mask_o      (wr_mask),
      .crit_half_o (wr_crit_half),
      .last_o      (wr_last),
      .next_addr_o (wr_next_addr),
      .next_left_o (wr_next_left)
  );

  // Beat position, from the splitter on the first beat of a piece
  assign piece_open  = (piece_left_q != '0);
  assign beat_offset = piece_open ? beat_offset_q : wr_offset;
  assign beat_left   = piece_open ? piece_left_q : wr_beats;
  assign beat_wrap   = piece_open ? piece_wrap_q : wr_wrap;
  assign beat_final  = piece_open ? piece_final_q : wr_last;
  assign beat_half   = beat_offset[OffsetWidth-1];
  assign beat_strb   = axi_req_i.w.strb & beat_lanes(beat_offset[LaneWidth-1:0], aw_head.ax.size);
  assign piece_done  = w_fire && (beat_left == OneBeat);
  assign aw_pop      = piece_done && beat_final;

  assign w_ready     = live_q && enable_i && aw_head_valid && !asm_full_q[asm_wr_q];

  // Strobes of the piece including this beat
  always_comb begin
    piece_strb = piece_open ? asm_strb_q[asm_wr_q] : '0;
    if (beat_half) begin
      piece_strb[HalfBytes+:HalfBytes] = piece_strb[HalfBytes+:HalfBytes] | beat_strb;
    end else begin
      piece_strb[0+:HalfBytes] = piece_strb[0+:HalfBytes] | beat_strb;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_started_q  <= 1'b0;
      wr_addr_q     <= '0;
      wr_left_q     <= '0;
      piece_left_q  <= '0;
      beat_offset_q <= '0;
      piece_wrap_q  <= '0;
      piece_final_q <= 1'b0;
    end else if (w_fire) begin
      if (!piece_open) begin
        wr_started_q  <= !wr_last;
        wr_addr_q     <= wr_next_addr;
        wr_left_q     <= wr_next_left;
        piece_wrap_q  <= wr_wrap;
        piece_final_q <= wr_last;
      end
      piece_left_q  <= beat_left - 1'b1;
      beat_offset_q <= step_offset(beat_offset, aw_head.ax.size, beat_wrap);
    end
  end

  // Assembly buffer fill
  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      asm_strb_q[asm_wr_q] <= piece_strb;
      for (int unsigned lane = 0; lane < HalfBytes; lane++) begin
        if (beat_strb[lane]) begin
          asm_data_q[asm_wr_q][beat_half][lane*8+:8] <= axi_req_i.w.data[lane*8+:8];
        end
      end
      if (!piece_open) begin
        asm_info_q[asm_wr_q] <= '{
            line: wr_line,
            slice: mxl_pkg::mxl_slice_of(wr_line, cfg_i.hash_plain),
            crit_half: wr_crit_half,
            excl: aw_head.ax.lock && !wr_started_q && wr_last,
            ax: aw_head.ax,
            track: aw_head.track
        };
      end
    end
  end

  // FLIT SEND
  // A piece leaves as one flit per half with strobes, half 0 first. The last
  // flit waits for room in the write request queue, and a piece without any
  // strobe is dropped here and never acknowledged by a slice.
  logic                             flit_half_done_q;
  asm_info_t                        flit_info;
  logic                             flit_has_low;
  logic                             flit_has_high;
  logic                             flit_null;
  logic                             flit_half;
  logic                             flit_last;
  logic                             flit_free;
  logic                             wreq_push;
  logic                             wreq_room;
  logic                             wreq_valid;
  logic        [FifoCountWidth-1:0] wreq_count;
  xbar_req_t                        wreq_in;
  xbar_req_t                        wreq_head;
  logic                             wreq_ready;
  logic                             wr_grant;
  logic                             xbar_wdata_valid_q;
  xbar_wdata_t                      xbar_wdata_q;

  assign flit_info = asm_info_q[asm_rd_q];
  assign flit_has_low = (asm_strb_q[asm_rd_q][0+:HalfBytes] != '0);
  assign flit_has_high = (asm_strb_q[asm_rd_q][HalfBytes+:HalfBytes] != '0);
  assign flit_null = !flit_has_low && !flit_has_high;
  assign flit_half = !flit_has_low || flit_half_done_q;
  assign flit_last = flit_half || !flit_has_high;
  assign flit_slice = flit_info.slice;
  assign flit_send     = asm_full_q[asm_rd_q] && !flit_null && wdata_credit_ok[flit_slice]
                      && (!flit_last || wreq_room);
  assign flit_free = asm_full_q[asm_rd_q] && (flit_null || (flit_send && flit_last));
  assign wreq_push = flit_send && flit_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_wr_q         <= 1'b0;
      asm_rd_q         <= 1'b0;
      asm_full_q       <= '0;
      flit_half_done_q <= 1'b0;
    end else begin
      if (piece_done) begin
        asm_full_q[asm_wr_q] <= 1'b1;
        asm_wr_q             <= !asm_wr_q;
      end
      if (flit_free) begin
        asm_full_q[asm_rd_q] <= 1'b0;
        asm_rd_q             <= !asm_rd_q;
        flit_half_done_q     <= 1'b0;
      end else if (flit_send) begin
        flit_half_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xbar_wdata_valid_q <= 1'b0;
    end else begin
      xbar_wdata_valid_q <= flit_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_send) begin
      xbar_wdata_q.slice <= flit_slice;
      xbar_wdata_q.wdata.port <= mxl_pkg::PortW'(PortIdx);
      xbar_wdata_q.wdata.half <= flit_half;
      xbar_wdata_q.wdata.last <= flit_last;
      xbar_wdata_q.wdata.strb <= flit_half ? asm_strb_q[asm_rd_q][HalfBytes+:HalfBytes]
                                           : asm_strb_q[asm_rd_q][0+:HalfBytes];
      xbar_wdata_q.wdata.data <= asm_data_q[asm_rd_q][flit_half];
    end
  end

  assign xbar_wdata_valid_o = xbar_wdata_valid_q;
  assign xbar_wdata_o       = xbar_wdata_q;

  always_comb begin
    wreq_in                             = '0;
    wreq_in.slice                       = flit_slice;
    wreq_in.req.op                      = mxl_pkg::ReqWrite;
    wreq_in.req.line                    = flit_info.line;
    wreq_in.req.port                    = mxl_pkg::PortW'(PortIdx);
    wreq_in.req.rsp_tag[TrackWidth-1:0] = flit_info.track;
    wreq_in.req.crit_half               = flit_info.crit_half;
    wreq_in.req.mask                    = asm_strb_q[asm_rd_q];
    wreq_in.req.part                    = flit_info.ax.user;
    wreq_in.req.alloc                   = alloc_hint(flit_info.ax.cache[3:1]);
    wreq_in.req.excl                    = flit_info.excl;
    wreq_in.req.axi_id                  = flit_info.ax.id;
  end

  mxl_fifo #(
      .T    (xbar_req_t),
      .Depth(WreqFifoDepth)
  ) u_wreq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wreq_push),
      .in_ready_o (wreq_room),
      .in_data_i  (wreq_in),
      .out_valid_o(wreq_valid),
      .out_ready_i(wr_grant),
      .out_data_o (wreq_head),
      .count_o    (wreq_count)
  );

  // REQUEST ISSUE
  // Reads and writes take turns when both are ready. A read also needs its
  // ROB slot, which is reserved in the cycle it issues. A prefetch goes only
  // in a cycle in which neither can go.
  logic      prefer_wr_q;
  logic      xbar_req_valid_q;
  xbar_req_t xbar_req_q;
  xbar_req_t rd_req;
  xbar_req_t pf_req;
  slice_t    pf_slice;
  logic      pf_grant;

  assign pf_slice   = mxl_pkg::mxl_slice_of(pf_i.line, cfg_i.hash_plain);
  assign pf_ready_o = live_q && enable_i && !rd_ready && !wreq_ready && req_credit_ok[pf_slice];
  assign pf_grant   = pf_valid_i && pf_ready_o;

  assign wreq_ready = wreq_valid && req_credit_ok[wreq_head.slice];
  assign rd_grant   = rd_ready && (!wreq_ready || !prefer_wr_q);
  assign wr_grant   = wreq_ready && (!rd_ready || prefer_wr_q);
  assign req_issue  = rd_grant || wr_grant || pf_grant;
  assign req_slice  = rd_grant ? rd_slice : wr_grant ? wreq_head.slice : pf_slice;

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
    pf_req.slice     = pf_slice;
    pf_req.req.op    = mxl_pkg::ReqPrefetch;
    pf_req.req.line  = pf_i.line;
    pf_req.req.port  = mxl_pkg::PortW'(PortIdx);
    pf_req.req.mask  = '1;
    pf_req.req.part  = pf_i.part;
    pf_req.req.alloc = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_wr_q      <= 1'b0;
      xbar_req_valid_q <= 1'b0;
    end else begin
      if (rd_ready && wreq_ready) begin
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
      .slot_beats_i (OffsetWidth'(rd_beats - 1'b1)),
      .slot_wrap_i  (rd_wrap),
      .slot_last_i  (rd_last),
      .track_o      (track),
      .track_alloc_i(aw_fire),
      .track_id_i   (axi_req_i.aw.id),
      .piece_valid_i(piece_done),
      .piece_track_i(aw_head.track),
      .piece_sent_i (piece_strb != '0),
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
  a_w_last :
  assert property (w_fire |-> axi_req_i.w.last == (beat_final && beat_left == OneBeat));

  // Subordinate side of the AXI4 port
  a_r_stable :
  assert property (r_valid && !axi_req_i.r_ready |=> r_valid && $stable(r_beat));
  a_b_stable :
  assert property (b_valid && !axi_req_i.b_ready |=> b_valid && $stable(b_resp));
  a_gate_ar :
  assert property (!enable_i |-> !ar_ready);
  a_gate_aw :
  assert property (!enable_i |-> !aw_ready);
  a_gate_w :
  assert property (!enable_i |-> !w_ready);

  // Outstanding bursts and credits
  a_txn_limit :
  assert property (txn_count_q <= MaxTxns);
  a_txn_no_underflow :
  assert property (txn_count_q == '0 |-> !r_done && !b_done);
  a_issue_with_slot :
  assert property (rd_grant |-> slot_free);
  a_rd_piece :
  assert property (rd_ready |-> rd_beats != '0 && BeatsWidth'(rd_beats) <= rd_left);
  a_wr_piece :
  assert property (w_fire && !piece_open |-> wr_beats != '0 && BeatsWidth'(wr_beats) <= wr_left);
  a_fifo_counts :
  assert property (ar_fifo_count <= FifoCountWidth'(BurstFifoDepth)
                   && aw_fifo_count <= FifoCountWidth'(BurstFifoDepth)
                   && wreq_count <= FifoCountWidth'(WreqFifoDepth));
  a_wr_strb_in_mask :
  assert property (w_fire && !piece_open |-> (piece_strb & ~wr_mask) == '0);
  a_one_grant :
  assert property ($onehot0({rd_grant, wr_grant, pf_grant}));
  a_pf_idle_slot :
  assert property (pf_grant |-> !rd_ready && !wreq_ready);
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_credit
    a_req_credit_max :
    assert property (req_credit_q[slice] <= ReqCreditWidth'(Cfg.XbarReqDepth));
    a_wdata_credit_max :
    assert property (wdata_credit_q[slice] <= WdataCreditWidth'(Cfg.XbarWdataDepth));
    a_req_credit_used :
    assert property (req_issue && req_slice == slice_t'(slice) |-> req_credit_q[slice] != '0);
    a_wdata_credit_used :
    assert property (flit_send && flit_slice == slice_t'(slice) |-> wdata_credit_q[slice] != '0);
  end
  a_asm_order :
  assert property (asm_full_q == '1 |-> asm_wr_q == asm_rd_q);
`endif

endmodule
