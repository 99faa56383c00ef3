// Ingress request sends and prefetch handshakes, passed to the harness.
module mxl_tb_ingress_probe #(
    parameter int unsigned PortIdx = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic send_i,
    input logic prefetch_i,
    input logic take_i
);

  import "DPI-C" function void mxl_tb_ingress_event(
    input int unsigned port,
    input bit send,
    input bit prefetch,
    input bit take
  );

  always_ff @(posedge clk_i) begin
    if (rst_ni && (send_i || take_i)) begin
      mxl_tb_ingress_event(PortIdx, send_i, prefetch_i, take_i);
    end
  end

endmodule

bind mxl_ingress mxl_tb_ingress_probe #(
    .PortIdx(PortIdx)
) u_tb_probe (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .send_i    (xbar_req_valid_o),
    .prefetch_i(xbar_req_o.req.op == mxl_pkg::ReqPrefetch),
    .take_i    (pf_valid_i && pf_ready_o)
);
