// Memory-side requests of a slice and the write beats the memory port pulls.
module mxl_slice_mem #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type mem_req_t = mxl_pkg::mem_req_t,
    parameter type mem_wbeat_t = mxl_pkg::mem_wbeat_t,
    localparam int unsigned NumMshrs = Cfg.NumMshrs,
    localparam int unsigned NumWbb = Cfg.NumWbb,
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned WptIdxW = $clog2(Cfg.NumWpt),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned StrbW = Cfg.DataWidth / 8
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // REQUEST SOURCES
    input  logic       [NumMshrs-1:0] fetch_pending_i,
    input  logic       [NumMshrs-1:0] wthru_pending_i,
    output logic                      fetch_issued_o,
    output logic                      wthru_issued_o,
    output logic       [MshrIdxW-1:0] mshr_idx_o,
    input  logic       [   LineW-1:0] mshr_line_i,
    input  logic                      mshr_crit_i,
    input  logic       [  NumWbb-1:0] wbb_ready_i,
    output logic                      wbb_sent_o,
    output logic       [ WbbIdxW-1:0] wbb_idx_o,
    input  logic       [   LineW-1:0] wbb_line_i,
    input  logic                      wpt_have_free_i,
    input  logic       [ WptIdxW-1:0] wpt_free_idx_i,
    output logic                      wpt_reserve_o,
    // MEMORY REQUESTS
    output logic                      mem_rd_req_valid_o,
    output mem_req_t                  mem_rd_req_o,
    input  logic                      mem_rd_req_ready_i,
    output logic                      mem_wr_req_valid_o,
    output mem_req_t                  mem_wr_req_o,
    input  logic                      mem_wr_req_ready_i,
    // WRITE BEATS
    input  logic                      mem_wpull_i,
    output logic                      mem_wbeat_valid_o,
    output mem_wbeat_t                mem_wbeat_o,
    input  logic                      mem_wbeat_ready_i,
    output logic                      mb_rd_o,
    output logic       [MshrIdxW-1:0] mb_rd_idx_o,
    output logic                      mb_rd_half_o,
    input  logic                      mb_rd_gnt_i,
    input  logic       [         1:0] mb_halves_i,
    input  logic       [   DataW-1:0] mb_rd_data_i,
    input  logic       [   StrbW-1:0] mb_rd_mask_i,
    output logic                      wbb_rd_o,
    output logic       [ WbbIdxW-1:0] wbb_rd_idx_o,
    output logic                      wbb_rd_half_o,
    input  logic                      wbb_rd_gnt_i,
    input  logic       [         1:0] wbb_poison_i,
    input  logic       [   DataW-1:0] wbb_rd_data_i,
    output logic                      wbb_wdone_o,
    output logic       [ WbbIdxW-1:0] wbb_wdone_idx_o,
    output logic                      wpt_activate_o,
    output logic       [ WptIdxW-1:0] wpt_activate_idx_o
);

  import mxl_pkg::*;

  localparam int unsigned PullW = $clog2(Cfg.MemWrDepth + 1);
  localparam int unsigned BeatDepth = 16;
  localparam int unsigned BeatAddrW = $clog2(BeatDepth);
  localparam int unsigned BeatCountW = BeatAddrW + 2;  // held plus in flight
  localparam int unsigned AheadDepth = 3;  // beats read or held ahead of the port
  localparam int unsigned AheadW = 3;

  typedef enum logic [1:0] {
    ClassFetch = 2'd0,
    ClassWthru = 2'd1,
    ClassWbb   = 2'd2
  } class_e;

  typedef struct packed {
    mem_src_e            src;
    logic [MshrIdxW-1:0] mshr_idx;
    logic [WbbIdxW-1:0]  wbb_idx;
    logic [WptIdxW-1:0]  wpt_idx;
  } pull_t;

  typedef struct packed {
    pull_t            pull;
    logic             half;
    logic [StrbW-1:0] strb;      // used when no RAM read is needed
    logic             from_ram;
  } beat_rd_t;

  typedef struct packed {
    pull_t      pull;
    mem_wbeat_t beat;
  } beat_t;

  typedef logic [BeatAddrW:0] beat_ptr_t;  // with a wrap bit

  // MEMORY IDS
  function automatic logic [MemIdxW-1:0] mem_idx(logic [MshrIdxW-1:0] idx);
    logic [MemIdxW-1:0] wide;
    wide = '0;
    wide[MshrIdxW-1:0] = idx;
    return wide;
  endfunction

  function automatic logic [MemIdxW-1:0] wpt_mem_idx(logic [WptIdxW-1:0] idx);
    logic [MemIdxW-1:0] wide;
    wide = '0;
    wide[WptIdxW-1:0] = idx;
    return wide;
  endfunction

  // ROTATING PICKS
  // The first ready entry above the last one served, else the first overall
  function automatic logic [MshrIdxW-1:0] pick_mshr(logic [NumMshrs-1:0] vec,
                                                    logic [MshrIdxW-1:0] after);
    logic [MshrIdxW-1:0] pick;
    pick = '0;
    for (int idx = NumMshrs - 1; idx >= 0; idx--) begin
      if (vec[idx]) begin
        pick = MshrIdxW'(unsigned'(idx));
      end
    end
    for (int idx = NumMshrs - 1; idx >= 0; idx--) begin
      if (vec[idx] && MshrIdxW'(unsigned'(idx)) > after) begin
        pick = MshrIdxW'(unsigned'(idx));
      end
    end
    return pick;
  endfunction

  function automatic logic [WbbIdxW-1:0] pick_wbb(logic [NumWbb-1:0] vec,
                                                  logic [WbbIdxW-1:0] after);
    logic [WbbIdxW-1:0] pick;
    pick = '0;
    for (int idx = NumWbb - 1; idx >= 0; idx--) begin
      if (vec[idx]) begin
        pick = WbbIdxW'(unsigned'(idx));
      end
    end
    for (int idx = NumWbb - 1; idx >= 0; idx--) begin
      if (vec[idx] && WbbIdxW'(unsigned'(idx)) > after) begin
        pick = WbbIdxW'(unsigned'(idx));
      end
    end
    return pick;
  endfunction

  logic                    fetch_any;
  logic                    wthru_any;
  logic                    wbb_any;
  logic     [MshrIdxW-1:0] fetch_pick;
  logic     [MshrIdxW-1:0] wthru_pick;
  logic     [ WbbIdxW-1:0] wbb_pick;
  logic     [MshrIdxW-1:0] fetch_last_q;
  logic     [MshrIdxW-1:0] wthru_last_q;
  logic     [ WbbIdxW-1:0] wbb_last_q;
  class_e                  class_last_q;
  logic                    load;
  logic                    pick_valid;
  class_e                  pick_class;
  logic                    rd_valid_q;
  mem_req_t                rd_q;
  logic                    wr_valid_q;
  mem_req_t                wr_q;
  logic                    rd_taken;
  logic                    wr_taken;
  logic                    pull_in_ready;

  assign fetch_any  = |fetch_pending_i;
  assign wthru_any  = |wthru_pending_i;
  assign wbb_any    = (|wbb_ready_i) && wpt_have_free_i;
  assign fetch_pick = pick_mshr(fetch_pending_i, fetch_last_q);
  assign wthru_pick = pick_mshr(wthru_pending_i, wthru_last_q);
  assign wbb_pick   = pick_wbb(wbb_ready_i, wbb_last_q);

  // Classes take turns after the one served last. A read and a write are
  // held in registers of their own, one for each channel to the port, and a
  // class is picked only while its register is empty, so neither kind waits
  // on the other.
  always_comb begin
    logic [2:0] any;
    any = {
      wbb_any && !wr_valid_q && pull_in_ready,
      wthru_any && !wr_valid_q && pull_in_ready,
      fetch_any && !rd_valid_q
    };
    pick_valid = |any;
    pick_class = ClassFetch;
    for (int offset = 3; offset >= 1; offset--) begin
      logic [2:0] cls;
      cls = {1'b0, class_last_q} + 3'(unsigned'(offset));
      if (cls >= 3'd3) begin
        cls = cls - 3'd3;
      end
      if (any[cls[1:0]]) begin
        pick_class = class_e'(cls[1:0]);
      end
    end
  end

  assign load = pick_valid;

  assign mshr_idx_o = (pick_class == ClassFetch) ? fetch_pick : wthru_pick;
  assign wbb_idx_o = wbb_pick;
  assign fetch_issued_o = load && pick_class == ClassFetch;
  assign wthru_issued_o = load && pick_class == ClassWthru;
  assign wbb_sent_o = load && pick_class == ClassWbb;
  assign wpt_reserve_o = wbb_sent_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q   <= 1'b0;
      rd_q         <= '0;
      wr_valid_q   <= 1'b0;
      wr_q         <= '0;
      fetch_last_q <= '0;
      wthru_last_q <= '0;
      wbb_last_q   <= '0;
      class_last_q <= ClassWbb;
    end else begin
      if (rd_taken) begin
        rd_valid_q <= 1'b0;
      end
      if (wr_taken) begin
        wr_valid_q <= 1'b0;
      end
      if (load) begin
        class_last_q <= pick_class;
        unique case (pick_class)
          ClassFetch: begin
            rd_valid_q     <= 1'b1;
            rd_q.write     <= 1'b0;
            rd_q.line      <= mshr_line_i;
            rd_q.crit_half <= mshr_crit_i;
            rd_q.src       <= MemSrcMshr;
            rd_q.idx       <= mem_idx(fetch_pick);
            fetch_last_q   <= fetch_pick;
          end
          ClassWthru: begin
            wr_valid_q     <= 1'b1;
            wr_q.write     <= 1'b1;
            wr_q.line      <= mshr_line_i;
            wr_q.crit_half <= 1'b0;
            wr_q.src       <= MemSrcMshr;
            wr_q.idx       <= mem_idx(wthru_pick);
            wthru_last_q   <= wthru_pick;
          end
          ClassWbb: begin
            // A write-back is named by its write-pending entry, which lives until the B.
            wr_valid_q     <= 1'b1;
            wr_q.write     <= 1'b1;
            wr_q.line      <= wbb_line_i;
            wr_q.crit_half <= 1'b0;
            wr_q.src       <= MemSrcWbb;
            wr_q.idx       <= wpt_mem_idx(wpt_free_idx_i);
            wbb_last_q     <= wbb_pick;
          end
        endcase
      end
    end
  end

  // OFFER TO THE MEMORY PORT
  assign rd_taken           = rd_valid_q && mem_rd_req_ready_i;
  assign wr_taken           = wr_valid_q && mem_wr_req_ready_i;

  assign mem_rd_req_valid_o = rd_valid_q;
  assign mem_rd_req_o       = rd_q;
  assign mem_wr_req_valid_o = wr_valid_q;
  assign mem_wr_req_o       = wr_q;

  // Beat queue state, declared here for the room check of the source reads
  logic                                     beat_wr_valid_q;
  beat_ptr_t                                beat_wr_ptr_q;
  beat_t                                    beat_wr_q;
  beat_ptr_t                                beat_head_ptr_q;
  beat_ptr_t                                beat_next_ptr_q;
  logic      [                         1:0] beat_rd_valid_q;
  logic      [               BeatAddrW-1:0] beat_rd_addr_q;
  beat_t                                    beat_head;

  // PULL ORDER
  // Pull-order occupancy is not needed beyond its ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(Cfg.MemWrDepth+1)-1:0] pull_count;
  /* verilator lint_on UNUSEDSIGNAL */
  pull_t                                    pull_in;
  pull_t                                    pull_head;
  logic                                     pull_valid;
  logic                                     pull_pop;

  assign pull_in.src      = (pick_class == ClassWbb) ? MemSrcWbb : MemSrcMshr;
  assign pull_in.mshr_idx = wthru_pick;
  assign pull_in.wbb_idx  = wbb_pick;
  assign pull_in.wpt_idx  = wpt_free_idx_i;

  mxl_fifo #(
      .T    (pull_t),
      .Depth(Cfg.MemWrDepth)
  ) u_pull_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load && pick_class != ClassFetch),
      .in_ready_o (pull_in_ready),
      .in_data_i  (pull_in),
      .out_valid_o(pull_valid),
      .out_ready_i(pull_pop),
      .out_data_o (pull_head),
      .count_o    (pull_count)
  );

  // SOURCE READS
  // Pulls are counted. The head write reads half 0 then half 1 from its RAM,
  // and a half without merged bytes goes out with no strobes and no read.
  logic      [     PullW-1:0] pulls_q;
  logic                       half_q;
  logic                       rd_try;
  logic                       rd_needs_ram;
  logic                       rd_go;
  beat_rd_t                   rd_pipe_q                                      [2];
  logic      [           1:0] rd_pipe_valid_q;
  beat_ptr_t                  beats_written;  // in the RAM and not yet taken
  logic      [BeatCountW-1:0] beats_held;
  logic      [BeatCountW-1:0] beats_coming;
  beat_t                      beat_in;

  assign beats_written = beat_wr_ptr_q - beat_head_ptr_q;
  assign beats_held = BeatCountW'(beats_written);
  assign beats_coming = BeatCountW'(rd_pipe_valid_q[0]) + BeatCountW'(rd_pipe_valid_q[1]) +
      BeatCountW'(beat_wr_valid_q);
  assign rd_try = pull_valid && pulls_q != '0 &&
      (beats_held + beats_coming < BeatCountW'(BeatDepth));
  assign rd_needs_ram = (pull_head.src == MemSrcWbb) || mb_halves_i[half_q];

  assign mb_rd_o = rd_try && pull_head.src == MemSrcMshr && mb_halves_i[half_q];
  assign mb_rd_idx_o = pull_head.mshr_idx;
  assign mb_rd_half_o = half_q;
  assign wbb_rd_o = rd_try && pull_head.src == MemSrcWbb;
  assign wbb_rd_idx_o = pull_head.wbb_idx;
  assign wbb_rd_half_o = half_q;

  assign rd_go = rd_try && (!rd_needs_ram || (pull_head.src == MemSrcWbb ? wbb_rd_gnt_i : mb_rd_gnt_i));
  assign pull_pop = rd_go && half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulls_q         <= '0;
      half_q          <= 1'b0;
      rd_pipe_valid_q <= '0;
    end else begin
      pulls_q <= pulls_q + PullW'(mem_wpull_i) - PullW'(pull_pop);
      if (rd_go) begin
        half_q <= !half_q;
      end
      rd_pipe_valid_q <= {rd_pipe_valid_q[0], rd_go};
    end
  end

  always_ff @(posedge clk_i) begin
    rd_pipe_q[0].pull     <= pull_head;
    rd_pipe_q[0].half     <= half_q;
    rd_pipe_q[0].from_ram <= rd_needs_ram;
    rd_pipe_q[0].strb     <= (pull_head.src == MemSrcWbb && !wbb_poison_i[half_q]) ? '1 : '0;
    rd_pipe_q[1]          <= rd_pipe_q[0];
  end

  always_comb begin
    beat_in.pull      = rd_pipe_q[1].pull;
    beat_in.beat.last = rd_pipe_q[1].half;
    if (!rd_pipe_q[1].from_ram) begin
      beat_in.beat.data = '0;
      beat_in.beat.strb = '0;
    end else if (rd_pipe_q[1].pull.src == MemSrcWbb) begin
      beat_in.beat.data = wbb_rd_data_i;
      beat_in.beat.strb = rd_pipe_q[1].strb;
    end else begin
      beat_in.beat.data = mb_rd_data_i;
      beat_in.beat.strb = mb_rd_mask_i;
    end
  end

  // BEAT QUEUE
  // Beats wait in a RAM whose command and write data come from registers.
  // Its read takes three cycles from the decision, so the queue holds the
  // beats of a full round trip from pop to refill.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_wr_valid_q <= 1'b0;
      beat_wr_ptr_q   <= '0;
    end else begin
      beat_wr_valid_q <= rd_pipe_valid_q[1];
      if (beat_wr_valid_q) begin
        beat_wr_ptr_q <= beat_wr_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pipe_valid_q[1]) begin
      beat_wr_q <= beat_in;
    end
  end

  beat_t beat_ram_data;

  mxl_ram_1r1w #(
      .Depth(BeatDepth),
      .Width($bits(beat_t))
  ) u_beat_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (beat_rd_valid_q[0]),
      .rd_addr_i(beat_rd_addr_q),
      .rd_data_o(beat_ram_data),
      .wr_req_i (beat_wr_valid_q),
      .wr_addr_i(beat_wr_ptr_q[BeatAddrW-1:0]),
      .wr_data_i(beat_wr_q)
  );

  // BEAT OFFER
  // The offer is the oldest waiting entry, or else the RAM output register.
  // Three beats read ahead cover the three-cycle read, so an unstalled port
  // takes a beat every cycle. A read about to land moves a beat still waiting
  // in the output register into the entries. The entries and the reads in
  // flight never pass three beats, so two entries always have room and a
  // stalled beat is never read again.
  localparam int unsigned WaitDepth = 2;

  beat_ptr_t beat_written;
  logic beat_pop;
  logic beat_rd_go;
  logic beat_ram_valid_q;
  logic beat_wait_valid;
  beat_t beat_wait_head;
  logic beat_wait_pop;
  logic beat_ram_pop;
  logic beat_ram_move;
  logic [$clog2(WaitDepth+1)-1:0] beat_wait_count;
  logic [AheadW-1:0] beats_ahead;
  logic beat_wait_room;

  assign beat_written = beat_wr_ptr_q + beat_ptr_t'(beat_wr_valid_q);
  assign beat_head = beat_wait_valid ? beat_wait_head : beat_ram_data;
  assign mem_wbeat_valid_o = beat_wait_valid || beat_ram_valid_q;
  assign beat_pop = mem_wbeat_valid_o && mem_wbeat_ready_i;
  assign beat_wait_pop = beat_pop && beat_wait_valid;
  assign beat_ram_pop = beat_pop && !beat_wait_valid;
  assign beat_ram_move = beat_ram_valid_q && !beat_ram_pop && beat_rd_valid_q[1];

  assign beats_ahead = AheadW'(beat_rd_valid_q[0]) + AheadW'(beat_rd_valid_q[1]) +
      AheadW'(beat_ram_valid_q) + AheadW'(beat_wait_count);
  assign beat_rd_go = beat_next_ptr_q != beat_written &&
      beats_ahead < AheadW'(AheadDepth) + AheadW'(beat_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_head_ptr_q  <= '0;
      beat_next_ptr_q  <= '0;
      beat_rd_valid_q  <= '0;
      beat_rd_addr_q   <= '0;
      beat_ram_valid_q <= 1'b0;
    end else begin
      if (beat_pop) begin
        beat_head_ptr_q <= beat_head_ptr_q + 1'b1;
      end
      if (beat_rd_go) begin
        beat_next_ptr_q <= beat_next_ptr_q + 1'b1;
      end
      beat_rd_valid_q <= {beat_rd_valid_q[0], beat_rd_go};
      beat_rd_addr_q  <= beat_next_ptr_q[BeatAddrW-1:0];

      if (beat_rd_valid_q[1]) begin
        beat_ram_valid_q <= 1'b1;
      end else if (beat_ram_pop) begin
        beat_ram_valid_q <= 1'b0;
      end
    end
  end

  mxl_fifo #(
      .T    (beat_t),
      .Depth(WaitDepth)
  ) u_beat_wait (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_ram_move),
      .in_ready_o (beat_wait_room),
      .in_data_i  (beat_ram_data),
      .out_valid_o(beat_wait_valid),
      .out_ready_i(beat_wait_pop),
      .out_data_o (beat_wait_head),
      .count_o    (beat_wait_count)
  );

  assign mem_wbeat_o = beat_head.beat;

  // A write-back leaves the buffer once its second beat is accepted.
  assign wbb_wdone_o = beat_pop && beat_head.beat.last && beat_head.pull.src == MemSrcWbb;
  assign wbb_wdone_idx_o = beat_head.pull.wbb_idx;
  assign wpt_activate_o = wbb_wdone_o;
  assign wpt_activate_idx_o = beat_head.pull.wpt_idx;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_read_held :
  assert property (rd_valid_q && !rd_taken |=> rd_valid_q && $stable(rd_q));
  a_write_held :
  assert property (wr_valid_q && !wr_taken |=> wr_valid_q && $stable(wr_q));
  a_beat_room :
  assert property (beat_wr_valid_q |-> beats_held < BeatCountW'(BeatDepth));
  beat_ptr_t beats_read_ahead;
  beat_ptr_t beats_readable;

  assign beats_read_ahead = beat_next_ptr_q - beat_head_ptr_q;
  assign beats_readable   = beat_written - beat_head_ptr_q;

  a_beat_offer_held :
  assert property (mem_wbeat_valid_o && !mem_wbeat_ready_i |=> mem_wbeat_valid_o);
  a_beat_offer_stable :
  assert property (mem_wbeat_valid_o && !mem_wbeat_ready_i |=> $stable(mem_wbeat_o));
  a_beats_ahead :
  assert property (beats_ahead <= AheadW'(AheadDepth));
  a_beat_wait_room :
  assert property (beat_ram_move |-> beat_wait_room);
  a_beat_read_queued :
  assert property (beat_rd_go |-> beats_read_ahead < beats_readable);
  a_beat_next_from_head :
  assert property (beats_read_ahead <= beats_written);
  a_pull_known :
  assert property (mem_wpull_i |-> pulls_q < PullW'(Cfg.MemWrDepth));
  a_pulls_match :
  assert property (pulls_q != '0 |-> pull_valid);
`endif

endmodule
