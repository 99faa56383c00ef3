// Single-port RAM with a two-cycle read.
module mxl_ram_sp #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter bit CmdReg = 1'b0,  // register req, we and addr one cycle ahead of wdata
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

  logic                 rd_en;
  logic                 cmd_req;
  logic                 cmd_we;
  logic [AddrWidth-1:0] cmd_addr;
  logic [    Width-1:0] array_rdata;
  logic                 rd_valid_q;
  logic [    Width-1:0] rdata_q;

  // COMMAND
  // With CmdReg the command is registered here, and in the macro build once
  // per row of macros, so each row is driven from flops of its own. Write
  // data then comes a cycle after its command.
  if (CmdReg) begin : g_cmd_reg
    logic                 req_q;
    logic                 we_q;
    logic [AddrWidth-1:0] addr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q <= 1'b0;
      end else begin
        req_q <= req_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        we_q   <= we_i;
        addr_q <= addr_i;
      end
    end

    assign cmd_req  = req_q;
    assign cmd_we   = we_q;
    assign cmd_addr = addr_q;
  end else begin : g_cmd_direct
    assign cmd_req  = req_i;
    assign cmd_we   = we_i;
    assign cmd_addr = addr_i;
  end

  assign rd_en = cmd_req && !cmd_we;

  // ARRAY
  // The array registers the command at the first edge, as a macro does.
`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif
  localparam bit UseMacros = Synthesis && (Depth * Width > mxl_ram_pkg::MaxFlopBits);

  if (UseMacros) begin : g_macros
    mxl_ram_sp_tiles #(
        .Depth (Depth),
        .Width (Width),
        .CmdReg(CmdReg)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(array_rdata)
    );
  end else begin : g_array
    mxl_ram_array #(
        .Depth(Depth),
        .Width(Width)
    ) u_array (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en),
        .rd_addr_i(cmd_addr),
        .rd_data_o(array_rdata),
        .wr_en_i  (cmd_req && cmd_we),
        .wr_addr_i(cmd_addr),
        .wr_data_i(wdata_i)
    );
  end

  // OUTPUT REGISTER
  // Loaded at the second edge after a read and held until the next one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      rdata_q <= array_rdata;
    end
  end

  assign rdata_o = rdata_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_request_known :
  assert property (!$isunknown(req_i));
  a_command_known :
  assert property (req_i |-> !$isunknown({we_i, addr_i}));

  if (Depth != 2 ** AddrWidth) begin : g_addr_range
    a_address_in_range :
    assert property (req_i |-> addr_i < AddrWidth'(Depth));
  end
`endif

endmodule
