// One ASAP7 register file macro with a read and a write port, chosen by its shape.
module mxl_ram_1r1w_macro #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = unsigned'($clog2(Depth))
) (
    input  logic                 clk_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  // Whole words are written, so the bit mask is tied on.
  localparam logic [Width-1:0] FullMask = '1;

  if (Depth == 128 && Width == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (FullMask)
    );
  end else if (Depth == 64 && Width == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (FullMask)
    );
  end else if (Depth == 32 && Width == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (FullMask)
    );
  end else begin : g_unknown
    $error("mxl_ram_1r1w_macro: no register file macro of this shape");
  end

endmodule
