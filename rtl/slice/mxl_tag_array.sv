// Tag array of one slice: one row of every way per set, cleared after reset.
module mxl_tag_array #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type tag_row_t = mxl_slice_pkg::tag_row_t,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned RowW = $bits(tag_row_t)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic                       init_done_o,
    input  logic                       rd_req_i,
    input  logic     [       SetW-1:0] rd_set_i,
    output tag_row_t                   rd_row_o,
    output logic     [Cfg.NumWays-1:0] rd_parity_err_o,
    input  logic                       wr_slot_i,        // the cycle is kept for a write
    input  logic                       wr_req_i,
    input  logic     [       SetW-1:0] wr_set_i,
    input  tag_row_t                   wr_row_i          // registered, zero until the first write
);

  localparam logic [SetW-1:0] LastSet = SetW'(Cfg.NumSets - 1);

  logic            init_q;
  logic [SetW-1:0] init_set_q;
  logic            ram_req;
  logic            ram_we;
  logic [SetW-1:0] ram_addr;
  logic [RowW-1:0] ram_wdata;
  logic [RowW-1:0] ram_rdata;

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

  // PORT
  // The RAM wrapper registers the command once per pair of macros, so the
  // macros see flops. The write row follows its command by a cycle, from a
  // register of the back end that is loaded in every write slot and cleared
  // by reset, so initialization writes zero rows. An all-zero entry is
  // invalid and has even parity. The address follows the registered write
  // slot rather than the write itself, so the S4 decision reaches only the
  // write enable.
  always_comb begin
    ram_req  = rd_req_i || wr_req_i;
    ram_we   = wr_req_i;
    ram_addr = wr_slot_i ? wr_set_i : rd_set_i;
    if (init_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_set_q;
    end
  end

  assign ram_wdata = RowW'(wr_row_i);

  mxl_ram_sp #(
      .Depth (Cfg.NumSets),
      .Width (RowW),
      .CmdReg(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // PARITY
  assign rd_row_o = tag_row_t'(ram_rdata);

  always_comb begin
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      rd_parity_err_o[way] = ^rd_row_o[way];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_one_access :
  assert property (!(rd_req_i && wr_req_i));
  a_write_in_slot :
  assert property (wr_req_i |-> wr_slot_i);
  a_no_read_in_slot :
  assert property (wr_slot_i |-> !rd_req_i);
  a_idle_in_init :
  assert property (init_q |-> !rd_req_i && !wr_req_i);
  a_zero_row_in_init :
  assert property (init_q |-> wr_row_i == '0);
`endif

endmodule
