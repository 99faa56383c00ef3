// Outgoing responses, queued per destination port and sent from whichever port has credit.
module mxl_rsp_queue #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type rsp_t = mxl_pkg::rsp_t,
    parameter type xbar_rsp_t = mxl_pkg::xbar_rsp_t,
    parameter int unsigned Depth = 8,
    localparam int unsigned NumPorts = Cfg.NumPorts,
    localparam int unsigned PortW = (NumPorts > 1) ? $clog2(NumPorts) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // BOOKING AT DATA-STORE ISSUE
    output logic      [NumPorts-1:0] room_o,
    input  logic                     book_i,
    input  logic      [   PortW-1:0] book_port_i,
    // RESULTS FROM D2
    input  logic                     in_valid_i,
    input  xbar_rsp_t                in_i,
    input  logic                     drop_i,       // the D2 beat of in_i.port was dropped
    // CROSSBAR
    output logic                     rsp_valid_o,
    output xbar_rsp_t                rsp_o,
    input  logic      [NumPorts-1:0] rsp_credit_i
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [PortW-1:0] port_t;

  // A booking holds its place from issue until the beat leaves the slice or
  // is dropped, so the RAM region of a port can never overflow.
  logic      [  CountW-1:0] space_q        [NumPorts];
  logic      [    PtrW-1:0] wr_ptr_q       [NumPorts];
  logic      [    PtrW-1:0] rd_ptr_q       [NumPorts];
  logic      [  CountW-1:0] stored_q       [NumPorts];
  logic      [ CreditW-1:0] credit_q       [NumPorts];

  // RAM READS IN FLIGHT
  logic      [         1:0] ram_valid_q;
  port_t                    ram_port_q     [       2];
  logic                     bypass_valid_q;
  xbar_rsp_t                bypass_q;

  port_t                    in_port;
  logic      [NumPorts-1:0] in_flight;
  logic                     bypass;
  logic                     store;
  logic      [NumPorts-1:0] eligible;
  logic      [NumPorts-1:0] grant;
  port_t                    grant_port;
  logic                     grant_valid;
  logic      [NumPorts-1:0] sent;
  logic      [NumPorts-1:0] dropped;
  logic      [NumPorts-1:0] booked;
  logic      [NumPorts-1:0] pushed;
  rsp_t                     ram_data;

  assign in_port = in_i.port;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      room_o[port] = space_q[port] != '0;
      in_flight[port] = (ram_valid_q[0] && 32'(ram_port_q[0]) == port) ||
          (ram_valid_q[1] && 32'(ram_port_q[1]) == port);
      eligible[port] = stored_q[port] != '0 && credit_q[port] != '0;
    end
  end

  // BYPASS OR STORE
  // A beat whose port has nothing queued goes straight to the output register
  // when it has a credit and no RAM read lands in the next cycle. The beat's
  // valid comes late from the data check, so the choice is made per port
  // ahead of it.
  logic [NumPorts-1:0] bypass_ok;
  logic [NumPorts-1:0] bypassed;

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      bypass_ok[port] = stored_q[port] == '0 && !in_flight[port] && credit_q[port] != '0 &&
          !ram_valid_q[0];
      bypassed[port] = in_valid_i && 32'(in_port) == port && bypass_ok[port];
    end
  end

  assign bypass = in_valid_i && bypass_ok[in_port];
  assign store  = in_valid_i && !bypass_ok[in_port];

  // READ ARBITRATION
  mxl_rr_arb #(
      .N       (NumPorts),
      .AgeWidth(1)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible),
      .age_limit_i  (1'b0),
      .ack_i        (grant_valid),
      .grant_o      (grant),
      .grant_idx_o  (grant_port),
      .grant_valid_o(grant_valid)
  );

  // QUEUE RAM
  // Each port owns a region of Depth entries. With a single port the port
  // index has no address bit.
  localparam int unsigned RamAddrW = $clog2(NumPorts * Depth);

  logic [RamAddrW-1:0] ram_rd_addr;
  logic [RamAddrW-1:0] ram_wr_addr;

  if (NumPorts > 1) begin : g_port_region
    assign ram_rd_addr = {grant_port, rd_ptr_q[grant_port]};
    assign ram_wr_addr = {in_port, wr_ptr_q[in_port]};
  end else begin : g_one_region
    assign ram_rd_addr = rd_ptr_q[0];
    assign ram_wr_addr = wr_ptr_q[0];
  end

  mxl_ram_1r1w #(
      .Depth (NumPorts * Depth),
      .Width ($bits(rsp_t)),
      .CmdReg(1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (grant_valid),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_data),
      .wr_req_i (store),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(in_i.rsp)
  );

  // OUTPUT
  // The RAM output register and the bypass register share the port, picked
  // by a registered select.
  always_comb begin
    rsp_valid_o = ram_valid_q[1] || bypass_valid_q;
    rsp_o       = bypass_q;
    if (ram_valid_q[1]) begin
      rsp_o      = '0;
      rsp_o.port = ram_port_q[1];
      rsp_o.rsp  = ram_data;
    end
  end

  // COUNTS
  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      sent[port]    = rsp_valid_o && 32'(rsp_o.port) == port;
      dropped[port] = drop_i && 32'(in_port) == port;
      booked[port]  = book_i && 32'(book_port_i) == port;
      pushed[port]  = in_valid_i && 32'(in_port) == port && !bypass_ok[port];
    end
  end

  // The booking comes late from the data-store issue, and a beat late from
  // the data check, so each only selects between two sums formed ahead of it.
  logic [ CountW-1:0] space_returned[NumPorts];
  logic [ CountW-1:0] stored_kept   [NumPorts];
  logic [CreditW-1:0] credit_kept   [NumPorts];

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      space_returned[port] = space_q[port] + CountW'(sent[port]) + CountW'(dropped[port]);
      stored_kept[port] = stored_q[port] - CountW'(grant_valid && grant[port]);
      credit_kept[port] = credit_q[port] + CreditW'(rsp_credit_i[port]) -
          CreditW'(grant_valid && grant[port]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_valid_q    <= '0;
      ram_port_q     <= '{default: '0};
      bypass_valid_q <= 1'b0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        space_q[port]  <= CountW'(Depth);
        wr_ptr_q[port] <= '0;
        rd_ptr_q[port] <= '0;
        stored_q[port] <= '0;
        credit_q[port] <= CreditW'(Cfg.XbarRspDepth);
      end
    end else begin
      ram_valid_q    <= {ram_valid_q[0], grant_valid};
      ram_port_q[0]  <= grant_port;
      ram_port_q[1]  <= ram_port_q[0];
      bypass_valid_q <= bypass;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        space_q[port]  <= booked[port] ? space_returned[port] - 1'b1 : space_returned[port];
        stored_q[port] <= pushed[port] ? stored_kept[port] + 1'b1 : stored_kept[port];
        // A port that bypasses has nothing stored, so it has no grant.
        credit_q[port] <= bypassed[port] ? credit_kept[port] - 1'b1 : credit_kept[port];
        if (pushed[port]) begin
          wr_ptr_q[port] <= wr_ptr_q[port] + 1'b1;
        end
        if (grant_valid && grant[port]) begin
          rd_ptr_q[port] <= rd_ptr_q[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      bypass_q <= in_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  if (Depth != 2 ** PtrW) begin : g_depth_check
    $error("mxl_rsp_queue: Depth must be a power of two");
  end

  a_one_output :
  assert property (!(ram_valid_q[1] && bypass_valid_q));
  a_bypass_without_grant :
  assert property ((bypassed & grant & {NumPorts{grant_valid}}) == '0);
  a_booked :
  assert property (book_i |-> room_o[book_port_i]);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    a_space_in_range :
    assert property (space_q[port] <= CountW'(Depth));
    a_stored_fits :
    assert property (stored_q[port] <= CountW'(Depth) - space_q[port]);
    a_credit_in_range :
    assert property (credit_q[port] <= CreditW'(Cfg.XbarRspDepth));
    a_no_credit_overflow :
    assert property (rsp_credit_i[port] |-> credit_q[port] < CreditW'(Cfg.XbarRspDepth) ||
                     (grant_valid && grant[port]) ||
                     (bypass && 32'(in_port) == port));
  end
`endif

endmodule
