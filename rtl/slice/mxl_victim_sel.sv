// Victim choice among the ways a request may fill: invalid first, then not recently used.
module mxl_victim_sel #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned WayW = $clog2(Cfg.NumWays)
) (
    input  logic [Cfg.NumWays-1:0] allowed_i,
    input  logic [Cfg.NumWays-1:0] valid_i,
    input  logic [Cfg.NumWays-1:0] ref_i,
    output logic                   found_o,
    output logic [       WayW-1:0] way_o,
    output logic [Cfg.NumWays-1:0] pick_o,       // way_o, one-hot
    output logic                   clear_refs_o
);

  logic [Cfg.NumWays-1:0] invalid;
  logic [Cfg.NumWays-1:0] unreferenced;
  logic                   any_invalid;
  logic                   any_unreferenced;

  assign invalid          = allowed_i & ~valid_i;
  assign unreferenced     = allowed_i & ~ref_i;
  assign any_invalid      = |invalid;
  assign any_unreferenced = |unreferenced;

  assign found_o          = |allowed_i;
  assign clear_refs_o     = found_o && !any_invalid && !any_unreferenced;

  // LOWEST INDEX OF THE CHOSEN CLASS
  // The way is given one-hot as well, so that S3 can read the victim's entry
  // through an AND-OR rather than a mux on the encoded index.
  always_comb begin
    logic [Cfg.NumWays-1:0] pool;
    logic                   below;
    if (any_invalid) begin
      pool = invalid;
    end else if (any_unreferenced) begin
      pool = unreferenced;
    end else begin
      pool = allowed_i;
    end
    below = 1'b0;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      pick_o[way] = pool[way] && !below;
      below       = below || pool[way];
    end
    way_o = '0;
    for (int unsigned way = 0; way < Cfg.NumWays; way++) begin
      way_o = way_o | (pick_o[way] ? WayW'(way) : '0);
    end
  end

endmodule
