// Data store: two single-port halves of SECDED-protected words, addressed by way then set.
module mxl_data_store #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned EccW = mxl_pkg::EccW,
    localparam int unsigned AddrW = $clog2(Cfg.NumWays) + $clog2(Cfg.NumSets),
    localparam int unsigned Depth = Cfg.NumWays * Cfg.NumSets
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // READ, ADDRESSED FROM D0
    input  logic             rd_i,
    input  logic             rd_half_i,
    input  logic [AddrW-1:0] rd_addr_i,
    // CORRECTED WORD IN D2
    output logic [DataW-1:0] rd_data_o,
    output logic [ EccW-1:0] rd_syndrome_o,
    output logic             rd_corr_o,
    output logic             rd_uncorr_o,
    // WRITE FROM THE WRITE REGISTER
    input  logic             wr_i,
    input  logic             wr_half_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [DataW-1:0] wr_data_i
);

  localparam int unsigned WordW = DataW + EccW;

  logic [ EccW-1:0] wr_check;
  logic [WordW-1:0] half_rdata[2];
  logic [      1:0] rd_half_q;
  logic [WordW-1:0] word;

  // ENCODE
  mxl_secded_enc u_enc (
      .data_i (wr_data_i),
      .check_o(wr_check)
  );

  // HALVES
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic req;
    logic we;
    assign req = (rd_i && rd_half_i == half) || (wr_i && wr_half_i == half);
    assign we  = wr_i && wr_half_i == half;

    mxl_ram_sp #(
        .Depth(Depth),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (we ? wr_addr_i : rd_addr_i),
        .wdata_i({wr_check, wr_data_i}),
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
      rd_half_q <= {rd_half_q[0], rd_half_i};
    end
  end

  // DECODE
  assign word = half_rdata[rd_half_q[1]];

  mxl_secded_dec u_dec (
      .data_i      (word[DataW-1:0]),
      .check_i     (word[WordW-1:DataW]),
      .data_o      (rd_data_o),
      .syndrome_o  (rd_syndrome_o),
      .err_corr_o  (rd_corr_o),
      .err_uncorr_o(rd_uncorr_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_one_op_per_half :
  assert property (!(rd_i && wr_i && rd_half_i == wr_half_i));
`endif

endmodule
