// Burst queue of an ingress port, a RAM behind a short queue of flops.
module mxl_ingress_queue #(
    parameter type T = logic,
    parameter int unsigned Depth = 64,
    localparam int unsigned CountWidth = unsigned'($clog2(Depth + 1))
) (
    input  logic                  clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  T                      in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output T                      out_data_o,
    output logic                  empty_o,
    output logic [CountWidth-1:0] count_o
);

  // Five head entries cover the registered read command, the two-cycle RAM
  // read and the pop of the same cycle. The RAM read is then decided without
  // that pop, which comes late from the splitter, and a queue that has spilled
  // into the RAM still pops every cycle.
  localparam int unsigned HeadDepth = 5;
  localparam int unsigned HeadCountWidth = unsigned'($clog2(HeadDepth + 1));
  localparam int unsigned PtrWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 1;
  localparam int unsigned Width = $bits(T);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  typedef logic [PtrWidth-1:0] ptr_t;

  logic                      push;
  logic                      pop;
  logic                      head_push;
  T                          head_in;
  logic                      head_ready;
  logic [HeadCountWidth-1:0] head_count;
  logic                      direct;
  logic                      spill;
  logic                      read_go;
  logic                      pop_q;
  logic [    CountWidth-1:0] count_q;  // entries, with the last cycle's pop not yet taken off
  logic [    CountWidth-1:0] count;
  logic [    CountWidth-1:0] stored_q;  // entries in the RAM not yet read
  logic [               2:0] flight_q;  // RAM reads on their way to the head
  logic [  HeadCountWidth:0] head_after;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  // The pop reaches the count a cycle late, so that it only loads a flop.
  // The count itself stays exact.
  assign count = count_q - CountWidth'(pop_q);
  assign in_ready_o = (count != FullCount);
  assign empty_o = (count_q == CountWidth'(pop_q));
  assign count_o = count;

  // ROUTE
  // An entry goes straight to the head while nothing waits in the RAM, and
  // to the RAM otherwise, so order is kept.
  assign direct = (stored_q == '0) && (flight_q == '0) && head_ready;
  assign spill = push && !direct;
  assign head_after  = (HeadCountWidth + 1)'(head_count) + (HeadCountWidth + 1)'(flight_q[0])
                     + (HeadCountWidth + 1)'(flight_q[1]) + (HeadCountWidth + 1)'(flight_q[2]);
  assign read_go = (stored_q != '0) && (head_after < (HeadCountWidth + 1)'(HeadDepth));

  // RAM
  // Every RAM input leaves a register.
  logic             write_q;
  ptr_t             write_ptr_q;
  logic [Width-1:0] write_data_q;
  ptr_t             read_ptr_q;
  ptr_t             read_addr_q;
  logic [Width-1:0] read_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q       <= 1'b0;
      count_q     <= '0;
      stored_q    <= '0;
      flight_q    <= '0;
      write_q     <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      read_addr_q <= '0;
    end else begin
      pop_q    <= pop;
      count_q  <= count_q + CountWidth'(push) - CountWidth'(pop_q);
      stored_q <= stored_q + CountWidth'(spill) - CountWidth'(read_go);
      flight_q <= {flight_q[1:0], read_go};
      write_q  <= spill;
      if (write_q) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (read_go) begin
        read_ptr_q  <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
        read_addr_q <= read_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (spill) begin
      write_data_q <= in_data_i;
    end
  end

  mxl_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (flight_q[0]),
      .rd_addr_i(read_addr_q),
      .rd_data_o(read_data),
      .wr_req_i (write_q),
      .wr_addr_i(write_ptr_q),
      .wr_data_i(write_data_q)
  );

  // HEAD
  assign head_push = (push && direct) || flight_q[2];
  assign head_in   = flight_q[2] ? T'(read_data) : in_data_i;

  mxl_fifo #(
      .T    (T),
      .Depth(HeadDepth)
  ) u_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (head_push),
      .in_ready_o (head_ready),
      .in_data_i  (head_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (head_count)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_count_in_range :
  assert property (count <= FullCount);
  a_count_matches :
  assert property (count == CountWidth'(head_count) + stored_q + CountWidth'(flight_q[0])
                   + CountWidth'(flight_q[1]) + CountWidth'(flight_q[2]));
  a_read_lands_in_room :
  assert property (flight_q[2] |-> head_ready);
  a_one_head_source :
  assert property (!(flight_q[2] && push && direct));
  a_output_held :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
`endif

endmodule
