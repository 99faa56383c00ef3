// Response reorder buffer that returns R in AXI order per ID and one B per write burst.
module mxl_rob #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type axi_s_r_t = mxl_pkg::axi_s_r_t,
    parameter type axi_s_b_t = mxl_pkg::axi_s_b_t,
    localparam int unsigned SlotWidth = $clog2(Cfg.RobLines),
    localparam int unsigned TrackWidth = $clog2(Cfg.MaxTxns),
    localparam int unsigned IdWidth = $clog2(Cfg.NumIds),
    localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes)
) (
    input logic clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Read slot reservation, one per issued read piece
    output logic                   slot_free_o,
    output logic [  SlotWidth-1:0] slot_o,
    input  logic                   slot_alloc_i,
    input  logic [    IdWidth-1:0] slot_id_i,
    input  logic [OffsetWidth-1:0] slot_offset_i,
    input  logic [            2:0] slot_size_i,
    input  logic [OffsetWidth-1:0] slot_beats_i,   // beats in the piece minus one
    input  logic [OffsetWidth-1:0] slot_wrap_i,
    input  logic                   slot_last_i,    // the piece ends its burst

    // Write burst trackers
    output logic [TrackWidth-1:0] track_o,
    input logic track_alloc_i,
    input logic [IdWidth-1:0] track_id_i,
    input logic piece_valid_i,
    input logic [TrackWidth-1:0] piece_track_i,
    input logic piece_sent_i,  // the piece carries strobes and will be acknowledged
    input logic piece_final_i,

    input logic rsp_valid_i,
    input rsp_t rsp_i,

    output logic     r_valid_o,
    output axi_s_r_t r_o,
    input  logic     r_ready_i,
    output logic     b_valid_o,
    output axi_s_b_t b_o,
    input  logic     b_ready_i
);

  localparam int unsigned NumSlots = Cfg.RobLines;
  localparam int unsigned NumIds = Cfg.NumIds;
  localparam int unsigned DataWidth = Cfg.DataWidth;
  localparam int unsigned BeatsWidth = OffsetWidth + 1;
  localparam int unsigned QueueDepth = 4;  // covers the RAM read and the R register
  localparam int unsigned QueueWidth = unsigned'($clog2(QueueDepth));
  localparam int unsigned QueueCountWidth = unsigned'($clog2(QueueDepth + 1));
  localparam logic [BeatsWidth-1:0] OneBeat = 1;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [QueueWidth-1:0] queue_idx_t;

  typedef struct packed {
    logic [IdWidth-1:0]     id;
    logic [OffsetWidth-1:0] offset;
    logic [2:0]             size;
    logic [OffsetWidth-1:0] beats;
    logic [OffsetWidth-1:0] wrap;
    logic                   last;
    logic                   single;  // one beat, kept to shorten the start path
  } piece_t;

  localparam int unsigned PieceBits = $bits(piece_t);

  typedef struct packed {
    logic [IdWidth-1:0] id;
    mxl_pkg::axi_resp_e resp;
    logic               last;
  } beat_t;

  // Next beat offset inside the line
  function automatic logic [OffsetWidth-1:0] step_offset(
      logic [OffsetWidth-1:0] offset, logic [2:0] size, logic [OffsetWidth-1:0] wrap);
    logic [OffsetWidth-1:0] size_mask;
    logic [OffsetWidth-1:0] stepped;
    size_mask = ~({OffsetWidth{1'b1}} << size);
    stepped   = (offset & ~size_mask) + size_mask + 1'b1;
    return (offset & ~wrap) | (stepped & wrap);
  endfunction

  // ARRIVALS
  // A response is registered on entry, so that the crossbar's port arbiter
  // and the slot logic below fall in separate cycles.
  logic rsp_valid_q;
  // Beats are counted per half, so the line's last flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_t rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic arrive;
  slot_t arrive_slot;
  logic arrive_half;
  logic ack;
  logic [TrackWidth-1:0] ack_track;

  assign arrive      = rsp_valid_q && (rsp_q.kind == mxl_pkg::RspRead);
  assign arrive_slot = rsp_q.rsp_tag[SlotWidth-1:0];
  assign arrive_half = rsp_q.half;
  assign ack         = rsp_valid_q && (rsp_q.kind == mxl_pkg::RspWrite);
  assign ack_track   = rsp_q.rsp_tag[TrackWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_q <= rsp_i;
    end
  end

  // SLOT STATE
  logic               [NumSlots-1:0] busy_q;
  logic               [NumSlots-1:0] head_q;  // oldest unstarted slot of its ID
  logic               [NumSlots-1:0] has_next_q;
  slot_t                             next_q                                     [NumSlots];
  piece_t                            piece_q                                    [NumSlots];
  logic               [         1:0] half_valid_q                               [NumSlots];
  mxl_pkg::axi_resp_e                half_resp_q                                [NumSlots] [2];
  logic               [  NumIds-1:0] list_busy_q;  // the ID has unstarted slots
  slot_t                             tail_q                                     [  NumIds];

  // FREE SLOT
  always_comb begin
    slot_o = '0;
    for (int unsigned slot = NumSlots; slot > 0; slot--) begin
      if (!busy_q[slot-1]) begin
        slot_o = slot_t'(slot - 1);
      end
    end
  end

  assign slot_free_o = !(&busy_q);

  // PIECE START
  // The arbiter sees only head slots whose first half is already stored. A
  // half that arrives for a head slot while none is ready starts that slot
  // itself, so the arrival never passes through the arbiter.
  logic   [NumSlots-1:0] ready_slots;
  logic   [NumSlots-1:0] grant;
  slot_t                 grant_slot;
  logic                  grant_valid;
  piece_t                granted_piece;
  slot_t                 granted_next;
  logic                  granted_has_next;
  piece_t                arrive_piece;
  logic                  arrive_start;
  logic                  start_valid;
  slot_t                 start_slot;
  piece_t                start_piece;
  slot_t                 start_next;
  logic                  start_has_next;

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      logic first_half;
      first_half = piece_q[slot].offset[OffsetWidth-1];
      ready_slots[slot] = head_q[slot] && half_valid_q[slot][first_half];
    end
  end

  assign arrive_piece = piece_q[arrive_slot];
  assign arrive_start = arrive && head_q[arrive_slot]
                     && (arrive_half == arrive_piece.offset[OffsetWidth-1]);
  // The granted slot is read through the one-hot grant, because its index
  // would reach every slot's descriptor through a long buffer tree.
  always_comb begin
    logic [PieceBits-1:0] piece_bits;
    for (int unsigned bit_idx = 0; bit_idx < PieceBits; bit_idx++) begin
      logic [NumSlots-1:0] column;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        column[slot] = piece_q[slot][bit_idx];
      end
      piece_bits[bit_idx] = |(grant & column);
    end
    granted_piece = piece_t'(piece_bits);
    for (int unsigned bit_idx = 0; bit_idx < SlotWidth; bit_idx++) begin
      logic [NumSlots-1:0] column;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        column[slot] = next_q[slot][bit_idx];
      end
      granted_next[bit_idx] = |(grant & column);
    end
    granted_has_next = |(grant & has_next_q);
  end

  assign start_valid = grant_valid || arrive_start;
  assign start_slot = grant_valid ? grant_slot : arrive_slot;
  assign start_piece = grant_valid ? granted_piece : arrive_piece;
  assign start_next = grant_valid ? granted_next : next_q[arrive_slot];
  assign start_has_next = grant_valid ? granted_has_next : has_next_q[arrive_slot];

  // BEAT SELECTION
  logic                                     active_q;
  slot_t                                    active_slot_q;
  piece_t                                   active_piece_q;
  logic               [     BeatsWidth-1:0] active_left_q;
  logic               [QueueCountWidth-1:0] queue_count_q;
  logic                                     queue_space;
  logic                                     start;
  logic                                     active_bypass;
  slot_t                                    sel_slot;
  piece_t                                   sel_piece;
  logic                                     sel_half;
  logic                                     sel_data;
  logic                                     sel_bypass;
  logic                                     take;
  logic                                     take_final;
  mxl_pkg::axi_resp_e                       sel_resp;

  assign queue_space = (queue_count_q < QueueCountWidth'(QueueDepth));
  assign start       = !active_q && start_valid && queue_space;

  mxl_rr_arb #(
      .N       (NumSlots),
      .AgeWidth(4)
  ) u_start_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ready_slots),
      .age_limit_i  (4'hf),
      .ack_i        (start && grant_valid),
      .grant_o      (grant),
      .grant_idx_o  (grant_slot),
      .grant_valid_o(grant_valid)
  );

  always_comb begin
    if (active_q) begin
      sel_slot  = active_slot_q;
      sel_piece = active_piece_q;
    end else begin
      sel_slot  = start_slot;
      sel_piece = start_piece;
    end
  end

  // A slot that the arbiter started has its first half stored already, and
  // one started by its arrival takes that half from the arrival register.
  assign active_bypass = arrive && (arrive_slot == active_slot_q)
                      && (arrive_half == active_piece_q.offset[OffsetWidth-1]);
  assign sel_half = sel_piece.offset[OffsetWidth-1];
  assign sel_bypass = active_q ? active_bypass : !grant_valid;
  assign sel_data = half_valid_q[active_slot_q][active_piece_q.offset[OffsetWidth-1]] || active_bypass;
  assign take = queue_space && (active_q ? sel_data : start_valid);
  assign take_final = active_q ? (active_left_q == OneBeat) : start_piece.single;
  assign sel_resp = sel_bypass ? rsp_q.resp : half_resp_q[sel_slot][sel_half];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      active_slot_q  <= '0;
      active_piece_q <= '0;
      active_left_q  <= '0;
    end else if (take) begin
      active_q              <= !take_final;
      active_slot_q         <= sel_slot;
      active_piece_q        <= sel_piece;
      active_piece_q.offset <= step_offset(sel_piece.offset, sel_piece.size, sel_piece.wrap);
      active_left_q         <= active_q ? active_left_q - 1'b1 : BeatsWidth'(start_piece.beats);
    end
  end

  // SLOT RELEASE
  // A slot frees two cycles after its last beat is taken, once the RAM read of
  // that beat has returned.
  logic  [1:0] release_q;
  slot_t       release_slot_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q         <= '0;
      release_slot_q[0] <= '0;
      release_slot_q[1] <= '0;
    end else begin
      release_q         <= {release_q[0], take && take_final};
      release_slot_q[0] <= sel_slot;
      release_slot_q[1] <= release_slot_q[0];
    end
  end

  // SLOT LISTS
  // Reservation appends to the ID's list of unstarted slots and a start pops
  // the head. When both meet on a list whose only slot is starting, the new
  // slot becomes the head directly.
  logic               start_id_match;
  logic               start_empties;
  logic [IdWidth-1:0] start_id;
  logic               alloc_to_head;

  assign start_id       = start_piece.id;
  assign start_id_match = start && (start_id == slot_id_i);
  assign start_empties  = start && !start_has_next;
  assign alloc_to_head  = !list_busy_q[slot_id_i] || (start_id_match && start_empties);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      head_q      <= '0;
      has_next_q  <= '0;
      list_busy_q <= '0;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        next_q[slot]       <= '0;
        half_valid_q[slot] <= '0;
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        tail_q[id] <= '0;
      end
    end else begin
      if (release_q[1]) begin
        busy_q[release_slot_q[1]] <= 1'b0;
      end

      if (arrive) begin
        half_valid_q[arrive_slot][arrive_half] <= 1'b1;
      end

      if (start) begin
        head_q[start_slot] <= 1'b0;
        if (start_has_next) begin
          head_q[start_next] <= 1'b1;
        end else if (!(slot_alloc_i && start_id_match)) begin
          list_busy_q[start_id] <= 1'b0;
        end
      end

      if (slot_alloc_i) begin
        busy_q[slot_o]         <= 1'b1;
        half_valid_q[slot_o]   <= '0;
        has_next_q[slot_o]     <= 1'b0;
        list_busy_q[slot_id_i] <= 1'b1;
        tail_q[slot_id_i]      <= slot_o;
        if (alloc_to_head) begin
          head_q[slot_o] <= 1'b1;
        end else begin
          next_q[tail_q[slot_id_i]]     <= slot_o;
          has_next_q[tail_q[slot_id_i]] <= 1'b1;
        end
      end
    end
  end

  // Piece descriptors and responses are only read while their slot is busy
  always_ff @(posedge clk_i) begin
    if (slot_alloc_i) begin
      piece_q[slot_o] <= '{
          id: slot_id_i,
          offset: slot_offset_i,
          size: slot_size_i,
          beats: slot_beats_i,
          wrap: slot_wrap_i,
          last: slot_last_i,
          single: (slot_beats_i == '0)
      };
    end
    if (arrive) begin
      half_resp_q[arrive_slot][arrive_half] <= rsp_q.resp;
    end
  end

  // DATA RAM
  // One entry per slot and half. Beats wait here until their turn.
  logic                 ram_rd;
  logic [  SlotWidth:0] ram_rd_addr;
  logic [DataWidth-1:0] ram_rd_data;

  assign ram_rd      = take && !sel_bypass;
  assign ram_rd_addr = {sel_slot, sel_half};

  mxl_ram_1r1w #(
      .Depth (2 * NumSlots),
      .Width (DataWidth),
      .CmdReg(1'b1)
  ) u_data (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (ram_rd),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_req_i (arrive),
      .wr_addr_i({arrive_slot, arrive_half}),
      .wr_data_i(rsp_q.data)
  );

  // R QUEUE
  // Every taken beat reserves the tail entry. A bypassed beat fills it at once
  // and a RAM beat two cycles later, so entries may fill out of order.
  queue_idx_t                  queue_head_q;
  queue_idx_t                  queue_tail_q;
  logic       [QueueDepth-1:0] queue_filled_q;
  beat_t                       queue_beat_q   [QueueDepth];
  logic       [ DataWidth-1:0] queue_data_q   [QueueDepth];
  logic       [           1:0] ram_pipe_q;
  queue_idx_t                  ram_entry_q    [         2];
  logic                        queue_pop;

  assign r_valid_o = queue_filled_q[queue_head_q];
  assign queue_pop = r_valid_o && r_ready_i;

  always_comb begin
    r_o      = '0;
    r_o.id   = queue_beat_q[queue_head_q].id;
    r_o.data = queue_data_q[queue_head_q];
    r_o.resp = queue_beat_q[queue_head_q].resp;
    r_o.last = queue_beat_q[queue_head_q].last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q   <= '0;
      queue_tail_q   <= '0;
      queue_count_q  <= '0;
      queue_filled_q <= '0;
      ram_pipe_q     <= '0;
      ram_entry_q[0] <= '0;
      ram_entry_q[1] <= '0;
    end else begin
      ram_pipe_q     <= {ram_pipe_q[0], ram_rd};
      ram_entry_q[0] <= queue_tail_q;
      ram_entry_q[1] <= ram_entry_q[0];

      if (take) begin
        queue_tail_q <= queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + QueueCountWidth'(take) - QueueCountWidth'(queue_pop);

      if (queue_pop) begin
        queue_filled_q[queue_head_q] <= 1'b0;
      end
      if (take && sel_bypass) begin
        queue_filled_q[queue_tail_q] <= 1'b1;
      end
      if (ram_pipe_q[1]) begin
        queue_filled_q[ram_entry_q[1]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      queue_beat_q[queue_tail_q] <= '{
          id: sel_piece.id,
          resp: sel_resp,
          last: sel_piece.last && take_final
      };
    end
    if (take && sel_bypass) begin
      queue_data_q[queue_tail_q] <= rsp_q.data;
    end
    if (ram_pipe_q[1]) begin
      queue_data_q[ram_entry_q[1]] <= ram_rd_data;
    end
  end

  // WRITE RESPONSES
  mxl_rob_write #(
      .Cfg      (Cfg),
      .axi_s_b_t(axi_s_b_t)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .track_o      (track_o),
      .track_alloc_i(track_alloc_i),
      .track_id_i   (track_id_i),
      .piece_valid_i(piece_valid_i),
      .piece_track_i(piece_track_i),
      .piece_sent_i (piece_sent_i),
      .piece_final_i(piece_final_i),
      .ack_i        (ack),
      .ack_track_i  (ack_track),
      .ack_resp_i   (rsp_q.resp),
      .b_valid_o    (b_valid_o),
      .b_o          (b_o),
      .b_ready_i    (b_ready_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_alloc_needs_free_slot :
  assert property (slot_alloc_i |-> slot_free_o);
  a_arrival_to_busy_slot :
  assert property (arrive |-> busy_q[arrive_slot]);
  a_arrival_once_per_half :
  assert property (arrive |-> !half_valid_q[arrive_slot][arrive_half]);
  a_queue_count :
  assert property (queue_count_q <= QueueCountWidth'(QueueDepth));
  a_active_slot_busy :
  assert property (active_q |-> busy_q[active_slot_q] && !head_q[active_slot_q]);
  a_grant_matches :
  assert property (grant_valid |-> grant[grant_slot]);
  a_start_only_heads :
  assert property (start |-> head_q[start_slot] && busy_q[start_slot]);
  a_arbiter_slot_stored :
  assert property (start && grant_valid |-> !(arrive && arrive_slot == grant_slot
                                              && arrive_half == sel_half));

  // One head per ID
  for (genvar id = 0; id < NumIds; id++) begin : g_id
    logic [NumSlots-1:0] heads_of_id;
    always_comb begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        heads_of_id[slot] = head_q[slot] && (piece_q[slot].id == id);
      end
    end
    a_one_head :
    assert property ($onehot0(heads_of_id));
    a_head_iff_list :
    assert property (list_busy_q[id] == (heads_of_id != '0));
  end

  // AXI4 manager side of R
  a_r_stable :
  assert property (r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o));
`endif

endmodule
