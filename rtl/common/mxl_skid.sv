// Two-entry skid buffer that cuts the ready path at full throughput.
module mxl_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  logic out_valid_d;
  T     out_data_q;
  T     out_data_d;
  logic skid_valid_q;
  logic skid_valid_d;
  T     skid_data_q;
  logic in_fire;
  logic out_load;

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  assign in_fire     = in_valid_i && in_ready_o;
  assign out_load    = !out_valid_q || out_ready_i;

  // NEXT STATE
  // The skid entry is only filled while the output register is stalled, and
  // it always drains first so that order is kept.
  always_comb begin
    out_valid_d  = out_valid_q;
    out_data_d   = out_data_q;
    skid_valid_d = skid_valid_q;

    if (out_load) begin
      out_valid_d  = skid_valid_q || in_fire;
      out_data_d   = skid_valid_q ? skid_data_q : in_data_i;
      skid_valid_d = 1'b0;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= out_data_d;
    end
    if (!out_load && in_fire) begin
      skid_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_skid_implies_out :
  assert property (skid_valid_q |-> out_valid_q);
  a_output_held :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  a_no_overflow :
  assert property (in_fire |-> !skid_valid_q);
`endif

endmodule
