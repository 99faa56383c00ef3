// Data check in D2: SECDED result, merge, response beat, retry, error record and write register.
module mxl_data_check #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type xbar_rsp_t = mxl_pkg::xbar_rsp_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type micro_t = mxl_slice_pkg::micro_t,
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned StrbW = Cfg.DataWidth / 8,
    localparam int unsigned EccW = mxl_pkg::EccW,
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW
) (
    input logic clk_i,
    input logic rst_ni,
    // D2 STAGE
    input logic d2_valid_i,
    input logic d2_killed_i,
    // The op number is read by the scheduler's kill.
    /* verilator lint_off UNUSEDSIGNAL */
    input micro_t d2_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // WRITE LANE D2, beside a head read
    input logic side_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input micro_t side_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0] wbb_poison_i,
    // DATA IN D2
    input logic [DataW-1:0] ds_data_i,
    input logic [EccW-1:0] ds_syndrome_i,
    input logic ds_corr_i,
    input logic ds_uncorr_i,
    input logic [DataW-1:0] wbuf_data_i,
    input logic [StrbW-1:0] wbuf_strb_i,
    input logic [DataW-1:0] fill_data_i,
    input logic [DataW-1:0] mb_data_i,
    input logic [StrbW-1:0] mb_mask_i,
    input logic mb_held_i,  // the merge buffer already holds bytes of this half
    input logic [DataW-1:0] wbb_data_i,
    // CHECK RESULT
    output logic kill_o,
    output logic ds_write_o,  // data-store write in the next cycle
    // WRITE REGISTERS
    output logic [DataW-1:0] ds_wr_data_o,
    output logic [EccW-1:0] ds_wr_check_o,
    output logic [DataW-1:0] wr_data_o,  // to the write-back buffer and the merge buffer
    output logic wbb_wr_o,
    output logic [WbbIdxW-1:0] wbb_wr_idx_o,
    output logic wbb_wr_half_o,
    output logic wbb_wr_poison_o,
    output logic mb_wr_o,
    output logic [MshrIdxW-1:0] mb_wr_idx_o,
    output logic mb_wr_half_o,
    output logic [StrbW-1:0] mb_wr_mask_o,
    output logic mb_wr_last_o,
    // RESULTS
    output logic rsp_valid_o,
    output xbar_rsp_t rsp_o,
    output logic rsp_drop_o,
    output logic wslot_free_o,
    output logic [SlotW-1:0] wslot_free_idx_o,
    output logic ecc_retry_o,
    output line_req_t ecc_retry_req_o,
    output logic [WayW-1:0] ecc_retry_way_o,
    output logic [SlotW-1:0] ecc_retry_wslot_o,
    output logic ecc_retry_scrub_o,
    output logic poison_ins_o,
    output logic [LineW-1:0] poison_ins_line_o,
    output logic poison_ins_half_o,
    output logic hit_event_o,
    output mxl_pkg::part_t hit_event_part_o,
    output logic hit_event_pf_o,
    output logic err_valid_o,
    output err_t err_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  logic      [DataW-1:0] merged;
  logic      [DataW-1:0] ds_merged;
  logic                  uncorr;
  logic                  clean_retry;
  logic                  wr_err_q;
  axi_resp_e             beat_resp;
  logic                  rsp_fire;

  assign uncorr = ds_uncorr_i && micro_reads_ds(d2_i.kind);

  // An uncorrectable half of a clean line is dropped, the line invalidated by
  // a pass of its own and the request sent again. A read repeats only the
  // halves not yet answered. A write repeats whole, because the line it
  // partly wrote is invalidated.
  assign clean_retry = d2_valid_i && !d2_killed_i && micro_may_retry(
      d2_i.kind, d2_i.op.dirty
  ) && !d2_i.op.dirty && uncorr;
  assign kill_o = clean_retry;

  // WRITE LANE
  // A write-lane access sits beside a head read, so it owns the data-store
  // write, and its acknowledgement, hit event and slot release meet none
  // from the head lane.
  /* verilator lint_off UNUSEDSIGNAL */
  micro_t writer;
  micro_t answer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   side_rsp;
  logic   side_free;
  logic   side_hit;

  assign writer    = side_valid_i ? side_i : d2_i;
  assign side_rsp  = side_valid_i && side_i.rsp;
  assign side_free = side_valid_i && side_i.free_wslot;
  assign side_hit  = side_valid_i && side_i.count_hit;
  assign answer    = side_rsp ? side_i : d2_i;

  // WRITE DATA
  always_comb begin
    ds_merged = '0;
    unique case (writer.kind)
      MicroDsRmw: begin
        for (int unsigned byte_idx = 0; byte_idx < StrbW; byte_idx++) begin
          ds_merged[8*byte_idx+:8] = wbuf_strb_i[byte_idx] ? wbuf_data_i[8*byte_idx+:8] :
              ds_data_i[8*byte_idx+:8];
        end
      end
      MicroDsWrite: ds_merged = wbuf_data_i;
      MicroFill: begin
        for (int unsigned byte_idx = 0; byte_idx < StrbW; byte_idx++) begin
          ds_merged[8*byte_idx+:8] = (writer.merged && mb_mask_i[byte_idx]) ?
              mb_data_i[8*byte_idx+:8] : fill_data_i[8*byte_idx+:8];
        end
      end
      MicroDsRead, MicroVictim, MicroWbbRead, MicroMerge, MicroFwd, MicroAck, MicroScrub:
      ds_merged = ds_data_i;
    endcase
  end

  always_comb begin
    merged = ds_data_i;
    if (d2_i.kind == MicroMerge) begin
      for (int unsigned byte_idx = 0; byte_idx < StrbW; byte_idx++) begin
        merged[8*byte_idx+:8] = (mb_held_i && !wbuf_strb_i[byte_idx]) ?
            mb_data_i[8*byte_idx+:8] : wbuf_data_i[8*byte_idx+:8];
      end
    end
  end

  always_comb begin
    beat_resp = answer.op.resp;
    unique case (answer.kind)
      MicroDsRead: if (uncorr || answer.op.poison[answer.half]) beat_resp = RespSlverr;
      MicroWbbRead:
      if (wbb_poison_i[answer.half] || answer.op.poison[answer.half]) beat_resp = RespSlverr;
      MicroDsWrite, MicroDsRmw: begin
        if (wr_err_q || (answer.kind == MicroDsRmw && uncorr)) beat_resp = RespSlverr;
      end
      MicroVictim, MicroMerge, MicroFill, MicroFwd, MicroAck, MicroScrub: ;
    endcase
  end

  assign rsp_fire = side_rsp || (d2_valid_i && d2_i.rsp && !d2_killed_i && !clean_retry);

  always_comb begin
    rsp_o             = '0;
    rsp_o.port        = answer.op.port;
    rsp_o.rsp.rsp_tag = answer.op.rsp_tag;
    rsp_o.rsp.half    = answer.half;
    rsp_o.rsp.last    = answer.rsp_last;
    rsp_o.rsp.resp    = beat_resp;
    unique case (answer.kind)
      MicroDsRead: begin
        rsp_o.rsp.kind = RspRead;
        rsp_o.rsp.data = ds_data_i;
      end
      MicroWbbRead: begin
        rsp_o.rsp.kind = RspRead;
        rsp_o.rsp.data = wbb_data_i;
      end
      MicroFwd: begin
        rsp_o.rsp.kind = RspRead;
        rsp_o.rsp.data = fill_data_i;
      end
      MicroDsWrite, MicroDsRmw, MicroVictim, MicroMerge, MicroFill, MicroAck, MicroScrub: begin
        rsp_o.rsp.kind = RspWrite;
      end
    endcase
  end

  assign rsp_valid_o = rsp_fire;
  assign rsp_drop_o = d2_valid_i && d2_i.rsp && !rsp_fire;

  assign wslot_free_o = side_free ||
      (d2_valid_i && d2_i.free_wslot && !d2_killed_i && !clean_retry);
  assign wslot_free_idx_o = side_free ? side_i.op.wslot : d2_i.op.wslot;

  // RETRY
  // The pipeline reads only which halves a write touches and which it covers,
  // so the retry mask keeps just that. The strobes stay in the write buffer.
  line_req_t retry_req;

  always_comb begin
    logic                 write;
    logic [          1:0] halves;
    logic [HalfBytes-1:0] mask_half[2];
    write  = d2_i.kind == MicroDsRmw;
    halves = (d2_i.other_sent && !write) ? (2'b01 << d2_i.half) : d2_i.op.halves;
    for (int unsigned half = 0; half < 2; half++) begin
      mask_half[half] = (!write || d2_i.op.full[half]) ? {HalfBytes{halves[half]}} :
          HalfBytes'(halves[half]);
    end
    retry_req           = '0;
    retry_req.op        = write ? ReqWrite : ReqRead;
    retry_req.line      = d2_i.op.line;
    retry_req.port      = d2_i.op.port;
    retry_req.rsp_tag   = d2_i.op.rsp_tag;
    retry_req.crit_half = (d2_i.other_sent && !write) ? d2_i.half : d2_i.op.first;
    retry_req.mask      = {mask_half[1], mask_half[0]};
    retry_req.part      = d2_i.op.part;
    retry_req.alloc     = d2_i.op.alloc;
    retry_req.excl      = d2_i.op.excl;
    retry_req.axi_id    = d2_i.op.axi_id;
  end

  // HIT EVENTS
  assign hit_event_o = side_hit || (d2_valid_i && d2_i.count_hit && !d2_killed_i && !clean_retry);
  assign hit_event_part_o = side_hit ? side_i.op.part : d2_i.op.part;
  assign hit_event_pf_o = side_hit ? side_i.op.pf_hit : d2_i.op.pf_hit;

  // ERROR LOG
  always_comb begin
    err_o          = '0;
    err_o.line     = d2_i.op.line;
    err_o.set      = d2_i.op.set;
    err_o.way      = d2_i.op.way;
    err_o.half     = d2_i.half;
    err_o.syndrome = ds_syndrome_i;
    err_o.resp     = RespOkay;
    err_valid_o    = 1'b0;
    if (d2_valid_i && !d2_killed_i && micro_reads_ds(d2_i.kind)) begin
      if (ds_uncorr_i) begin
        err_valid_o = 1'b1;
        err_o.kind  = clean_retry ? ErrEccCleanUncorr : ErrEccDirtyUncorr;
        err_o.resp  = clean_retry ? RespOkay : RespSlverr;
      end else if (ds_corr_i) begin
        err_valid_o = 1'b1;
        err_o.kind  = ErrEccCorrected;
      end
    end else if (d2_valid_i && d2_i.kind == MicroWbbRead && wbb_poison_i[d2_i.half]) begin
      err_valid_o = 1'b1;
      err_o.kind  = ErrPoisonRead;
      err_o.resp  = RespSlverr;
      err_o.way   = '0;
    end
    // A poisoned half is logged once, unless its data is also uncorrectable.
    if (d2_valid_i && !d2_killed_i && d2_i.rsp && d2_i.op.poison[d2_i.half] && !uncorr &&
        (d2_i.kind == MicroDsRead || d2_i.kind == MicroWbbRead || d2_i.kind == MicroFwd)) begin
      err_valid_o    = 1'b1;
      err_o.kind     = ErrPoisonRead;
      err_o.resp     = RespSlverr;
      err_o.way      = '0;
      err_o.syndrome = '0;
    end
  end

  // POISON ENTRY
  // The written-back victim keeps the stale memory copy of its bad half.
  // A scrub that finds a dirty half uncorrectable poisons it as well.
  logic poison_ins;

  assign poison_ins = d2_valid_i && !d2_killed_i && ds_uncorr_i &&
      (d2_i.kind == MicroVictim || (d2_i.kind == MicroScrub && d2_i.op.dirty));

  // RETRY AND POISON REGISTERS
  // Both leave the block from flops, so the SECDED check ends inside it. The
  // intake acts on them a cycle after D2 and matches the registered entry in
  // its set queries and poison search as if it were already stored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_retry_o  <= 1'b0;
      poison_ins_o <= 1'b0;
    end else begin
      ecc_retry_o  <= clean_retry;
      poison_ins_o <= poison_ins;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clean_retry) begin
      ecc_retry_req_o   <= retry_req;
      ecc_retry_way_o   <= d2_i.op.way;
      ecc_retry_wslot_o <= d2_i.op.wslot;
      ecc_retry_scrub_o <= d2_i.kind == MicroScrub;
    end
    if (poison_ins) begin
      poison_ins_line_o <= d2_i.op.line;
      poison_ins_half_o <= d2_i.half;
    end
  end

  // WRITE REGISTER
  // Partial writes over an uncorrectable half are dropped; the victim of
  // such a half goes to memory with no strobes for it.
  logic                w_wbb_q;
  logic                w_mb_q;
  logic                w_half_q;
  logic [ WbbIdxW-1:0] w_wbb_idx_q;
  logic [MshrIdxW-1:0] w_mb_idx_q;
  logic [   DataW-1:0] w_data_q;
  logic [   DataW-1:0] ds_data_q;
  logic [    EccW-1:0] ds_check;
  logic [    EccW-1:0] ds_check_q;
  logic [   StrbW-1:0] w_mask_q;
  logic                w_poison_q;
  logic                w_last_q;

  assign ds_write_o = side_valid_i || (d2_valid_i && !d2_killed_i &&
      (d2_i.kind == MicroDsWrite || d2_i.kind == MicroFill || (d2_i.kind == MicroDsRmw && !ds_uncorr_i) ||
       (d2_i.kind == MicroScrub && ds_corr_i && !ds_uncorr_i)));

  // The check bits are registered with the word, so the data macros take
  // their write data straight from flops.
  mxl_secded_enc u_enc (
      .data_i (ds_merged),
      .check_o(ds_check)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_wbb_q  <= 1'b0;
      w_mb_q   <= 1'b0;
      wr_err_q <= 1'b0;
    end else begin
      w_wbb_q <= d2_valid_i && d2_i.kind == MicroVictim;
      w_mb_q  <= d2_valid_i && d2_i.kind == MicroMerge;
      if ((side_valid_i || d2_valid_i) &&
          (writer.kind == MicroDsWrite || writer.kind == MicroDsRmw)) begin
        wr_err_q <= !writer.free_wslot &&
            (wr_err_q || (writer.kind == MicroDsRmw && uncorr && !clean_retry));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    w_half_q <= d2_i.half;
    w_wbb_idx_q <= d2_i.op.wbb_idx;
    w_mb_idx_q <= d2_i.op.mshr_idx;
    w_data_q <= merged;
    ds_data_q <= ds_merged;
    ds_check_q <= ds_check;
    w_mask_q <= (d2_i.kind == MicroMerge && mb_held_i) ? wbuf_strb_i | mb_mask_i : wbuf_strb_i;
    w_poison_q <= ds_uncorr_i;
    w_last_q <= d2_i.rsp_last;
  end

  assign ds_wr_data_o    = ds_data_q;
  assign ds_wr_check_o   = ds_check_q;
  assign wr_data_o       = w_data_q;
  assign wbb_wr_o        = w_wbb_q;
  assign wbb_wr_idx_o    = w_wbb_idx_q;
  assign wbb_wr_half_o   = w_half_q;
  assign wbb_wr_poison_o = w_poison_q;
  assign mb_wr_o         = w_mb_q;
  assign mb_wr_idx_o     = w_mb_idx_q;
  assign mb_wr_half_o    = w_half_q;
  assign mb_wr_mask_o    = w_mask_q;
  assign mb_wr_last_o    = w_last_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_one_result :
  assert property (!(rsp_valid_o && rsp_drop_o));
  a_write_once :
  assert property ($onehot0(
      {
        ds_write_o && !side_valid_i,
        d2_valid_i && d2_i.kind == MicroVictim,
        d2_valid_i && d2_i.kind == MicroMerge
      }
  ));
  a_one_answer :
  assert property (side_rsp |-> !(d2_valid_i && d2_i.rsp));
  a_one_release :
  assert property (side_free |-> !(d2_valid_i && d2_i.free_wslot));
  a_one_hit :
  assert property (side_hit |-> !(d2_valid_i && d2_i.count_hit));
`endif

endmodule
