// Slice error records merged into one stream, counting those that find no room.
module mxl_slice_err_log #(
    parameter type err_t = mxl_pkg::err_t,
    parameter int unsigned NumSources = 4,
    parameter int unsigned Depth = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [NumSources-1:0] push_i,
    input  err_t [NumSources-1:0] err_i,
    output logic                  err_valid_o,
    output err_t                  err_o
);

  import mxl_pkg::*;

  localparam int unsigned NumKinds = 32'(ErrWriteBackResp) + 1;
  localparam int unsigned OwedW = 16;  // as wide as the log's saturating counts

  // Each source has a short queue, and the lowest-numbered source with a
  // record goes first. A record that finds its queue full is counted by kind
  // and sent once every queue is empty, carrying the fields of the latest
  // record of its kind, so the log counts every error.
  logic [     NumSources-1:0]                 have;
  logic [     NumSources-1:0]                 pop;
  err_t                                       head         [NumSources];
  logic [     NumSources-1:0]                 room;
  logic [     NumSources-1:0]                 source_spill;
  logic [       NumKinds-1:0][NumSources-1:0] spill_source;
  logic [       NumKinds-1:0]                 spill;
  logic [       NumKinds-1:0]                 owed_send;
  logic [       NumKinds-1:0][     OwedW-1:0] owed_q;
  err_t [       NumKinds-1:0]                 owed_err_q;
  err_t                                       spill_err    [  NumKinds];
  // Queue occupancy is not needed beyond its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(Depth+1)-1:0]                 count        [NumSources];
  /* verilator lint_on UNUSEDSIGNAL */

  // SOURCE QUEUES
  for (genvar source = 0; source < NumSources; source++) begin : g_source
    mxl_fifo #(
        .T    (err_t),
        .Depth(Depth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push_i[source]),
        .in_ready_o (room[source]),
        .in_data_i  (err_i[source]),
        .out_valid_o(have[source]),
        .out_ready_i(pop[source]),
        .out_data_o (head[source]),
        .count_o    (count[source])
    );
  end

  assign source_spill = push_i & ~room;

  // SPILLS BY KIND
  // Sources log disjoint kinds, so at most one record of a kind spills per cycle.
  always_comb begin
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      spill_err[kind] = '0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        spill_source[kind][source] = source_spill[source] && 32'(err_i[source].kind) == kind;
        if (spill_source[kind][source]) begin
          spill_err[kind] = err_i[source];
        end
      end
      spill[kind] = |spill_source[kind];
    end
  end

  // OUTPUT
  // Queued records first, then one owed record of the lowest kind.
  always_comb begin
    pop         = '0;
    owed_send   = '0;
    err_valid_o = 1'b0;
    err_o       = '0;
    for (int kind = NumKinds - 1; kind >= 0; kind--) begin
      if (owed_q[kind] != '0) begin
        owed_send       = '0;
        owed_send[kind] = 1'b1;
        err_valid_o     = 1'b1;
        err_o           = owed_err_q[kind];
      end
    end
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (have[source]) begin
        pop         = '0;
        pop[source] = 1'b1;
        owed_send   = '0;
        err_valid_o = 1'b1;
        err_o       = head[source];
      end
    end
  end

  // OWED COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        if (spill[kind] && owed_q[kind] != '1) begin
          owed_q[kind] <= owed_q[kind] + 1'b1;
        end else if (owed_send[kind]) begin
          owed_q[kind] <= owed_q[kind] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      if (spill[kind]) begin
        owed_err_q[kind] <= spill_err[kind];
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

  // An owed record is sent only while every queue is empty, so a kind never
  // spills and sends in one cycle.
  for (genvar kind = 0; kind < NumKinds; kind++) begin : g_owed
    a_spill_one_source :
    assert property ($onehot0(spill_source[kind]));
    a_spill_counted :
    assert property (spill[kind] |=> owed_q[kind] != '0);
    a_spill_not_sent :
    assert property (!(spill[kind] && owed_send[kind]));
  end
`endif

endmodule
