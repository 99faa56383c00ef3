// Port-level scoreboard and properties of the reorder buffer for simulation and proof.
module mxl_rob_checker #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type axi_s_r_t = mxl_pkg::axi_s_r_t,
    parameter type axi_s_b_t = mxl_pkg::axi_s_b_t,
    parameter int unsigned RStallLimit = 2,  // cycles without R while a beat can go
    parameter int unsigned BStallLimit = 2,  // cycles without B while a burst is complete
    parameter bit Invariants = 1'b1,  // read-side invariants on the buffer state
    localparam int unsigned SlotWidth = $clog2(Cfg.RobLines),
    localparam int unsigned TrackWidth = $clog2(Cfg.MaxTxns),
    localparam int unsigned IdWidth = $clog2(Cfg.NumIds),
    localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes),
    localparam int unsigned SlotPieceBits = IdWidth + 3 * OffsetWidth + 5,
    localparam int unsigned QueueBeatBits = IdWidth + 3
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   slot_free_o,
    input logic               [    SlotWidth-1:0] slot_o,
    input logic                                   slot_alloc_i,
    input logic               [      IdWidth-1:0] slot_id_i,
    input logic               [  OffsetWidth-1:0] slot_offset_i,
    input logic               [              2:0] slot_size_i,
    input logic               [  OffsetWidth-1:0] slot_beats_i,
    input logic               [  OffsetWidth-1:0] slot_wrap_i,
    input logic                                   slot_last_i,
    input logic               [   TrackWidth-1:0] track_o,
    input logic                                   track_alloc_i,
    input logic               [      IdWidth-1:0] track_id_i,
    input logic                                   piece_valid_i,
    input logic               [   TrackWidth-1:0] piece_track_i,
    input logic                                   piece_sent_i,
    input logic                                   piece_final_i,
    input logic                                   rsp_valid_i,
    // The line's last flag is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rsp_t                                   rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                   r_valid_o,
    input axi_s_r_t                               r_o,
    input logic                                   r_ready_i,
    input logic                                   b_valid_o,
    input axi_s_b_t                               b_o,
    input logic                                   b_ready_i,
    // BUFFER STATE
    input logic               [ Cfg.RobLines-1:0] busy_q,
    input logic               [ Cfg.RobLines-1:0] head_q,
    input logic               [ Cfg.RobLines-1:0] has_next_q,
    input logic               [    SlotWidth-1:0] next_q             [  Cfg.RobLines],
    input logic               [SlotPieceBits-1:0] piece_bits_q       [  Cfg.RobLines],
    input logic               [              1:0] half_valid_q       [  Cfg.RobLines],
    input mxl_pkg::axi_resp_e                     half_resp_q        [  Cfg.RobLines][2],
    input logic               [   Cfg.NumIds-1:0] list_busy_q,
    input logic               [    SlotWidth-1:0] tail_q             [    Cfg.NumIds],
    input logic                                   active_q,
    input logic               [    SlotWidth-1:0] active_slot_q,
    input logic               [SlotPieceBits-1:0] active_piece_bits_q,
    input logic               [    OffsetWidth:0] active_left_q,
    input logic               [              1:0] release_q,
    input logic               [    SlotWidth-1:0] release_slot_q     [             2],
    input logic                                   rsp_valid_q,
    input rsp_t                                   rsp_q,
    input logic                                   take,
    input logic               [    SlotWidth-1:0] sel_slot,
    input logic                                   sel_half,
    input logic                                   sel_bypass,
    input logic               [ Cfg.RobLines-1:0] ready_slots,
    input logic               [              1:0] queue_head_q,
    input logic               [              1:0] queue_tail_q,
    input logic               [              2:0] queue_count_q,
    input logic               [              3:0] queue_filled_q,
    input logic               [QueueBeatBits-1:0] queue_beat_bits_q  [             4],
    input logic               [Cfg.DataWidth-1:0] queue_data_q       [             4],
    input logic               [              1:0] ram_pipe_q,
    input logic               [              1:0] ram_entry_q        [             2],
    input logic               [Cfg.DataWidth-1:0] ram_q              [2*Cfg.RobLines],
    input logic               [Cfg.DataWidth-1:0] ram_array_data_q,
    input logic                                   ram_valid_q,
    input logic               [Cfg.DataWidth-1:0] ram_data_q
);

  localparam int unsigned NumSlots = Cfg.RobLines;
  localparam int unsigned NumTracks = Cfg.MaxTxns;
  localparam int unsigned NumIds = Cfg.NumIds;
  localparam int unsigned DataWidth = Cfg.DataWidth;
  localparam int unsigned MaxSize = $clog2(Cfg.LineBytes / 2);  // a beat fits in a line half
  localparam int unsigned BeatsWidth = OffsetWidth + 1;
  localparam int unsigned QueueDepth = 4;  // R beats the buffer holds past its slots
  localparam int unsigned QueueWidth = $clog2(QueueDepth);
  localparam int unsigned DrainCycles = 1;  // a slot stays held after its last R beat
  // A piece stays listed until its last R beat has drained, which can be after
  // its slot went to a new piece, so the list is longer than the slot count.
  localparam int unsigned NumPieces = NumSlots + QueueDepth + DrainCycles + 2;
  localparam int unsigned PieceWidth = $clog2(NumPieces);
  localparam int unsigned PieceSeqWidth = PieceWidth + 1;
  localparam int unsigned BurstSeqWidth = TrackWidth + 1;
  localparam int unsigned PendWidth = 9;
  localparam int unsigned StallWidth = 8;
  localparam logic [BeatsWidth-1:0] OneBeat = 1;

  typedef logic [DataWidth-1:0] data_t;

  typedef struct packed {
    logic                     valid;
    logic                     done;      // every beat has left on R
    logic [1:0]               drain;
    logic                     started;
    logic [IdWidth-1:0]       id;
    logic [PieceSeqWidth-1:0] seq;
    logic [SlotWidth-1:0]     slot;
    logic [OffsetWidth-1:0]   offset;    // next beat
    logic [2:0]               size;
    logic [OffsetWidth-1:0]   wrap;
    logic [BeatsWidth-1:0]    left;
    logic                     last;
    logic [1:0]               need;
    logic [1:0]               got;
    logic                     overtook;  // took data while an older piece of its ID had none
  } piece_t;

  typedef struct packed {
    logic                     valid;
    logic [IdWidth-1:0]       id;
    logic [BurstSeqWidth-1:0] seq;
    logic [TrackWidth-1:0]    track;
    logic                     final_seen;
    logic [PendWidth-1:0]     pend;
    mxl_pkg::axi_resp_e       resp;
  } burst_t;

  // Beat offset after one beat, from the definition of the slot ports
  function automatic logic [OffsetWidth-1:0] beat_after(
      logic [OffsetWidth-1:0] offset, logic [2:0] size, logic [OffsetWidth-1:0] wrap);
    logic [OffsetWidth-1:0] beat_bytes;
    logic [OffsetWidth-1:0] next;
    beat_bytes = OffsetWidth'(1'b1) << size;
    next = (offset & ~(beat_bytes - 1'b1)) + beat_bytes;
    return (next & wrap) | (offset & ~wrap);
  endfunction

  function automatic logic [1:0] resp_rank(mxl_pkg::axi_resp_e resp);
    case (resp)
      mxl_pkg::RespDecerr: return 2'd3;
      mxl_pkg::RespSlverr: return 2'd2;
      mxl_pkg::RespExokay: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  // READ PIECES
  piece_t                                 pieces_q        [NumPieces];
  data_t                                  piece_data_q    [NumPieces] [2];
  mxl_pkg::axi_resp_e                     piece_resp_q    [NumPieces] [2];
  logic               [PieceSeqWidth-1:0] read_alloc_seq_q[   NumIds];
  logic               [PieceSeqWidth-1:0] read_out_seq_q  [   NumIds];

  logic                                   piece_room;
  logic               [   PieceWidth-1:0] piece_free;
  logic               [              1:0] alloc_need;
  logic               [    NumPieces-1:0] rsp_match;
  logic               [    NumPieces-1:0] r_match;
  logic               [    NumPieces-1:0] mid;
  logic               [    NumPieces-1:0] head_ready;
  logic               [    NumPieces-1:0] slot_held;
  logic               [   PieceWidth-1:0] rsp_piece;
  logic               [   PieceWidth-1:0] r_piece;
  logic               [     PieceWidth:0] pieces_held;
  logic                                   read_rsp;
  logic                                   read_rsp_ok;
  logic                                   r_fire;
  logic                                   r_expected;
  logic               [      IdWidth-1:0] r_id;
  logic                                   r_half;
  logic                                   r_data_ok;
  logic                                   r_last_ok;
  logic                                   r_contiguous;
  logic                                   r_deliverable;
  logic                                   rsp_overtakes;
  logic                                   slot_reused;

  assign read_rsp = rsp_valid_i && (rsp_i.kind == mxl_pkg::RspRead);
  assign r_fire   = r_valid_o && r_ready_i;
  assign r_id     = IdWidth'(r_o.id);

  always_comb begin
    logic [OffsetWidth-1:0] offset;
    alloc_need = '0;
    offset     = slot_offset_i;
    for (int unsigned beat = 0; beat < Cfg.LineBytes; beat++) begin
      if (beat <= slot_beats_i) begin
        alloc_need[offset[OffsetWidth-1]] = 1'b1;
      end
      offset = beat_after(offset, slot_size_i, slot_wrap_i);
    end
  end

  always_comb begin
    piece_room  = 1'b0;
    piece_free  = '0;
    pieces_held = '0;
    rsp_piece   = '0;
    r_piece     = '0;
    for (int unsigned piece = NumPieces; piece > 0; piece--) begin
      if (!pieces_q[piece-1].valid) begin
        piece_room = 1'b1;
        piece_free = PieceWidth'(piece - 1);
      end
    end
    for (int unsigned piece = 0; piece < NumPieces; piece++) begin
      piece_t entry;
      logic   half;
      entry = pieces_q[piece];
      half = entry.offset[OffsetWidth-1];
      pieces_held = pieces_held + (PieceWidth + 1)'(entry.valid);
      rsp_match[piece] = entry.valid && !entry.done
                      && (entry.slot == SlotWidth'(rsp_i.rsp_tag))
                      && entry.need[rsp_i.half] && !entry.got[rsp_i.half];
      r_match[piece] = entry.valid && !entry.done && (entry.id == r_id)
                    && (entry.seq == read_out_seq_q[r_id]);
      mid[piece] = entry.valid && !entry.done && entry.started;
      head_ready[piece] = entry.valid && !entry.done && (entry.seq == read_out_seq_q[entry.id])
                       && entry.got[half];
      slot_held[piece] = entry.valid && !entry.done && (entry.slot == slot_o)
                      && ((entry.need & ~entry.got) != '0 || entry.left > BeatsWidth'(QueueDepth));
      if (rsp_match[piece]) begin
        rsp_piece = PieceWidth'(piece);
      end
      if (r_match[piece]) begin
        r_piece = PieceWidth'(piece);
      end
    end
  end

  always_comb begin
    slot_reused   = 1'b0;
    rsp_overtakes = 1'b0;
    for (int unsigned piece = 0; piece < NumPieces; piece++) begin
      if (pieces_q[piece].valid && !pieces_q[piece].done && (pieces_q[piece].got == '0)
          && (pieces_q[piece].id == pieces_q[rsp_piece].id)
          && (pieces_q[piece].seq + 1'b1 == pieces_q[rsp_piece].seq)) begin
        rsp_overtakes = 1'b1;
      end
      if (pieces_q[piece].valid && (pieces_q[piece].slot == slot_o)) begin
        slot_reused = 1'b1;
      end
    end
  end

  assign read_rsp_ok = (rsp_match != '0) && (rsp_i.rsp_tag == $bits(
      rsp_i.rsp_tag
  )'(SlotWidth'(rsp_i.rsp_tag)));
  assign r_expected = (r_match != '0);
  assign r_half = pieces_q[r_piece].offset[OffsetWidth-1];
  assign r_data_ok     = pieces_q[r_piece].got[r_half]
                      && (r_o.data == piece_data_q[r_piece][r_half])
                      && (r_o.resp == piece_resp_q[r_piece][r_half]);
  assign r_last_ok = (r_o.last == (pieces_q[r_piece].last && pieces_q[r_piece].left == OneBeat));
  assign r_contiguous = (mid == '0) || mid[r_piece];
  assign r_deliverable = (mid != '0) ? ((mid & head_ready) != '0) : (head_ready != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned piece = 0; piece < NumPieces; piece++) begin
        pieces_q[piece] <= '0;
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        read_alloc_seq_q[id] <= '0;
        read_out_seq_q[id]   <= '0;
      end
    end else begin
      for (int unsigned piece = 0; piece < NumPieces; piece++) begin
        if (pieces_q[piece].done) begin
          pieces_q[piece].drain <= pieces_q[piece].drain + 1'b1;
          if (pieces_q[piece].drain == 2'(DrainCycles - 1)) begin
            pieces_q[piece].valid <= 1'b0;
            pieces_q[piece].done  <= 1'b0;
          end
        end
      end

      if (read_rsp && read_rsp_ok) begin
        pieces_q[rsp_piece].got[rsp_i.half] <= 1'b1;
        if (rsp_overtakes) begin
          pieces_q[rsp_piece].overtook <= 1'b1;
        end
      end

      if (r_fire && r_expected) begin
        pieces_q[r_piece].started <= 1'b1;
        pieces_q[r_piece].left <= pieces_q[r_piece].left - 1'b1;
        pieces_q[r_piece].offset <= beat_after(
            pieces_q[r_piece].offset, pieces_q[r_piece].size, pieces_q[r_piece].wrap
        );
        if (pieces_q[r_piece].left == OneBeat) begin
          pieces_q[r_piece].done  <= 1'b1;
          pieces_q[r_piece].drain <= '0;
          read_out_seq_q[r_id]    <= read_out_seq_q[r_id] + 1'b1;
        end
      end

      if (slot_alloc_i && piece_room) begin
        pieces_q[piece_free] <= '{
            valid: 1'b1,
            done: 1'b0,
            drain: '0,
            started: 1'b0,
            id: slot_id_i,
            seq: read_alloc_seq_q[slot_id_i],
            slot: slot_o,
            offset: slot_offset_i,
            size: slot_size_i,
            wrap: slot_wrap_i,
            left: BeatsWidth'(slot_beats_i) + 1'b1,
            last: slot_last_i,
            need: alloc_need,
            got: '0,
            overtook: 1'b0
        };
        read_alloc_seq_q[slot_id_i] <= read_alloc_seq_q[slot_id_i] + 1'b1;
      end
    end
  end

  // Response data and codes are only read once their got bit is set
  always_ff @(posedge clk_i) begin
    if (read_rsp && read_rsp_ok) begin
      piece_data_q[rsp_piece][rsp_i.half] <= rsp_i.data;
      piece_resp_q[rsp_piece][rsp_i.half] <= rsp_i.resp;
    end
  end

  // WRITE BURSTS
  burst_t                     bursts_q         [NumTracks];
  logic   [BurstSeqWidth-1:0] write_alloc_seq_q[   NumIds];
  logic   [BurstSeqWidth-1:0] write_out_seq_q  [   NumIds];

  logic                       burst_room;
  logic   [   TrackWidth-1:0] burst_free;
  logic   [    NumTracks-1:0] piece_match;
  logic   [    NumTracks-1:0] ack_match;
  logic   [    NumTracks-1:0] b_match;
  logic   [    NumTracks-1:0] track_held;
  logic   [    NumTracks-1:0] complete_head;
  logic   [    NumTracks-1:0] pend_inc;
  logic   [    NumTracks-1:0] pend_dec;
  logic   [   TrackWidth-1:0] piece_burst;
  logic   [   TrackWidth-1:0] ack_burst;
  logic   [   TrackWidth-1:0] b_burst;
  logic                       ack;
  logic                       ack_ok;
  logic                       piece_ok;
  logic                       b_fire;
  logic                       b_expected;
  logic                       b_complete;
  logic   [      IdWidth-1:0] b_id;

  assign ack    = rsp_valid_i && (rsp_i.kind == mxl_pkg::RspWrite);
  assign b_fire = b_valid_o && b_ready_i;
  assign b_id   = IdWidth'(b_o.id);

  always_comb begin
    burst_room  = 1'b0;
    burst_free  = '0;
    piece_burst = '0;
    ack_burst   = '0;
    b_burst     = '0;
    for (int unsigned burst = NumTracks; burst > 0; burst--) begin
      if (!bursts_q[burst-1].valid) begin
        burst_room = 1'b1;
        burst_free = TrackWidth'(burst - 1);
      end
    end
    for (int unsigned burst = 0; burst < NumTracks; burst++) begin
      burst_t entry;
      logic   complete;
      entry = bursts_q[burst];
      complete = entry.final_seen && (entry.pend == '0);
      piece_match[burst] = entry.valid && !entry.final_seen && (entry.track == piece_track_i);
      ack_match[burst] = entry.valid && (entry.pend != '0)
                      && (entry.track == TrackWidth'(rsp_i.rsp_tag));
      b_match[burst] = entry.valid && (entry.id == b_id) && (entry.seq == write_out_seq_q[b_id]);
      track_held[burst] = entry.valid && !complete && (entry.track == track_o);
      complete_head[burst] = entry.valid && complete && (entry.seq == write_out_seq_q[entry.id]);
      if (piece_match[burst]) begin
        piece_burst = TrackWidth'(burst);
      end
      if (ack_match[burst]) begin
        ack_burst = TrackWidth'(burst);
      end
      if (b_match[burst]) begin
        b_burst = TrackWidth'(burst);
      end
    end
  end

  always_comb begin
    for (int unsigned burst = 0; burst < NumTracks; burst++) begin
      pend_inc[burst] = piece_valid_i && piece_ok && piece_sent_i
                     && (piece_burst == TrackWidth'(burst));
      pend_dec[burst] = ack && ack_ok && (ack_burst == TrackWidth'(burst));
    end
  end

  assign piece_ok = (piece_match != '0) && (bursts_q[piece_burst].pend != '1);
  assign ack_ok = (ack_match != '0) && (rsp_i.rsp_tag == $bits(
      rsp_i.rsp_tag
  )'(TrackWidth'(rsp_i.rsp_tag)));
  assign b_expected = (b_match != '0);
  assign b_complete = bursts_q[b_burst].final_seen && (bursts_q[b_burst].pend == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned burst = 0; burst < NumTracks; burst++) begin
        bursts_q[burst] <= '0;
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        write_alloc_seq_q[id] <= '0;
        write_out_seq_q[id]   <= '0;
      end
    end else begin
      for (int unsigned burst = 0; burst < NumTracks; burst++) begin
        if (pend_inc[burst] && !pend_dec[burst]) begin
          bursts_q[burst].pend <= bursts_q[burst].pend + 1'b1;
        end else if (pend_dec[burst] && !pend_inc[burst]) begin
          bursts_q[burst].pend <= bursts_q[burst].pend - 1'b1;
        end
        if (pend_dec[burst] && resp_rank(rsp_i.resp) > resp_rank(bursts_q[burst].resp)) begin
          bursts_q[burst].resp <= rsp_i.resp;
        end
      end

      if (piece_valid_i && piece_ok && piece_final_i) begin
        bursts_q[piece_burst].final_seen <= 1'b1;
      end

      if (b_fire && b_expected) begin
        bursts_q[b_burst].valid <= 1'b0;
        write_out_seq_q[b_id]   <= write_out_seq_q[b_id] + 1'b1;
      end

      if (track_alloc_i && burst_room) begin
        bursts_q[burst_free] <= '{
            valid: 1'b1,
            id: track_id_i,
            seq: write_alloc_seq_q[track_id_i],
            track: track_o,
            final_seen: 1'b0,
            pend: '0,
            resp: mxl_pkg::RespOkay
        };
        write_alloc_seq_q[track_id_i] <= write_alloc_seq_q[track_id_i] + 1'b1;
      end
    end
  end

  // STALL COUNTERS
  logic [StallWidth-1:0] r_stall_q;
  logic [StallWidth-1:0] b_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_stall_q <= '0;
      b_stall_q <= '0;
    end else begin
      if (r_deliverable && !r_valid_o) begin
        r_stall_q <= r_stall_q + (r_stall_q != '1);
      end else begin
        r_stall_q <= '0;
      end
      if ((complete_head != '0) && !b_valid_o) begin
        b_stall_q <= b_stall_q + (b_stall_q != '1);
      end else begin
        b_stall_q <= '0;
      end
    end
  end

  // HANDSHAKE HISTORY
  logic     r_hold_q;
  logic     b_hold_q;
  axi_s_r_t r_last_q;
  axi_s_b_t b_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_hold_q <= 1'b0;
      b_hold_q <= 1'b0;
    end else begin
      r_hold_q <= r_valid_o && !r_ready_i;
      b_hold_q <= b_valid_o && !b_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_last_q <= r_o;
    b_last_q <= b_o;
  end

  // ENVIRONMENT
  // The ingress reserves only a free slot, keeps the bursts it accepts within
  // its transaction limit, and reports pieces of open bursts. A slice answers
  // every half that a reserved piece touches exactly once, and every sent
  // write piece exactly once.
  env_slot_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !slot_alloc_i || slot_free_o);
  env_slot_size :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !slot_alloc_i || slot_size_i <= 3'(MaxSize));
  env_read_rsp :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !read_rsp || read_rsp_ok);
  env_track_limit :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !track_alloc_i || burst_room);
  env_piece :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !piece_valid_i || piece_ok);
  env_ack :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !ack || ack_ok);

  // READ ORDER AND DATA
  a_piece_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_alloc_i || piece_room);
  a_slot_unheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_alloc_i || slot_held == '0);
  a_slot_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_free_o || pieces_held >= (PieceWidth + 1)'(NumSlots));
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !r_fire || r_expected);
  a_r_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_fire && r_expected) || r_data_ok);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_fire && r_expected) || r_last_ok);
  a_r_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_fire && r_expected) || r_contiguous);
  a_r_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_stall_q <= StallWidth'(RStallLimit));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !r_hold_q || (r_valid_o && r_o == r_last_q));

  // WRITE RESPONSES
  a_track_unheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_alloc_i || track_held == '0);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !b_fire || b_expected);
  a_b_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(b_fire && b_expected) || b_complete);
  a_b_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(b_fire && b_expected) || b_o.resp == bursts_q[b_burst].resp);
  a_b_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_stall_q <= StallWidth'(BStallLimit));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !b_hold_q || (b_valid_o && b_o == b_last_q));

  // READ INVARIANTS
  // These tie the slots, their lists, the data RAM and the R queue to the
  // pieces, as the strengthening that k-induction of the read side needs. The
  // checker keeps three maps of its own: the piece each slot was last
  // reserved for, the piece and half of every R queue entry, and the beats of
  // each piece that sit in the queue. A slot may be reserved again while
  // beats of its previous piece still wait in the queue, so a piece is the
  // current one of its slot only while that slot maps to it.
  typedef struct packed {
    logic [IdWidth-1:0]     id;
    logic [OffsetWidth-1:0] offset;
    logic [2:0]             size;
    logic [OffsetWidth-1:0] beats;
    logic [OffsetWidth-1:0] wrap;
    logic                   last;
    logic                   single;
  } slot_piece_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    mxl_pkg::axi_resp_e resp;
    logic               last;
  } queue_beat_t;

  slot_piece_t                 piece_q        [  NumSlots];
  slot_piece_t                 active_piece_q;
  queue_beat_t                 queue_beat_q   [QueueDepth];
  logic        [SlotWidth-1:0] arrive_slot;
  logic                        arrive_half;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      piece_q[slot] = slot_piece_t'(piece_bits_q[slot]);
    end
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      queue_beat_q[entry] = queue_beat_t'(queue_beat_bits_q[entry]);
    end
    active_piece_q = slot_piece_t'(active_piece_bits_q);
  end

  assign arrive_slot = SlotWidth'(rsp_q.rsp_tag);
  assign arrive_half = rsp_q.half;

  typedef logic [PieceWidth-1:0] piece_idx_t;
  typedef logic [PieceSeqWidth-1:0] piece_seq_t;
  typedef logic [BeatsWidth-1:0] beats_t;
  typedef logic [QueueWidth-1:0] entry_t;

  function automatic logic [OffsetWidth-1:0] offset_after(
      logic [OffsetWidth-1:0] offset, logic [2:0] size, logic [OffsetWidth-1:0] wrap,
      beats_t steps);
    logic [OffsetWidth-1:0] beat_bytes;
    beat_bytes = OffsetWidth'(1'b1) << size;
    for (int unsigned step = 0; step < Cfg.LineBytes; step++) begin
      if (beats_t'(step) < steps) begin
        offset = (((offset & ~(beat_bytes - 1'b1)) + beat_bytes) & wrap) | (offset & ~wrap);
      end
    end
    return offset;
  endfunction

  // Halves touched by the beats numbered from first up to but excluding
  // limit, counted from the beat at offset
  function automatic logic [1:0] halves_between(logic [OffsetWidth-1:0] offset, logic [2:0] size,
                                                logic [OffsetWidth-1:0] wrap, beats_t first,
                                                beats_t limit);
    logic [OffsetWidth-1:0] beat_bytes;
    logic [1:0] halves;
    beat_bytes = OffsetWidth'(1'b1) << size;
    halves = '0;
    for (int unsigned step = 0; step < Cfg.LineBytes; step++) begin
      if (beats_t'(step) >= first && beats_t'(step) < limit) begin
        halves[offset[OffsetWidth-1]] = 1'b1;
      end
      offset = (((offset & ~(beat_bytes - 1'b1)) + beat_bytes) & wrap) | (offset & ~wrap);
    end
    return halves;
  endfunction

  // Ghost maps
  piece_idx_t                  slot_piece_q [  NumSlots];
  piece_idx_t                  entry_piece_q[QueueDepth];
  logic       [QueueDepth-1:0] entry_half_q;
  beats_t                      queued_q     [ NumPieces];
  piece_idx_t                  taken_piece;
  logic                        pop;

  assign taken_piece = slot_piece_q[sel_slot];
  assign pop = r_fire && r_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_half_q <= '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        slot_piece_q[slot] <= '0;
      end
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        entry_piece_q[entry] <= '0;
      end
      for (int unsigned piece = 0; piece < NumPieces; piece++) begin
        queued_q[piece] <= '0;
      end
    end else begin
      if (slot_alloc_i && piece_room) begin
        slot_piece_q[slot_o] <= piece_free;
      end
      if (take) begin
        entry_piece_q[queue_tail_q] <= taken_piece;
        entry_half_q[queue_tail_q]  <= sel_half;
      end
      for (int unsigned piece = 0; piece < NumPieces; piece++) begin
        queued_q[piece] <= queued_q[piece]
            + beats_t'(take && taken_piece == PieceWidth'(piece))
            - beats_t'(pop && r_piece == PieceWidth'(piece));
      end
    end
  end

  // Piece classes
  logic                       pieces_agree;
  logic                       slots_agree;
  logic                       response_agrees;
  logic                       lists_agree;
  logic                       active_agrees;
  logic                       queue_agrees;
  logic                       r_on_time;
  logic       [NumPieces-1:0] live;
  logic       [NumPieces-1:0] current;
  logic       [NumPieces-1:0] unstarted;
  beats_t                     remaining       [NumPieces];
  piece_seq_t                 age             [NumPieces];
  logic                       rsp_pending;

  assign rsp_pending = rsp_valid_q && rsp_q.kind == mxl_pkg::RspRead;

  always_comb begin
    for (int unsigned piece = 0; piece < NumPieces; piece++) begin
      automatic logic [SlotWidth-1:0] home = pieces_q[piece].slot;
      live[piece] = pieces_q[piece].valid && !pieces_q[piece].done;
      current[piece] = pieces_q[piece].valid && busy_q[home]
                    && slot_piece_q[home] == PieceWidth'(piece);
      remaining[piece] = pieces_q[piece].left - queued_q[piece];
      unstarted[piece] = live[piece] && current[piece] && remaining[piece] != '0
                      && !(active_q && active_slot_q == home);
      age[piece] = pieces_q[piece].seq - read_out_seq_q[pieces_q[piece].id];
    end
  end

  // Pieces and their order per ID
  always_comb begin
    pieces_agree = 1'b1;
    begin
      automatic logic [NumPieces-1:0] done = '0;
      automatic logic [ PieceWidth:0] held = '0;
      automatic logic [ PieceWidth:0] busy_slots = '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        busy_slots = busy_slots + (PieceWidth + 1)'(busy_q[slot]);
      end
      for (int unsigned piece = 0; piece < NumPieces; piece++) begin
        done[piece] = pieces_q[piece].done;
        held = held + (PieceWidth + 1)'(pieces_q[piece].valid);
        if (pieces_q[piece].done) begin
          pieces_agree &= (pieces_q[piece].valid);
          pieces_agree &= (pieces_q[piece].left == '0);
          pieces_agree &= (pieces_q[piece].drain == '0);
          pieces_agree &= (pieces_q[piece].seq + 1'b1 == read_out_seq_q[pieces_q[piece].id]);
        end
        if (!live[piece]) begin
          pieces_agree &= (queued_q[piece] == '0);
        end
        if (live[piece]) begin
          pieces_agree &= (pieces_q[piece].left != '0);
          pieces_agree &= (pieces_q[piece].left <= beats_t'(Cfg.LineBytes));
          pieces_agree &= (queued_q[piece] <= pieces_q[piece].left);
          pieces_agree &= (pieces_q[piece].size <= 3'(MaxSize));
          pieces_agree &= ((pieces_q[piece].got & ~pieces_q[piece].need) == '0);
          pieces_agree &= ((halves_between(
              pieces_q[piece].offset,
              pieces_q[piece].size,
              pieces_q[piece].wrap,
              '0,
              pieces_q[piece].left
          ) & ~pieces_q[piece].need) == '0);
          pieces_agree &= ((pieces_q[piece].need & ~pieces_q[piece].got & ~halves_between(
              pieces_q[piece].offset,
              pieces_q[piece].size,
              pieces_q[piece].wrap,
              queued_q[piece],
              pieces_q[piece].left
          )) == '0);
          pieces_agree &= (age[piece] < piece_seq_t'(
              read_alloc_seq_q[pieces_q[piece].id]
              - read_out_seq_q[pieces_q[piece].id]));
          if (remaining[piece] == '0) begin
            pieces_agree &= (pieces_q[piece].got == pieces_q[piece].need);
          end
          if (!current[piece]) begin
            pieces_agree &= (remaining[piece] == '0);
          end
          if (unstarted[piece]) begin
            pieces_agree &= (queued_q[piece] == '0);
            pieces_agree &= (!pieces_q[piece].started);
          end
          if (pieces_q[piece].started && queued_q[piece] == '0) begin
            pieces_agree &= (queue_count_q == '0);
            pieces_agree &= (active_q);
            pieces_agree &= (active_slot_q == pieces_q[piece].slot);
          end
        end
        for (int unsigned other = 0; other < NumPieces; other++) begin
          if (other != piece && live[piece] && live[other]
              && pieces_q[other].id == pieces_q[piece].id) begin
            pieces_agree &= (pieces_q[other].seq != pieces_q[piece].seq);
            // A piece that has taken a beat has every older one taken in full
            if (age[other] < age[piece] && !unstarted[piece]) begin
              pieces_agree &= (remaining[other] == '0);
            end
          end
        end
      end
      pieces_agree &= ((done & (done - 1'b1)) == '0);
      pieces_agree &= (held <= busy_slots + (PieceWidth + 1)'(queue_count_q) + 1'b1);
      // The pieces of an ID hold every sequence number from the oldest open
      // one to the youngest, stated without a count to spare the solver.
      for (int unsigned piece = 0; piece < NumPieces; piece++) begin
        automatic logic has_older = 1'b0;
        for (int unsigned other = 0; other < NumPieces; other++) begin
          if (live[other] && pieces_q[other].id == pieces_q[piece].id
              && pieces_q[other].seq + 1'b1 == pieces_q[piece].seq) begin
            has_older = 1'b1;
          end
        end
        if (live[piece] && age[piece] != '0) begin
          pieces_agree &= has_older;
        end
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        automatic logic youngest = 1'b0;
        for (int unsigned piece = 0; piece < NumPieces; piece++) begin
          if (live[piece] && pieces_q[piece].id == IdWidth'(id)
              && pieces_q[piece].seq + 1'b1 == read_alloc_seq_q[id]) begin
            youngest = 1'b1;
          end
        end
        pieces_agree &= (youngest == (read_alloc_seq_q[id] != read_out_seq_q[id]));
      end
    end
  end

  // Slots against their current pieces
  always_comb begin
    slots_agree = 1'b1;
    begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        automatic piece_idx_t piece = slot_piece_q[slot];
        automatic
        logic
        in_release = (release_q[0] && release_slot_q[0] == SlotWidth'(slot))
                                  || (release_q[1] && release_slot_q[1] == SlotWidth'(slot));
        if (head_q[slot]) begin
          slots_agree &= (busy_q[slot]);
          slots_agree &= (unstarted[piece]);
        end
        if (busy_q[slot]) begin
          slots_agree &= (piece < PieceWidth'(NumPieces));
          slots_agree &= (pieces_q[piece].valid);
          slots_agree &= (pieces_q[piece].slot == SlotWidth'(slot));
          slots_agree &= ((remaining[piece] == '0) == in_release);
          for (int unsigned half = 0; half < 2; half++) begin
            automatic
            logic
            arriving = rsp_pending && arrive_slot == SlotWidth'(slot) && arrive_half == half[0];
            slots_agree &= (pieces_q[piece].got[half] == (half_valid_q[slot][half] || arriving));
            if (half_valid_q[slot][half]) begin
              slots_agree &= (!arriving);
              slots_agree &= (ram_q[{slot[SlotWidth-1:0], half[0]}] == piece_data_q[piece][half]);
              slots_agree &= (half_resp_q[slot][half] == piece_resp_q[piece][half]);
            end
          end
        end
        if (unstarted[piece] && busy_q[slot]) begin
          slots_agree &= (piece_q[slot].id == pieces_q[piece].id);
          slots_agree &= (piece_q[slot].offset == pieces_q[piece].offset);
          slots_agree &= (piece_q[slot].size == pieces_q[piece].size);
          slots_agree &= (piece_q[slot].wrap == pieces_q[piece].wrap);
          slots_agree &= (piece_q[slot].last == pieces_q[piece].last);
          slots_agree &= (beats_t'(piece_q[slot].beats) + 1'b1 == pieces_q[piece].left);
          slots_agree &= (piece_q[slot].single == (pieces_q[piece].left == beats_t'(1)));
        end
      end
      // The last beat taken two cycles before release leaves on R at the
      // earliest in the cycle after it was taken.
      if (release_q[0]) begin
        slots_agree &= (live[slot_piece_q[release_slot_q[0]]]);
        slots_agree &= (queued_q[slot_piece_q[release_slot_q[0]]] != '0);
      end
      for (int unsigned stage = 0; stage < 2; stage++) begin
        if (release_q[stage]) begin
          slots_agree &= (busy_q[release_slot_q[stage]]);
          slots_agree &= (!(active_q && active_slot_q == release_slot_q[stage]));
        end
      end
      if (release_q == 2'b11) begin
        slots_agree &= (release_slot_q[0] != release_slot_q[1]);
      end
    end
  end

  // Response register
  always_comb begin
    response_agrees = 1'b1;
    if (rsp_pending) begin
      automatic piece_idx_t piece = slot_piece_q[arrive_slot];
      response_agrees &= (busy_q[arrive_slot]);
      response_agrees &= (live[piece]);
      response_agrees &= (remaining[piece] != '0);
      response_agrees &= (pieces_q[piece].need[arrive_half]);
      response_agrees &= (rsp_q.data == piece_data_q[piece][arrive_half]);
      response_agrees &= (rsp_q.resp == piece_resp_q[piece][arrive_half]);
    end
  end

  // Slot lists
  // The unstarted slots of an ID follow each other in reservation order.
  always_comb begin
    lists_agree = 1'b1;
    begin
      for (int unsigned piece = 0; piece < NumPieces; piece++) begin
        automatic logic [SlotWidth-1:0] home = pieces_q[piece].slot;
        automatic logic [IdWidth-1:0] id = pieces_q[piece].id;
        automatic logic has_older = 1'b0;
        automatic logic has_younger = 1'b0;
        automatic logic [SlotWidth-1:0] younger_slot = '0;
        for (int unsigned other = 0; other < NumPieces; other++) begin
          if (unstarted[other] && pieces_q[other].id == id) begin
            if (pieces_q[other].seq + 1'b1 == pieces_q[piece].seq) begin
              has_older = 1'b1;
            end
            if (pieces_q[other].seq == pieces_q[piece].seq + 1'b1) begin
              has_younger  = 1'b1;
              younger_slot = pieces_q[other].slot;
            end
          end
        end
        if (unstarted[piece]) begin
          lists_agree &= (head_q[home] == !has_older);
          lists_agree &= (has_next_q[home] == has_younger);
          if (has_younger) begin
            lists_agree &= (next_q[home] == younger_slot);
          end
          lists_agree &= (list_busy_q[id]);
          if (pieces_q[piece].seq + 1'b1 == read_alloc_seq_q[id]) begin
            lists_agree &= (tail_q[id] == home);
          end
        end
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        automatic logic any = 1'b0;
        automatic logic youngest = 1'b0;
        for (int unsigned piece = 0; piece < NumPieces; piece++) begin
          if (unstarted[piece] && pieces_q[piece].id == IdWidth'(id)) begin
            any = 1'b1;
            if (pieces_q[piece].seq + 1'b1 == read_alloc_seq_q[id]) begin
              youngest = 1'b1;
            end
          end
        end
        lists_agree &= (list_busy_q[id] == any);
        lists_agree &= (youngest == any);
      end
    end
  end

  // Active piece
  always_comb begin
    active_agrees = 1'b1;
    if (active_q) begin
      automatic piece_idx_t piece = slot_piece_q[active_slot_q];
      active_agrees &= (busy_q[active_slot_q]);
      active_agrees &= (!head_q[active_slot_q]);
      active_agrees &= (live[piece]);
      active_agrees &= (remaining[piece] != '0);
      active_agrees &= (queued_q[piece] != '0 || pieces_q[piece].started);
      active_agrees &= (active_left_q == remaining[piece]);
      active_agrees &= (active_piece_q.id == pieces_q[piece].id);
      active_agrees &= (active_piece_q.size == pieces_q[piece].size);
      active_agrees &= (active_piece_q.wrap == pieces_q[piece].wrap);
      active_agrees &= (active_piece_q.last == pieces_q[piece].last);
      active_agrees = active_agrees &&
          (active_piece_q.offset == offset_after(pieces_q[piece].offset, pieces_q[piece].size,
                                                 pieces_q[piece].wrap, queued_q[piece]));
    end
  end

  // R queue against the pieces
  // Entries run from the head in the order their beats leave on R, and the
  // beats of one piece are contiguous.
  always_comb begin
    queue_agrees = 1'b1;
    begin
      automatic logic [2:0] count = queue_count_q;
      queue_agrees &= (count <= 3'(QueueDepth));
      queue_agrees &= (queue_tail_q == queue_head_q + QueueWidth'(count));
      for (int unsigned stage = 0; stage < 2; stage++) begin
        if (ram_pipe_q[stage]) begin
          queue_agrees &= (3'(entry_t'(ram_entry_q[stage] - queue_head_q)) < count);
          queue_agrees &= (!queue_filled_q[ram_entry_q[stage]]);
        end
      end
      if (ram_pipe_q == 2'b11) begin
        queue_agrees &= (ram_entry_q[0] != ram_entry_q[1]);
      end
      queue_agrees &= (ram_valid_q == ram_pipe_q[0]);
      if (ram_pipe_q[0]) begin
        queue_agrees &= (ram_array_data_q
                == piece_data_q[entry_piece_q[ram_entry_q[0]]]
                                         [entry_half_q[ram_entry_q[0]]]);
      end
      if (ram_pipe_q[1]) begin
        queue_agrees &= (ram_data_q
                == piece_data_q[entry_piece_q[ram_entry_q[1]]]
                                         [entry_half_q[ram_entry_q[1]]]);
      end
      for (int unsigned position = 0; position < QueueDepth; position++) begin
        automatic entry_t entry = queue_head_q + QueueWidth'(position);
        automatic piece_idx_t piece = entry_piece_q[entry];
        automatic logic half = entry_half_q[entry];
        automatic beats_t ahead = '0;
        automatic logic seen = 1'b0;
        automatic logic split = 1'b0;
        for (int unsigned earlier = 0; earlier < QueueDepth; earlier++) begin
          automatic entry_t earlier_entry = queue_head_q + QueueWidth'(earlier);
          if (earlier < position) begin
            if (entry_piece_q[earlier_entry] == piece) begin
              ahead = ahead + 1'b1;
              seen  = 1'b1;
            end else begin
              split = split || seen;
            end
          end
        end
        if (position >= count) begin
          queue_agrees &= (!queue_filled_q[entry]);
        end else begin
          queue_agrees &= (!split);
          queue_agrees &= (piece < PieceWidth'(NumPieces));
          queue_agrees &= (live[piece]);
          queue_agrees &= (ahead < queued_q[piece]);
          queue_agrees &= (pieces_q[piece].got[half]);
          queue_agrees = queue_agrees &&
              (half == offset_after(pieces_q[piece].offset, pieces_q[piece].size,
                                    pieces_q[piece].wrap, ahead) [OffsetWidth-1]);
          queue_agrees &= (queue_beat_q[entry].id == pieces_q[piece].id);
          queue_agrees &= (queue_beat_q[entry].last
                  == (pieces_q[piece].last
                      && pieces_q[piece].left == ahead + 1'b1));
          queue_agrees &= (queue_beat_q[entry].resp == piece_resp_q[piece][half]);
          if (queue_filled_q[entry]) begin
            queue_agrees &= (queue_data_q[entry] == piece_data_q[piece][half]);
          end else begin
            queue_agrees &= ((ram_pipe_q[0] && ram_entry_q[0] == entry)
                    || (ram_pipe_q[1] && ram_entry_q[1] == entry));
          end
          if (position == 0) begin
            queue_agrees &= (ahead == '0);
            queue_agrees &= (pieces_q[piece].seq == read_out_seq_q[pieces_q[piece].id]);
          end
          if (position + 1 == 32'(count)) begin
            queue_agrees &= (ahead + 1'b1 == queued_q[piece]);
            if (active_q) begin
              queue_agrees &= (queued_q[slot_piece_q[active_slot_q]] == '0
                      || piece == slot_piece_q[active_slot_q]);
            end
          end
          for (int unsigned later = 0; later < QueueDepth; later++) begin
            automatic entry_t later_entry = queue_head_q + QueueWidth'(later);
            automatic piece_idx_t later_piece = entry_piece_q[later_entry];
            if (later > position && later < 32'(count) && later_piece != piece) begin
              queue_agrees &= (remaining[piece] == '0);
              if (pieces_q[later_piece].id == pieces_q[piece].id) begin
                queue_agrees &= (age[piece] < age[later_piece]);
              end
            end
          end
        end
      end
      for (int unsigned piece = 0; piece < NumPieces; piece++) begin
        automatic beats_t listed = '0;
        for (int unsigned position = 0; position < QueueDepth; position++) begin
          if (position < 32'(count)
              && entry_piece_q[queue_head_q + QueueWidth'(position)] == PieceWidth'(piece)) begin
            listed = listed + 1'b1;
          end
        end
        queue_agrees &= (listed == queued_q[piece]);
        if (live[piece] && pieces_q[piece].started && queued_q[piece] != '0) begin
          queue_agrees &= (entry_piece_q[queue_head_q] == PieceWidth'(piece));
        end
      end
    end
  end

  // R progress
  // With the R queue empty, no stored half waits for a start or for the
  // active piece, because it would have been taken when it was stored. A
  // beat that may leave is then taken from the response register and
  // reaches R in the next cycle.
  always_comb begin
    r_on_time = 1'b1;
    begin
      if (queue_count_q == '0 && !active_q) begin
        r_on_time &= (ready_slots == '0);
      end
      if (queue_count_q == '0 && active_q) begin
        r_on_time &= (!half_valid_q[active_slot_q][active_piece_q.offset[OffsetWidth-1]]);
      end
      if (r_stall_q != '0 && r_deliverable && !r_valid_o) begin
        r_on_time &= ((ram_pipe_q[1] && ram_entry_q[1] == queue_head_q)
                || (queue_count_q == '0 && take && sel_bypass));
      end
      if (r_stall_q >= 2) begin
        r_on_time &= (r_valid_o || !r_deliverable);
      end
    end
  end

  if (Invariants) begin : g_invariants
    a_pieces_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pieces_agree);
    a_slots_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slots_agree);
    a_response_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) response_agrees);
    a_lists_agree :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lists_agree);
    a_active_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) active_agrees);
    a_queue_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_agrees);
    a_r_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_on_time);
  end

  // REACHED CASES
  c_piece_overtaken :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  r_fire && r_expected && pieces_q[r_piece].overtook
                  && pieces_q[r_piece].left == OneBeat);
  c_slot_reused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_alloc_i && slot_reused);
  c_slots_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !slot_free_o);
  c_second_burst_of_id :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  b_fire && b_expected && bursts_q[b_burst].seq == BurstSeqWidth'(1));
  c_b_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  b_fire && b_expected && b_o.resp == mxl_pkg::RespSlverr);

endmodule
