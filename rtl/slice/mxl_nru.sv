// Reference and prefetched bits of every set, in a RAM with one read and one write port.
module mxl_nru #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type nru_row_t = mxl_slice_pkg::nru_row_t,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned RowW = $bits(nru_row_t)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                init_done_o,
    input  logic                rd_req_i,
    input  logic     [SetW-1:0] rd_set_i,
    output nru_row_t            rd_row_o,
    input  logic                wr_req_i,
    input  logic     [SetW-1:0] wr_set_i,
    input  nru_row_t            wr_row_i
);

  localparam logic [SetW-1:0] LastSet = SetW'(Cfg.NumSets - 1);

  logic            init_q;
  logic [SetW-1:0] init_set_q;
  logic [RowW-1:0] rd_data;

  // INITIALIZATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_set_q <= '0;
    end else if (init_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LastSet) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q;

  // ARRAY
  mxl_ram_1r1w #(
      .Depth(Cfg.NumSets),
      .Width(RowW)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (rd_req_i),
      .rd_addr_i(rd_set_i),
      .rd_data_o(rd_data),
      .wr_req_i (init_q || wr_req_i),
      .wr_addr_i(init_q ? init_set_q : wr_set_i),
      .wr_data_i(init_q ? '0 : RowW'(wr_row_i))
  );

  assign rd_row_o = nru_row_t'(rd_data);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_idle_in_init :
  assert property (init_q |-> !rd_req_i && !wr_req_i);
`endif

endmodule
