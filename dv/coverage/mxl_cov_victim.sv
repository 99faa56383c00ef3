// Cover point of a victim read booked behind an older write to the same way.
module mxl_cov_victim #(
    parameter  type         op_t   = logic,
    parameter  int unsigned Depth  = 1,
    localparam int unsigned IdW    = mxl_slice_pkg::OpIdW,
    localparam int unsigned EntryW = $bits(op_t) + IdW
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              book_i,
    input op_t               booking_i,
    input logic [ Depth-1:0] valid_i,
    input logic [EntryW-1:0] queue_i  [Depth]  // op above the booking ID
);

  // The queue is searched here only because no hardware is built from it
  logic older_write;
  op_t  queued;

  always_comb begin
    older_write = 1'b0;
    queued      = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      queued = op_t'(queue_i[slot][EntryW-1:IdW]);
      if (valid_i[slot] && queued.kind == mxl_slice_pkg::OpWrite && queued.set == booking_i.set &&
          queued.way == booking_i.way) begin
        older_write = 1'b1;
      end
    end
  end

  cp_victim_after_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) book_i && booking_i.victim && older_write);

endmodule
