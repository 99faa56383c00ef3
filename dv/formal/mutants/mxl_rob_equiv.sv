// Miter of the reorder buffer against its mutant copy at a small configuration, for the formal tools only.
module mxl_rob_equiv #(
    parameter int unsigned NumIds = 2,
    parameter int unsigned RobLines = 4,
    parameter int unsigned MaxTxns = 2,
    parameter int unsigned LineBytes = 4,
    parameter int unsigned DataWidth = 1,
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

  rsp_t rsp;

  always_comb begin
    rsp.kind    = rsp_kind_i;
    rsp.rsp_tag = rsp_tag_i;
    rsp.half    = rsp_half_i;
    rsp.last    = rsp_last_i;
    rsp.resp    = rsp_resp_i;
    rsp.data    = rsp_data_i;
  end

  // BOTH COPIES
  logic                      ref_slot_free;
  logic     [ SlotWidth-1:0] ref_slot;
  logic     [TrackWidth-1:0] ref_track;
  logic                      ref_r_valid;
  axi_s_r_t                  ref_r;
  logic                      ref_b_valid;
  axi_s_b_t                  ref_b;
  logic                      mut_slot_free;
  logic     [ SlotWidth-1:0] mut_slot;
  logic     [TrackWidth-1:0] mut_track;
  logic                      mut_r_valid;
  axi_s_r_t                  mut_r;
  logic                      mut_b_valid;
  axi_s_b_t                  mut_b;

  mxl_rob #(
      .Cfg      (Cfg),
      .rsp_t    (rsp_t),
      .axi_s_r_t(axi_s_r_t),
      .axi_s_b_t(axi_s_b_t)
  ) u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_free_o  (ref_slot_free),
      .slot_o       (ref_slot),
      .slot_alloc_i (slot_alloc_i),
      .slot_id_i    (slot_id_i),
      .slot_offset_i(slot_offset_i),
      .slot_size_i  (slot_size_i),
      .slot_beats_i (slot_beats_i),
      .slot_wrap_i  (slot_wrap_i),
      .slot_last_i  (slot_last_i),
      .track_o      (ref_track),
      .track_alloc_i(track_alloc_i),
      .track_id_i   (track_id_i),
      .piece_valid_i(piece_valid_i),
      .piece_track_i(piece_track_i),
      .piece_sent_i (piece_sent_i),
      .piece_final_i(piece_final_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp),
      .r_valid_o    (ref_r_valid),
      .r_o          (ref_r),
      .r_ready_i    (r_ready_i),
      .b_valid_o    (ref_b_valid),
      .b_o          (ref_b),
      .b_ready_i    (b_ready_i)
  );

  mxl_rob_mutant #(
      .Cfg      (Cfg),
      .rsp_t    (rsp_t),
      .axi_s_r_t(axi_s_r_t),
      .axi_s_b_t(axi_s_b_t)
  ) u_mut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_free_o  (mut_slot_free),
      .slot_o       (mut_slot),
      .slot_alloc_i (slot_alloc_i),
      .slot_id_i    (slot_id_i),
      .slot_offset_i(slot_offset_i),
      .slot_size_i  (slot_size_i),
      .slot_beats_i (slot_beats_i),
      .slot_wrap_i  (slot_wrap_i),
      .slot_last_i  (slot_last_i),
      .track_o      (mut_track),
      .track_alloc_i(track_alloc_i),
      .track_id_i   (track_id_i),
      .piece_valid_i(piece_valid_i),
      .piece_track_i(piece_track_i),
      .piece_sent_i (piece_sent_i),
      .piece_final_i(piece_final_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp),
      .r_valid_o    (mut_r_valid),
      .r_o          (mut_r),
      .r_ready_i    (r_ready_i),
      .b_valid_o    (mut_b_valid),
      .b_o          (mut_b),
      .b_ready_i    (b_ready_i)
  );

  // START IN RESET
  // Registers without reset hold the same arbitrary values in both copies.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (u_ref.rsp_q == u_mut.rsp_q);
      assume (u_ref.u_data.rd_data_q == u_mut.u_data.rd_data_q);
      assume (u_ref.u_data.g_array.u_array.rd_data_q == u_mut.u_data.g_array.u_array.rd_data_q);
      for (int unsigned slot = 0; slot < RobLines; slot++) begin
        assume (u_ref.piece_q[slot] == u_mut.piece_q[slot]);
        assume (u_ref.half_resp_q[slot][0] == u_mut.half_resp_q[slot][0]);
        assume (u_ref.half_resp_q[slot][1] == u_mut.half_resp_q[slot][1]);
      end
      for (int unsigned word = 0; word < 2 * RobLines; word++) begin
        assume (u_ref.u_data.g_array.u_array.mem_q[word] == u_mut.u_data.g_array.u_array.mem_q[word]);
      end
      for (int unsigned entry = 0; entry < 4; entry++) begin
        assume (u_ref.queue_beat_q[entry] == u_mut.queue_beat_q[entry]);
        assume (u_ref.queue_data_q[entry] == u_mut.queue_data_q[entry]);
      end
    end
  end

  // INGRESS CONTRACT
  // A slot is reserved only while one is free.
  always_comb begin
    if (rst_ni) assume (!slot_alloc_i || ref_slot_free);
  end

  // EQUAL OUTPUTS
  // R and B payloads count only while their valid is high.
  always_comb begin
    if (rst_ni) begin
      assert (ref_slot_free == mut_slot_free);
      assert (ref_slot == mut_slot);
      assert (ref_track == mut_track);
      assert (ref_r_valid == mut_r_valid);
      assert (ref_b_valid == mut_b_valid);
      if (ref_r_valid) assert (ref_r == mut_r);
      if (ref_b_valid) assert (ref_b == mut_b);
    end
  end

  // UNSTARTED SLOTS
  // A slot is unstarted from its reservation to its start. The invariants
  // below read this set to show that the arbiter and the beat selection only
  // look at half_valid_q of reserved slots.
  logic [RobLines-1:0] unstarted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unstarted_q <= '0;
    end else begin
      if (u_ref.start) begin
        unstarted_q[u_ref.start_slot] <= 1'b0;
      end
      if (slot_alloc_i) begin
        unstarted_q[u_ref.slot_o] <= 1'b1;
      end
    end
  end

  // RESERVATION ORDER
  // older_q[a][b] is set when slot a was reserved before slot b. It is read
  // only while both are reserved, and it rules out loops in the slot lists.
  logic [RobLines-1:0] older_q[RobLines];

  always_ff @(posedge clk_i) begin
    if (slot_alloc_i) begin
      for (int unsigned slot = 0; slot < RobLines; slot++) begin
        older_q[slot][u_ref.slot_o] <= u_ref.busy_q[slot] && slot != 32'(u_ref.slot_o);
        older_q[u_ref.slot_o][slot] <= 1'b0;
      end
    end
  end

  // SLOT INVARIANTS
  always_comb begin
    begin
      assert ((u_ref.head_q & ~unstarted_q) == '0);
      assert ((unstarted_q & ~u_ref.busy_q) == '0);
      assert (!u_ref.active_q || (u_ref.busy_q[u_ref.active_slot_q] &&
                                  !unstarted_q[u_ref.active_slot_q]));
      for (int unsigned slot = 0; slot < RobLines; slot++) begin
        if (unstarted_q[slot] && u_ref.has_next_q[slot]) begin
          assert (unstarted_q[u_ref.next_q[slot]]);
          assert (!u_ref.head_q[u_ref.next_q[slot]]);
          assert (older_q[slot][u_ref.next_q[slot]]);
        end
        for (int unsigned other = 0; other < RobLines; other++) begin
          if (other != slot && unstarted_q[slot] && unstarted_q[other] && u_ref.has_next_q[slot] &&
              u_ref.has_next_q[other]) begin
            assert (u_ref.next_q[slot] != u_ref.next_q[other]);
          end
          if (u_ref.busy_q[slot] && u_ref.busy_q[other]) begin
            assert (!(older_q[slot][other] && older_q[other][slot]));
            for (int unsigned third = 0; third < RobLines; third++) begin
              if (u_ref.busy_q[third] && older_q[slot][other] && older_q[other][third]) begin
                assert (older_q[slot][third]);
              end
            end
          end
        end
        if (u_ref.busy_q[slot]) begin
          assert (!older_q[slot][slot]);
        end
      end
      for (int unsigned stage = 0; stage < 2; stage++) begin
        if (u_ref.release_q[stage]) begin
          assert (u_ref.busy_q[u_ref.release_slot_q[stage]]);
          assert (!unstarted_q[u_ref.release_slot_q[stage]]);
          assert (!(u_ref.active_q && u_ref.active_slot_q == u_ref.release_slot_q[stage]));
        end
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        if (u_ref.list_busy_q[id]) begin
          assert (unstarted_q[u_ref.tail_q[id]]);
          assert (!u_ref.has_next_q[u_ref.tail_q[id]]);
          assert (u_ref.piece_q[u_ref.tail_q[id]].id == IdWidth'(id));
        end
      end
      if (u_ref.release_q == 2'b11) begin
        assert (u_ref.release_slot_q[0] != u_ref.release_slot_q[1]);
      end
    end
  end

  // STATE TIES
  // Every register matches between the copies, except half_valid_q of a slot
  // that is not reserved. The ties hold in reset as well, because storage
  // without reset keeps its value there.
  always_comb begin
    begin
      assert (u_ref.rsp_valid_q == u_mut.rsp_valid_q);
      assert (u_ref.busy_q == u_mut.busy_q);
      assert (u_ref.head_q == u_mut.head_q);
      assert (u_ref.has_next_q == u_mut.has_next_q);
      assert (u_ref.list_busy_q == u_mut.list_busy_q);
      assert (u_ref.active_q == u_mut.active_q);
      assert (u_ref.active_slot_q == u_mut.active_slot_q);
      assert (u_ref.active_piece_q == u_mut.active_piece_q);
      assert (u_ref.active_left_q == u_mut.active_left_q);
      assert (u_ref.queue_count_q == u_mut.queue_count_q);
      assert (u_ref.queue_head_q == u_mut.queue_head_q);
      assert (u_ref.queue_tail_q == u_mut.queue_tail_q);
      assert (u_ref.queue_filled_q == u_mut.queue_filled_q);
      assert (u_ref.ram_pipe_q == u_mut.ram_pipe_q);
      assert (u_ref.release_q == u_mut.release_q);
      assert (u_ref.u_data.rd_valid_q == u_mut.u_data.rd_valid_q);
      assert (u_ref.u_data.rd_data_q == u_mut.u_data.rd_data_q);
      assert (u_ref.u_data.g_array.u_array.rd_data_q == u_mut.u_data.g_array.u_array.rd_data_q);
      assert (u_ref.rsp_q == u_mut.rsp_q);
      assert (u_ref.u_start_arb.aged_q == u_mut.u_start_arb.aged_q);
      assert (u_ref.u_start_arb.above_q == u_mut.u_start_arb.above_q);
      assert (u_ref.u_write.track_busy_q == u_mut.u_write.track_busy_q);
      assert (u_ref.u_write.track_final_q == u_mut.u_write.track_final_q);
      assert (u_ref.u_write.track_head_q == u_mut.u_write.track_head_q);
      assert (u_ref.u_write.track_has_next_q == u_mut.u_write.track_has_next_q);
      assert (u_ref.u_write.id_busy_q == u_mut.u_write.id_busy_q);
      assert (u_ref.u_write.b_valid_q == u_mut.u_write.b_valid_q);
      assert (u_ref.u_write.b_q == u_mut.u_write.b_q);
      assert (u_ref.u_write.u_b_arb.aged_q == u_mut.u_write.u_b_arb.aged_q);
      assert (u_ref.u_write.u_b_arb.above_q == u_mut.u_write.u_b_arb.above_q);
      for (int unsigned track = 0; track < MaxTxns; track++) begin
        assert (u_ref.u_write.u_b_arb.wait_q[track] == u_mut.u_write.u_b_arb.wait_q[track]);
      end
      for (int unsigned stage = 0; stage < 2; stage++) begin
        assert (u_ref.release_slot_q[stage] == u_mut.release_slot_q[stage]);
        assert (u_ref.ram_entry_q[stage] == u_mut.ram_entry_q[stage]);
      end
      for (int unsigned slot = 0; slot < RobLines; slot++) begin
        assert (u_ref.next_q[slot] == u_mut.next_q[slot]);
        assert (u_ref.piece_q[slot] == u_mut.piece_q[slot]);
        assert (u_ref.half_resp_q[slot][0] == u_mut.half_resp_q[slot][0]);
        assert (u_ref.half_resp_q[slot][1] == u_mut.half_resp_q[slot][1]);
        assert (u_ref.u_start_arb.wait_q[slot] == u_mut.u_start_arb.wait_q[slot]);
        if (u_ref.busy_q[slot]) begin
          assert (u_ref.half_valid_q[slot] == u_mut.half_valid_q[slot]);
        end
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        assert (u_ref.tail_q[id] == u_mut.tail_q[id]);
        assert (u_ref.u_write.id_tail_q[id] == u_mut.u_write.id_tail_q[id]);
      end
      for (int unsigned track = 0; track < MaxTxns; track++) begin
        assert (u_ref.u_write.track_next_q[track] == u_mut.u_write.track_next_q[track]);
        assert (u_ref.u_write.track_pend_q[track] == u_mut.u_write.track_pend_q[track]);
        assert (u_ref.u_write.track_idle_q[track] == u_mut.u_write.track_idle_q[track]);
        assert (u_ref.u_write.track_id_q[track] == u_mut.u_write.track_id_q[track]);
        assert (u_ref.u_write.track_resp_q[track] == u_mut.u_write.track_resp_q[track]);
      end
      for (int unsigned entry = 0; entry < 4; entry++) begin
        assert (u_ref.queue_beat_q[entry] == u_mut.queue_beat_q[entry]);
        assert (u_ref.queue_data_q[entry] == u_mut.queue_data_q[entry]);
      end
      for (int unsigned word = 0; word < 2 * RobLines; word++) begin
        assert (u_ref.u_data.g_array.u_array.mem_q[word] == u_mut.u_data.g_array.u_array.mem_q[word]);
      end
    end
  end

endmodule
