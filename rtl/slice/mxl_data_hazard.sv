// Read-after-write and room checks of the head and fill accesses against D0 to D2.
module mxl_data_hazard #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type micro_t = mxl_slice_pkg::micro_t
) (
    // D0 TO D2 OF BOTH LANES
    input  logic   [             2:0] stage_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  micro_t                    stage_i          [3],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [             2:0] side_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  micro_t                    side_i           [3],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [Cfg.NumPorts-1:0] rsp_room_i,
    // CANDIDATES
    /* verilator lint_off UNUSEDSIGNAL */
    input  micro_t                    head_micro_i,
    input  micro_t                    fill_micro_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      head_blocked_o,
    output logic                      fill_blocked_o,
    output logic                      merge_in_flight_o,     // to any merge buffer
    output logic   [             2:0] reads_in_flight_o
);

  import mxl_slice_pkg::*;

  // WRITE PLACES
  loc_t stage_wr[3];
  loc_t side_wr [3];

  always_comb begin
    for (int unsigned stage = 0; stage < 3; stage++) begin
      stage_wr[stage] = micro_wr_loc(stage_i[stage]);
      side_wr[stage]  = micro_wr_loc(side_i[stage]);
    end
  end

  // A read waits while a write to the same place is in D0 to D2 of either
  // lane, and a data store read may not meet the write register on the same
  // half.
  function automatic logic blocked(micro_t micro);
    loc_t rd;
    logic hit;
    rd  = micro_rd_loc(micro);
    hit = 1'b0;
    for (int unsigned stage = 0; stage < 3; stage++) begin
      if (stage_valid_i[stage] && rd.space != LocNone && stage_wr[stage] == rd) begin
        hit = 1'b1;
      end
      if (side_valid_i[stage] && rd.space != LocNone && side_wr[stage] == rd) begin
        hit = 1'b1;
      end
    end
    if (rd.space == LocDs && stage_valid_i[2] && stage_wr[2].space == LocDs &&
        stage_wr[2].half == rd.half) begin
      hit = 1'b1;
    end
    if (rd.space == LocDs && side_valid_i[2] && side_i[2].half == rd.half) begin
      hit = 1'b1;
    end
    if (micro.rsp && !rsp_room_i[micro.op.port]) begin
      hit = 1'b1;
    end
    return hit;
  endfunction

  assign head_blocked_o = blocked(head_micro_i);
  assign fill_blocked_o = blocked(fill_micro_i);

  always_comb begin
    merge_in_flight_o = 1'b0;
    for (int unsigned stage = 0; stage < 3; stage++) begin
      if ((stage_valid_i[stage] && stage_wr[stage].space == LocMb) ||
          (side_valid_i[stage] && side_wr[stage].space == LocMb)) begin
        merge_in_flight_o = 1'b1;
      end
    end
  end

  // CHECKS THAT MAY RETRY
  always_comb begin
    reads_in_flight_o = '0;
    for (int unsigned stage = 0; stage < 3; stage++) begin
      if (stage_valid_i[stage] && micro_may_retry(
              stage_i[stage].kind, stage_i[stage].op.dirty
          )) begin
        reads_in_flight_o = reads_in_flight_o + 1'b1;
      end
    end
  end

endmodule
