// Proof harness of the slice input queue at a small configuration.
module mxl_slice_inq_formal #(
    parameter int unsigned Depth = 3,
    parameter int unsigned NumSets = 4,
    parameter int unsigned PassLimit = 4,
    parameter bit Fair = 1'b0,  // bound the holds and the S0 wait
    parameter int unsigned TakeWait = 1,  // S0 takes a free head within this many cycles
    parameter int unsigned BusyRun = 2,  // longest run of cycles in which one set is held
    parameter int unsigned TakeBound = 8,  // some request taken within this many cycles
    parameter int unsigned LeaveBound = 0,  // taken fewer cycles than this after the handshake, 0 for none
    localparam int unsigned VerdictW = mxl_slice_pkg::VerdictW,
    localparam int unsigned SetW = $clog2(NumSets),
    localparam int unsigned LineW = SetW + 2,  // one slice bit and one tag bit
    localparam int unsigned IdxW = $clog2(Depth)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          open_i,
    input logic [         3:0]           busy_valid_i,
    input logic [         3:0][SetW-1:0] busy_set_i,
    input logic                          head_hold_i,
    input logic [    SetW-1:0]           hold_set_i,    // fair task only
    input logic                          in_valid_i,
    input logic [         1:0]           in_mark_i,
    input logic [   LineW-1:0]           in_line_i,
    input logic                          in_port_i,
    input logic [VerdictW-1:0]           in_verdict_i,
    input logic                          out_take_i
);

  // SMALL CONFIGURATION
  function automatic mxl_pkg::mxl_cfg_t small_cfg();
    mxl_pkg::mxl_cfg_t cfg;
    cfg           = mxl_pkg::MxlLayoutCfg;
    cfg.NumSlices = 2;
    cfg.NumSets   = NumSets;
    return cfg;
  endfunction

  localparam mxl_pkg::mxl_cfg_t Cfg = small_cfg();
  localparam int unsigned WaitW = $clog2(LeaveBound + 2);
  localparam int unsigned PassW = $clog2(PassLimit + 2);

  // Two requests are followed through the queue by a mark that travels with
  // them. The environment gives each mark to at most one accepted request,
  // and every request accepted after the first is flagged as younger.
  typedef enum logic [1:0] {
    MarkNone   = 2'd0,
    MarkFirst  = 2'd1,
    MarkSecond = 2'd2
  } mark_e;

  typedef struct packed {
    mark_e            mark;
    logic             younger;
    logic [LineW-1:0] line;
    logic             port;
  } line_req_t;

  typedef logic [SetW-1:0] set_t;

  function automatic set_t set_of(line_req_t req);
    return req.line[1+:SetW];
  endfunction

  // DESIGN
  logic                     first_in_q;
  line_req_t                in_req;
  logic                     in_ready;
  logic                     out_valid;
  line_req_t                out_req;
  logic      [VerdictW-1:0] out_verdict;

  // In the fair task a hold names a set, as a waiting range line or an ECC
  // retry does, and holds the head only while the head is of that set.
  logic                     head_hold;

  assign head_hold = head_hold_i && (!Fair || hold_set_i == set_of(out_req));

  assign in_req = '{
          mark: mark_e'(in_mark_i),
          younger: first_in_q,
          line: in_line_i,
          port: in_port_i
      };

  mxl_slice_inq #(
      .Cfg       (Cfg),
      .line_req_t(line_req_t),
      .Depth     (Depth),
      .PassLimit (PassLimit)
  ) u_inq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .open_i       (open_i),
      .busy_valid_i (busy_valid_i),
      .busy_set_i   (busy_set_i),
      .head_hold_i  (head_hold),
      .in_valid_i   (in_valid_i),
      .in_i         (in_req),
      .in_verdict_i (in_verdict_i),
      .in_ready_o   (in_ready),
      .out_valid_o  (out_valid),
      .out_o        (out_req),
      .out_verdict_o(out_verdict),
      .out_take_i   (out_take_i)
  );

  // START IN RESET
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) assume (!rst_ni);
  end

  // HANDSHAKES
  logic in_fire;
  logic out_fire;

  assign in_fire  = in_valid_i && in_ready;
  assign out_fire = out_take_i;

  // The crossbar holds a refused request, and S0 takes only an offered head.
  logic                     stall_q;
  line_req_t                stall_req_q;
  logic      [VerdictW-1:0] stall_verdict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= in_valid_i && !in_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    stall_req_q     <= in_req;
    stall_verdict_q <= in_verdict_i;
  end

  m_in_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !stall_q || (in_valid_i && in_req == stall_req_q &&
                                in_verdict_i == stall_verdict_q));
  m_take_offered :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !out_take_i || out_valid);

  // TRACKED REQUESTS
  logic                     first_out_q;
  line_req_t                first_req_q;
  logic      [VerdictW-1:0] first_verdict_q;
  logic      [   WaitW-1:0] first_wait_q;
  logic                     second_in_q;
  logic                     second_out_q;
  line_req_t                second_req_q;
  logic      [VerdictW-1:0] second_verdict_q;
  logic      [   WaitW-1:0] second_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_in_q    <= 1'b0;
      first_out_q   <= 1'b0;
      first_wait_q  <= '0;
      second_in_q   <= 1'b0;
      second_out_q  <= 1'b0;
      second_wait_q <= '0;
    end else begin
      if (in_fire && in_req.mark == MarkFirst) first_in_q <= 1'b1;
      if (out_fire && out_req.mark == MarkFirst) first_out_q <= 1'b1;
      if (first_in_q && !first_out_q && first_wait_q != WaitW'(LeaveBound)) begin
        first_wait_q <= first_wait_q + 1'b1;
      end
      if (in_fire && in_req.mark == MarkSecond) second_in_q <= 1'b1;
      if (out_fire && out_req.mark == MarkSecond) second_out_q <= 1'b1;
      if (second_in_q && !second_out_q && second_wait_q != WaitW'(LeaveBound)) begin
        second_wait_q <= second_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && in_req.mark == MarkFirst) begin
      first_req_q     <= in_req;
      first_verdict_q <= in_verdict_i;
    end
    if (in_fire && in_req.mark == MarkSecond) begin
      second_req_q     <= in_req;
      second_verdict_q <= in_verdict_i;
    end
  end

  // Marks handed out
  logic related;  // same port or same set as the first

  assign related = in_req.port == first_req_q.port || set_of(in_req) == set_of(first_req_q);

  m_mark_known :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !in_valid_i || in_req.mark != 2'd3);
  m_first_once :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !(in_valid_i && in_req.mark == MarkFirst) || !first_in_q);
  m_second_after :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   !(in_valid_i && in_req.mark == MarkSecond) ||
                   (first_in_q && !second_in_q && related));

  // NOTHING LOST OR DUPLICATED
  logic first_now;
  logic second_now;

  assign first_now  = first_in_q || (in_fire && in_req.mark == MarkFirst);
  assign second_now = second_in_q || (in_fire && in_req.mark == MarkSecond);

  a_first_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(out_fire && out_req.mark == MarkFirst) || first_now && !first_out_q);
  a_first_intact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(out_fire && out_req.mark == MarkFirst) ||
                   {out_req, out_verdict} ==
                   (first_in_q ? {first_req_q, first_verdict_q} : {in_req, in_verdict_i}));
  a_second_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(out_fire && out_req.mark == MarkSecond) || second_now && !second_out_q);
  a_second_intact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(out_fire && out_req.mark == MarkSecond) ||
                   {out_req, out_verdict} ==
                   (second_in_q ? {second_req_q, second_verdict_q} : {in_req, in_verdict_i}));

  // ORDER OF ONE PORT OR ONE SET
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(out_fire && out_req.mark == MarkSecond) || first_out_q);

  // PASSES
  // Younger requests that S0 takes while the first waits, except while it
  // has given way to a range line or an ECC retry, whose hold the queue does
  // not bound
  logic [PassW-1:0] first_passed_q;
  logic [Depth-1:0] first_slot;
  logic             first_held;

  assign first_held = |(first_slot & u_inq.waiting_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_passed_q <= '0;
    end else if (first_in_q && !first_out_q && out_fire && out_req.younger && !first_held &&
                 first_passed_q != PassW'(PassLimit + 1)) begin
      first_passed_q <= first_passed_q + 1'b1;
    end
  end

  a_first_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_passed_q <= PassW'(PassLimit));

  // While the first waits in an entry, its own pass count is the harness's,
  // and every younger entry is younger by the queue's age matrix too.
  logic [Depth-1:0] younger_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      first_slot[slot]   = u_inq.valid_q[slot] && u_inq.req_q[slot].mark == MarkFirst;
      younger_slot[slot] = u_inq.valid_q[slot] && u_inq.req_q[slot].younger;
    end
  end

  for (genvar slot = 0; slot < Depth; slot++) begin : g_slot
    a_first_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !first_slot[slot] || PassW'(u_inq.passed_q[slot]) == first_passed_q);
    a_younger_age :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !younger_slot[slot] || (first_slot & ~u_inq.age_q[slot]) == '0);
  end
  // Takes while the first waits: every one is of an older request, or of a
  // younger one that passes it.
  localparam int unsigned TakesW = $clog2(Depth + PassLimit + 1);

  logic [TakesW-1:0] first_takes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_takes_q <= '0;
    end else if (first_in_q && !first_out_q && out_fire && out_req.mark != MarkFirst && !first_held &&
                 first_takes_q != TakesW'(Depth + PassLimit)) begin
      first_takes_q <= first_takes_q + 1'b1;
    end
  end

  a_first_takes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   first_takes_q < TakesW'(Depth + PassLimit));

  a_first_arrives :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(u_inq.arrive_valid_q && u_inq.arrive_q.mark == MarkFirst) ||
                   first_passed_q == '0);

  // QUEUE ASSERTIONS
  // The queue's own assertions are implications, which read_slang does not
  // take, so the proof reads the queue with SYNTHESIS defined and restates
  // them here on its registers. a_take_offered and a_in_held are assumptions.
  logic head_entry;

  always_comb begin
    head_entry = 1'b0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (u_inq.head_idx_q == IdxW'(slot)) begin
        head_entry = u_inq.valid_q[slot] && u_inq.req_q[slot] == u_inq.head_q &&
            u_inq.verdict_q[slot] == u_inq.head_verdict_q;
      end
    end
  end

  a_head_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_inq.head_valid_q || head_entry);
  a_head_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !u_inq.head_valid_q ||
                   (u_inq.order_q[u_inq.head_idx_q] & u_inq.valid_q) == '0);
  a_bypass_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_inq.bypass || !u_inq.head_valid_q);
  a_write_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_inq.write || !(&u_inq.valid_q));
  a_head_not_behind_aged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (u_inq.ahead_of_head & u_inq.aged) == '0);

  // REACHED
  c_second_leaves :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_fire && out_req.mark == MarkSecond);
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_inq.valid_q == '1);
  c_head_gives_way :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  u_inq.head_valid_q && !out_take_i && u_inq.load);
  c_first_aged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first_passed_q == PassW'(PassLimit));

  // PROGRESS
  if (Fair) begin : g_fair
    localparam int unsigned RunW = $clog2(BusyRun + 1);
    localparam int unsigned TakeW = $clog2(TakeWait + 1);

    logic [NumSets-1:0]           held;
    logic [NumSets-1:0]           held_q;
    logic [NumSets-1:0][RunW-1:0] held_run_q;
    logic                         head_free;
    logic [  TakeW-1:0]           take_wait_q;

    // A set is held when the interlock or a hold names it
    always_comb begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        held[set] = head_hold_i && hold_set_i == SetW'(set);
        for (int unsigned stage = 0; stage < 4; stage++) begin
          if (busy_valid_i[stage] && busy_set_i[stage] == SetW'(set)) held[set] = 1'b1;
        end
      end
    end

    assign head_free = !held_q[set_of(out_req)];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q      <= '0;
        held_run_q  <= '0;
        take_wait_q <= '0;
      end else begin
        held_q <= held;
        for (int unsigned set = 0; set < NumSets; set++) begin
          held_run_q[set] <= held[set] ? held_run_q[set] + 1'b1 : '0;
        end
        if (!out_valid || out_fire) begin
          take_wait_q <= '0;
        end else if (head_free) begin
          take_wait_q <= take_wait_q + 1'b1;
        end
      end
    end

    // The verdict plays no part in the head choice, so it is held at zero to
    // keep the state small. The safe run checks it.
    m_plain_verdict :
    assume property (@(posedge clk_i) disable iff (!rst_ni) in_verdict_i == '0);

    // No set is held for more than BusyRun cycles in a row. It may be held
    // again after a single free cycle, and other sets may be held meanwhile.
    // S0 takes a free head within a few cycles.
    for (genvar set = 0; set < NumSets; set++) begin : g_set
      m_held_run :
      assume property (@(posedge clk_i) disable iff (!rst_ni)
                       !held[set] || held_run_q[set] < RunW'(BusyRun));
    end
    m_take :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
                     !(out_valid && head_free && take_wait_q == TakeW'(TakeWait - 1)) ||
                     out_take_i);

    // Some entry is offered within the queue's own bound while entries wait
    localparam int unsigned HeadBound = 64;
    localparam int unsigned HeadW = $clog2(HeadBound + 1);

    logic [HeadW-1:0] headless_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        headless_q <= '0;
      end else if (u_inq.head_valid_q || u_inq.empty) begin
        headless_q <= '0;
      end else if (headless_q != HeadW'(HeadBound)) begin
        headless_q <= headless_q + 1'b1;
      end
    end

    a_head_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) headless_q < HeadW'(HeadBound));

    // Some request is taken within TakeBound cycles while any waits. With
    // a_first_takes this bounds the wait of every request.
    localparam int unsigned IdleW = $clog2(TakeBound + 1);

    logic [IdleW-1:0] idle_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        idle_q <= '0;
      end else if (out_fire || !(u_inq.arrive_valid_q || !u_inq.empty)) begin
        idle_q <= '0;
      end else if (idle_q != IdleW'(TakeBound)) begin
        idle_q <= idle_q + 1'b1;
      end
    end

    a_take_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) idle_q < IdleW'(TakeBound));

    // The wait follows from the two bounds above, but the proof of it as such
    // does not finish in reasonable time, so it is checked in simulation.
    if (LeaveBound > 0) begin : g_leave
      a_first_leaves :
      assert property (@(posedge clk_i) disable iff (!rst_ni) first_wait_q < WaitW'(LeaveBound));
      a_second_leaves :
      assert property (@(posedge clk_i) disable iff (!rst_ni) second_wait_q < WaitW'(LeaveBound));
    end
  end

endmodule
