// Formal stand-in for the RAM wrapper: read data is left free.
module mxl_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit CmdReg = 1'b0,  // no effect on free read data
    localparam int unsigned AddrWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  // Left undriven, so that the solver picks the data in every cycle.
  logic [Width-1:0] free_data;

  assign rd_data_o = free_data;

endmodule
