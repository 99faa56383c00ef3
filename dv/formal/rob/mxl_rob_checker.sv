// Port-level scoreboard and properties of the reorder buffer for simulation and proof.
module mxl_rob_checker #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type axi_s_r_t = mxl_pkg::axi_s_r_t,
    parameter type axi_s_b_t = mxl_pkg::axi_s_b_t,
    parameter int unsigned RStallLimit = 2,  // cycles without R while a beat can go
    parameter int unsigned BStallLimit = 2,  // cycles without B while a burst is complete
    localparam int unsigned SlotWidth = $clog2(Cfg.RobLines),
    localparam int unsigned TrackWidth = $clog2(Cfg.MaxTxns),
    localparam int unsigned IdWidth = $clog2(Cfg.NumIds),
    localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       slot_free_o,
    input logic     [  SlotWidth-1:0] slot_o,
    input logic                       slot_alloc_i,
    input logic     [    IdWidth-1:0] slot_id_i,
    input logic     [OffsetWidth-1:0] slot_offset_i,
    input logic     [            2:0] slot_size_i,
    input logic     [OffsetWidth-1:0] slot_beats_i,
    input logic     [OffsetWidth-1:0] slot_wrap_i,
    input logic                       slot_last_i,
    input logic     [ TrackWidth-1:0] track_o,
    input logic                       track_alloc_i,
    input logic     [    IdWidth-1:0] track_id_i,
    input logic                       piece_valid_i,
    input logic     [ TrackWidth-1:0] piece_track_i,
    input logic                       piece_sent_i,
    input logic                       piece_final_i,
    input logic                       rsp_valid_i,
    // The line's last flag is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input rsp_t                       rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       r_valid_o,
    input axi_s_r_t                   r_o,
    input logic                       r_ready_i,
    input logic                       b_valid_o,
    input axi_s_b_t                   b_o,
    input logic                       b_ready_i
);

  localparam int unsigned NumSlots = Cfg.RobLines;
  localparam int unsigned NumTracks = Cfg.MaxTxns;
  localparam int unsigned NumIds = Cfg.NumIds;
  localparam int unsigned DataWidth = Cfg.DataWidth;
  localparam int unsigned MaxSize = $clog2(Cfg.LineBytes / 2);  // a beat fits in a line half
  localparam int unsigned BeatsWidth = OffsetWidth + 1;
  localparam int unsigned QueueDepth = 4;  // R beats the buffer holds past its slots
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
