// Cuts the next line piece off the front of an AXI4 burst.
module mxl_burst_split #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned LineBytes = Cfg.LineBytes,
    localparam int unsigned OffsetWidth = $clog2(Cfg.LineBytes),
    localparam int unsigned LineWidth = AddrWidth - OffsetWidth,
    localparam int unsigned BeatsWidth = 9,  // up to 256 beats
    localparam int unsigned PieceWidth = OffsetWidth + 1  // up to one beat per byte
) (
    input  logic                [  AddrWidth-1:0] addr_i,        // next beat, unaligned
    input  logic                [ BeatsWidth-1:0] beats_left_i,
    input  logic                [            7:0] len_i,
    input  logic                [            2:0] size_i,
    input  mxl_pkg::axi_burst_e                   burst_i,
    output logic                [  LineWidth-1:0] line_o,
    output logic                [OffsetWidth-1:0] offset_o,
    output logic                [ PieceWidth-1:0] beats_o,
    output logic                [OffsetWidth-1:0] wrap_o,        // wrap mask inside the line
    output logic                [  LineBytes-1:0] mask_o,
    output logic                                  crit_half_o,
    output logic                                  last_o,
    output logic                [  AddrWidth-1:0] next_addr_o,
    output logic                [ BeatsWidth-1:0] next_left_o
);

  localparam int unsigned SpanWidth = 12;  // bytes of a burst container, up to 16 beats of 128
  localparam int unsigned EndWidth = BeatsWidth + 6;  // bytes from the line start to the burst end
  localparam logic [SpanWidth-1:0] LineSpan = SpanWidth'(LineBytes);

  logic [OffsetWidth-1:0] size_mask;
  logic [  SpanWidth-1:0] container;
  logic [  SpanWidth-1:0] container_mask;
  logic [OffsetWidth-1:0] offset;
  logic [OffsetWidth-1:0] aligned;
  logic [OffsetWidth-1:0] wrap_base;
  logic                   wrap_in_line;
  logic                   wrap_across;
  logic [ PieceWidth-1:0] beats_to_end;
  logic [ BeatsWidth-1:0] run_beats;
  logic [   EndWidth-1:0] run_end;
  logic                   run_in_line;
  logic [ PieceWidth-1:0] beats;
  logic                   last;
  logic [OffsetWidth-1:0] mask_lo;
  logic [   EndWidth-1:0] mask_hi;
  logic [  AddrWidth-1:0] line_base;
  logic [  AddrWidth-1:0] next_line_base;
  logic [  LineBytes-1:0] lo_mask;
  logic [  LineBytes-1:0] hi_mask;

  // BURST GEOMETRY
  assign size_mask = ~({OffsetWidth{1'b1}} << size_i);
  // The mask is formed without a carry, because it feeds the next address
  assign container_mask = (SpanWidth'(len_i) << size_i) | SpanWidth'(size_mask);
  assign container = container_mask + 1'b1;
  assign offset = addr_i[OffsetWidth-1:0];
  assign aligned = offset & ~size_mask;
  assign wrap_in_line   = (burst_i == mxl_pkg::BurstWrap)
                       && (container_mask[SpanWidth-1:OffsetWidth] == '0);
  assign wrap_across    = (burst_i == mxl_pkg::BurstWrap)
                       && (container_mask[SpanWidth-1:OffsetWidth] != '0);
  assign wrap_base = offset & ~container_mask[OffsetWidth-1:0];

  // PIECE LENGTH
  // The run of beats left ends inside this line when its end offset is at
  // most the line size. That one sum also bounds the byte mask, which keeps
  // the shift and compare of the beat count off the mask and last-piece paths.
  assign beats_to_end = PieceWidth'((LineSpan - SpanWidth'(aligned)) >> size_i);
  assign run_beats = (burst_i == mxl_pkg::BurstFixed) ? BeatsWidth'(1'b1) : beats_left_i;
  assign run_end = EndWidth'(aligned) + (EndWidth'(run_beats) << size_i);
  assign run_in_line = (run_end <= EndWidth'(LineBytes));

  always_comb begin
    if (burst_i == mxl_pkg::BurstFixed) begin
      beats = PieceWidth'(1);
      last  = (beats_left_i == BeatsWidth'(1'b1));
    end else if (wrap_in_line || run_in_line) begin
      beats = PieceWidth'(beats_left_i);
      last  = 1'b1;
    end else begin
      beats = beats_to_end;
      last  = 1'b0;
    end
  end

  // BYTE MASK
  // A wrap inside the line covers its whole container. Any other piece is one
  // run of bytes from the first beat's address.
  always_comb begin
    if (wrap_in_line) begin
      mask_lo = wrap_base;
      mask_hi = EndWidth'(wrap_base) + EndWidth'(container);
    end else begin
      mask_lo = offset;
      mask_hi = run_end;
    end
  end

  assign lo_mask = {LineBytes{1'b1}} << mask_lo;
  assign hi_mask = (mask_hi >= EndWidth'(LineBytes)) ? {LineBytes{1'b1}} : ~({LineBytes{1'b1}} << mask_hi[OffsetWidth-1:0]);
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
  assign beats_o     = beats;
  assign wrap_o      = wrap_in_line ? container_mask[OffsetWidth-1:0] : {OffsetWidth{1'b1}};
  assign crit_half_o = offset[OffsetWidth-1];
  assign last_o      = last;
  assign next_left_o = beats_left_i - BeatsWidth'(beats);

endmodule
