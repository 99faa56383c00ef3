// Single-port array built from a grid of ASAP7 SRAM macros.
module mxl_ram_sp_tiles #(
    parameter int unsigned Depth = 16384,
    parameter int unsigned Width = 266,
    parameter bit CmdReg = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // TILE SHAPE
  localparam int unsigned Shape = mxl_ram_pkg::sp_shape(Depth, Width);
  localparam int unsigned MacroDepth = mxl_ram_pkg::SpShapes[Shape].depth;
  localparam int unsigned MacroWidth = mxl_ram_pkg::SpShapes[Shape].width;
  localparam int unsigned MacroAddrWidth = unsigned'($clog2(MacroDepth));
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? unsigned'($clog2(Rows)) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  typedef logic [MacroAddrWidth-1:0] macro_addr_t;
  typedef logic [RowWidth-1:0] row_t;

  logic        [MacroAddrWidth+RowWidth-1:0] addr_wide;
  macro_addr_t                               macro_addr;
  row_t                                      row;
  row_t                                      rd_row_q;
  logic        [               PadWidth-1:0] wdata_pad;
  logic        [               PadWidth-1:0] row_rdata  [Rows];
  logic        [               PadWidth-1:0] rdata_pad;

  // ADDRESS SPLIT
  // The row select sits in the upper address bits, so one row of macros
  // holds consecutive words.
  always_comb begin
    addr_wide = '0;
    addr_wide[AddrWidth-1:0] = addr_i;
    wdata_pad = '0;
    wdata_pad[Width-1:0] = wdata_i;
  end

  assign macro_addr = addr_wide[MacroAddrWidth-1:0];
  assign row        = addr_wide[MacroAddrWidth+:RowWidth];

  // MACRO GRID
  logic row_rd;
  row_t row_cmd;

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic        ce;
    logic        we;
    macro_addr_t addr;

    // A registered command loads only the flops of the row it selects.
    if (CmdReg) begin : g_cmd_reg
      logic        ce_q;
      logic        we_q;
      macro_addr_t addr_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ce_q <= 1'b0;
        end else begin
          ce_q <= req_i && row == row_t'(r);
        end
      end

      always_ff @(posedge clk_i) begin
        if (req_i && row == row_t'(r)) begin
          we_q   <= we_i;
          addr_q <= macro_addr;
        end
      end

      assign ce   = ce_q;
      assign we   = we_q;
      assign addr = addr_q;
    end else begin : g_cmd_direct
      assign ce   = req_i && row == row_t'(r);
      assign we   = we_i;
      assign addr = macro_addr;
    end

    for (genvar c = 0; c < Cols; c++) begin : g_col
      mxl_ram_sp_macro #(
          .Depth(MacroDepth),
          .Width(MacroWidth)
      ) u_macro (
          .clk_i  (clk_i),
          .ce_i   (ce),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth]),
          .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  // READ ROW SELECT
  if (CmdReg) begin : g_row_reg
    logic row_rd_q;
    row_t row_cmd_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_rd_q  <= 1'b0;
        row_cmd_q <= '0;
      end else begin
        row_rd_q  <= req_i && !we_i;
        row_cmd_q <= row;
      end
    end

    assign row_rd  = row_rd_q;
    assign row_cmd = row_cmd_q;
  end else begin : g_row_direct
    assign row_rd  = req_i && !we_i;
    assign row_cmd = row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q <= '0;
    end else if (row_rd) begin
      rd_row_q <= row_cmd;
    end
  end

  assign rdata_pad = row_rdata[rd_row_q];
  assign rdata_o   = rdata_pad[Width-1:0];

  if (PadWidth > Width) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata_pad[PadWidth-1:Width];
  end

endmodule
