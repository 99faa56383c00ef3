// One-entry input skid of the slice, bypassed by S0 while it is empty.
module mxl_slice_skid #(
    parameter type line_req_t = mxl_pkg::line_req_t,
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

  // One entry keeps S0 busy, because the bypass stands in for a second entry
  // in the cycle after the held request leaves. The slice uses the skid with
  // a single source port (mxl_slice_pkg::InputDepth).

  logic                     valid_q;
  line_req_t                req_q;
  logic      [VerdictW-1:0] verdict_q;
  logic                     push;

  assign in_ready_o = open_i && !valid_q;

  // HEAD OR BYPASS
  assign out_valid_o = valid_q || (in_valid_i && in_ready_o);
  assign out_o = valid_q ? req_q : in_i;
  assign out_verdict_o = valid_q ? verdict_q : in_verdict_i;

  // A request that S0 takes in its own cycle is not written.
  assign push = in_valid_i && in_ready_o && !out_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (push) begin
      valid_q <= 1'b1;
    end else if (out_take_i) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      req_q     <= in_i;
      verdict_q <= in_verdict_i;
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
  a_in_held :
  assert property (in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i));
`endif

endmodule
