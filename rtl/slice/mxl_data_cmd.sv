// RAM addresses of the data-store accesses in D0 and the macro command of each half.
module mxl_data_cmd #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type micro_t = mxl_slice_pkg::micro_t,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned DsAddrW = WayW + SetW,
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW
) (
    // ACCESS BEING ISSUED
    input  logic                               issue_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  micro_t                             issue_micro_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // D0 OF BOTH LANES
    input  logic                               d0_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  micro_t                             d0_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               side_d0_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  micro_t                             side_d0_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // WRITE LEAVING D2
    input  logic                               ds_write_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  micro_t                             writer_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // DATA-STORE COMMAND FOR THE NEXT CYCLE
    output logic   [         1:0]              ds_req_o,
    output logic   [         1:0]              ds_we_o,
    output logic   [         1:0][DsAddrW-1:0] ds_addr_o,
    output logic   [         1:0]              rd_next_o,
    output logic   [         1:0]              wr_next_o,
    // RAM READS FROM D0
    output logic                               wbuf_rd_o,
    output logic   [   SlotW-1:0]              wbuf_rd_slot_o,
    output logic                               wbuf_rd_half_o,
    output logic                               fill_rd_o,
    output logic                               mb_rd_o,
    output logic   [MshrIdxW-1:0]              mshr_rd_idx_o,
    output logic                               mshr_rd_half_o,
    output logic                               wbb_rd_o,
    output logic   [ WbbIdxW-1:0]              wbb_rd_idx_o,
    output logic                               wbb_rd_half_o,
    output logic                               wbb_rd_done_o
);

  import mxl_slice_pkg::*;

  // D0 READS
  // D0 drives only the RAM addresses. A write-lane access in D0 sits beside
  // a head read that uses none of these RAMs, so it takes their addresses.
  logic d0_wbuf;
  logic d0_mshr;
  logic side_d0_wbuf;
  logic side_d0_mshr;

  assign d0_wbuf = d0_valid_i &&
      (d0_i.kind == MicroDsWrite || d0_i.kind == MicroDsRmw || d0_i.kind == MicroMerge);
  assign d0_mshr = d0_valid_i && (d0_i.kind == MicroFill || d0_i.kind == MicroFwd);
  assign side_d0_wbuf = side_d0_valid_i && side_d0_i.kind == MicroDsWrite;
  assign side_d0_mshr = side_d0_valid_i && side_d0_i.kind == MicroFill;

  assign wbuf_rd_o = d0_wbuf || side_d0_wbuf;
  assign wbuf_rd_slot_o = side_d0_wbuf ? side_d0_i.op.wslot : d0_i.op.wslot;
  assign wbuf_rd_half_o = side_d0_wbuf ? side_d0_i.half : d0_i.half;
  assign fill_rd_o = d0_mshr || side_d0_mshr;
  assign mb_rd_o = (d0_valid_i &&
      ((d0_i.kind == MicroFill && d0_i.merged) || d0_i.kind == MicroMerge)) ||
      (side_d0_mshr && side_d0_i.merged);
  assign mshr_rd_idx_o = side_d0_mshr ? side_d0_i.op.mshr_idx : d0_i.op.mshr_idx;
  assign mshr_rd_half_o = side_d0_mshr ? side_d0_i.half : d0_i.half;
  assign wbb_rd_o = d0_valid_i && d0_i.kind == MicroWbbRead;
  assign wbb_rd_idx_o = d0_i.op.wbb_idx;
  assign wbb_rd_half_o = d0_i.half;
  assign wbb_rd_done_o = wbb_rd_o && d0_i.rsp_last;

  // MACRO COMMANDS
  // Each half gets its command a cycle ahead, registered per macro row in the
  // data store: a read from the head access being issued, or the write that
  // D2 of either lane hands to the write register. A read never meets that
  // write on its half, and a write dropped after its check leaves the half
  // idle. Fill work never reads the store, so the read command is taken from
  // the head access alone, which keeps the fill choice off the address path.
  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      rd_next_o[half] = issue_i && issue_micro_i.half == 1'(half) &&
          micro_reads_ds(issue_micro_i.kind);
      wr_next_o[half] = ds_write_i && writer_i.half == 1'(half);
      ds_req_o[half] = rd_next_o[half] || wr_next_o[half];
      ds_we_o[half] = wr_next_o[half];
      ds_addr_o[half] = wr_next_o[half] ? {writer_i.op.way, writer_i.op.set} :
          {issue_micro_i.op.way, issue_micro_i.op.set};
    end
  end

endmodule
