// Write-pending table: lines written back to memory whose B has not returned.
module mxl_wpt #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned NumWpt = Cfg.NumWpt,
    localparam int unsigned IdxW = $clog2(Cfg.NumWpt),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes))
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // LOOKUP IN S0
    input  logic [ LineW-1:0] cam_line_i,
    output logic              cam_hit_o,
    output logic [  IdxW-1:0] cam_idx_o,
    // RESERVED WHEN THE WRITE IS ISSUED, SEARCHED ONCE ITS W BEATS ARE SENT
    output logic              have_free_o,
    output logic [  IdxW-1:0] free_idx_o,
    input  logic              reserve_i,
    input  logic [ LineW-1:0] reserve_line_i,
    input  logic              activate_i,
    input  logic [  IdxW-1:0] activate_idx_i,
    // B RESPONSES
    input  logic              b_i,
    input  logic [  IdxW-1:0] b_idx_i,
    output logic [ LineW-1:0] b_line_o,
    input  logic [NumWpt-1:0] pin_i,
    output logic [NumWpt-1:0] free_o,
    output logic [NumWpt-1:0] pending_o        // issued and waiting for B
);

  logic [NumWpt-1:0] valid_q;
  logic [NumWpt-1:0] resv_q;
  logic [NumWpt-1:0] bdone_q;
  logic [ LineW-1:0] line_q  [NumWpt];

  // LOOKUP
  always_comb begin
    cam_hit_o = 1'b0;
    cam_idx_o = '0;
    for (int unsigned idx = 0; idx < NumWpt; idx++) begin
      if (valid_q[idx] && !free_o[idx] && line_q[idx] == cam_line_i) begin
        cam_hit_o = 1'b1;
        cam_idx_o = IdxW'(idx);
      end
    end
  end

  always_comb begin
    have_free_o = 1'b0;
    free_idx_o  = '0;
    for (int idx = NumWpt - 1; idx >= 0; idx--) begin
      if (!resv_q[idx]) begin
        have_free_o = 1'b1;
        free_idx_o  = IdxW'(unsigned'(idx));
      end
    end
  end

  // An entry whose B returned while a request in S0 to S3 held it stays until
  // that request has left S3, so the request cannot miss its wake-up.
  assign free_o = valid_q & bdone_q & ~pin_i;
  assign b_line_o = line_q[b_idx_i];
  assign pending_o = resv_q & ~bdone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      resv_q  <= '0;
      bdone_q <= '0;
    end else begin
      valid_q <= valid_q & ~free_o;
      resv_q  <= resv_q & ~free_o;
      if (reserve_i) begin
        resv_q[free_idx_o]  <= 1'b1;
        bdone_q[free_idx_o] <= 1'b0;
      end
      if (activate_i) begin
        valid_q[activate_idx_i] <= 1'b1;
      end
      if (b_i) begin
        bdone_q[b_idx_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve_i) begin
      line_q[free_idx_o] <= reserve_line_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_reserve_free :
  assert property (reserve_i |-> have_free_o);
  a_activate_reserved :
  assert property (activate_i |-> resv_q[activate_idx_i] && !valid_q[activate_idx_i]);
  a_b_reserved :
  assert property (b_i |-> resv_q[b_idx_i] && !bdone_q[b_idx_i]);
  a_valid_reserved :
  assert property ((valid_q & ~resv_q) == '0);

  for (genvar i = 0; i < NumWpt; i++) begin : g_unique
    for (genvar j = i + 1; j < NumWpt; j++) begin : g_pair
      a_line_once :
      assert property (!(valid_q[i] && valid_q[j] && line_q[i] == line_q[j]));
    end
  end
`endif

endmodule
