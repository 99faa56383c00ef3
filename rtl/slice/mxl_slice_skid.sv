// Two-entry input skid of the slice, bypassed by S0 while it is empty.
module mxl_slice_skid #(
    parameter type line_req_t = mxl_pkg::line_req_t,
    localparam int unsigned Depth = mxl_slice_pkg::InputSkidDepth,
    localparam int unsigned VerdictW = mxl_slice_pkg::VerdictW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     open_i,         // registered state only
    // FROM THE CROSSBAR
    input  logic                     in_valid_i,
    input  line_req_t                in_i,
    input  logic      [VerdictW-1:0] in_verdict_i,
    output logic                     in_ready_o,
    // TO S0
    output logic                     out_valid_o,
    output line_req_t                out_o,
    output logic      [VerdictW-1:0] out_verdict_o,
    input  logic                     out_take_i
);

  // The one-bit pointers hold two entries.
  if (Depth != 2) begin : g_depth_check
    $error("mxl_slice_skid: the skid has exactly two entries");
  end

  logic      [Depth-1:0]               valid_q;
  line_req_t [Depth-1:0]               req_q;
  logic      [Depth-1:0][VerdictW-1:0] verdict_q;
  logic                                head_q;
  logic                                tail_q;
  logic                                empty;
  logic                                push;
  logic                                pop;

  assign empty = !(|valid_q);
  assign in_ready_o = open_i && !(&valid_q);

  // HEAD OR BYPASS
  assign out_valid_o = !empty || (in_valid_i && in_ready_o);
  assign out_o = empty ? in_i : req_q[head_q];
  assign out_verdict_o = empty ? in_verdict_i : verdict_q[head_q];

  // A request that S0 takes in its own cycle is not written.
  assign push = in_valid_i && in_ready_o && !(empty && out_take_i);
  assign pop = out_take_i && !empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= 1'b0;
      tail_q  <= 1'b0;
    end else begin
      if (pop) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= !head_q;
      end
      if (push) begin
        valid_q[tail_q] <= 1'b1;
        tail_q          <= !tail_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      req_q[tail_q]     <= in_i;
      verdict_q[tail_q] <= in_verdict_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_take_offered :
  assert property (out_take_i |-> out_valid_o);
  a_push_room :
  assert property (push |-> !valid_q[tail_q]);
  a_in_held :
  assert property (in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i));
  a_head_first :
  assert property (!empty |-> valid_q[head_q]);
`endif

endmodule
