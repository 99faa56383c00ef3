// Data store: two single-port halves of SECDED-protected words, addressed by way then set.
module mxl_data_store #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned EccW = mxl_pkg::EccW,
    localparam int unsigned AddrW = $clog2(Cfg.NumWays) + $clog2(Cfg.NumSets),
    localparam int unsigned Depth = Cfg.NumWays * Cfg.NumSets
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // COMMAND OF EACH HALF, A CYCLE AHEAD OF THE MACROS
    input  logic [      1:0]            req_i,
    input  logic [      1:0]            we_i,
    input  logic [      1:0][AddrW-1:0] addr_i,
    // CORRECTED WORD IN D2
    output logic [DataW-1:0]            rd_data_o,
    output logic [ EccW-1:0]            rd_syndrome_o,
    output logic                        rd_corr_o,
    output logic                        rd_uncorr_o,
    // WRITE DATA AND CHECK BITS FROM THE WRITE REGISTER
    input  logic [DataW-1:0]            wr_data_i,
    input  logic [ EccW-1:0]            wr_check_i
);

  localparam int unsigned WordW = DataW + EccW;

  logic [WordW-1:0] half_rdata[2];
  logic [      2:0] rd_half_q;

  // HALVES
  // The command is registered once per macro row inside the wrapper, so the
  // chip enables and addresses leave flops with a small fan-out each.
  for (genvar half = 0; half < 2; half++) begin : g_half
    mxl_ram_sp #(
        .Depth (Depth),
        .Width (WordW),
        .CmdReg(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i[half]),
        .we_i   (we_i[half]),
        .addr_i (addr_i[half]),
        .wdata_i({wr_check_i, wr_data_i}),
        .rdata_o(half_rdata[half])
    );
  end

  // POWER GROUPS
  // The word address is {way, set} and the macro row is picked by its upper
  // bits, so each macro holds a fixed group of ways. That group must be the
  // power-down group, or switching off a disabled group would destroy live ways.
  localparam int unsigned MacroDepth = mxl_ram_pkg::SpShapes[mxl_ram_pkg::sp_shape(
      Depth, WordW
  )].depth;
  localparam int unsigned WaysPerMacro =
      (MacroDepth / Cfg.NumSets < Cfg.NumWays) ? MacroDepth / Cfg.NumSets : Cfg.NumWays;

  if (WaysPerMacro != Cfg.PwrGroupWays) begin : g_power_group_mismatch
    $error(
        "data macros hold %0d ways but power-down groups have %0d", WaysPerMacro, Cfg.PwrGroupWays
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_half_q <= '0;
    end else begin
      rd_half_q <= {rd_half_q[1:0], req_i[1] && !we_i[1]};
    end
  end

  // DECODE
  // Each half has its own decoder and the half is chosen after it, so the
  // select fan-out does not sit in front of the check.
  logic [DataW-1:0] half_data    [2];
  logic [ EccW-1:0] half_syndrome[2];
  logic [      1:0] half_corr;
  logic [      1:0] half_uncorr;

  for (genvar half = 0; half < 2; half++) begin : g_dec
    mxl_secded_dec u_dec (
        .data_i      (half_rdata[half][DataW-1:0]),
        .check_i     (half_rdata[half][WordW-1:DataW]),
        .data_o      (half_data[half]),
        .syndrome_o  (half_syndrome[half]),
        .err_corr_o  (half_corr[half]),
        .err_uncorr_o(half_uncorr[half])
    );
  end

  assign rd_data_o     = half_data[rd_half_q[2]];
  assign rd_syndrome_o = half_syndrome[rd_half_q[2]];
  assign rd_corr_o     = half_corr[rd_half_q[2]];
  assign rd_uncorr_o   = half_uncorr[rd_half_q[2]];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_one_read :
  assert property (!(req_i[0] && !we_i[0] && req_i[1] && !we_i[1]));
`endif

endmodule
