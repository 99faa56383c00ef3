// Scrubber walk: one visit of the tag pipeline per interval, set by set and way by way.
module mxl_scrub #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Only the scrub fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t            cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // VISIT OFFERED TO S0
    output logic                  visit_valid_o,
    output logic       [SetW-1:0] visit_set_o,
    output logic       [WayW-1:0] visit_way_o,    // first way to look at
    input  logic                  take_i,
    // RESULT OF THE VISIT IN S3
    input  logic                  done_i,
    input  logic                  found_i,        // a way was booked for a scrub
    input  logic       [WayW-1:0] found_way_i
);

  localparam logic [WayW-1:0] LastWay = WayW'(Cfg.NumWays - 1);

  logic [SetW-1:0] set_q;
  logic [WayW-1:0] way_q;
  logic [    19:0] timer_q;
  logic            due_q;
  logic            flight_q;
  logic [    19:0] interval;

  // An interval of 0 acts as 1.
  assign interval = (cfg_i.scrub_interval == '0) ? 20'd1 : cfg_i.scrub_interval;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q    <= '0;
      way_q    <= '0;
      timer_q  <= '0;
      due_q    <= 1'b0;
      flight_q <= 1'b0;
    end else begin
      // INTERVAL
      if (!cfg_i.scrub_enable) begin
        timer_q <= '0;
        due_q   <= 1'b0;
      end else if (take_i) begin
        timer_q <= '0;
        due_q   <= 1'b0;
      end else if (!due_q) begin
        if (timer_q + 1'b1 >= interval) begin
          timer_q <= '0;
          due_q   <= 1'b1;
        end else begin
          timer_q <= timer_q + 1'b1;
        end
      end

      // POSITION
      if (take_i) begin
        flight_q <= 1'b1;
      end
      if (done_i) begin
        flight_q <= 1'b0;
        if (found_i && found_way_i != LastWay) begin
          way_q <= found_way_i + 1'b1;
        end else begin
          way_q <= '0;
          set_q <= set_q + 1'b1;
        end
      end
    end
  end

  assign visit_valid_o = due_q && !flight_q;
  assign visit_set_o   = set_q;
  assign visit_way_o   = way_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_take_offered :
  assert property (take_i |-> visit_valid_o);
  a_done_in_flight :
  assert property (done_i |-> flight_q);
  a_found_from_start :
  assert property (done_i && found_i |-> found_way_i >= way_q);
`endif

endmodule
