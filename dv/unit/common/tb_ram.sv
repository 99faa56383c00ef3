// Testbench top with RAM wrappers of the shapes the design uses, each in a slot of the port vectors.
module tb_ram #(
    localparam int unsigned NumSp = 5,
    localparam int unsigned NumRf = 9,
    localparam int unsigned SlotWidth = 640
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [NumSp-1:0]                sp_req_i,
    input  logic [NumSp-1:0]                sp_we_i,
    input  logic [NumSp-1:0][         31:0] sp_addr_i,
    input  logic [NumSp-1:0][SlotWidth-1:0] sp_wdata_i,
    output logic [NumSp-1:0][SlotWidth-1:0] sp_rdata_o,
    input  logic [NumRf-1:0]                rf_rd_req_i,
    input  logic [NumRf-1:0][         31:0] rf_rd_addr_i,
    output logic [NumRf-1:0][SlotWidth-1:0] rf_rd_data_o,
    input  logic [NumRf-1:0]                rf_wr_req_i,
    input  logic [NumRf-1:0][         31:0] rf_wr_addr_i,
    input  logic [NumRf-1:0][SlotWidth-1:0] rf_wr_data_i
);

  // Data store half, tag array, a flop array, an odd shape and a data store
  // half with its command registered per macro row
  localparam int unsigned SpDepth[NumSp] = '{16384, 1024, 64, 600, 16384};
  localparam int unsigned SpWidth[NumSp] = '{266, 448, 32, 70, 266};
  localparam bit SpCmdReg[NumSp] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1};

  // MSHR merge buffer, NRU bits, write-back data, reorder data, a flop array,
  // the first two again with their commands registered at the macros, then
  // the reorder data and an array of two rows and two columns registered the
  // same way
  localparam int unsigned RfDepth[NumRf] = '{48, 1024, 16, 64, 32, 48, 1024, 64, 256};
  localparam int unsigned RfWidth[NumRf] = '{576, 16, 580, 256, 100, 576, 16, 256, 100};
  localparam bit RfCmdReg[NumRf] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1};

  for (genvar i = 0; i < NumSp; i++) begin : g_sp
    localparam int unsigned Depth = SpDepth[i];
    localparam int unsigned Width = SpWidth[i];
    localparam int unsigned AddrWidth = $clog2(Depth);
    logic [Width-1:0] rdata;

    mxl_ram_sp #(
        .Depth (Depth),
        .Width (Width),
        .CmdReg(SpCmdReg[i])
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (sp_req_i[i]),
        .we_i   (sp_we_i[i]),
        .addr_i (sp_addr_i[i][AddrWidth-1:0]),
        .wdata_i(sp_wdata_i[i][Width-1:0]),
        .rdata_o(rdata)
    );

    assign sp_rdata_o[i] = SlotWidth'(rdata);
  end

  for (genvar i = 0; i < NumRf; i++) begin : g_rf
    localparam int unsigned Depth = RfDepth[i];
    localparam int unsigned Width = RfWidth[i];
    localparam int unsigned AddrWidth = $clog2(Depth);
    logic [Width-1:0] rd_data;

    mxl_ram_1r1w #(
        .Depth (Depth),
        .Width (Width),
        .CmdReg(RfCmdReg[i])
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_req_i (rf_rd_req_i[i]),
        .rd_addr_i(rf_rd_addr_i[i][AddrWidth-1:0]),
        .rd_data_o(rd_data),
        .wr_req_i (rf_wr_req_i[i]),
        .wr_addr_i(rf_wr_addr_i[i][AddrWidth-1:0]),
        .wr_data_i(rf_wr_data_i[i][Width-1:0])
    );

    assign rf_rd_data_o[i] = SlotWidth'(rd_data);
  end

endmodule
