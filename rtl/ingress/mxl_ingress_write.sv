// Write side of an ingress port, from AW and W beats to write-data flits and line requests.
module mxl_ingress_write #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter int unsigned PortIdx = 0,
    parameter type axi_s_ax_t = mxl_pkg::axi_s_ax_t,
    parameter type axi_w_t = mxl_pkg::axi_w_t,
    parameter type xbar_req_t = mxl_pkg::xbar_req_t,
    parameter type xbar_wdata_t = mxl_pkg::xbar_wdata_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    localparam int unsigned TrackWidth = unsigned'($clog2(Cfg.MaxTxns))
) (
    input  logic                            clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            accept_i,             // port out of reset and enabled
    // Only the hash mode of the broadcast is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t                      cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            aw_valid_i,
    input  axi_s_ax_t                       aw_i,
    input  logic        [   TrackWidth-1:0] aw_track_i,
    output logic                            aw_ready_o,
    input  logic                            w_valid_i,
    input  axi_w_t                          w_i,
    output logic                            w_ready_o,
    output logic                            xbar_wdata_valid_o,
    output xbar_wdata_t                     xbar_wdata_o,
    input  logic        [Cfg.NumSlices-1:0] xbar_wdata_credit_i,
    output logic                            wreq_valid_o,
    output xbar_req_t                       wreq_o,
    input  logic                            wreq_ready_i,
    output logic                            piece_valid_o,
    output logic        [   TrackWidth-1:0] piece_track_o,
    output logic                            piece_sent_o,         // the piece has a strobe set
    output logic                            piece_final_o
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
  localparam int unsigned BeatsWidth = 9;
  localparam int unsigned PieceWidth = OffsetWidth + 1;
  localparam int unsigned WdataCreditWidth = unsigned'($clog2(Cfg.XbarWdataDepth + 1));
  localparam int unsigned WreqFifoDepth = 2;
  localparam int unsigned FifoCountWidth = unsigned'($clog2(WreqFifoDepth + 1));
  localparam int unsigned QueueCountWidth = unsigned'($clog2(Cfg.MaxTxns + 1));
  localparam int unsigned NumAsm = 2;  // write assembly buffers
  localparam logic [PieceWidth-1:0] OneBeat = 1;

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

  // WRITE-DATA CREDITS
  logic   [WdataCreditWidth-1:0] wdata_credit_q  [NumSlices];
  logic   [       NumSlices-1:0] wdata_credit_ok;
  logic                          flit_send;
  slice_t                        flit_slice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        wdata_credit_q[slice] <= WdataCreditWidth'(Cfg.XbarWdataDepth);
      end
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        wdata_credit_q[slice] <= wdata_credit_q[slice]
            + WdataCreditWidth'(xbar_wdata_credit_i[slice])
            - WdataCreditWidth'(flit_send && (flit_slice == slice_t'(slice)));
      end
    end
  end

  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      wdata_credit_ok[slice] = (wdata_credit_q[slice] != '0);
    end
  end

  // WRITE SPLIT AND ASSEMBLY
  // W beats go straight into an assembly buffer, so a beat is only accepted
  // while the buffer of its piece is free.
  aw_entry_t aw_entry;
  logic aw_head_valid;
  logic aw_queue_empty;
  logic [QueueCountWidth-1:0] aw_queue_count;
  aw_entry_t aw_head;
  logic aw_pop;
  logic w_fire;
  logic wr_started_q;
  logic [AddrWidth-1:0] wr_addr_q;
  logic [BeatsWidth-1:0] wr_rest_q;
  logic [AddrWidth-1:0] wr_addr;
  logic [BeatsWidth-1:0] wr_rest;
  logic [LineWidth-1:0] wr_line;
  logic [OffsetWidth-1:0] wr_offset;
  logic [OffsetWidth-1:0] wr_tail;
  logic [OffsetWidth-1:0] wr_wrap;
  logic [LineBytes-1:0] wr_mask;  // only checks the strobes
  logic wr_crit_half;
  logic wr_last;
  logic [AddrWidth-1:0] wr_next_addr;
  logic [BeatsWidth-1:0] wr_next_rest;
  logic [PieceWidth-1:0] piece_left_q;  // beats still to come in the open piece
  logic [OffsetWidth-1:0] beat_offset_q;
  logic [OffsetWidth-1:0] piece_wrap_q;
  logic piece_final_q;
  logic piece_open;
  logic [OffsetWidth-1:0] beat_offset;
  logic beat_ends;  // the beat is the last of its piece
  logic [OffsetWidth-1:0] beat_wrap;
  logic beat_final;
  logic beat_half;
  logic [HalfBytes-1:0] beat_strb;
  logic piece_done;
  logic [LineBytes-1:0] piece_strb;
  logic piece_sent;

  logic asm_wr_q;
  logic asm_rd_q;
  logic [NumAsm-1:0] asm_full_q;
  asm_info_t asm_info_q[NumAsm];
  logic [LineBytes-1:0] asm_strb_q[NumAsm];
  logic [DataWidth-1:0] asm_data_q[NumAsm][2];

  assign aw_entry = '{ax: aw_i, track: aw_track_i};

  // Bursts wait here for their W beats, as many as the port may hold
  mxl_ingress_queue #(
      .T    (aw_entry_t),
      .Depth(Cfg.MaxTxns)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_valid_i),
      .in_ready_o (aw_ready_o),
      .in_data_i  (aw_entry),
      .out_valid_o(aw_head_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .empty_o    (aw_queue_empty),
      .count_o    (aw_queue_count)
  );

  assign wr_addr = wr_started_q ? wr_addr_q : aw_head.ax.addr;
  assign wr_rest = wr_started_q ? wr_rest_q : BeatsWidth'(aw_head.ax.len);

  mxl_burst_split #(
      .Cfg(Cfg)
  ) u_wr_split (
      .addr_i     (wr_addr),
      .rest_i     (wr_rest),
      .len_i      (aw_head.ax.len),
      .size_i     (aw_head.ax.size),
      .burst_i    (aw_head.ax.burst),
      .line_o     (wr_line),
      .offset_o   (wr_offset),
      .tail_o     (wr_tail),
      .wrap_o     (wr_wrap),
      .mask_o     (wr_mask),
      .crit_half_o(wr_crit_half),
      .last_o     (wr_last),
      .next_addr_o(wr_next_addr),
      .next_rest_o(wr_next_rest)
  );

  // Beat position, from the splitter on the first beat of a piece
  assign piece_open  = (piece_left_q != '0);
  assign beat_offset = piece_open ? beat_offset_q : wr_offset;
  assign beat_ends   = piece_open ? (piece_left_q == OneBeat) : (wr_tail == '0);
  assign beat_wrap   = piece_open ? piece_wrap_q : wr_wrap;
  assign beat_final  = piece_open ? piece_final_q : wr_last;
  assign beat_half   = beat_offset[OffsetWidth-1];
  assign beat_strb   = w_i.strb & beat_lanes(beat_offset[LaneWidth-1:0], aw_head.ax.size);
  assign piece_done  = w_fire && beat_ends;
  assign aw_pop      = piece_done && beat_final;

  assign w_ready_o   = accept_i && aw_head_valid && !asm_full_q[asm_wr_q];
  assign w_fire      = w_valid_i && w_ready_o;

  // Strobes of the piece including this beat
  always_comb begin
    piece_strb = piece_open ? asm_strb_q[asm_wr_q] : '0;
    if (beat_half) begin
      piece_strb[HalfBytes+:HalfBytes] = piece_strb[HalfBytes+:HalfBytes] | beat_strb;
    end else begin
      piece_strb[0+:HalfBytes] = piece_strb[0+:HalfBytes] | beat_strb;
    end
  end

  // Earlier beats are reduced from the buffer, so the OR tree does not wait
  // for this beat's lanes.
  assign piece_sent = (beat_strb != '0) || (piece_open && (asm_strb_q[asm_wr_q] != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_started_q  <= 1'b0;
      wr_addr_q     <= '0;
      wr_rest_q     <= '0;
      piece_left_q  <= '0;
      beat_offset_q <= '0;
      piece_wrap_q  <= '0;
      piece_final_q <= 1'b0;
    end else if (w_fire) begin
      if (!piece_open) begin
        wr_started_q  <= !wr_last;
        wr_addr_q     <= wr_next_addr;
        wr_rest_q     <= wr_next_rest;
        piece_wrap_q  <= wr_wrap;
        piece_final_q <= wr_last;
      end
      piece_left_q  <= piece_open ? piece_left_q - 1'b1 : PieceWidth'(wr_tail);
      beat_offset_q <= step_offset(beat_offset, aw_head.ax.size, beat_wrap);
    end
  end

  // Assembly buffer fill
  always_ff @(posedge clk_i) begin
    if (w_fire) begin
      asm_strb_q[asm_wr_q] <= piece_strb;
      for (int unsigned lane = 0; lane < HalfBytes; lane++) begin
        if (beat_strb[lane]) begin
          asm_data_q[asm_wr_q][beat_half][lane*8+:8] <= w_i.data[lane*8+:8];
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

  // PIECE REPORT
  // The B trackers count a piece one cycle after its last beat, which keeps
  // the AW head and the splitter off their path. The piece's flits leave the
  // assembly buffer no earlier than that cycle, so its acknowledgement cannot
  // overtake the count.
  logic   report_valid_q;
  track_t report_track_q;
  logic   report_sent_q;
  logic   report_final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= piece_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (piece_done) begin
      report_track_q <= aw_head.track;
      report_sent_q  <= piece_sent;
      report_final_q <= beat_final;
    end
  end

  assign piece_valid_o = report_valid_q;
  assign piece_track_o = report_track_q;
  assign piece_sent_o  = report_sent_q;
  assign piece_final_o = report_final_q;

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
  logic        [FifoCountWidth-1:0] wreq_count;
  xbar_req_t                        wreq_in;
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

  // WRITE REQUEST QUEUE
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
      .out_valid_o(wreq_valid_o),
      .out_ready_i(wreq_ready_i),
      .out_data_o (wreq_o),
      .count_o    (wreq_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_w_last :
  assert property (w_fire |-> w_i.last == (beat_final && beat_ends));
  a_wr_piece :
  assert property (w_fire && !piece_open |-> BeatsWidth'(wr_tail) <= wr_rest);
  a_fifo_counts :
  assert property (wreq_count <= FifoCountWidth'(WreqFifoDepth));
  a_aw_queue_empty :
  assert property (aw_queue_empty == (aw_queue_count == '0));
  a_piece_sent :
  assert property (piece_done |-> piece_sent == (piece_strb != '0));
  a_wr_strb_in_mask :
  assert property (w_fire && !piece_open |-> (piece_strb & ~wr_mask) == '0);
  a_wreq_taken_when_valid :
  assert property (wreq_ready_i |-> wreq_valid_o);
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_credit
    a_wdata_credit_max :
    assert property (wdata_credit_q[slice] <= WdataCreditWidth'(Cfg.XbarWdataDepth));
    a_wdata_credit_used :
    assert property (flit_send && flit_slice == slice_t'(slice) |-> wdata_credit_q[slice] != '0);
  end
  a_asm_order :
  assert property (asm_full_q == '1 |-> asm_wr_q == asm_rd_q);
`endif

endmodule
