// Data side of a slice: write-data buffer, data store, its scheduler, response queue and events.
module mxl_slice_data #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type wdata_t = mxl_pkg::wdata_t,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type xbar_rsp_t = mxl_pkg::xbar_rsp_t,
    parameter type event_t = mxl_pkg::event_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type op_t = mxl_slice_pkg::op_t,
    parameter type micro_t = mxl_slice_pkg::micro_t,
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned StrbW = Cfg.DataWidth / 8,
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW,
    localparam int unsigned RoomW = $clog2(mxl_slice_pkg::OpQueueDepth + 1),
    localparam int unsigned GroupNum = mxl_slice_pkg::QueryGroups
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // WRITE DATA
    input  logic                                    wdata_valid_i,
    input  wdata_t                                  wdata_i,
    output logic                                    wdata_ready_o,
    output logic      [Cfg.NumPorts-1:0]            line_ready_o,
    output logic      [Cfg.NumPorts-1:0][SlotW-1:0] line_slot_o,
    input  logic      [Cfg.NumPorts-1:0]            line_take_i,
    // OPERATIONS FROM THE PIPELINE
    input  logic                                    op_valid_i,
    input  op_t                                     op_i,
    output logic      [       RoomW-1:0]            op_room_o,
    output logic      [    GroupNum-1:0]            query_hit_o,
    output logic      [    GroupNum-1:0]            query_all_o,
    input  logic      [             2:0]            ecc_room_i,
    output logic                                    ecc_retry_o,
    output line_req_t                               ecc_retry_req_o,
    output logic      [        WayW-1:0]            ecc_retry_way_o,
    output logic      [       SlotW-1:0]            ecc_retry_wslot_o,
    output logic                                    ecc_retry_scrub_o,
    output logic                                    poison_ins_o,
    output logic      [       LineW-1:0]            poison_ins_line_o,
    output logic                                    poison_ins_half_o,
    // MISS SIDE
    input  logic                                    fill_valid_i,
    input  micro_t                                  fill_micro_i,
    output logic                                    fill_ready_o,
    output logic                                    fill_rd_o,
    output logic                                    mb_rd_o,
    output logic      [    MshrIdxW-1:0]            mshr_rd_idx_o,
    output logic                                    mshr_rd_half_o,
    input  logic      [       DataW-1:0]            fill_data_i,
    input  logic      [       DataW-1:0]            mb_data_i,
    input  logic      [       StrbW-1:0]            mb_mask_i,
    output logic      [    MshrIdxW-1:0]            mb_held_idx_o,
    output logic                                    mb_held_half_o,
    input  logic                                    mb_held_i,
    output logic                                    mb_wr_o,
    output logic      [    MshrIdxW-1:0]            mb_wr_idx_o,
    output logic                                    mb_wr_half_o,
    output logic      [       StrbW-1:0]            mb_wr_mask_o,
    output logic                                    mb_wr_last_o,
    output logic      [       DataW-1:0]            wr_data_o,
    output logic                                    wbb_vic_wr_o,
    output logic      [     WbbIdxW-1:0]            wbb_vic_idx_o,
    output logic                                    wbb_vic_half_o,
    output logic                                    wbb_vic_poison_o,
    output logic                                    wbb_rd_o,
    output logic      [     WbbIdxW-1:0]            wbb_rd_idx_o,
    output logic                                    wbb_rd_half_o,
    output logic                                    wbb_rd_done_o,
    input  logic      [       DataW-1:0]            wbb_data_i,
    input  logic      [             1:0]            wbb_rd_poison_i,
    // RESPONSES
    output logic                                    rsp_valid_o,
    output xbar_rsp_t                               rsp_o,
    input  logic      [Cfg.NumPorts-1:0]            rsp_credit_i,
    // EVENTS AND ERRORS
    input  event_t                                  pipe_event_i,
    output event_t                                  event_o,
    output logic                                    err_valid_o,
    output err_t                                    err_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  localparam int unsigned HitQueueDepth = 16;

  // WRITE-DATA BUFFER
  logic             wbuf_rd;
  logic [SlotW-1:0] wbuf_rd_slot;
  logic             wbuf_rd_half;
  logic [DataW-1:0] wbuf_data;
  logic [StrbW-1:0] wbuf_strb;
  logic             wslot_free;
  logic [SlotW-1:0] wslot_free_idx;

  mxl_wdata_buf #(
      .Cfg    (Cfg),
      .wdata_t(wdata_t)
  ) u_wdata_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wdata_valid_i(wdata_valid_i),
      .wdata_i      (wdata_i),
      .wdata_ready_o(wdata_ready_o),
      .line_ready_o (line_ready_o),
      .line_slot_o  (line_slot_o),
      .line_take_i  (line_take_i),
      .rd_req_i     (wbuf_rd),
      .rd_slot_i    (wbuf_rd_slot),
      .rd_half_i    (wbuf_rd_half),
      .rd_data_o    (wbuf_data),
      .rd_strb_o    (wbuf_strb),
      .free_valid_i (wslot_free),
      .free_slot_i  (wslot_free_idx)
  );

  // DATA STORE
  logic [      1:0]              ds_req;
  logic [      1:0]              ds_we;
  logic [DataW-1:0]              ds_data;
  logic [ EccW-1:0]              ds_syndrome;
  logic                          ds_corr;
  logic                          ds_uncorr;
  logic [      1:0][DsAddrW-1:0] ds_addr;
  logic [DataW-1:0]              ds_wr_data;
  logic [ EccW-1:0]              ds_wr_check;

  mxl_data_store #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ds_req),
      .we_i         (ds_we),
      .addr_i       (ds_addr),
      .rd_data_o    (ds_data),
      .rd_syndrome_o(ds_syndrome),
      .rd_corr_o    (ds_corr),
      .rd_uncorr_o  (ds_uncorr),
      .wr_data_i    (ds_wr_data),
      .wr_check_i   (ds_wr_check)
  );

  // SCHEDULER
  logic      [Cfg.NumPorts-1:0] rsp_room;
  logic                         rsp_book;
  logic      [       PortW-1:0] rsp_book_port;
  logic                         d2_rsp_valid;
  xbar_rsp_t                    d2_rsp;
  logic                         d2_rsp_drop;
  logic                         sched_hit;
  part_t                        sched_hit_part;
  logic                         sched_hit_pf;
  logic                         check_err_valid;
  err_t                         check_err;

  mxl_data_sched #(
      .Cfg       (Cfg),
      .line_req_t(line_req_t),
      .xbar_rsp_t(xbar_rsp_t),
      .err_t     (err_t),
      .op_t      (op_t),
      .micro_t   (micro_t)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .op_valid_i       (op_valid_i),
      .op_i             (op_i),
      .op_room_o        (op_room_o),
      .query_hit_o      (query_hit_o),
      .query_all_o      (query_all_o),
      .fill_valid_i     (fill_valid_i),
      .fill_micro_i     (fill_micro_i),
      .fill_ready_o     (fill_ready_o),
      .rsp_room_i       (rsp_room),
      .rsp_book_o       (rsp_book),
      .rsp_book_port_o  (rsp_book_port),
      .ecc_room_i       (ecc_room_i),
      .ds_req_o         (ds_req),
      .ds_we_o          (ds_we),
      .ds_addr_o        (ds_addr),
      .wbuf_rd_o        (wbuf_rd),
      .wbuf_rd_slot_o   (wbuf_rd_slot),
      .wbuf_rd_half_o   (wbuf_rd_half),
      .fill_rd_o        (fill_rd_o),
      .mb_rd_o          (mb_rd_o),
      .mshr_rd_idx_o    (mshr_rd_idx_o),
      .mshr_rd_half_o   (mshr_rd_half_o),
      .wbb_rd_o         (wbb_rd_o),
      .wbb_rd_idx_o     (wbb_rd_idx_o),
      .wbb_rd_half_o    (wbb_rd_half_o),
      .wbb_rd_done_o    (wbb_rd_done_o),
      .wbb_rd_poison_i  (wbb_rd_poison_i),
      .ds_data_i        (ds_data),
      .ds_syndrome_i    (ds_syndrome),
      .ds_corr_i        (ds_corr),
      .ds_uncorr_i      (ds_uncorr),
      .wbuf_data_i      (wbuf_data),
      .wbuf_strb_i      (wbuf_strb),
      .fill_data_i      (fill_data_i),
      .mb_data_i        (mb_data_i),
      .mb_mask_i        (mb_mask_i),
      .mb_held_i        (mb_held_i),
      .mb_held_idx_o    (mb_held_idx_o),
      .mb_held_half_o   (mb_held_half_o),
      .wbb_data_i       (wbb_data_i),
      .ds_wr_data_o     (ds_wr_data),
      .ds_wr_check_o    (ds_wr_check),
      .wr_data_o        (wr_data_o),
      .wbb_wr_o         (wbb_vic_wr_o),
      .wbb_wr_idx_o     (wbb_vic_idx_o),
      .wbb_wr_half_o    (wbb_vic_half_o),
      .wbb_wr_poison_o  (wbb_vic_poison_o),
      .mb_wr_o          (mb_wr_o),
      .mb_wr_idx_o      (mb_wr_idx_o),
      .mb_wr_half_o     (mb_wr_half_o),
      .mb_wr_mask_o     (mb_wr_mask_o),
      .mb_wr_last_o     (mb_wr_last_o),
      .rsp_valid_o      (d2_rsp_valid),
      .rsp_o            (d2_rsp),
      .rsp_drop_o       (d2_rsp_drop),
      .wslot_free_o     (wslot_free),
      .wslot_free_idx_o (wslot_free_idx),
      .ecc_retry_o      (ecc_retry_o),
      .ecc_retry_req_o  (ecc_retry_req_o),
      .ecc_retry_way_o  (ecc_retry_way_o),
      .ecc_retry_wslot_o(ecc_retry_wslot_o),
      .ecc_retry_scrub_o(ecc_retry_scrub_o),
      .poison_ins_o     (poison_ins_o),
      .poison_ins_line_o(poison_ins_line_o),
      .poison_ins_half_o(poison_ins_half_o),
      .hit_event_o      (sched_hit),
      .hit_event_part_o (sched_hit_part),
      .hit_event_pf_o   (sched_hit_pf),
      .err_valid_o      (check_err_valid),
      .err_o            (check_err)
  );

  // ERROR RECORD
  // The record leaves through a register to keep the SECDED check off the
  // block edge. Every other source of the slice's error log is one register
  // behind its detection as well, so records keep their detection order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= check_err_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_err_valid) begin
      err_o <= check_err;
    end
  end

  // RESPONSE QUEUE
  mxl_rsp_queue #(
      .Cfg       (Cfg),
      .rsp_t     (rsp_t),
      .xbar_rsp_t(xbar_rsp_t),
      .Depth     (RspQueueDepth)
  ) u_rsp_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .room_o      (rsp_room),
      .book_i      (rsp_book),
      .book_port_i (rsp_book_port),
      .in_valid_i  (d2_rsp_valid),
      .in_i        (d2_rsp),
      .drop_i      (d2_rsp_drop),
      .rsp_valid_o (rsp_valid_o),
      .rsp_o       (rsp_o),
      .rsp_credit_i(rsp_credit_i)
  );

  // EVENTS
  mxl_slice_events #(
      .event_t(event_t),
      .Depth  (HitQueueDepth)
  ) u_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pipe_event_i(pipe_event_i),
      .hit_i       (sched_hit),
      .hit_part_i  (sched_hit_part),
      .hit_pf_i    (sched_hit_pf),
      .event_o     (event_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_rsp_known :
  assert property (rsp_valid_o |-> !$isunknown(rsp_o));
  a_op_known :
  assert property (op_valid_i |-> !$isunknown(op_i));
`endif

endmodule
