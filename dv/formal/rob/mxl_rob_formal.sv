// Proof harness of the reorder buffer at a small configuration.
module mxl_rob_formal #(
    parameter int unsigned NumIds = 2,
    parameter int unsigned RobLines = 4,
    parameter int unsigned MaxTxns = 4,
    parameter int unsigned LineBytes = 4,
    parameter int unsigned DataWidth = 2,  // payload bits of a half, enough to tell halves apart
    parameter bit ReadTraffic = 1'b1,
    parameter bit WriteTraffic = 1'b1,
    parameter bit WriteInvariants = 1'b0,  // tie the write trackers to the checker, reads idle
    parameter bit ReadInvariants = 1'b0,  // the checker's read-side invariants, writes idle
    localparam int unsigned SlotWidth = $clog2(RobLines),
    localparam int unsigned TrackWidth = $clog2(MaxTxns),
    localparam int unsigned IdWidth = $clog2(NumIds),
    localparam int unsigned OffsetWidth = $clog2(LineBytes),
    localparam int unsigned TagWidth = (SlotWidth > TrackWidth) ? SlotWidth : TrackWidth
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 slot_alloc_i,
    input logic               [    IdWidth-1:0] slot_id_i,
    input logic               [OffsetWidth-1:0] slot_offset_i,
    input logic               [            2:0] slot_size_i,
    input logic               [OffsetWidth-1:0] slot_beats_i,
    input logic               [OffsetWidth-1:0] slot_wrap_i,
    input logic                                 slot_last_i,
    input logic                                 track_alloc_i,
    input logic               [    IdWidth-1:0] track_id_i,
    input logic                                 piece_valid_i,
    input logic               [ TrackWidth-1:0] piece_track_i,
    input logic                                 piece_sent_i,
    input logic                                 piece_final_i,
    input logic                                 rsp_valid_i,
    input mxl_pkg::rsp_kind_e                   rsp_kind_i,
    input logic               [   TagWidth-1:0] rsp_tag_i,
    input logic                                 rsp_half_i,
    input logic                                 rsp_last_i,
    input mxl_pkg::axi_resp_e                   rsp_resp_i,
    input logic               [  DataWidth-1:0] rsp_data_i,
    input logic                                 r_ready_i,
    input logic                                 b_ready_i
);

  // SMALL CONFIGURATION
  function automatic mxl_pkg::mxl_cfg_t small_cfg();
    mxl_pkg::mxl_cfg_t cfg;
    cfg           = mxl_pkg::MxlLayoutCfg;
    cfg.NumIds    = NumIds;
    cfg.RobLines  = RobLines;
    cfg.MaxTxns   = MaxTxns;
    cfg.DataWidth = DataWidth;
    cfg.LineBytes = LineBytes;
    return cfg;
  endfunction

  localparam mxl_pkg::mxl_cfg_t Cfg = small_cfg();

  typedef struct packed {
    mxl_pkg::rsp_kind_e   kind;
    logic [TagWidth-1:0]  rsp_tag;
    logic                 half;
    logic                 last;
    mxl_pkg::axi_resp_e   resp;
    logic [DataWidth-1:0] data;
  } rsp_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    mxl_pkg::axi_resp_e   resp;
    logic                 last;
  } axi_s_r_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    mxl_pkg::axi_resp_e resp;
  } axi_s_b_t;

  // DESIGN
  logic                      slot_free;
  logic     [ SlotWidth-1:0] slot;
  logic     [TrackWidth-1:0] free_track;
  rsp_t                      rsp;
  logic                      r_valid;
  axi_s_r_t                  r;
  logic                      b_valid;
  axi_s_b_t                  b;

  always_comb begin
    rsp.kind    = rsp_kind_i;
    rsp.rsp_tag = rsp_tag_i;
    rsp.half    = rsp_half_i;
    rsp.last    = rsp_last_i;
    rsp.resp    = rsp_resp_i;
    rsp.data    = rsp_data_i;
  end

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
      .slot_alloc_i (slot_alloc_i),
      .slot_id_i    (slot_id_i),
      .slot_offset_i(slot_offset_i),
      .slot_size_i  (slot_size_i),
      .slot_beats_i (slot_beats_i),
      .slot_wrap_i  (slot_wrap_i),
      .slot_last_i  (slot_last_i),
      .track_o      (free_track),
      .track_alloc_i(track_alloc_i),
      .track_id_i   (track_id_i),
      .piece_valid_i(piece_valid_i),
      .piece_track_i(piece_track_i),
      .piece_sent_i (piece_sent_i),
      .piece_final_i(piece_final_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp),
      .r_valid_o    (r_valid),
      .r_o          (r),
      .r_ready_i    (r_ready_i),
      .b_valid_o    (b_valid),
      .b_o          (b),
      .b_ready_i    (b_ready_i)
  );

  mxl_rob_checker #(
      .Cfg       (Cfg),
      .Invariants(ReadInvariants),
      .rsp_t     (rsp_t),
      .axi_s_r_t (axi_s_r_t),
      .axi_s_b_t (axi_s_b_t)
  ) u_checker (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slot_free_o        (slot_free),
      .slot_o             (slot),
      .slot_alloc_i       (slot_alloc_i),
      .slot_id_i          (slot_id_i),
      .slot_offset_i      (slot_offset_i),
      .slot_size_i        (slot_size_i),
      .slot_beats_i       (slot_beats_i),
      .slot_wrap_i        (slot_wrap_i),
      .slot_last_i        (slot_last_i),
      .track_o            (free_track),
      .track_alloc_i      (track_alloc_i),
      .track_id_i         (track_id_i),
      .piece_valid_i      (piece_valid_i),
      .piece_track_i      (piece_track_i),
      .piece_sent_i       (piece_sent_i),
      .piece_final_i      (piece_final_i),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_i              (rsp),
      .r_valid_o          (r_valid),
      .r_o                (r),
      .r_ready_i          (r_ready_i),
      .b_valid_o          (b_valid),
      .b_o                (b),
      .b_ready_i          (b_ready_i),
      .busy_q             (u_rob.busy_q),
      .head_q             (u_rob.head_q),
      .has_next_q         (u_rob.has_next_q),
      .next_q             (u_rob.next_q),
      .piece_bits_q       (u_rob.piece_q),
      .half_valid_q       (u_rob.half_valid_q),
      .half_resp_q        (u_rob.half_resp_q),
      .list_busy_q        (u_rob.list_busy_q),
      .tail_q             (u_rob.tail_q),
      .active_q           (u_rob.active_q),
      .active_slot_q      (u_rob.active_slot_q),
      .active_piece_bits_q(u_rob.active_piece_q),
      .active_left_q      (u_rob.active_left_q),
      .release_q          (u_rob.release_q),
      .release_slot_q     (u_rob.release_slot_q),
      .rsp_valid_q        (u_rob.rsp_valid_q),
      .rsp_q              (u_rob.rsp_q),
      .take               (u_rob.take),
      .sel_slot           (u_rob.sel_slot),
      .sel_half           (u_rob.sel_half),
      .sel_bypass         (u_rob.sel_bypass),
      .ready_slots        (u_rob.ready_slots),
      .queue_head_q       (u_rob.queue_head_q),
      .queue_tail_q       (u_rob.queue_tail_q),
      .queue_count_q      (u_rob.queue_count_q),
      .queue_filled_q     (u_rob.queue_filled_q),
      .queue_beat_bits_q  (u_rob.queue_beat_q),
      .queue_data_q       (u_rob.queue_data_q),
      .ram_pipe_q         (u_rob.ram_pipe_q),
      .ram_entry_q        (u_rob.ram_entry_q),
      .ram_q              (u_rob.u_data.g_array.u_array.mem_q),
      .ram_array_data_q   (u_rob.u_data.g_array.u_array.rd_data_q),
      .ram_valid_q        (u_rob.u_data.rd_valid_q),
      .ram_data_q         (u_rob.u_data.rd_data_q)
  );

  // START IN RESET
  // Flops start with arbitrary values, so the first cycle is held in reset.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // TRAFFIC MIX
  // The read and write sides share only the response register, so each can
  // be proved with the other side idle.
  always_comb begin
    if (!ReadTraffic) assume (!slot_alloc_i && !(rsp_valid_i && rsp_kind_i == mxl_pkg::RspRead));
    if (!WriteTraffic) assume (!track_alloc_i && !(rsp_valid_i && rsp_kind_i == mxl_pkg::RspWrite));
  end

  // WRITE INVARIANTS
  // These tie every register of the write trackers to the checker's list of
  // open bursts, with the read side idle, so that k-induction can close. A
  // burst whose B is in the B register has left its tracker, which may
  // already serve a younger burst. An acknowledgement still in the response
  // register is counted by the checker but not yet by its tracker.
  if (WriteInvariants) begin : g_write_invariants
    localparam int unsigned NumBursts = MaxTxns;
    localparam int unsigned SeqWidth = TrackWidth + 1;

    typedef logic [SeqWidth-1:0] seq_t;

    function automatic logic [1:0] rank(mxl_pkg::axi_resp_e resp);
      case (resp)
        mxl_pkg::RespDecerr: return 2'd3;
        mxl_pkg::RespSlverr: return 2'd2;
        mxl_pkg::RespExokay: return 2'd1;
        default: return 2'd0;
      endcase
    endfunction

    logic [NumBursts-1:0] loaded;
    logic [NumBursts-1:0] open_burst;
    logic [  MaxTxns-1:0] lag;
    logic [  MaxTxns-1:0] claimed;
    logic                 ack_pending;

    assign ack_pending = u_rob.rsp_valid_q && (u_rob.rsp_q.kind == mxl_pkg::RspWrite);

    always_comb begin
      for (int unsigned track = 0; track < MaxTxns; track++) begin
        lag[track] = ack_pending && (u_rob.rsp_q.rsp_tag == TagWidth'(track));
      end
      claimed = '0;
      for (int unsigned burst = 0; burst < NumBursts; burst++) begin
        loaded[burst] = u_rob.u_write.b_valid_q && u_checker.bursts_q[burst].valid
                     && (u_checker.bursts_q[burst].id == u_rob.u_write.b_q.id)
                     && (u_checker.bursts_q[burst].seq
                         == u_checker.write_out_seq_q[u_rob.u_write.b_q.id]);
        open_burst[burst] = u_checker.bursts_q[burst].valid && !loaded[burst];
        if (open_burst[burst]) begin
          claimed[u_checker.bursts_q[burst].track] = 1'b1;
        end
      end
    end

    // Read side idle
    always_comb begin
      if (rst_ni) begin
        assert (u_rob.busy_q == '0);
        assert (u_rob.head_q == '0);
        assert (u_rob.list_busy_q == '0);
        assert (!u_rob.active_q);
        assert (u_rob.queue_count_q == '0);
        assert (u_rob.queue_filled_q == '0);
        assert (u_rob.release_q == '0);
        assert (u_rob.ram_pipe_q == '0);
        assert (!u_rob.rsp_valid_q || ack_pending);
        assert (!u_checker.r_hold_q);
        assert (u_checker.r_stall_q == '0);
        assert (u_checker.pieces_held == '0);
      end
    end

    // Trackers against open bursts
    always_comb begin
      if (rst_ni) begin
        assert (!u_rob.u_write.b_valid_q || (loaded != '0));
        assert (!ack_pending || (lag & claimed) != '0);
        assert (!u_checker.b_hold_q
                || (u_rob.u_write.b_valid_q && u_checker.b_last_q == u_rob.u_write.b_q));
        assert ((u_rob.u_write.track_head_q & ~u_rob.u_write.track_busy_q) == '0);
        for (int unsigned track = 0; track < MaxTxns; track++) begin
          assert (u_rob.u_write.track_busy_q[track] == claimed[track]);
          assert (u_rob.u_write.track_idle_q[track] == (u_rob.u_write.track_pend_q[track] == '0));
        end
        for (int unsigned burst = 0; burst < NumBursts; burst++) begin
          automatic logic [TrackWidth-1:0] track = u_checker.bursts_q[burst].track;
          automatic logic [IdWidth-1:0] id = u_checker.bursts_q[burst].id;
          automatic seq_t seq = u_checker.bursts_q[burst].seq;
          automatic
          seq_t
          first = u_checker.write_out_seq_q[id]
              + seq_t'(u_rob.u_write.b_valid_q && u_rob.u_write.b_q.id == id);
          automatic logic has_next = 1'b0;
          automatic logic [TrackWidth-1:0] next_track = '0;
          if (loaded[burst]) begin
            assert (u_checker.bursts_q[burst].final_seen);
            assert (u_checker.bursts_q[burst].pend == '0);
            assert (u_checker.bursts_q[burst].resp == u_rob.u_write.b_q.resp);
          end
          if (u_checker.bursts_q[burst].valid) begin
            assert (seq_t'(seq - u_checker.write_out_seq_q[id])
                    < seq_t'(u_checker.write_alloc_seq_q[id] - u_checker.write_out_seq_q[id]));
          end
          for (int unsigned other = 0; other < NumBursts; other++) begin
            if (other != burst && u_checker.bursts_q[burst].valid
                && u_checker.bursts_q[other].valid && u_checker.bursts_q[other].id == id) begin
              assert (u_checker.bursts_q[other].seq != seq);
            end
            if (other != burst && open_burst[burst] && open_burst[other]) begin
              assert (u_checker.bursts_q[other].track != track);
            end
            if (open_burst[burst] && open_burst[other] && u_checker.bursts_q[other].id == id
                && u_checker.bursts_q[other].seq == seq + 1'b1) begin
              has_next   = 1'b1;
              next_track = u_checker.bursts_q[other].track;
            end
          end
          if (open_burst[burst]) begin
            assert (u_rob.u_write.track_id_q[track] == id);
            assert (u_rob.u_write.track_final_q[track] == u_checker.bursts_q[burst].final_seen);
            assert (u_rob.u_write.track_pend_q[track]
                    == u_checker.bursts_q[burst].pend + 9'(lag[track]));
            assert (rank(
                u_checker.bursts_q[burst].resp
            ) == ((lag[track] && rank(
                u_rob.rsp_q.resp
            ) > rank(
                u_rob.u_write.track_resp_q[track]
            )) ? rank(
                u_rob.rsp_q.resp
            ) : rank(
                u_rob.u_write.track_resp_q[track]
            )));
            assert (u_rob.u_write.track_head_q[track] == (seq == first));
            assert (u_rob.u_write.track_has_next_q[track] == has_next);
            if (has_next) begin
              assert (u_rob.u_write.track_next_q[track] == next_track);
            end
            assert (u_rob.u_write.id_busy_q[id]);
            if (seq + 1'b1 == u_checker.write_alloc_seq_q[id]) begin
              assert (u_rob.u_write.id_tail_q[id] == track);
            end
          end
        end
        for (int unsigned id = 0; id < NumIds; id++) begin
          automatic logic any_open = 1'b0;
          automatic logic [SeqWidth:0] count = '0;
          for (int unsigned burst = 0; burst < NumBursts; burst++) begin
            if (open_burst[burst] && u_checker.bursts_q[burst].id == IdWidth'(id)) begin
              any_open = 1'b1;
            end
            if (u_checker.bursts_q[burst].valid && u_checker.bursts_q[burst].id == IdWidth'(id)) begin
              count = count + 1'b1;
            end
          end
          assert (u_rob.u_write.id_busy_q[id] == any_open);
          assert (count == (SeqWidth + 1)'(seq_t'(u_checker.write_alloc_seq_q[id]
                                                  - u_checker.write_out_seq_q[id])));
        end
      end
    end

    // B progress
    // A stalled B has a complete burst at the head of some ID whose last
    // acknowledgement has reached its tracker.
    always_comb begin
      automatic logic ready_head = 1'b0;
      for (int unsigned burst = 0; burst < NumBursts; burst++) begin
        if (open_burst[burst] && u_checker.bursts_q[burst].final_seen
            && u_checker.bursts_q[burst].pend == '0 && !lag[u_checker.bursts_q[burst].track]
            && u_checker.bursts_q[burst].seq
               == u_checker.write_out_seq_q[u_checker.bursts_q[burst].id]) begin
          ready_head = 1'b1;
        end
      end
      if (rst_ni) begin
        assert (u_checker.b_stall_q <= 2);
        assert (u_checker.b_stall_q == '0 || u_rob.u_write.b_valid_q || ready_head);
        assert (u_checker.b_stall_q < 2 || u_rob.u_write.b_valid_q);
      end
    end
  end

  // WRITE SIDE IDLE
  // The read invariants are proved with writes off, so the write side's
  // registers are tied to their reset values.
  if (ReadInvariants) begin : g_write_idle
    always_comb begin
      if (rst_ni) begin
        assert (u_rob.u_write.track_busy_q == '0);
        assert (u_rob.u_write.track_head_q == '0);
        assert (u_rob.u_write.id_busy_q == '0);
        assert (!u_rob.u_write.b_valid_q);
        assert (!(u_rob.rsp_valid_q && u_rob.rsp_q.kind == mxl_pkg::RspWrite));
        assert (!u_checker.b_hold_q);
        assert (u_checker.b_stall_q == '0);
        for (int unsigned burst = 0; burst < MaxTxns; burst++) begin
          assert (!u_checker.bursts_q[burst].valid);
        end
      end
    end
  end

endmodule
