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

  // GROUPS
  // The sets are split into groups of 256, two register-file macros each, and
  // every group has its own command registers, so no flop drives more than a
  // pair of macros.
  localparam int unsigned GroupSets = (Cfg.NumSets > 256) ? 256 : Cfg.NumSets;
  localparam int unsigned NumGroups = Cfg.NumSets / GroupSets;
  localparam int unsigned GroupW = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam int unsigned IndexW = $clog2(GroupSets);
  localparam logic [SetW-1:0] LastSet = SetW'(Cfg.NumSets - 1);

  typedef logic [GroupW-1:0] group_t;

  function automatic group_t group_of(logic [SetW-1:0] set);
    if (NumGroups > 1) begin
      return group_t'(set >> IndexW);
    end
    return '0;
  endfunction

  logic                           init_q;
  logic [     SetW-1:0]           init_set_q;
  logic                           wr_req;
  logic [     SetW-1:0]           wr_set;
  logic [NumGroups-1:0][RowW-1:0] group_rd_data;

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
  assign wr_req      = init_q || wr_req_i;
  assign wr_set      = init_q ? init_set_q : wr_set_i;

  // ARRAY
  // A read of the set written in the same cycle returns the old row. The
  // same-set interlock keeps the next lookup of a set a cycle behind its write.
  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic              rd_req_q;
    logic [IndexW-1:0] rd_index_q;
    logic              wr_req_q;
    logic [IndexW-1:0] wr_index_q;
    logic [  RowW-1:0] wr_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_req_q <= 1'b0;
        wr_req_q <= 1'b0;
      end else begin
        rd_req_q <= rd_req_i && group_of(rd_set_i) == group_t'(g);
        wr_req_q <= wr_req && group_of(wr_set) == group_t'(g);
      end
    end

    always_ff @(posedge clk_i) begin
      // Only the enables wait for the issue and write decisions.
      if (group_of(rd_set_i) == group_t'(g)) begin
        rd_index_q <= rd_set_i[IndexW-1:0];
      end
      if (group_of(wr_set) == group_t'(g)) begin
        wr_index_q <= wr_set[IndexW-1:0];
        wr_row_q   <= init_q ? '0 : RowW'(wr_row_i);
      end
    end

    mxl_ram_1r1w #(
        .Depth(GroupSets),
        .Width(RowW)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_req_i (rd_req_q),
        .rd_addr_i(rd_index_q),
        .rd_data_o(group_rd_data[g]),
        .wr_req_i (wr_req_q),
        .wr_addr_i(wr_index_q),
        .wr_data_i(wr_row_q)
    );
  end

  // READ SELECT
  // The group of a read follows it to the RAM's output register, three
  // cycles after the read request.
  group_t [2:0] rd_group_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_group_q <= '0;
    end else begin
      rd_group_q[0] <= group_of(rd_set_i);
      rd_group_q[1] <= rd_group_q[0];
      rd_group_q[2] <= rd_group_q[1];
    end
  end

  assign rd_row_o = nru_row_t'(group_rd_data[rd_group_q[2]]);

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
