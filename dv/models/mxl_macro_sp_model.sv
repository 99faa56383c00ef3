// Behavioural model of an ASAP7 single-port SRAM macro.
module mxl_macro_sp_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = unsigned'($clog2(Depth))
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  // ACCESS
  // A write also reads the old word. Without ce_in the output is undefined,
  // which Verilator turns into a random value.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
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
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && ^{ce_in, we_in, addr_in} === 1'bx) begin
      $error("%m: unknown command at the macro");
    end
  end
`endif

endmodule
