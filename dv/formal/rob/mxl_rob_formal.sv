// Proof harness of the reorder buffer at a small configuration.
module mxl_rob_formal #(
    parameter int unsigned NumIds = 2,
    parameter int unsigned RobLines = 4,
    parameter int unsigned MaxTxns = 4,
    parameter int unsigned LineBytes = 4,
    parameter int unsigned DataWidth = 2,  // payload bits of a half, enough to tell halves apart
    parameter bit ReadTraffic = 1'b1,
    parameter bit WriteTraffic = 1'b1,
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
  logic     [TrackWidth-1:0] track;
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
      .track_o      (track),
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
      .Cfg      (Cfg),
      .rsp_t    (rsp_t),
      .axi_s_r_t(axi_s_r_t),
      .axi_s_b_t(axi_s_b_t)
  ) u_checker (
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
      .track_o      (track),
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

endmodule
