// Error log: first-error record and saturating counts per kind.
module mxl_ctrl_errlog #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type err_t = mxl_pkg::err_t
) (
    input  logic                                                    clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    [            Cfg.NumSlices-1:0] err_valid_i,
    input  err_t                                                    err_i        [Cfg.NumSlices],
    input  logic                                                    log_clear_i,
    input  logic                                                    count_clear_i,
    input  mxl_ctrl_pkg::reg_addr_t                                 addr_i,
    output mxl_ctrl_pkg::reg_data_t                                 rdata_o,
    // Kinds reported this cycle
    output logic                    [mxl_ctrl_pkg::NumErrKinds-1:0] kind_seen_o
);

  import mxl_pkg::*;
  import mxl_ctrl_pkg::*;

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumKinds = NumErrKinds;
  localparam int unsigned SliceIdxW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned KindSelW = $clog2(NumKinds);
  localparam int unsigned ErrCountW = 16;

  function automatic logic kind_known(err_kind_e kind);
    return 32'(kind) < NumKinds;
  endfunction

  // ERROR INPUT REGISTER
  // Errors come from every slice across the die, so they are registered
  // before the log and the counts.
  logic [NumSlices-1:0] err_valid_q;
  err_t                 err_q       [NumSlices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        err_valid_q[s] <= err_valid_i[s] && kind_known(err_i[s].kind);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (err_valid_i[s]) begin
        err_q[s] <= err_i[s];
      end
    end
  end

  // ERROR LOG
  // The lowest-numbered slice wins when several report in one cycle.
  logic                      log_hit;
  logic      [SliceIdxW-1:0] log_slice;
  err_t                      log_err;
  logic                      log_take;
  logic                      log_valid_q;
  err_kind_e                 log_kind_q;
  logic      [    AddrW-1:5] log_addr_q;  // address of the half
  logic      [     SetW-1:0] log_set_q;
  logic      [     WayW-1:0] log_way_q;
  logic      [SliceIdxW-1:0] log_slice_q;
  logic                      log_half_q;
  logic      [     EccW-1:0] log_syndrome_q;
  axi_resp_e                 log_resp_q;
  logic                      kind_ecc;
  logic                      kind_poison;
  logic                      kind_tag;
  logic                      kind_resp;

  always_comb begin
    log_hit   = 1'b0;
    log_slice = '0;
    log_err   = err_q[0];
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (err_valid_q[s] && !log_hit) begin
        log_hit   = 1'b1;
        log_slice = SliceIdxW'(s);
        log_err   = err_q[s];
      end
    end
  end

  assign kind_ecc = (log_err.kind inside {ErrEccCorrected, ErrEccCleanUncorr, ErrEccDirtyUncorr});
  assign kind_poison = (log_err.kind inside {ErrPoisonRead, ErrPoisonFull});
  assign kind_tag = (log_err.kind == ErrTagParity);
  assign kind_resp = (log_err.kind inside {ErrFillResp, ErrWriteThruResp, ErrWriteBackResp});

  assign log_take = log_hit && (!log_valid_q || log_clear_i);

  // Fields that a kind does not record read 0, and a clear empties the record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q    <= 1'b0;
      log_kind_q     <= ErrEccCorrected;
      log_addr_q     <= '0;
      log_set_q      <= '0;
      log_way_q      <= '0;
      log_slice_q    <= '0;
      log_half_q     <= 1'b0;
      log_syndrome_q <= '0;
      log_resp_q     <= RespOkay;
    end else if (log_take) begin
      log_valid_q    <= 1'b1;
      log_kind_q     <= log_err.kind;
      log_addr_q     <= '0;
      log_slice_q    <= log_slice;
      log_set_q      <= log_err.set;
      log_way_q      <= (kind_ecc || kind_tag) ? log_err.way : '0;
      log_half_q     <= (kind_ecc || kind_poison) ? log_err.half : 1'b0;
      log_syndrome_q <= kind_ecc ? log_err.syndrome : '0;
      log_resp_q     <= kind_resp ? log_err.resp : RespOkay;
      if (kind_ecc || kind_poison) begin
        log_addr_q <= {log_err.line, log_err.half};
      end else if (kind_resp) begin
        log_addr_q <= {log_err.line, 1'b0};
      end
    end else if (log_clear_i) begin
      log_valid_q    <= 1'b0;
      log_kind_q     <= ErrEccCorrected;
      log_addr_q     <= '0;
      log_set_q      <= '0;
      log_way_q      <= '0;
      log_slice_q    <= '0;
      log_half_q     <= 1'b0;
      log_syndrome_q <= '0;
      log_resp_q     <= RespOkay;
    end
  end

  // ERROR COUNTS
  localparam logic [ErrCountW-1:0] CountMax = '1;

  logic [ErrCountW-1:0] err_count_q[NumKinds];

  for (genvar k = 0; k < NumKinds; k++) begin : g_count
    logic [SliceIdxW:0] arrivals;
    logic [ErrCountW:0] sum;

    always_comb begin
      arrivals = '0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        arrivals += (SliceIdxW + 1)'(err_valid_q[s] && (32'(err_q[s].kind) == k));
      end
    end

    assign sum = (count_clear_i ? '0 : {1'b0, err_count_q[k]}) + (ErrCountW + 1)'(arrivals);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_count_q[k] <= '0;
      end else begin
        err_count_q[k] <= sum[ErrCountW] ? CountMax : sum[ErrCountW-1:0];
      end
    end

    assign kind_seen_o[k] = arrivals != '0;
  end

  // READ DATA
  logic [KindSelW-1:0] kind_sel;

  assign kind_sel = addr_i[2+:KindSelW];

  always_comb begin
    rdata_o = '0;
    case (addr_i)
      RegErrStatus: begin
        rdata_o[0]    = log_valid_q;
        rdata_o[11:8] = log_kind_q;
      end
      RegErrAddrLo: rdata_o[31:5] = log_addr_q[31:5];
      RegErrAddrHi: rdata_o[AddrW-33:0] = log_addr_q[AddrW-1:32];
      RegErrLoc: begin
        rdata_o[SetW-1:0]      = log_set_q;
        rdata_o[16+:WayW]      = log_way_q;
        rdata_o[24+:SliceIdxW] = log_slice_q;
        rdata_o[28]            = log_half_q;
      end
      RegErrInfo: begin
        rdata_o[EccW-1:0] = log_syndrome_q;
        rdata_o[17:16]    = log_resp_q;
      end
      default: begin
        if (addr_i[11:6] == RegErrCount[11:6] && 32'(addr_i[5:2]) < NumKinds) begin
          rdata_o[ErrCountW-1:0] = err_count_q[kind_sel];
        end
      end
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_log_kind_known :
  assert property (log_valid_q |-> 32'(log_kind_q) < NumKinds);
  a_count_saturates :
  assert property (err_count_q[0] == CountMax && !count_clear_i |=> err_count_q[0] == CountMax);
`endif

endmodule
