// Round-robin arbiter in which requesters that have waited too long go first.
module mxl_rr_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned AgeWidth = 4,
    localparam int unsigned IdxWidth = (N > 1) ? unsigned'($clog2(N)) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic [AgeWidth-1:0] age_limit_i,
    input  logic                ack_i,
    output logic [       N-1:0] grant_o,
    output logic [IdxWidth-1:0] grant_idx_o,
    output logic                grant_valid_o
);

  localparam logic [AgeWidth-1:0] WaitMax = '1;

  typedef logic [N-1:0] vec_t;

  logic [AgeWidth-1:0] wait_q                                           [N];
  logic [AgeWidth-1:0] wait_d                                           [N];
  vec_t                aged_q;
  vec_t                aged_d;
  vec_t                above_q;  // requesters after the last one served
  vec_t                above_d;
  vec_t                aged_req;
  vec_t                candidates;
  vec_t                candidates_above;
  vec_t                pick_above;
  vec_t                pick_any;
  vec_t                served;

  // CANDIDATES
  // Aged requesters shut out the others, and the pointer rotates over
  // whichever set is left.
  assign aged_req         = req_i & aged_q;
  assign candidates       = (aged_req != '0) ? aged_req : req_i;
  assign candidates_above = candidates & above_q;

  // PICK
  assign pick_above       = candidates_above & (~candidates_above + 1'b1);
  assign pick_any         = candidates & (~candidates + 1'b1);
  assign grant_o          = (candidates_above != '0) ? pick_above : pick_any;
  assign grant_valid_o    = (req_i != '0);

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_idx_o |= IdxWidth'(i);
      end
    end
  end

  // POINTER AND AGE UPDATE
  assign served  = ack_i ? grant_o : '0;
  assign above_d = ~(served | (served - 1'b1));

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      if (!req_i[i] || served[i]) begin
        wait_d[i] = '0;
      end else if (wait_q[i] != WaitMax) begin
        wait_d[i] = wait_q[i] + 1'b1;
      end else begin
        wait_d[i] = wait_q[i];
      end
      aged_d[i] = (wait_d[i] >= age_limit_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
      aged_q  <= '0;
      for (int unsigned i = 0; i < N; i++) begin
        wait_q[i] <= '0;
      end
    end else begin
      if (served != '0) begin
        above_q <= above_d;
      end
      aged_q <= aged_d;
      for (int unsigned i = 0; i < N; i++) begin
        wait_q[i] <= wait_d[i];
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

  a_grant_onehot :
  assert property ($onehot0(grant_o));
  a_grant_requested :
  assert property ((grant_o & ~req_i) == '0);
  a_grant_when_request :
  assert property (grant_valid_o == (grant_o != '0));
  a_grant_index :
  assert property (!grant_valid_o || grant_o[grant_idx_o]);
  a_ack_with_grant :
  assert property (ack_i |-> grant_valid_o);
  a_aged_first :
  assert property (ack_i && aged_req != '0 |-> (grant_o & aged_req) != '0);

  // Aging bound. A requester that keeps its request up after reaching the age
  // limit sees at most N-1 grants taken by others before its own, and every
  // one of those goes to another aged requester.
  for (genvar i = 0; i < N; i++) begin : g_bound
    logic [IdxWidth:0] overtaken_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        overtaken_q <= '0;
      end else if (!aged_req[i] || served[i]) begin
        overtaken_q <= '0;
      end else if (served != '0 && overtaken_q != '1) begin
        overtaken_q <= overtaken_q + 1'b1;
      end
    end

    a_aging_bound :
    assert property (overtaken_q <= (IdxWidth + 1)'(N - 1));
  end
`endif

endmodule
