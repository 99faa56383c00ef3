// ECC retry queue: the invalidate pass and the retried request after an uncorrectable clean half.
module mxl_ecc_retry #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter int unsigned NumQueries = 3,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // ENTRY FROM THE DATA STORE
    input  logic                                 push_i,
    input  line_req_t                            push_req_i,
    input  logic      [      WayW-1:0]           push_way_i,
    input  logic      [     SlotW-1:0]           push_wslot_i,
    input  logic                                 push_scrub_i,   // invalidate only
    output logic      [           2:0]           room_o,
    // HEAD OFFERED TO S0
    output logic                                 head_valid_o,
    output logic                                 head_retry_o,   // the invalidate pass has gone
    output line_req_t                            head_req_o,
    output logic      [      WayW-1:0]           head_way_o,
    output logic      [     SlotW-1:0]           head_wslot_o,
    input  logic                                 take_i,
    // RETRY PASS IN S3
    input  logic                                 done_i,
    input  logic                                 keep_i,         // it must wait, so it goes again
    // SETS HELD BY PENDING RETRIES
    input  logic      [NumQueries-1:0][SetW-1:0] query_set_i,
    input  logic      [NumQueries-1:0]           query_write_i,
    output logic      [NumQueries-1:0]           query_busy_o
);

  import mxl_pkg::*;

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = 2;
  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);

  line_req_t             req_q                                    [Depth];
  logic      [ WayW-1:0] way_q                                    [Depth];
  logic      [SlotW-1:0] wslot_q                                  [Depth];
  logic      [Depth-1:0] scrub_q;
  logic      [Depth-1:0] valid_q;
  logic      [ PtrW-1:0] rd_q;
  logic      [ PtrW-1:0] wr_q;
  logic                  phase_q;  // head invalidate pass sent
  logic                  flight_q;  // head retry pass in S1 to S3

  assign room_o       = 3'(Depth - unsigned'($countones(valid_q)));
  assign head_valid_o = valid_q[rd_q] && !flight_q;
  assign head_retry_o = phase_q;
  assign head_req_o   = req_q[rd_q];
  assign head_way_o   = way_q[rd_q];
  assign head_wslot_o = wslot_q[rd_q];

  // SET QUERIES
  // Writes to a set wait for its retries. Every request waits for a write
  // retry, because until its invalidate pass the line is dirty with a bad half.
  // The data side registers a retry a cycle after its check, so the entry
  // pushed in this cycle holds its set as well.
  always_comb begin
    for (int unsigned port = 0; port < NumQueries; port++) begin
      query_busy_o[port] = 1'b0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (valid_q[slot] && req_q[slot].line[NumSliceBits+:SetW] == query_set_i[port] &&
            (query_write_i[port] || req_q[slot].op == ReqWrite)) begin
          query_busy_o[port] = 1'b1;
        end
      end
      if (push_i && push_req_i.line[NumSliceBits+:SetW] == query_set_i[port] &&
          (query_write_i[port] || push_req_i.op == ReqWrite)) begin
        query_busy_o[port] = 1'b1;
      end
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      rd_q     <= '0;
      wr_q     <= '0;
      phase_q  <= 1'b0;
      flight_q <= 1'b0;
    end else begin
      if (push_i) begin
        valid_q[wr_q] <= 1'b1;
        wr_q          <= wr_q + 1'b1;
      end

      // An invalidate left by the scrubber has no retry behind it.
      if (take_i && !phase_q && scrub_q[rd_q]) begin
        valid_q[rd_q] <= 1'b0;
        rd_q          <= rd_q + 1'b1;
      end else if (take_i && !phase_q) begin
        phase_q <= 1'b1;
      end else if (take_i) begin
        flight_q <= 1'b1;
      end

      if (done_i) begin
        flight_q <= 1'b0;
        if (!keep_i) begin
          phase_q       <= 1'b0;
          valid_q[rd_q] <= 1'b0;
          rd_q          <= rd_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      req_q[wr_q]   <= push_req_i;
      way_q[wr_q]   <= push_way_i;
      wslot_q[wr_q] <= push_wslot_i;
      scrub_q[wr_q] <= push_scrub_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_room :
  assert property (push_i |-> !valid_q[wr_q]);
  a_take_offered :
  assert property (take_i |-> head_valid_o);
  a_done_in_flight :
  assert property (done_i |-> flight_q && phase_q);
`endif

endmodule
