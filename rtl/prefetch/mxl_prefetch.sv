// Stream prefetcher of one ingress port, trained on its demand read lines.
module mxl_prefetch #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type pf_train_t = mxl_pkg::pf_train_t,
    parameter type pf_req_t = mxl_pkg::pf_req_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    localparam int unsigned AllocWidth = $clog2(Cfg.NumSlices + 1)
) (
    input  logic                        clk_i,
    // Assertions disable on the reset that also clears the flops
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the prefetch enable and distance are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t                  cfg_i,
    // Streams are matched by address alone, so the AXI ID is not read
    input  logic                        train_valid_i,
    input  pf_train_t                   train_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        pf_valid_o,
    output pf_req_t                     pf_o,
    input  logic                        pf_ready_i,
    input  logic                        pf_sent_i,      // a prefetch leaves the port this cycle
    // Prefetches of every port that allocated in the slices last cycle
    input  logic       [AllocWidth-1:0] alloc_i
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned LineWidth = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes));
  localparam int unsigned PartWidth = unsigned'($clog2(Cfg.NumPartitions));
  localparam int unsigned StreamWidth = (NumStreams > 1) ? unsigned'($clog2(NumStreams)) : 1;
  localparam int unsigned AheadWidth = $bits(cfg_i.pf_distance);
  localparam logic [StreamWidth-1:0] OldestAge = StreamWidth'(NumStreams - 1);
  localparam int unsigned BalanceWidth = 6;
  localparam logic [BalanceWidth-1:0] BalanceMax = '1;
  localparam int unsigned ProbeGap = 32;  // cycles between requests while throttled
  localparam int unsigned GapWidth = $clog2(ProbeGap);

  typedef logic [LineWidth-1:0] line_t;
  typedef logic [PartWidth-1:0] part_t;
  typedef logic [NumStreams-1:0] stream_vec_t;
  typedef logic [StreamWidth-1:0] stream_idx_t;
  typedef logic [AheadWidth-1:0] ahead_t;
  typedef logic [LineWidth:0] sum_t;  // line with carry

  // The next line to prefetch is last + (ahead + 1) in the stream's
  // direction, so no per-stream front address is kept.
  typedef struct packed {
    logic   valid;
    logic   confirmed;
    logic   down;       // descending
    line_t  last;       // latest demand line
    ahead_t ahead;      // lines prefetched beyond last
    part_t  part;
  } stream_t;

  typedef struct packed {
    logic  valid;
    line_t line;
    line_t above;      // line + 1
    line_t below;      // line - 1
    logic  has_above;
    logic  has_below;
    part_t part;
  } train_t;

  typedef struct packed {
    logic                valid;
    logic                down;
    line_t               last;
    logic [AheadWidth:0] offset;
    part_t               part;
  } pick_t;

  logic enable;

  assign enable = cfg_i.pf_enable;

  // TRAINING INPUT
  // The neighbours of the demand line are formed a cycle ahead of the stream
  // compare, so the compare is equality only.
  logic   in_valid_q;
  line_t  in_line_q;
  part_t  in_part_q;
  train_t train_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_line_q  <= '0;
      in_part_q  <= '0;
      train_q    <= '0;
    end else begin
      in_valid_q <= train_valid_i && enable;
      if (train_valid_i) begin
        in_line_q <= train_i.line;
        in_part_q <= train_i.part;
      end
      train_q.valid <= in_valid_q && enable;
      if (in_valid_q) begin
        train_q.line      <= in_line_q;
        train_q.above     <= in_line_q + 1'b1;
        train_q.below     <= in_line_q - 1'b1;
        train_q.has_above <= (in_line_q != '1);
        train_q.has_below <= (in_line_q != '0);
        train_q.part      <= in_part_q;
      end
    end
  end

  // STREAM MATCH
  // Age 0 is the most recently used stream
  stream_t     [NumStreams-1:0] stream_q;
  stream_idx_t [NumStreams-1:0] age_q;

  stream_vec_t                  same;
  stream_vec_t                  next_up;  // demand line is last + 1
  stream_vec_t                  next_down;  // demand line is last - 1
  stream_vec_t                  match;
  stream_vec_t                  winner;
  stream_vec_t                  invalid;
  stream_vec_t                  first_invalid;
  stream_vec_t                  oldest;
  stream_vec_t                  victim;
  stream_vec_t                  touched;
  stream_idx_t                  touched_idx;

  always_comb begin
    for (int unsigned e = 0; e < NumStreams; e++) begin
      same[e]      = stream_q[e].valid && (stream_q[e].last == train_q.line);
      next_up[e]   = stream_q[e].valid && train_q.has_below && (stream_q[e].last == train_q.below);
      next_down[e] = stream_q[e].valid && train_q.has_above && (stream_q[e].last == train_q.above);
      invalid[e]   = !stream_q[e].valid;
      oldest[e]    = (age_q[e] == OldestAge);
    end
  end

  assign match         = same | next_up | next_down;
  assign winner        = match & (~match + 1'b1);
  assign first_invalid = invalid & (~invalid + 1'b1);
  assign victim        = (invalid != '0) ? first_invalid : oldest;
  assign touched       = !train_q.valid ? '0 : (match != '0) ? winner : victim;

  always_comb begin
    touched_idx = '0;
    for (int unsigned e = 0; e < NumStreams; e++) begin
      if (touched[e]) begin
        touched_idx |= stream_idx_t'(e);
      end
    end
  end

  // ISSUE PICK
  // Round-robin over the streams with room ahead of demand. A stream that
  // training writes in the same cycle waits, so a pick always reflects every
  // demand line already seen.
  stream_vec_t ready;
  stream_vec_t above_q;  // streams after the last one picked
  stream_vec_t ready_above;
  stream_vec_t pick;
  stream_idx_t pick_idx;
  logic        pick_valid;
  pick_t       pick_q;
  logic        pick_ready;
  sum_t        pf_sum;
  line_t       pf_line;
  logic        pf_wraps;
  logic        out_valid_q;
  logic        out_take;
  pf_req_t     out_q;

  always_comb begin
    for (int unsigned e = 0; e < NumStreams; e++) begin
      ready[e] = stream_q[e].valid && stream_q[e].confirmed
              && (stream_q[e].ahead < cfg_i.pf_distance);
    end
  end

  assign ready_above = ready & above_q;
  assign pick = (ready_above != '0) ? (ready_above & (~ready_above + 1'b1)) : (ready & (~ready + 1'b1));

  always_comb begin
    pick_idx = '0;
    for (int unsigned e = 0; e < NumStreams; e++) begin
      if (pick[e]) begin
        pick_idx |= stream_idx_t'(e);
      end
    end
  end

  assign pick_ready = !pick_q.valid || !out_valid_q || out_take;
  assign pick_valid = enable && (pick != '0) && ((pick & touched) == '0) && pick_ready;

  // STREAM UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NumStreams; e++) begin
        stream_q[e] <= '0;
        age_q[e]    <= stream_idx_t'(e);
      end
      above_q <= '0;
    end else if (!enable) begin
      for (int unsigned e = 0; e < NumStreams; e++) begin
        stream_q[e].valid     <= 1'b0;
        stream_q[e].confirmed <= 1'b0;
      end
    end else begin
      for (int unsigned e = 0; e < NumStreams; e++) begin
        if (touched[e]) begin
          stream_q[e].part <= train_q.part;
          if (match == '0) begin
            stream_q[e] <= '{
                valid: 1'b1,
                confirmed: 1'b0,
                down: 1'b0,
                last: train_q.line,
                ahead: '0,
                part: train_q.part
            };
          end else if (!stream_q[e].confirmed && (next_up[e] || next_down[e])) begin
            stream_q[e].confirmed <= 1'b1;
            stream_q[e].down      <= next_down[e];
            stream_q[e].last      <= train_q.line;
            stream_q[e].ahead     <= '0;
          end else if (stream_q[e].down ? next_down[e] : next_up[e]) begin
            stream_q[e].last <= train_q.line;
            if (stream_q[e].ahead != '0) begin
              stream_q[e].ahead <= stream_q[e].ahead - 1'b1;
            end
          end
        end else if (pick_valid && pick[e]) begin
          stream_q[e].ahead <= stream_q[e].ahead + 1'b1;
        end
      end

      // Least recently used order
      if (train_q.valid) begin
        for (int unsigned e = 0; e < NumStreams; e++) begin
          if (touched[e]) begin
            age_q[e] <= '0;
          end else if (age_q[e] < age_q[touched_idx]) begin
            age_q[e] <= age_q[e] + 1'b1;
          end
        end
      end

      if (pick_valid) begin
        above_q <= ~(pick | (pick - 1'b1));
      end
    end
  end

  // PREFETCH LINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
    end else if (!enable) begin
      pick_q.valid <= 1'b0;
    end else if (pick_ready) begin
      pick_q.valid <= pick_valid;
      if (pick_valid) begin
        pick_q.down   <= stream_q[pick_idx].down;
        pick_q.last   <= stream_q[pick_idx].last;
        pick_q.offset <= {1'b0, stream_q[pick_idx].ahead} + 1'b1;
        pick_q.part   <= stream_q[pick_idx].part;
      end
    end
  end

  // A line past either end of the address space is dropped here.
  always_comb begin
    if (pick_q.down) begin
      pf_sum = {1'b0, pick_q.last} - (LineWidth + 1)'(pick_q.offset);
    end else begin
      pf_sum = {1'b0, pick_q.last} + (LineWidth + 1)'(pick_q.offset);
    end
  end

  assign pf_line  = pf_sum[LineWidth-1:0];
  assign pf_wraps = pf_sum[LineWidth];

  // USEFULNESS
  // The balance rises by two for every prefetch of any port that allocates
  // in a slice and falls by one for each prefetch that the port sends. At
  // zero the prefetches are only finding resident lines, and sending them at
  // full rate would cost the slices the lookups that a hitting demand stream
  // needs.
  logic [BalanceWidth-1:0] balance_q;
  logic [  BalanceWidth:0] balance_sum;

  assign balance_sum = {1'b0, balance_q} + ((BalanceWidth + 1)'(alloc_i) << 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else if (balance_sum > (BalanceWidth + 1)'(BalanceMax)) begin
      balance_q <= BalanceMax - BalanceWidth'(pf_sent_i);
    end else if (balance_sum != '0) begin
      balance_q <= balance_sum[BalanceWidth-1:0] - BalanceWidth'(pf_sent_i);
    end
  end

  // REQUEST OUTPUT
  // The port holds a request until its slice has a credit and keeps the
  // limit of two prefetches in a row, so the spacing here is counted from the
  // sends that the port reports. A request is offered at full rate while the
  // balance covers every request still waiting in the port. Otherwise one is
  // offered only when none waits and ProbeGap - 2 cycles have passed since
  // the last send, because the port takes two more cycles to send it.
  //
  // The valid is not gated by the enable, so that no path runs from the
  // configuration input to pf_valid_o. A request can then leave in the cycle
  // that the enable falls, and the port drops it.
  logic [GapWidth-1:0] gap_q;
  logic [         1:0] pending_q;  // taken by the port and not yet sent
  logic                covered;  // the balance pays for every waiting request
  logic                spaced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q     <= '0;
      pending_q <= '0;
    end else begin
      if (pf_sent_i) begin
        gap_q <= GapWidth'(ProbeGap - 3);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      if (!enable) begin
        pending_q <= '0;
      end else begin
        pending_q <= pending_q + 2'(out_take) - 2'(pf_sent_i);
      end
    end
  end

  assign covered    = (balance_q > BalanceWidth'(pending_q));
  assign spaced     = covered || ((pending_q == '0) && (gap_q == '0));
  assign pf_valid_o = out_valid_q && spaced;
  assign pf_o       = out_q;
  assign out_take   = pf_valid_o && pf_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (!enable) begin
      out_valid_q <= 1'b0;
    end else if (!out_valid_q || out_take) begin
      out_valid_q <= pick_q.valid && !pf_wraps;
      if (pick_q.valid) begin
        out_q.line <= pf_line;
        out_q.part <= pick_q.part;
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

  logic [NumStreams-1:0] age_seen;

  always_comb begin
    age_seen = '0;
    for (int unsigned e = 0; e < NumStreams; e++) begin
      age_seen[age_q[e]] = 1'b1;
    end
  end

  int unsigned since_sent_q;  // cycles since the port last sent, up to ProbeGap

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_sent_q <= ProbeGap;
    end else if (pf_sent_i) begin
      since_sent_q <= 1;
    end else if (since_sent_q < ProbeGap) begin
      since_sent_q <= since_sent_q + 1;
    end
  end

  a_age_order :
  assert property (age_seen == '1);
  a_one_touch :
  assert property ($onehot0(touched) && $onehot0(pick));
  a_touch_on_train :
  assert property (train_q.valid |-> $onehot(touched));
  a_pick_room :
  assert property (pick_valid |-> stream_q[pick_idx].ahead < cfg_i.pf_distance);
  a_pf_stable :
  assert property (pf_valid_o && !pf_ready_i && enable |=> pf_valid_o && $stable(pf_o));
  a_pending_sent :
  assert property (pf_sent_i |-> pending_q != '0);
  a_pending_bound :
  assert property (pending_q != 2'd3);
  a_throttled_gap :
  assert property (pf_sent_i && (balance_q == '0) |-> since_sent_q >= ProbeGap);
  a_disabled_quiet :
  assert property (!cfg_i.pf_enable |=> !pf_valid_o && !pick_q.valid && !train_q.valid);
  for (genvar e = 0; e < NumStreams; e++) begin : g_stream
    a_confirmed_valid :
    assert property (stream_q[e].confirmed |-> stream_q[e].valid);
  end
`endif

endmodule
