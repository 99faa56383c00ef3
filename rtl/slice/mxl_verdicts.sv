// Exclusive-write verdicts of one slice, kept by sequence number until the write has used its own.
module mxl_verdicts #(
    parameter type excl_verdict_t = mxl_pkg::excl_verdict_t,
    localparam int unsigned Count = mxl_slice_pkg::NumVerdicts,
    localparam int unsigned IdxW = mxl_slice_pkg::VerdictW
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // VERDICTS FROM THE MONITOR, IN TAP ORDER
    input  logic                      in_valid_i,
    input  excl_verdict_t             in_i,
    // NUMBERS OF ADMITTED EXCLUSIVE WRITES
    input  logic                      admit_i,
    output logic          [ IdxW-1:0] admit_idx_o,
    output logic                      full_o,         // the next number is still in use
    input  logic                      consume_i,
    input  logic          [ IdxW-1:0] consume_idx_i,
    // LOOKUP IN S3
    input  logic          [ IdxW-1:0] query_idx_i,
    output logic                      query_valid_o,
    output logic                      query_pass_o,
    output logic          [Count-1:0] valid_o,
    output logic          [Count-1:0] pass_o
);

  logic [Count-1:0] valid_q;
  logic [Count-1:0] pass_q;
  logic [ IdxW-1:0] in_q;
  logic [ IdxW-1:0] assign_q;
  logic [Count-1:0] open_q;

  // Writes use their numbers out of order, but numbers are handed out and
  // verdicts arrive in order. A number is therefore given again only once its
  // own write has used it, even while other numbers are free.
  assign admit_idx_o   = assign_q;
  assign full_o        = open_q[assign_q];
  assign valid_o       = valid_q;
  assign pass_o        = pass_q;

  // The query reads registers only. A verdict that arrives in the cycle of
  // the query is seen by the write's replay instead.
  assign query_valid_o = valid_q[query_idx_i];
  assign query_pass_o  = pass_q[query_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      pass_q   <= '0;
      in_q     <= '0;
      assign_q <= '0;
      open_q   <= '0;
    end else begin
      if (in_valid_i) begin
        valid_q[in_q] <= 1'b1;
        pass_q[in_q]  <= in_i.pass;
        in_q          <= in_q + 1'b1;
      end
      if (consume_i) begin
        valid_q[consume_idx_i] <= 1'b0;
        open_q[consume_idx_i]  <= 1'b0;
      end
      if (admit_i) begin
        assign_q         <= assign_q + 1'b1;
        open_q[assign_q] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_verdict_room :
  assert property (in_valid_i |-> !valid_q[in_q]);
  a_admit_room :
  assert property (admit_i |-> !full_o);
  a_consume_known :
  assert property (consume_i |-> valid_q[consume_idx_i] && open_q[consume_idx_i]);
  a_verdict_admitted :
  assert property (in_valid_i |-> open_q[in_q]);
`endif

endmodule
