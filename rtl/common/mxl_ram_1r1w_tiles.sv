// Array with one read and one write port built from ASAP7 register file macros.
module mxl_ram_1r1w_tiles #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    parameter bit CmdReg = 1'b0,  // register both commands and the write data per macro row
    localparam int unsigned AddrWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  // TILE SHAPE
  localparam int unsigned Shape = mxl_ram_pkg::rf_shape(Depth, Width);
  localparam int unsigned MacroDepth = mxl_ram_pkg::RfShapes[Shape].depth;
  localparam int unsigned MacroWidth = mxl_ram_pkg::RfShapes[Shape].width;
  localparam int unsigned MacroAddrWidth = unsigned'($clog2(MacroDepth));
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowWidth = (Rows > 1) ? unsigned'($clog2(Rows)) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  typedef logic [MacroAddrWidth-1:0] macro_addr_t;
  typedef logic [RowWidth-1:0] row_t;

  logic        [MacroAddrWidth+RowWidth-1:0] rd_addr_wide;
  logic        [MacroAddrWidth+RowWidth-1:0] wr_addr_wide;
  macro_addr_t                               rd_macro_addr;
  macro_addr_t                               wr_macro_addr;
  row_t                                      rd_row;
  row_t                                      wr_row;
  row_t                                      rd_row_q;
  logic        [               PadWidth-1:0] wr_data_pad;
  logic        [               PadWidth-1:0] row_rd_data   [Rows];
  logic        [               PadWidth-1:0] rd_data_pad;

  // ADDRESS SPLIT
  // The row select sits in the upper address bits, so one row of macros
  // holds consecutive words.
  always_comb begin
    rd_addr_wide = '0;
    rd_addr_wide[AddrWidth-1:0] = rd_addr_i;
    wr_addr_wide = '0;
    wr_addr_wide[AddrWidth-1:0] = wr_addr_i;
    wr_data_pad = '0;
    wr_data_pad[Width-1:0] = wr_data_i;
  end

  assign rd_macro_addr = rd_addr_wide[MacroAddrWidth-1:0];
  assign wr_macro_addr = wr_addr_wide[MacroAddrWidth-1:0];
  assign rd_row        = rd_addr_wide[MacroAddrWidth+:RowWidth];
  assign wr_row        = wr_addr_wide[MacroAddrWidth+:RowWidth];

  // MACRO GRID
  logic row_rd;
  row_t row_cmd;

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic                       rd_en;
    macro_addr_t                rd_addr;
    logic                       wr_en;
    macro_addr_t                wr_addr;
    logic        [PadWidth-1:0] wr_data;

    // Each row loads only its own flops, so every macro pin leaves a flop
    // with the fan-out of one row.
    if (CmdReg) begin : g_cmd_reg
      logic                       rd_en_q;
      macro_addr_t                rd_addr_q;
      logic                       wr_en_q;
      macro_addr_t                wr_addr_q;
      logic        [PadWidth-1:0] wr_data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_en_q <= 1'b0;
          wr_en_q <= 1'b0;
        end else begin
          rd_en_q <= rd_en_i && rd_row == row_t'(r);
          wr_en_q <= wr_en_i && wr_row == row_t'(r);
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_en_i && rd_row == row_t'(r)) begin
          rd_addr_q <= rd_macro_addr;
        end
        if (wr_en_i && wr_row == row_t'(r)) begin
          wr_addr_q <= wr_macro_addr;
          wr_data_q <= wr_data_pad;
        end
      end

      assign rd_en   = rd_en_q;
      assign rd_addr = rd_addr_q;
      assign wr_en   = wr_en_q;
      assign wr_addr = wr_addr_q;
      assign wr_data = wr_data_q;
    end else begin : g_cmd_direct
      assign rd_en   = rd_en_i && rd_row == row_t'(r);
      assign rd_addr = rd_macro_addr;
      assign wr_en   = wr_en_i && wr_row == row_t'(r);
      assign wr_addr = wr_macro_addr;
      assign wr_data = wr_data_pad;
    end

    for (genvar c = 0; c < Cols; c++) begin : g_col
      mxl_ram_1r1w_macro #(
          .Depth(MacroDepth),
          .Width(MacroWidth)
      ) u_macro (
          .clk_i    (clk_i),
          .rd_en_i  (rd_en),
          .rd_addr_i(rd_addr),
          .rd_data_o(row_rd_data[r][c*MacroWidth+:MacroWidth]),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data[c*MacroWidth+:MacroWidth])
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
        row_rd_q  <= rd_en_i;
        row_cmd_q <= rd_row;
      end
    end

    assign row_rd  = row_rd_q;
    assign row_cmd = row_cmd_q;
  end else begin : g_row_direct
    assign row_rd  = rd_en_i;
    assign row_cmd = rd_row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q <= '0;
    end else if (row_rd) begin
      rd_row_q <= row_cmd;
    end
  end

  assign rd_data_pad = row_rd_data[rd_row_q];
  assign rd_data_o   = rd_data_pad[Width-1:0];

  if (PadWidth > Width) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rd_data_pad[PadWidth-1:Width];
  end

endmodule
