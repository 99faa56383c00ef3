// Booked data-store ops in booking order, with the set and way searches that guard them.
module mxl_data_queue #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type op_t = mxl_slice_pkg::op_t,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned QueueDepth = mxl_slice_pkg::OpQueueDepth,
    localparam int unsigned RoomW = $clog2(QueueDepth + 1),
    localparam int unsigned OpIdW = mxl_slice_pkg::OpIdW,
    localparam int unsigned GroupNum = mxl_slice_pkg::QueryGroups
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // BOOKING
    input  logic                op_valid_i,
    input  op_t                 op_i,
    output logic [   RoomW-1:0] op_room_o,
    // HEAD AND THE OP BEHIND IT
    output logic                head_valid_o,
    output logic                head_bypass_o,       // head is the booking of this cycle
    output op_t                 head_op_o,
    output logic [   OpIdW-1:0] head_id_o,
    input  logic                head_take_i,
    input  logic                second_take_i,       // finished, leaves with the head
    output logic                pop_o,
    output logic                second_valid_o,
    output op_t                 second_op_o,
    output logic [   OpIdW-1:0] second_id_o,
    // SEARCHES
    output logic [GroupNum-1:0] query_hit_o,         // registered, by query group
    output logic [GroupNum-1:0] query_all_o,
    input  logic [    SetW-1:0] fill_set_i,
    input  logic [    WayW-1:0] fill_way_i,
    output logic                fill_conflict_o,
    output logic                fill_any_conflict_o  // on any set and way
);

  import mxl_slice_pkg::*;

  localparam int unsigned PtrW = $clog2(QueueDepth);

  typedef struct packed {
    op_t              op;
    logic [OpIdW-1:0] id;
  } entry_t;

  // STATE
  entry_t                  queue_q       [QueueDepth];
  logic   [QueueDepth-1:0] queue_valid_q;
  logic   [      PtrW-1:0] rd_ptr_q;
  logic   [      PtrW-1:0] wr_ptr_q;
  logic   [     RoomW-1:0] count_q;
  logic   [     OpIdW-1:0] next_id_q;

  logic                    queue_empty;
  logic                    push;
  logic   [      PtrW-1:0] second_ptr;

  // HEAD
  // A booking that finds the queue empty is offered as the head in its own
  // cycle, and is written only if it does not finish there.
  assign queue_empty    = (count_q == '0);
  assign head_bypass_o  = queue_empty && op_valid_i;
  assign head_valid_o   = !queue_empty || op_valid_i;
  assign head_op_o      = queue_empty ? op_i : queue_q[rd_ptr_q].op;
  assign head_id_o      = queue_empty ? next_id_q : queue_q[rd_ptr_q].id;
  assign op_room_o      = RoomW'(QueueDepth) - count_q;

  assign second_valid_o = count_q > RoomW'(1'b1);
  assign second_ptr     = (rd_ptr_q == PtrW'(QueueDepth - 1)) ? '0 : rd_ptr_q + 1'b1;
  assign second_op_o    = queue_q[second_ptr].op;
  assign second_id_o    = queue_q[second_ptr].id;

  // UPDATE
  // A finished second op leaves together with the head.
  logic            pop_second;
  logic [PtrW-1:0] last_ptr;

  assign pop_o      = !queue_empty && head_take_i;
  assign pop_second = pop_o && second_take_i;
  assign push       = op_valid_i && !(queue_empty && head_take_i);
  assign last_ptr   = pop_second ? second_ptr : rd_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      rd_ptr_q      <= '0;
      wr_ptr_q      <= '0;
      count_q       <= '0;
      next_id_q     <= '0;
    end else begin
      if (op_valid_i) begin
        next_id_q <= next_id_q + 1'b1;
      end
      if (pop_o) begin
        queue_valid_q[rd_ptr_q] <= 1'b0;
        queue_valid_q[last_ptr] <= 1'b0;
        rd_ptr_q                <= (last_ptr == PtrW'(QueueDepth - 1)) ? '0 : last_ptr + 1'b1;
      end
      if (push) begin
        queue_valid_q[wr_ptr_q] <= 1'b1;
        wr_ptr_q                <= (wr_ptr_q == PtrW'(QueueDepth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      count_q <= count_q + RoomW'(push) - RoomW'(pop_o) - RoomW'(pop_second);
    end
  end

  // Every booking is written, even one that finishes as the head in its own
  // cycle, because the head issue decision is too late for the enable of
  // every entry. The slot is free then, and the pointer does not move.
  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      queue_q[wr_ptr_q] <= entry_t'{op: op_i, id: next_id_q};
    end
  end

  // QUERY
  // Every younger request waits while a partial write to a clean line of the
  // set has not been checked, because that write has already marked the line
  // dirty and its check may still invalidate the line.
  function automatic logic clean_rmw(op_e kind, logic dirty, logic [1:0] halves, logic [1:0] full);
    return kind == OpWrite && !dirty && (halves & ~full) != '0;
  endfunction

  function automatic logic holds_writes(op_e kind);
    return kind == OpRead || kind == OpScrub;
  endfunction

  logic [GroupNum-1:0] queued_hit;
  logic [GroupNum-1:0] queued_all;
  logic [GroupNum-1:0] query_hit_q;
  logic [GroupNum-1:0] query_all_q;

  always_comb begin
    queued_hit = '0;
    queued_all = '0;
    for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
      if (queue_valid_q[slot] && holds_writes(queue_q[slot].op.kind)) begin
        queued_hit[query_group(queue_q[slot].op.set)] = 1'b1;
      end
      if (queue_valid_q[slot] && clean_rmw(
              queue_q[slot].op.kind,
              queue_q[slot].op.dirty,
              queue_q[slot].op.halves,
              queue_q[slot].op.full
          )) begin
        queued_all[query_group(queue_q[slot].op.set)] = 1'b1;
      end
    end
  end

  // The answer of the next cycle is registered, with the booking of this
  // cycle added. An op that leaves now is still counted for a cycle, which
  // only makes a request wait. It then is in D0, where the scheduler counts
  // it again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_hit_q <= '0;
      query_all_q <= '0;
    end else begin
      query_hit_q <= queued_hit;
      query_all_q <= queued_all;
      if (op_valid_i && holds_writes(op_i.kind)) begin
        query_hit_q[query_group(op_i.set)] <= 1'b1;
      end
      if (op_valid_i && clean_rmw(op_i.kind, op_i.dirty, op_i.halves, op_i.full)) begin
        query_all_q[query_group(op_i.set)] <= 1'b1;
      end
    end
  end

  assign query_hit_o = query_hit_q;
  assign query_all_o = query_all_q;

  // FILL ORDER
  function automatic logic fill_waits(op_e kind, logic victim);
    return victim || kind == OpRead || kind == OpWrite || kind == OpScrub;
  endfunction

  always_comb begin
    fill_conflict_o     = 1'b0;
    fill_any_conflict_o = 1'b0;
    for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
      if (queue_valid_q[slot] && fill_waits(queue_q[slot].op.kind, queue_q[slot].op.victim)) begin
        fill_any_conflict_o = 1'b1;
        if (queue_q[slot].op.set == fill_set_i && queue_q[slot].op.way == fill_way_i) begin
          fill_conflict_o = 1'b1;
        end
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

  a_second_there :
  assert property (pop_second |-> second_valid_o);
  a_queue_room :
  assert property (op_valid_i |-> count_q < RoomW'(QueueDepth) || pop_o);
  a_count_matches :
  assert property (count_q == RoomW'(unsigned'($countones(queue_valid_q))));
  a_query_covers_queue :
  assert property ((queued_hit & ~query_hit_q) == '0 && (queued_all & ~query_all_q) == '0);
`endif

endmodule
