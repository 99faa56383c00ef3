// RAM with one read and one write port and a two-cycle read.
module mxl_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter bit CmdReg = 1'b0,  // macro build: commands and write data registered at the macros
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

  logic [Width-1:0] array_rd_data;
  logic             rd_valid_q;
  logic [Width-1:0] rd_data_q;

  // ARRAY
  // The array registers both commands at the first edge, as a macro does. A
  // read of the address written in the same cycle returns the old word.
`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif
  localparam bit UseMacros = Synthesis && (Depth * Width > mxl_ram_pkg::MaxFlopBits);

  if (UseMacros) begin : g_macros
    mxl_ram_1r1w_tiles #(
        .Depth (Depth),
        .Width (Width),
        .CmdReg(CmdReg)
    ) u_tiles (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_req_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(array_rd_data),
        .wr_en_i  (wr_req_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i)
    );
  end else begin : g_array
    mxl_ram_array #(
        .Depth(Depth),
        .Width(Width)
    ) u_array (
        .clk_i    (clk_i),
        .rd_en_i  (rd_req_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(array_rd_data),
        .wr_en_i  (wr_req_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i)
    );
  end

  // OUTPUT REGISTER
  // Loaded at the second edge after a read and held until the next one. With
  // registered commands the macros answer a cycle later, in the cycle the
  // register would have been loaded, so their word is passed on directly in
  // that cycle and held in the register after it. The read still takes two
  // cycles and the order of reads and writes is that of the array build.
  logic macro_rd_valid;

  if (UseMacros && CmdReg) begin : g_late_macros
    logic cmd_rd_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_rd_q <= 1'b0;
      end else begin
        cmd_rd_q <= rd_req_i;
      end
    end

    assign macro_rd_valid = cmd_rd_q;
  end else begin : g_early_macros
    assign macro_rd_valid = rd_req_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= macro_rd_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      rd_data_q <= array_rd_data;
    end
  end

  if (UseMacros && CmdReg) begin : g_pass
    assign rd_data_o = rd_valid_q ? array_rd_data : rd_data_q;
  end else begin : g_hold
    assign rd_data_o = rd_data_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_requests_known :
  assert property (!$isunknown({rd_req_i, wr_req_i}));
  a_read_address_known :
  assert property (rd_req_i |-> !$isunknown(rd_addr_i));
  a_write_address_known :
  assert property (wr_req_i |-> !$isunknown(wr_addr_i));

  if (Depth != 2 ** AddrWidth) begin : g_addr_range
    a_read_address_in_range :
    assert property (rd_req_i |-> rd_addr_i < AddrWidth'(Depth));
    a_write_address_in_range :
    assert property (wr_req_i |-> wr_addr_i < AddrWidth'(Depth));
  end
`endif

endmodule
