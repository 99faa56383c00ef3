// Cuts the next line piece off the front of an AXI4 burst.
module mxl_burst_split #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned LineBytes = Cfg.LineBytes,
    localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes),
    localparam int unsigned LineWidth = AddrWidth - OffsetWidth,
    localparam int unsigned BeatsWidth = 9  // up to 256 beats
) (
    input  logic                [  AddrWidth-1:0] addr_i,       // next beat, unaligned
    input  logic                [ BeatsWidth-1:0] rest_i,       // beats left after the next one
    input  logic                [            7:0] len_i,
    input  logic                [            2:0] size_i,
    input  mxl_pkg::axi_burst_e                   burst_i,
    output logic                [  LineWidth-1:0] line_o,
    output logic                [OffsetWidth-1:0] offset_o,
    output logic                [OffsetWidth-1:0] tail_o,       // beats in the piece after its first
    output logic                [OffsetWidth-1:0] wrap_o,       // wrap mask inside the line
    output logic                [  LineBytes-1:0] mask_o,
    output logic                                  crit_half_o,
    output logic                                  last_o,
    output logic                [  AddrWidth-1:0] next_addr_o,
    output logic                [ BeatsWidth-1:0] next_rest_o
);

  localparam int unsigned SpanWidth = 12;  // bytes of a burst container, up to 16 beats of 128

  logic [OffsetWidth-1:0] size_mask;
  logic [  SpanWidth-1:0] container_mask;
  logic [OffsetWidth-1:0] offset;
  logic [OffsetWidth-1:0] aligned;
  logic [OffsetWidth-1:0] wrap_base;
  logic                   wrap_in_line;
  logic                   wrap_across;
  logic [OffsetWidth-1:0] tail_to_end;
  logic [ BeatsWidth-1:0] run_rest;
  logic [OffsetWidth-1:0] run_last;
  logic                   run_in_line;
  logic [OffsetWidth-1:0] tail;
  logic                   last;
  logic [OffsetWidth-1:0] mask_first;
  logic [OffsetWidth-1:0] mask_last;
  logic                   mask_to_end;
  logic [  AddrWidth-1:0] line_base;
  logic [  AddrWidth-1:0] next_line_base;
  logic [  LineBytes-1:0] lo_mask;
  logic [  LineBytes-1:0] hi_mask;

  // BURST GEOMETRY
  assign size_mask = ~({OffsetWidth{1'b1}} << size_i);
  // The mask is formed without a carry, because it feeds the next address
  assign container_mask = (SpanWidth'(len_i) << size_i) | SpanWidth'(size_mask);
  assign offset = addr_i[OffsetWidth-1:0];
  assign aligned = offset & ~size_mask;
  assign wrap_in_line   = (burst_i == mxl_pkg::BurstWrap)
                       && (container_mask[SpanWidth-1:OffsetWidth] == '0);
  assign wrap_across    = (burst_i == mxl_pkg::BurstWrap)
                       && (container_mask[SpanWidth-1:OffsetWidth] != '0);
  assign wrap_base = offset & ~container_mask[OffsetWidth-1:0];

  // PIECE LENGTH
  // Counts are kept less one, so that a new burst enters with its AxLEN and
  // no incrementer stands in front of them. The run of beats left ends inside
  // this line when its beats after the first are no more than the line has
  // after the first, which is a compare of beat counts rather than a sum of
  // byte addresses.
  assign tail_to_end = ~aligned >> size_i;
  assign run_rest = (burst_i == mxl_pkg::BurstFixed) ? '0 : rest_i;
  assign run_in_line = (run_rest <= BeatsWidth'(tail_to_end));
  assign run_last = (aligned | size_mask) + (OffsetWidth'(run_rest) << size_i);

  always_comb begin
    if (burst_i == mxl_pkg::BurstFixed) begin
      tail = '0;
      last = (rest_i == '0);
    end else if (wrap_in_line || run_in_line) begin
      tail = OffsetWidth'(rest_i);
      last = 1'b1;
    end else begin
      tail = tail_to_end;
      last = 1'b0;
    end
  end

  // BYTE MASK
  // A wrap inside the line covers its whole container. Any other piece is one
  // run of bytes from the first beat's address.
  always_comb begin
    if (wrap_in_line) begin
      mask_first  = wrap_base;
      mask_last   = wrap_base | container_mask[OffsetWidth-1:0];
      mask_to_end = 1'b0;
    end else begin
      mask_first  = offset;
      mask_last   = run_last;
      mask_to_end = !run_in_line;
    end
  end

  assign lo_mask = {LineBytes{1'b1}} << mask_first;
  assign hi_mask = mask_to_end ? {LineBytes{1'b1}}
                 : ~({{(LineBytes - 1) {1'b1}}, 1'b0} << mask_last);
  assign mask_o = lo_mask & hi_mask;

  // NEXT PIECE
  // A wrap wider than a line only ever leaves a piece at a line boundary, and
  // the container is line aligned, so the wrap acts on the line address.
  assign line_base = {addr_i[AddrWidth-1:OffsetWidth], {OffsetWidth{1'b0}}};
  assign next_line_base = line_base + AddrWidth'(LineBytes);

  always_comb begin
    if (burst_i == mxl_pkg::BurstFixed) begin
      next_addr_o = addr_i;
    end else if (wrap_across) begin
      next_addr_o = (addr_i & ~AddrWidth'(container_mask))
                  | (next_line_base & AddrWidth'(container_mask));
    end else begin
      next_addr_o = next_line_base;
    end
  end

  assign line_o      = addr_i[AddrWidth-1:OffsetWidth];
  assign offset_o    = offset;
  assign tail_o      = tail;
  assign wrap_o      = wrap_in_line ? container_mask[OffsetWidth-1:0] : {OffsetWidth{1'b1}};
  assign crit_half_o = offset[OffsetWidth-1];
  assign last_o      = last;
  // The rest after this piece is the rest less the piece's tail and its
  // first beat, and minus one more is the complement.
  assign next_rest_o = rest_i + ~BeatsWidth'(tail);

endmodule
