// Flat-port shell around the reorder buffer for the C++ testbench.
module tb_rob
  import mxl_pkg::*;
#(
    localparam int unsigned SlotWidth  = RobSlotW,
    localparam int unsigned TrackWidth = TxnW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  slot_free_o,
    output logic [ SlotWidth-1:0] slot_o,
    input  logic                  slot_alloc_i,
    input  logic [       IdW-1:0] slot_id_i,
    input  logic [   OffsetW-1:0] slot_offset_i,
    input  logic [           2:0] slot_size_i,
    input  logic [   OffsetW-1:0] slot_beats_i,
    input  logic [   OffsetW-1:0] slot_wrap_i,
    input  logic                  slot_last_i,
    output logic [TrackWidth-1:0] track_o,
    input  logic                  track_alloc_i,
    input  logic [       IdW-1:0] track_id_i,
    input  logic                  piece_valid_i,
    input  logic [TrackWidth-1:0] piece_track_i,
    input  logic                  piece_sent_i,
    input  logic                  piece_final_i,
    input  logic                  rsp_valid_i,
    input  logic                  rsp_write_i,
    input  logic [   RspTagW-1:0] rsp_tag_i,
    input  logic                  rsp_half_i,
    input  logic                  rsp_last_i,
    input  logic [           1:0] rsp_resp_i,
    input  logic [     DataW-1:0] rsp_data_i,
    output logic                  r_valid_o,
    output logic [       IdW-1:0] r_id_o,
    output logic [     DataW-1:0] r_data_o,
    output logic [           1:0] r_resp_o,
    output logic                  r_last_o,
    input  logic                  r_ready_i,
    output logic                  b_valid_o,
    output logic [       IdW-1:0] b_id_o,
    output logic [           1:0] b_resp_o,
    input  logic                  b_ready_i
);

  rsp_t     rsp;
  axi_s_r_t r;
  axi_s_b_t b;

  always_comb begin
    rsp.kind    = rsp_write_i ? RspWrite : RspRead;
    rsp.rsp_tag = rsp_tag_i;
    rsp.half    = rsp_half_i;
    rsp.last    = rsp_last_i;
    rsp.resp    = axi_resp_e'(rsp_resp_i);
    rsp.data    = rsp_data_i;
  end

  mxl_rob u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_free_o  (slot_free_o),
      .slot_o       (slot_o),
      .slot_alloc_i (slot_alloc_i),
      .slot_id_i    (slot_id_i),
      .slot_offset_i(slot_offset_i),
      .slot_size_i  (slot_size_i),
      .slot_beats_i (slot_beats_i),
      .slot_wrap_i  (slot_wrap_i),
      .slot_last_i  (slot_last_i),
      .track_o      (track_o),
      .track_alloc_i(track_alloc_i),
      .track_id_i   (track_id_i),
      .piece_valid_i(piece_valid_i),
      .piece_track_i(piece_track_i),
      .piece_sent_i (piece_sent_i),
      .piece_final_i(piece_final_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp),
      .r_valid_o    (r_valid_o),
      .r_o          (r),
      .r_ready_i    (r_ready_i),
      .b_valid_o    (b_valid_o),
      .b_o          (b),
      .b_ready_i    (b_ready_i)
  );

  assign r_id_o   = r.id;
  assign r_data_o = r.data;
  assign r_resp_o = r.resp;
  assign r_last_o = r.last;
  assign b_id_o   = b.id;
  assign b_resp_o = b.resp;

endmodule
