// Write-data buffer: collects data flits by line and hands them to write requests in order per port.
module mxl_wdata_buf #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type wdata_t = mxl_pkg::wdata_t,
    localparam int unsigned PortLines = Cfg.WdataPortLines,
    localparam int unsigned NumLines = Cfg.NumPorts * PortLines,
    localparam int unsigned SlotW = $clog2(NumLines),
    localparam int unsigned StrbW = Cfg.DataWidth / 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // FLITS
    input  logic                                  wdata_valid_i,
    input  wdata_t                                wdata_i,
    output logic                                  wdata_ready_o,
    // LINES IN ARRIVAL ORDER PER PORT
    output logic   [ Cfg.NumPorts-1:0]            line_ready_o,
    output logic   [ Cfg.NumPorts-1:0][SlotW-1:0] line_slot_o,
    input  logic   [ Cfg.NumPorts-1:0]            line_take_i,
    // READ AND RELEASE
    input  logic                                  rd_req_i,
    input  logic   [        SlotW-1:0]            rd_slot_i,
    input  logic                                  rd_half_i,
    output logic   [Cfg.DataWidth-1:0]            rd_data_o,
    output logic   [        StrbW-1:0]            rd_strb_o,
    input  logic                                  free_valid_i,
    input  logic   [        SlotW-1:0]            free_slot_i
);

  localparam int unsigned WordW = Cfg.DataWidth + StrbW;
  localparam int unsigned LocalW = $clog2(PortLines);
  localparam int unsigned CountW = $clog2(PortLines + 1);
  localparam int unsigned PortIdxW = (Cfg.NumPorts > 1) ? $clog2(Cfg.NumPorts) : 1;

  // A slot number is the port followed by its line within the port's share.
  if (PortLines != (1 << LocalW) || NumLines != (1 << SlotW)) begin : g_size_check
    $error("mxl_wdata_buf: lines per port and ports must be powers of two");
  end

  // Every port owns its own slots, because a shared pool let one port's lines
  // hold the single flit stream while another port's request waited for data.
  logic [Cfg.NumPorts-1:0][PortLines-1:0] free_q;
  logic [Cfg.NumPorts-1:0]                open_q;
  logic [       SlotW-1:0]                open_slot_q   [Cfg.NumPorts];
  logic                                   flit_take;
  logic [      LocalW-1:0]                new_local;
  logic                                   port_has_free;
  logic [       SlotW-1:0]                new_slot;
  logic [       SlotW-1:0]                flit_slot;
  logic [Cfg.NumPorts-1:0]                push;
  logic [Cfg.NumPorts-1:0]                fifo_in_ready;
  logic [       WordW-1:0]                rd_word;
  logic [Cfg.NumPorts-1:0][   CountW-1:0] line_count;
  logic [    PortIdxW-1:0]                free_port;
  logic [      LocalW-1:0]                free_local;

  // SLOT FOR THE FLIT
  always_comb begin
    new_local = '0;
    for (int slot = PortLines - 1; slot >= 0; slot--) begin
      if (free_q[wdata_i.port][slot]) begin
        new_local = LocalW'(unsigned'(slot));
      end
    end
  end

  assign port_has_free = |free_q[wdata_i.port];

  // With one port the slot has no port field.
  if (Cfg.NumPorts > 1) begin : g_port_field
    assign new_slot  = {wdata_i.port[PortIdxW-1:0], new_local};
    assign free_port = free_slot_i[LocalW+:PortIdxW];
  end else begin : g_no_port_field
    assign new_slot  = new_local;
    assign free_port = '0;
  end
  assign free_local    = free_slot_i[LocalW-1:0];

  // A flit that continues a line never needs a free slot, so ready looks at its port.
  assign wdata_ready_o = open_q[wdata_i.port] || port_has_free;
  assign flit_take     = wdata_valid_i && wdata_ready_o;
  assign flit_slot     = open_q[wdata_i.port] ? open_slot_q[wdata_i.port] : new_slot;

  always_comb begin
    push = '0;
    if (flit_take && wdata_i.last) begin
      push[wdata_i.port] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      open_q <= '0;
      for (int unsigned port = 0; port < Cfg.NumPorts; port++) begin
        open_slot_q[port] <= '0;
      end
    end else begin
      if (flit_take && !open_q[wdata_i.port]) begin
        free_q[wdata_i.port][new_local] <= 1'b0;
      end
      if (free_valid_i) begin
        free_q[free_port][free_local] <= 1'b1;
      end
      if (flit_take) begin
        open_q[wdata_i.port]      <= !wdata_i.last;
        open_slot_q[wdata_i.port] <= flit_slot;
      end
    end
  end

  // COMPLETE LINES PER PORT
  for (genvar port = 0; port < Cfg.NumPorts; port++) begin : g_port
    mxl_fifo #(
        .T    (logic [SlotW-1:0]),
        .Depth(PortLines)
    ) u_lines (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push[port]),
        .in_ready_o (fifo_in_ready[port]),
        .in_data_i  (flit_slot),
        .out_valid_o(line_ready_o[port]),
        .out_ready_i(line_take_i[port]),
        .out_data_o (line_slot_o[port]),
        .count_o    (line_count[port])
    );
  end

  // DATA
  mxl_ram_1r1w #(
      .Depth (2 * NumLines),
      .Width (WordW),
      .CmdReg(1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (rd_req_i),
      .rd_addr_i({rd_slot_i, rd_half_i}),
      .rd_data_o(rd_word),
      .wr_req_i (flit_take),
      .wr_addr_i({flit_slot, wdata_i.half}),
      .wr_data_i({wdata_i.strb, wdata_i.data})
  );

  assign {rd_strb_o, rd_data_o} = rd_word;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_fifo_room :
  assert property ((push & ~fifo_in_ready) == '0);
  a_free_was_taken :
  assert property (free_valid_i |-> !free_q[free_port][free_local]);
  // A port may have at most PortLines lines waiting for their requests. A
  // refused flit then waits only for slots that taken requests will free,
  // never for the request channel.
  a_port_share :
  assert property (wdata_valid_i && !open_q[wdata_i.port] |->
                   line_count[wdata_i.port] < CountW'(PortLines));
  a_take_ready :
  assert property ((line_take_i & ~line_ready_o) == '0);
  a_flit_port :
  assert property (wdata_valid_i |-> 32'(wdata_i.port) < Cfg.NumPorts);
`endif

endmodule
