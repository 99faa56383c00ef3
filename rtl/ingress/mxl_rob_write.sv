// Write burst trackers of the reorder buffer, one B per burst in order per ID.
module mxl_rob_write #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type axi_s_b_t = mxl_pkg::axi_s_b_t,
    localparam int unsigned TrackWidth = $clog2(Cfg.MaxTxns),
    localparam int unsigned IdWidth = $clog2(Cfg.NumIds)
) (
    input logic clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    output logic [TrackWidth-1:0] track_o,
    input logic track_alloc_i,
    input logic [IdWidth-1:0] track_id_i,
    input logic piece_valid_i,
    input logic [TrackWidth-1:0] piece_track_i,
    input logic piece_sent_i,  // the piece carries strobes and will be acknowledged
    input logic piece_final_i,

    input logic                                ack_i,
    input logic               [TrackWidth-1:0] ack_track_i,
    input mxl_pkg::axi_resp_e                  ack_resp_i,

    output logic     b_valid_o,
    output axi_s_b_t b_o,
    input  logic     b_ready_i
);

  localparam int unsigned NumIds = Cfg.NumIds;
  localparam int unsigned NumTracks = Cfg.MaxTxns;
  localparam int unsigned PendWidth = 9;  // pieces of one write burst, up to 256

  typedef logic [TrackWidth-1:0] track_t;

  // TRACKERS
  // Any free tracker is taken at AW acceptance. The trackers of one ID are
  // listed in AW order, and a list head whose burst is complete may send its
  // B, so a write waiting on memory holds back only its own ID.
  logic [NumTracks-1:0] track_busy_q;
  logic [NumTracks-1:0] track_final_q;
  logic [NumTracks-1:0] track_head_q;  // oldest tracker of its ID
  logic [NumTracks-1:0] track_has_next_q;
  track_t track_next_q[NumTracks];
  logic [PendWidth-1:0] track_pend_q[NumTracks];
  logic [NumTracks-1:0] track_idle_q;  // no piece awaits its acknowledgement
  logic [IdWidth-1:0] track_id_q[NumTracks];
  mxl_pkg::axi_resp_e track_resp_q[NumTracks];
  logic [NumIds-1:0] id_busy_q;  // the ID has a tracker
  track_t id_tail_q[NumIds];
  logic [NumTracks-1:0] track_inc;
  logic [NumTracks-1:0] track_dec;
  logic [NumTracks-1:0] track_done;
  logic [NumTracks-1:0] b_grant;
  track_t b_track;
  logic b_grant_valid;
  logic b_load;
  logic [IdWidth-1:0] b_id;
  logic track_to_head;
  logic b_valid_q;
  axi_s_b_t b_q;

  always_comb begin
    track_o = '0;
    for (int unsigned track = NumTracks; track > 0; track--) begin
      if (!track_busy_q[track-1]) begin
        track_o = track_t'(track - 1);
      end
    end
  end

  always_comb begin
    for (int unsigned track = 0; track < NumTracks; track++) begin
      track_inc[track]  = piece_valid_i && piece_sent_i && (piece_track_i == track_t'(track));
      track_dec[track]  = ack_i && (ack_track_i == track_t'(track));
      track_done[track] = track_head_q[track] && track_final_q[track] && track_idle_q[track];
    end
  end

  // B arbitration
  // A zero pending count is kept as a flag of its own, so that the B arbiter
  // starts from registers.
  mxl_rr_arb #(
      .N       (NumTracks),
      .AgeWidth(2)
  ) u_b_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (track_done),
      .age_limit_i  (2'h3),
      .ack_i        (b_load),
      .grant_o      (b_grant),
      .grant_idx_o  (b_track),
      .grant_valid_o(b_grant_valid)
  );

  assign b_load        = b_grant_valid && (!b_valid_q || b_ready_i);
  assign b_id          = track_id_q[b_track];
  // A new tracker heads its list when the list is empty, or when the B of the
  // list's only tracker is loaded in the same cycle. Comparing with the tail
  // keeps the granted ID out of this path.
  assign track_to_head = !id_busy_q[track_id_i] || (b_load && (b_track == id_tail_q[track_id_i]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_busy_q     <= '0;
      track_final_q    <= '0;
      track_head_q     <= '0;
      track_has_next_q <= '0;
      track_idle_q     <= '1;
      id_busy_q        <= '0;
      for (int unsigned track = 0; track < NumTracks; track++) begin
        track_next_q[track] <= '0;
        track_pend_q[track] <= '0;
        track_id_q[track]   <= '0;
        track_resp_q[track] <= mxl_pkg::RespOkay;
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        id_tail_q[id] <= '0;
      end
    end else begin
      for (int unsigned track = 0; track < NumTracks; track++) begin
        if (track_inc[track] && !track_dec[track]) begin
          track_pend_q[track] <= track_pend_q[track] + 1'b1;
          track_idle_q[track] <= 1'b0;
        end else if (track_dec[track] && !track_inc[track]) begin
          track_pend_q[track] <= track_pend_q[track] - 1'b1;
          track_idle_q[track] <= (track_pend_q[track] == PendWidth'(1'b1));
        end
        if (track_dec[track] && (ack_resp_i > track_resp_q[track])) begin
          track_resp_q[track] <= ack_resp_i;
        end
      end

      if (piece_valid_i && piece_final_i) begin
        track_final_q[piece_track_i] <= 1'b1;
      end

      if (b_load) begin
        track_busy_q[b_track] <= 1'b0;
        track_head_q[b_track] <= 1'b0;
        if (track_has_next_q[b_track]) begin
          track_head_q[track_next_q[b_track]] <= 1'b1;
        end else begin
          id_busy_q[b_id] <= 1'b0;
        end
      end

      if (track_alloc_i) begin
        track_busy_q[track_o]     <= 1'b1;
        track_final_q[track_o]    <= 1'b0;
        track_has_next_q[track_o] <= 1'b0;
        track_pend_q[track_o]     <= '0;
        track_idle_q[track_o]     <= 1'b1;
        track_id_q[track_o]       <= track_id_i;
        track_resp_q[track_o]     <= mxl_pkg::RespOkay;
        id_busy_q[track_id_i]     <= 1'b1;
        id_tail_q[track_id_i]     <= track_o;
        if (track_to_head) begin
          track_head_q[track_o] <= 1'b1;
        end
        if (id_busy_q[track_id_i]) begin
          track_next_q[id_tail_q[track_id_i]]     <= track_o;
          track_has_next_q[id_tail_q[track_id_i]] <= 1'b1;
        end
      end
    end
  end

  // B REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_q.id    <= b_id;
      b_q.resp  <= track_resp_q[b_track];
    end else if (b_ready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o       = b_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  logic [NumTracks-1:0] track_idle_now;
  always_comb begin
    for (int unsigned track = 0; track < NumTracks; track++) begin
      track_idle_now[track] = (track_pend_q[track] == '0);
    end
  end

  a_ack_to_pending_track :
  assert property (ack_i |-> track_busy_q[ack_track_i]
                   && (track_pend_q[ack_track_i] != '0
                       || (piece_valid_i && piece_sent_i && piece_track_i == ack_track_i)));
  a_piece_to_busy_track :
  assert property (piece_valid_i |-> track_busy_q[piece_track_i] && !track_final_q[piece_track_i]);
  a_track_alloc_free :
  assert property (track_alloc_i |-> !track_busy_q[track_o]);
  a_b_grant_matches :
  assert property (b_grant_valid |-> b_grant[b_track]);
  a_b_from_head :
  assert property (b_load |-> track_busy_q[b_track] && track_head_q[b_track]);
  a_head_busy :
  assert property ((track_head_q & ~track_busy_q) == '0);
  a_idle_flag :
  assert property (track_idle_q == track_idle_now);
  a_pend_no_overflow :
  assert property (piece_valid_i && piece_sent_i |-> track_pend_q[piece_track_i] != '1);

  // One head per ID
  for (genvar id = 0; id < NumIds; id++) begin : g_id
    logic [NumTracks-1:0] track_heads_of_id;
    always_comb begin
      for (int unsigned track = 0; track < NumTracks; track++) begin
        track_heads_of_id[track] = track_head_q[track] && (track_id_q[track] == id);
      end
    end
    a_one_track_head :
    assert property ($onehot0(track_heads_of_id));
    a_track_head_iff_busy :
    assert property (id_busy_q[id] == (track_heads_of_id != '0));
  end

  a_b_stable :
  assert property (b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o));
`endif

endmodule
