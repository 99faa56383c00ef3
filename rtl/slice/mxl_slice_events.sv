// Slice event stream: pipeline events with the data side's checked hits slotted in.
module mxl_slice_events #(
    parameter type event_t = mxl_pkg::event_t,
    parameter int unsigned Depth = 16
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  event_t         pipe_event_i,
    input  logic           hit_i,
    input  mxl_pkg::part_t hit_part_i,
    input  logic           hit_pf_i,      // the hit is the first demand use of a prefetched line
    output event_t         event_o
);

  import mxl_pkg::*;

  // Hits checked in D2 wait in a queue for a cycle in which S3 gives no hit,
  // miss or prefetch. Every piece makes one event and S3 takes one piece a
  // cycle, so the queue holds at most the checked ops in flight, plus one.
  logic pipe_demand;
  logic hit_have;
  logic hit_room;
  logic hit_pop;
  typedef struct packed {
    logic  pf;
    part_t part;
  } hit_t;

  hit_t hit_head;
  // Queue occupancy is not needed beyond its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(Depth+1)-1:0] hit_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pipe_demand = pipe_event_i.hit || pipe_event_i.miss || pipe_event_i.prefetch;
  assign hit_pop     = hit_have && !pipe_demand;

  mxl_fifo #(
      .T    (hit_t),
      .Depth(Depth)
  ) u_hit_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hit_i),
      .in_ready_o (hit_room),
      .in_data_i  (hit_t'{pf: hit_pf_i, part: hit_part_i}),
      .out_valid_o(hit_have),
      .out_ready_i(hit_pop),
      .out_data_o (hit_head),
      .count_o    (hit_count)
  );

  // The merged event leaves from a register, so the pipeline's events reach
  // the counters one cycle after S3.
  event_t event_d;
  event_t event_q;

  always_comb begin
    event_d = pipe_event_i;
    if (hit_pop) begin
      event_d.hit = 1'b1;
      event_d.part = hit_head.part;
      event_d.pf_hit = hit_head.pf;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_hit_queue_room :
  assert property (hit_i |-> hit_room);
`endif

endmodule
