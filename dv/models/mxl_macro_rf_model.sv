// Behavioural model of an ASAP7 register file macro with one read and one write port.
module mxl_macro_rf_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = unsigned'($clog2(Depth))
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Depth];

  // WRITE
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // With both clocks on one net, a read of the address being written returns
  // the old word. Without ren_in the output is undefined.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Yosys reads these models only for their ports, and stops at tasks it
  // cannot elaborate.
`ifndef YOSYS
  // START-UP CONTENTS
  initial begin
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
        mem[addr][bit_index] = 1'($urandom);
      end
    end
  end

  // CHECKS
  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && ^{wen_in, waddr_in} === 1'bx) begin
      $error("%m: unknown write command at the macro");
    end
  end

  always @(posedge rclk) begin
    if (ren_in !== 1'b0 && ^{ren_in, raddr_in} === 1'bx) begin
      $error("%m: unknown read command at the macro");
    end
  end
`endif

endmodule
