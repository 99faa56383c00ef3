// Reorder-buffer checker bound into every instance of the buffer.
bind mxl_rob mxl_rob_checker #(
    .Cfg      (Cfg),
    .rsp_t    (rsp_t),
    .axi_s_r_t(axi_s_r_t),
    .axi_s_b_t(axi_s_b_t)
) u_checker (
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
    .rsp_i        (rsp_i),
    .r_valid_o    (r_valid_o),
    .r_o          (r_o),
    .r_ready_i    (r_ready_i),
    .b_valid_o    (b_valid_o),
    .b_o          (b_o),
    .b_ready_i    (b_ready_i)
);
