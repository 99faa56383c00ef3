// Poison table: line halves whose only good copy was lost with an uncorrectable dirty victim.
module mxl_poison #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned Depth = Cfg.NumPoison,
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes))
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // LOOKUP IN S0
    input  logic [LineW-1:0] cam_line_i,
    output logic [      1:0] cam_halves_o,
    // ENTRY FROM A VICTIM READ
    input  logic             ins_valid_i,
    input  logic [LineW-1:0] ins_line_i,
    input  logic             ins_half_i,
    output logic             ins_full_o,    // the half could not be recorded
    // CLEAR AT THE DECISION
    input  logic             clr_valid_i,
    input  logic [LineW-1:0] clr_line_i,
    input  logic [      1:0] clr_halves_i,
    // CLEAR OF A RANGE
    input  logic             clr_range_i,
    input  logic [LineW-1:0] clr_first_i,
    input  logic [LineW-1:0] clr_last_i
);

  logic [Depth-1:0]            valid_q;
  logic [Depth-1:0][LineW-1:0] line_q;
  logic [Depth-1:0][      1:0] halves_q;

  // LOOKUP
  // A half arrives from a register of the data side a cycle after its check,
  // so the search also matches the half being inserted.
  always_comb begin
    cam_halves_o = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (valid_q[entry] && line_q[entry] == cam_line_i) begin
        cam_halves_o = cam_halves_o | halves_q[entry];
      end
    end
    if (ins_valid_i && ins_line_i == cam_line_i) begin
      cam_halves_o[ins_half_i] = 1'b1;
    end
  end

  // INSERT
  // A second bad half of a recorded line joins its entry.
  logic [Depth-1:0] ins_match;
  logic             ins_found;
  logic [Depth-1:0] ins_free;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      ins_match[entry] = valid_q[entry] && line_q[entry] == ins_line_i;
    end
    ins_found = |ins_match;
    ins_free  = '0;
    for (int entry = Depth - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        ins_free        = '0;
        ins_free[entry] = 1'b1;
      end
    end
  end

  assign ins_full_o = ins_valid_i && !ins_found && ins_free == '0;

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      halves_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        logic [      1:0] halves;
        logic             ins_here;
        logic [LineW-1:0] entry_line;
        ins_here = ins_valid_i && (ins_match[entry] || (!ins_found && ins_free[entry]));
        entry_line = (ins_here && !ins_found) ? ins_line_i : line_q[entry];
        halves = halves_q[entry];
        if (ins_here) begin
          halves[ins_half_i] = 1'b1;
        end
        // A clear decided in the cycle of an insert is younger than the check
        // that found the half, so it applies after the insert.
        if (clr_valid_i && (valid_q[entry] || ins_here) && entry_line == clr_line_i) begin
          halves = halves & ~clr_halves_i;
        end
        if (clr_range_i && entry_line >= clr_first_i && entry_line <= clr_last_i) begin
          halves = '0;
        end
        halves_q[entry] <= halves;
        valid_q[entry]  <= halves != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (ins_valid_i && !ins_found && ins_free[entry]) begin
        line_q[entry] <= ins_line_i;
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

  a_one_entry_per_line :
  assert property ($onehot0(ins_match));
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    a_valid_has_half :
    assert property (valid_q[entry] |-> halves_q[entry] != '0);
  end
`endif

endmodule
