// MSHR file invariants in the immediate form that Yosys proves.
module mxl_mshr_file_props #(
    parameter int unsigned NumMshrs = 4,
    parameter int unsigned LineW = 34,
    parameter int unsigned WayW = 4,
    parameter int unsigned SetW = 1,
    parameter int unsigned NumSliceBits = 1,
    parameter int unsigned CountW = 4,
    localparam int unsigned IdxW = $clog2(NumMshrs)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumMshrs-1:0] valid_q,
    input logic [   LineW-1:0] line_q      [NumMshrs],
    input logic [NumMshrs-1:0] has_way_q,
    input logic [    WayW-1:0] way_q       [NumMshrs],
    input logic [NumMshrs-1:0] free_o,
    input logic [NumMshrs-1:0] pin_i,
    input logic [NumMshrs-1:0] wpending,
    input logic                alloc_i,
    input logic [    IdxW-1:0] alloc_idx_i,
    input logic                wmerge_i,
    input logic [    IdxW-1:0] wmerge_idx_i,
    input logic                ack_pop,
    input logic [    IdxW-1:0] cur_idx
);

  // ACKNOWLEDGEMENTS OWED
  logic [CountW-1:0] owed_q[NumMshrs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        owed_q[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        logic merge_in;
        logic ack_out;
        merge_in = wmerge_i && 32'(wmerge_idx_i) == idx;
        ack_out  = ack_pop && 32'(cur_idx) == idx;
        if (alloc_i && 32'(alloc_idx_i) == idx) begin
          owed_q[idx] <= CountW'(merge_in);
        end else begin
          owed_q[idx] <= owed_q[idx] + CountW'(merge_in) - CountW'(ack_out);
        end
      end
    end
  end

  // PROPERTIES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_pinned_not_freed : assert ((free_o & pin_i) == '0);
      f_pinned_valid : assert ((pin_i & ~valid_q) == '0);
      f_pinned_not_reused : assert (!alloc_i || !pin_i[alloc_idx_i]);
      f_acked_before_free : assert ((free_o & wpending) == '0);
      f_ack_owed : assert (!ack_pop || owed_q[cur_idx] != '0);
      f_alloc_owes_nothing : assert (!alloc_i || owed_q[alloc_idx_i] == '0);
      for (int unsigned i = 0; i < NumMshrs; i++) begin
        assert (!free_o[i] || owed_q[i] == '0);
        for (int unsigned j = i + 1; j < NumMshrs; j++) begin
          assert (!(valid_q[i] && valid_q[j] && line_q[i] == line_q[j]));
          // way
          assert (!(valid_q[i] && valid_q[j] && has_way_q[i] && has_way_q[j] &&
                    line_q[i][NumSliceBits+:SetW] == line_q[j][NumSliceBits+:SetW] &&
                    way_q[i] == way_q[j]));
        end
      end
    end
  end

endmodule
