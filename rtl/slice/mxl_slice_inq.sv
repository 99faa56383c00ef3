// Input queue of the slice, in which a request held by the same-set interlock lets others pass.
module mxl_slice_inq #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter int unsigned Depth = 8,
    parameter int unsigned PassLimit = 4,  // younger requests that may pass one entry
    localparam int unsigned VerdictW = mxl_slice_pkg::VerdictW,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned IdxW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned PassW = $clog2(PassLimit + 1),
    localparam int unsigned CountW = $clog2(Depth + 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,  // registered state only
    // SETS THAT HOLD THE INTERLOCK IN THE NEXT CYCLE
    input logic [3:0] busy_valid_i,  // S1, S2, S3, maintenance pass in S4
    input logic [3:0][SetW-1:0] busy_set_i,
    input logic head_hold_i,  // a range line or ECC retry holds the head
    // FROM THE CROSSBAR
    input logic in_valid_i,
    input line_req_t in_i,
    input logic [VerdictW-1:0] in_verdict_i,
    output logic in_ready_o,
    // TO S0
    output logic out_valid_o,
    output line_req_t out_o,
    output logic [VerdictW-1:0] out_verdict_o,
    input logic out_take_i
);

  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);

  if (Depth < 2) begin : g_depth_check
    $error("mxl_slice_inq: the ready needs two entries to take a request every cycle");
  end
  if (PassLimit < 1) begin : g_pass_check
    $error("mxl_slice_inq: PassLimit must be at least one");
  end

  typedef logic [SetW-1:0] set_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(line_req_t req);
    return req.line[NumSliceBits+:SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic busy_next(set_t set);
    logic busy;
    busy = 1'b0;
    for (int unsigned stage = 0; stage < 4; stage++) begin
      busy |= busy_valid_i[stage] && busy_set_i[stage] == set;
    end
    return busy;
  endfunction

  // STATE
  logic [Depth-1:0] valid_q;
  line_req_t req_q[Depth];
  logic [Depth-1:0][VerdictW-1:0] verdict_q;
  logic [Depth-1:0][Depth-1:0] order_q;  // older entry of the same set or port
  logic [Depth-1:0][Depth-1:0] age_q;  // older entry
  logic [Depth-1:0][PassW-1:0] passed_q;  // younger requests taken ahead of the entry
  logic [Depth-1:0] waiting_q;  // gave way to a range line or ECC retry
  logic head_valid_q;
  logic [IdxW-1:0] head_idx_q;
  line_req_t head_q;
  logic [VerdictW-1:0] head_verdict_q;

  // ARRIVAL REGISTER
  // Every request is registered before anything decides on it, so the
  // crossbar's port choice ends here. A registered request cannot be refused,
  // so the ready keeps an entry free for it.
  logic arrive_valid_q;
  line_req_t arrive_q;
  logic [VerdictW-1:0] arrive_verdict_q;
  logic in_fire;

  logic [CountW-1:0] held_count;  // entries and arrival register in use

  assign held_count = CountW'(unsigned'($countones(valid_q))) + CountW'(arrive_valid_q);
  assign in_ready_o = open_i && held_count < CountW'(Depth);
  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_valid_q <= 1'b0;
    end else begin
      arrive_valid_q <= in_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      arrive_q         <= in_i;
      arrive_verdict_q <= in_verdict_i;
    end
  end

  // BYPASS
  logic            empty;
  logic            bypass;
  logic            write;
  logic [IdxW-1:0] free_idx;

  assign empty         = valid_q == '0;
  assign bypass        = arrive_valid_q && empty;

  assign out_valid_o   = head_valid_q || bypass;
  assign out_o         = head_valid_q ? head_q : arrive_q;
  assign out_verdict_o = head_valid_q ? head_verdict_q : arrive_verdict_q;

  // A request that S0 takes in its own cycle is not written.
  assign write         = arrive_valid_q && !(bypass && out_take_i);

  always_comb begin
    free_idx = '0;
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (!valid_q[slot]) begin
        free_idx = IdxW'(unsigned'(slot));
      end
    end
  end

  // AGING
  // An entry that younger requests have passed PassLimit times holds back
  // every younger entry until it leaves. The passes of a leaving head are
  // counted before the next head is chosen, so the choice in that cycle
  // already respects them. An entry that gave way to a waiting range line or
  // an ECC retry neither counts passes nor holds others back, because that
  // hold lasts as long as a memory access and hits of other lines must go on
  // meanwhile. It counts again once it has been the head and left the hold.
  logic [Depth-1:0] is_head;
  logic [Depth-1:0] ahead_of_head;  // entries the head passes when it leaves
  logic [Depth-1:0] aged;
  logic [Depth-1:0] aged_take;

  always_comb begin
    is_head       = '0;
    ahead_of_head = '0;
    if (head_valid_q) begin
      is_head[head_idx_q] = 1'b1;
      ahead_of_head       = age_q[head_idx_q] & valid_q;
    end
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      aged[slot] = valid_q[slot] && !waiting_q[slot] && passed_q[slot] == PassW'(PassLimit);
      aged_take[slot] = aged[slot] ||
          (ahead_of_head[slot] && passed_q[slot] == PassW'(PassLimit - 1));
    end
  end

  // NEXT HEAD
  // Requests of one port keep their order, because a port's write data is
  // consumed in order, and so do requests of one set, which keeps the order of
  // every line. The head is chosen a cycle ahead, with the interlock of the
  // next cycle predicted from the sets in S1 to S3 and a pass in S4. S0 still
  // checks every hold itself, so a wrong prediction only costs a cycle.
  // keep: the head stays waiting and a younger entry may stand in for it.
  // take: the head leaves, and its set is held in the next cycle.
  logic [Depth-1:0] retire;
  logic [Depth-1:0] cand_keep;
  logic [Depth-1:0] cand_take;
  logic [Depth-1:0] pick_keep;
  logic [Depth-1:0] pick_take;
  logic             head_busy;

  always_comb begin
    retire    = out_take_i ? is_head : '0;
    head_busy = busy_next(set_of(head_q));
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      logic ready;
      ready = valid_q[slot] && !is_head[slot] && !busy_next(set_of(req_q[slot]));
      cand_keep[slot] = ready && !(|(order_q[slot] & valid_q)) && !(|(age_q[slot] & aged));
      cand_take[slot] = ready && !(|(order_q[slot] & valid_q & ~is_head)) &&
          !(|(age_q[slot] & aged_take & ~is_head)) &&
          !(head_valid_q && set_of(req_q[slot]) == set_of(head_q));
    end
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      pick_keep[slot] = cand_keep[slot] && !(|(age_q[slot] & cand_keep));
      pick_take[slot] = cand_take[slot] && !(|(age_q[slot] & cand_take));
    end
  end

  function automatic logic [IdxW-1:0] idx_of(logic [Depth-1:0] onehot);
    logic [IdxW-1:0] idx;
    idx = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      idx |= onehot[slot] ? IdxW'(slot) : '0;
    end
    return idx;
  endfunction

  logic            load;
  logic            load_in;
  logic [IdxW-1:0] load_idx;
  logic            head_valid_d;

  always_comb begin
    load         = 1'b0;
    load_in      = 1'b0;
    load_idx     = idx_of(pick_keep);
    head_valid_d = head_valid_q;
    if (head_valid_q && out_take_i) begin
      head_valid_d = 1'b0;
      if (|cand_take) begin
        load         = 1'b1;
        load_idx     = idx_of(pick_take);
        head_valid_d = 1'b1;
      end else if (write && valid_q == is_head) begin
        load_in      = 1'b1;
        head_valid_d = 1'b1;
      end
    end else if (head_valid_q) begin
      if ((head_busy || head_hold_i) && |cand_keep) begin
        load = 1'b1;
      end
    end else if (empty) begin
      if (write) begin
        load_in      = 1'b1;
        head_valid_d = 1'b1;
      end
    end else if (|cand_keep) begin
      load         = 1'b1;
      head_valid_d = 1'b1;
    end
  end

  // UPDATE
  logic [Depth-1:0] stay;  // valid after this cycle's retire
  logic [Depth-1:0] in_order;
  logic             passing;
  logic             give_way_held;  // the head gives way to a range line or retry

  assign stay          = valid_q & ~retire;
  assign passing       = head_valid_q && out_take_i;
  assign give_way_held = head_valid_q && !out_take_i && head_hold_i && |cand_keep;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      in_order[slot] = stay[slot] &&
          (set_of(req_q[slot]) == set_of(arrive_q) || req_q[slot].port == arrive_q.port);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      order_q      <= '0;
      age_q        <= '0;
      passed_q     <= '0;
      waiting_q    <= '0;
      head_valid_q <= 1'b0;
      head_idx_q   <= '0;
    end else begin
      valid_q      <= stay;
      head_valid_q <= head_valid_d;
      if (load) begin
        head_idx_q <= load_idx;
      end else if (load_in) begin
        head_idx_q <= free_idx;
      end
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (passing && ahead_of_head[slot] && !aged[slot] && !waiting_q[slot]) begin
          passed_q[slot] <= passed_q[slot] + 1'b1;
        end
      end
      if (load) begin
        waiting_q[load_idx] <= 1'b0;
      end
      if (give_way_held) begin
        waiting_q[head_idx_q] <= 1'b1;
      end
      if (write) begin
        valid_q[free_idx]  <= 1'b1;
        order_q[free_idx]  <= in_order;
        age_q[free_idx]    <= stay;
        passed_q[free_idx] <= '0;
        waiting_q[free_idx] <= 1'b0;
        for (int unsigned other = 0; other < Depth; other++) begin
          order_q[other][free_idx] <= 1'b0;
          age_q[other][free_idx]   <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      req_q[free_idx]     <= arrive_q;
      verdict_q[free_idx] <= arrive_verdict_q;
    end
    if (load) begin
      head_q         <= req_q[load_idx];
      head_verdict_q <= verdict_q[load_idx];
    end else if (load_in) begin
      head_q         <= arrive_q;
      head_verdict_q <= arrive_verdict_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_take_offered :
  assert property (out_take_i |-> out_valid_o);
  a_in_held :
  assert property (in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i));
  a_write_room :
  assert property (write |-> !(&valid_q));
  a_head_entry :
  assert property (head_valid_q |-> valid_q[head_idx_q] && req_q[head_idx_q] == head_q &&
                   verdict_q[head_idx_q] == head_verdict_q);
  a_head_in_order :
  assert property (head_valid_q |-> !(|(order_q[head_idx_q] & valid_q)));
  a_bypass_empty :
  assert property (bypass |-> !head_valid_q);
  a_head_not_behind_aged :
  assert property (head_valid_q |-> !(|(ahead_of_head & aged)));

  // Some entry is offered within a bound while entries wait.
  localparam int unsigned HeadBound = 64;
  int unsigned headless_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      headless_cycles <= 0;
    end else if (head_valid_q || empty) begin
      headless_cycles <= 0;
    end else begin
      headless_cycles <= headless_cycles + 1;
    end
  end

  a_head_progress :
  assert property (headless_cycles < HeadBound);
`endif

endmodule
