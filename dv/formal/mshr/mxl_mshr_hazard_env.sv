// Slice pipeline and memory around one MSHR file, for the hazard proof.
module mxl_mshr_hazard_env #(
`ifdef MXL_FORMAL_SMALL
    parameter int unsigned NumMshrs = 2,
    parameter int unsigned NumStore = 2,
`else
    parameter int unsigned NumMshrs = 4,
    parameter int unsigned NumStore = 4,
`endif
    parameter bit Fair = 1'b0,  // the progress task's fairness assumptions
    parameter bit Invariants = 1'b0,  // state invariants for the induction task
    parameter int unsigned ProgressBound = 24
) (
    input logic clk_i,
    input logic rst_ni,
    // S0 CHOICES
    input logic s0_req_i,
    input logic s0_write_i,
    input logic s0_pf_i,
    input logic [2:0] s0_line_sel_i,
    input logic s0_pass_i,
    // S3 CHOICES
    input logic s3_act_i,  // the request's other checks pass
    input logic [$clog2(NumMshrs)-1:0] alloc_pick_i,
    input logic alloc_has_way_i,
    input logic alloc_way_i,
    input logic alloc_crit_i,
    input logic [1:0] target_halves_i,
    input logic target_crit_i,
    input logic [1:0] wmerge_tag_i,
    input logic [1:0] wmerge_halves_i,
    // DATA PIPELINE
    input logic mb_wr_i,
    input logic [$clog2(NumMshrs)-1:0] mb_wr_idx_i,
    input logic mb_wr_half_i,
    input logic mb_wr_last_i,
    input logic fill_ready_i,
    // MEMORY
    input logic issue_fetch_i,
    input logic issue_wthru_i,
    input logic [$clog2(NumMshrs)-1:0] issue_idx_i,
    input logic rsp_valid_i,
    input logic rsp_write_i,
    input logic [$clog2(NumMshrs)-1:0] rsp_idx_i,
    input logic rsp_slverr_i
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  function automatic mxl_cfg_t formal_cfg();
    mxl_cfg_t cfg;
    cfg           = MxlLayoutCfg;
    cfg.NumMshrs  = NumMshrs;
    cfg.NumSlices = 2;
    cfg.NumSets   = 2;
    cfg.NumWays   = 2;
    cfg.AddrWidth = 9;
    return cfg;
  endfunction

  localparam mxl_cfg_t Cfg = formal_cfg();
  localparam int unsigned IdxW = $clog2(NumMshrs);
  localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes));
  localparam int unsigned SetW = $clog2(Cfg.NumSets);
  localparam int unsigned WayW = $clog2(Cfg.NumWays);
  localparam int unsigned CountW = $clog2(NumMshrs + 1);
  localparam int unsigned NumSliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned OwedW = $clog2(NumStore + 2);

  // RESET
  // The first cycle is in reset and no later one is.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // MSHR FILE PORTS
  logic [LineW-1:0] cam_line;
  logic cam_hit;
  logic [IdxW-1:0] cam_idx;
  logic [SetW-1:0] cam_set;
  logic [Cfg.NumWays-1:0] reserved_ways;
  logic [NumMshrs-1:0] busy;
  logic [CountW-1:0] busy_count;
  logic [IdxW-1:0] view_idx;
  mshr_kind_e view_kind;
  logic view_closed;
  logic view_wmerged;
  logic view_targets_full;
  logic view_has_way;
  logic [WayW-1:0] view_way;
  logic view_fill_err;
  logic view_wtargets_full;
  logic alloc;
  logic [IdxW-1:0] alloc_idx;
  logic [LineW-1:0] alloc_line;
  mshr_kind_e alloc_kind;
  logic alloc_has_way;
  logic [WayW-1:0] alloc_way;
  logic target;
  logic [IdxW-1:0] target_idx;
  logic wmerge;
  logic [IdxW-1:0] wmerge_idx;
  logic pass;
  logic [IdxW-1:0] pass_idx;
  logic s3_match;
  logic [IdxW-1:0] s3_match_idx;
  logic [NumMshrs-1:0] pin;
  logic done_valid;
  logic [IdxW-1:0] done_idx;
  logic [LineW-1:0] done_line;
  logic done_take;
  logic [Cfg.DataWidth-1:0] fill_rd_data;
  logic mb_held;
  logic beat_rd_gnt;
  logic [Cfg.DataWidth-1:0] mb_rd_data;
  logic [Cfg.DataWidth/8-1:0] mb_rd_mask;
  logic [1:0] beat_halves;
  logic fill_valid;
  micro_t fill_micro;
  logic fill_ready;
  logic [NumMshrs-1:0] fetch_pending;
  logic [NumMshrs-1:0] wthru_pending;
  logic fetch_issued;
  logic wthru_issued;
  logic [IdxW-1:0] mem_view_idx;
  logic [LineW-1:0] mem_view_line;
  logic mem_view_crit;
  logic mem_rsp_valid;
  mem_rsp_t mem_rsp;
  logic [NumMshrs-1:0] free;
  logic err_valid;
  err_kind_e err_kind;
  logic [LineW-1:0] err_line;
  axi_resp_e err_resp;

  // PIPELINE S0 TO S3
  typedef struct packed {
    logic valid;
    logic pass;
    logic write;
    logic pf;
    logic [LineW-1:0] line;
    logic hit;
    logic [IdxW-1:0] idx;
    logic [Cfg.NumWays-1:0] reserved;
  } stage_t;

  stage_t s0;
  stage_t s1_q;
  stage_t s2_q;
  stage_t s3_q;
  logic [SetW-1:0] s0_set;
  logic [SetW-1:0] s1_set;
  logic [SetW-1:0] s2_set;
  logic [SetW-1:0] s3_set;
  logic set_busy;
  logic go;

  function automatic logic [SetW-1:0] set_of(logic [LineW-1:0] line);
    return line[NumSliceBits+:SetW];
  endfunction

  // A request stays in S0 while an older one to its set is in S1 to S3.
  assign s0.line = s0_pass_i ? done_line : LineW'(s0_line_sel_i);
  assign s0_set = set_of(s0.line);
  assign s1_set = set_of(s1_q.line);
  assign s2_set = set_of(s2_q.line);
  assign s3_set = set_of(s3_q.line);
  assign set_busy = (s1_q.valid && s1_set == s0_set) || (s2_q.valid && s2_set == s0_set) ||
      (s3_q.valid && s3_set == s0_set);
  assign go = (s0_pass_i ? done_valid : s0_req_i) && !set_busy;

  assign cam_line = s0.line;
  assign cam_set = set_of(s0.line);
  assign done_take = go && s0_pass_i;

  assign s0.valid = go;
  assign s0.pass = s0_pass_i;
  assign s0.write = s0_write_i && !s0_pf_i;
  assign s0.pf = s0_pf_i;
  assign s0.hit = s0_pass_i || cam_hit;
  assign s0.idx = s0_pass_i ? done_idx : cam_idx;
  assign s0.reserved = reserved_ways;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
    end else begin
      s1_q <= s0;
      s2_q <= s1_q;
      s3_q <= s2_q;
    end
  end

  always_comb begin
    pin = '0;
    if (s1_q.valid && s1_q.hit) pin[s1_q.idx] = 1'b1;
    if (s2_q.valid && s2_q.hit) pin[s2_q.idx] = 1'b1;
    if (s3_q.valid && s3_q.hit) pin[s3_q.idx] = 1'b1;
  end

  assign view_idx = s1_q.idx;
  assign s3_match = s3_q.valid && s3_q.hit;
  assign s3_match_idx = s3_q.idx;

  // TARGETS
  // Only the fields that steer the fill engine are left free. A merged write
  // is named by a two-bit response tag.
  target_t target_read;
  target_t wmerge_target;

  always_comb begin
    target_read                = '0;
    target_read.halves         = target_halves_i;
    target_read.crit           = target_crit_i;
    wmerge_target              = '0;
    wmerge_target.rsp_tag[1:0] = wmerge_tag_i;
  end

  // S3 DECISION
  // The view of the entry matched in S1 is registered in S2, as the slice's
  // S3 registers what it allows for S4.
  logic [IdxW-1:0] view_s3_idx_q;
  logic view_closed_q;
  logic view_wmerged_q;
  mshr_kind_e view_kind_q;
  logic view_has_way_q;
  logic view_targets_full_q;
  logic [WayW-1:0] view_way_q;
  logic view_wtargets_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_s3_idx_q        <= '0;
      view_closed_q        <= 1'b0;
      view_wmerged_q       <= 1'b0;
      view_kind_q          <= MshrRead;
      view_has_way_q       <= 1'b0;
      view_targets_full_q  <= 1'b0;
      view_way_q           <= '0;
      view_wtargets_full_q <= 1'b0;
    end else begin
      view_s3_idx_q        <= u_file.view_idx_q;
      view_closed_q        <= view_closed;
      view_wmerged_q       <= view_wmerged;
      view_kind_q          <= view_kind;
      view_has_way_q       <= view_has_way;
      view_targets_full_q  <= view_targets_full;
      view_way_q           <= view_way;
      view_wtargets_full_q <= view_wtargets_full;
    end
  end

  logic s3_req;
  logic read_hit_ok;
  logic write_hit_ok;
  logic way_ok;

  assign read_hit_ok = view_kind_q != MshrWriteThru && !view_closed_q && !view_wmerged_q &&
      !view_targets_full_q;
  assign write_hit_ok = view_kind_q != MshrWriteThru && view_has_way_q && !view_closed_q &&
      !view_wtargets_full_q;
  assign s3_req = s3_q.valid && !s3_q.pass && s3_act_i;
  assign way_ok = !alloc_has_way || s3_q.write || !s3_q.reserved[alloc_way_i];

  assign pass = s3_q.valid && s3_q.pass;
  assign pass_idx = s3_q.idx;
  assign alloc = s3_req && !s3_q.hit && !busy[alloc_pick_i] && way_ok;
  assign alloc_idx = alloc_pick_i;
  assign alloc_line = s3_q.line;
  assign alloc_kind = s3_q.write ? MshrWriteThru : s3_q.pf ? MshrPrefetch : MshrRead;
  assign alloc_has_way = alloc_has_way_i && !s3_q.write;
  assign alloc_way = WayW'(alloc_way_i);
  assign target = s3_req && !s3_q.write && !s3_q.pf && (s3_q.hit ? read_hit_ok : alloc);
  assign target_idx = s3_q.hit ? s3_q.idx : alloc_idx;
  assign wmerge = s3_req && s3_q.write && (s3_q.hit ? write_hit_ok : alloc);
  assign wmerge_idx = s3_q.hit ? s3_q.idx : alloc_idx;

  // MERGE DATA
  // Every merge writes its bytes later, ending with a last beat.
  logic [OwedW-1:0] data_owed_q[NumMshrs];
  logic mb_wr;
  logic [NumMshrs-1:0] data_owed;

  always_comb begin
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      data_owed[idx] = data_owed_q[idx] != '0;
    end
  end

  assign mb_wr = mb_wr_i && data_owed[mb_wr_idx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        data_owed_q[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        logic merge_in;
        logic write_out;
        merge_in  = wmerge && 32'(wmerge_idx) == idx;
        write_out = mb_wr && mb_wr_last_i && 32'(mb_wr_idx_i) == idx;
        if (alloc && 32'(alloc_idx) == idx) begin
          data_owed_q[idx] <= OwedW'(merge_in);
        end else begin
          data_owed_q[idx] <= data_owed_q[idx] + OwedW'(merge_in) - OwedW'(write_out);
        end
      end
    end
  end

  // MEMORY
  // A read returns two beats and a write one B, each in any later cycle.
  logic [NumMshrs-1:0] rd_out_q;
  logic [NumMshrs-1:0] rd_beat_q;
  logic [NumMshrs-1:0] wr_out_q;

  assign fetch_issued  = issue_fetch_i && fetch_pending[issue_idx_i];
  assign wthru_issued  = issue_wthru_i && !issue_fetch_i && wthru_pending[issue_idx_i];

  assign mem_rsp_valid = rsp_valid_i && (rsp_write_i ? wr_out_q[rsp_idx_i] : rd_out_q[rsp_idx_i]);
  always_comb begin
    mem_rsp       = '0;
    mem_rsp.write = rsp_write_i;
    mem_rsp.src   = MemSrcMshr;
    mem_rsp.idx   = MemIdxW'(rsp_idx_i);
    mem_rsp.resp  = rsp_slverr_i ? RespSlverr : RespOkay;
    mem_rsp.last  = rsp_write_i || rd_beat_q[rsp_idx_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q  <= '0;
      rd_beat_q <= '0;
      wr_out_q  <= '0;
    end else begin
      if (fetch_issued) begin
        rd_out_q[issue_idx_i]  <= 1'b1;
        rd_beat_q[issue_idx_i] <= 1'b0;
      end
      if (wthru_issued) begin
        wr_out_q[issue_idx_i] <= 1'b1;
      end
      if (mem_rsp_valid && !rsp_write_i) begin
        rd_beat_q[rsp_idx_i] <= !rd_beat_q[rsp_idx_i];
        if (rd_beat_q[rsp_idx_i]) begin
          rd_out_q[rsp_idx_i] <= 1'b0;
        end
      end
      if (mem_rsp_valid && rsp_write_i) begin
        wr_out_q[rsp_idx_i] <= 1'b0;
      end
    end
  end

  // The data pipeline takes fill work only when it is offered.
  assign fill_ready   = fill_ready_i && fill_valid;

  assign mem_view_idx = issue_idx_i;

  // DESIGN
  mxl_mshr_file #(
      .Cfg     (Cfg),
      .NumStore(NumStore)
  ) u_file (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cam_line_i          (cam_line),
      .cam_hit_o           (cam_hit),
      .cam_idx_o           (cam_idx),
      .cam_set_i           (cam_set),
      .reserved_ways_o     (reserved_ways),
      .busy_o              (busy),
      .busy_count_o        (busy_count),
      .view_idx_i          (view_idx),
      .view_kind_o         (view_kind),
      .view_closed_o       (view_closed),
      .view_wmerged_o      (view_wmerged),
      .view_targets_full_o (view_targets_full),
      .view_has_way_o      (view_has_way),
      .view_way_o          (view_way),
      .view_fill_err_o     (view_fill_err),
      .view_wtargets_full_o(view_wtargets_full),
      .alloc_i             (alloc),
      .alloc_idx_i         (alloc_idx),
      .alloc_line_i        (alloc_line),
      .alloc_kind_i        (alloc_kind),
      .alloc_has_way_i     (alloc_has_way),
      .alloc_way_i         (alloc_way),
      .alloc_crit_i        (alloc_crit_i),
      .target_i            (target),
      .target_idx_i        (target_idx),
      .target_read_i       (target_read),
      .wmerge_i            (wmerge),
      .wmerge_idx_i        (wmerge_idx),
      .wmerge_target_i     (wmerge_target),
      .wmerge_halves_i     (wmerge_halves_i),
      .pass_i              (pass),
      .pass_idx_i          (pass_idx),
      .s3_match_i          (s3_match),
      .s3_match_idx_i      (s3_match_idx),
      .pin_i               (pin),
      .done_valid_o        (done_valid),
      .done_idx_o          (done_idx),
      .done_line_o         (done_line),
      .done_take_i         (done_take),
      .mb_wr_i             (mb_wr),
      .mb_wr_idx_i         (mb_wr_idx_i),
      .mb_wr_half_i        (mb_wr_half_i),
      .mb_wr_data_i        ('0),
      .mb_wr_mask_i        ('0),
      .mb_wr_last_i        (mb_wr_last_i),
      .mb_held_idx_i       ('0),
      .mb_held_half_i      (1'b0),
      .mb_held_o           (mb_held),
      .fill_rd_i           (1'b0),
      .fill_rd_idx_i       ('0),
      .fill_rd_half_i      (1'b0),
      .fill_rd_data_o      (fill_rd_data),
      .mb_rd_i             (1'b0),
      .mb_rd_idx_i         ('0),
      .mb_rd_half_i        (1'b0),
      .beat_rd_i           (1'b0),
      .beat_rd_idx_i       ('0),
      .beat_rd_half_i      (1'b0),
      .beat_rd_gnt_o       (beat_rd_gnt),
      .mb_rd_data_o        (mb_rd_data),
      .mb_rd_mask_o        (mb_rd_mask),
      .beat_halves_o       (beat_halves),
      .fill_valid_o        (fill_valid),
      .fill_micro_o        (fill_micro),
      .fill_ready_i        (fill_ready),
      .fetch_pending_o     (fetch_pending),
      .wthru_pending_o     (wthru_pending),
      .fetch_issued_i      (fetch_issued),
      .wthru_issued_i      (wthru_issued),
      .issued_idx_i        (issue_idx_i),
      .mem_view_idx_i      (mem_view_idx),
      .mem_view_line_o     (mem_view_line),
      .mem_view_crit_o     (mem_view_crit),
      .mem_rsp_valid_i     (mem_rsp_valid),
      .mem_rsp_i           (mem_rsp),
      .free_o              (free),
      .err_valid_o         (err_valid),
      .err_kind_o          (err_kind),
      .err_line_o          (err_line),
      .err_resp_o          (err_resp)
  );

  // FAIRNESS
  // For the progress task the data pipeline takes every fill step, merged
  // bytes are written as soon as they are owed, and S0 takes a waiting tag
  // pass whenever its set is free.
  logic [SetW-1:0] pass_set;
  logic pass_set_busy;

  assign pass_set = set_of(done_line);
  assign pass_set_busy = (s1_q.valid && s1_set == pass_set) || (s2_q.valid && s2_set == pass_set) ||
      (s3_q.valid && s3_set == pass_set);

  always_comb begin
    if (Fair && rst_ni) begin
      assume (fill_ready_i);
      assume (!(|data_owed) || (mb_wr_i && mb_wr_last_i && data_owed[mb_wr_idx_i]));
      assume (!(done_valid && !pass_set_busy) || s0_pass_i);
    end
  end

  // PROPERTIES
  // The checker is the one bound into the MSHR file of the slice testbench.
  mxl_mshr_checker #(
      .Cfg          (Cfg),
      .mem_rsp_t    (mem_rsp_t),
      .target_t     (target_t),
      .micro_t      (micro_t),
      .NumStore     (NumStore),
      .ProgressBound(Fair ? ProgressBound : 0),
      .Invariants   (Invariants)
  ) u_checker (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_q(u_file.valid_q),
      .line_q(u_file.line_q),
      .has_way_q(u_file.has_way_q),
      .way_q(u_file.way_q),
      .free_o(free),
      .pin_i(pin),
      .mb_pending(u_file.mb_pending),
      .fetch_pending_o(fetch_pending),
      .wthru_pending_o(wthru_pending),
      .alloc_i(alloc),
      .alloc_idx_i(alloc_idx),
      .wmerge_i(wmerge),
      .wmerge_idx_i(wmerge_idx),
      .target_i(target),
      .target_idx_i(target_idx),
      .tvalid_q(u_file.tvalid_q),
      .fetch_issued_i(fetch_issued),
      .wthru_issued_i(wthru_issued),
      .issued_idx_i(issue_idx_i),
      .mem_rsp_valid_i(mem_rsp_valid),
      .mem_rsp_i(mem_rsp),
      .err_valid_o(err_valid),
      .wpending(u_file.wpending),
      .ack_pop(u_file.ack_pop),
      .cur_idx(u_file.cur_idx),
      .ack_target(u_file.ack_target),
      .fill_valid_o(fill_valid),
      .fill_micro_o(fill_micro),
      .fill_ready_i(fill_ready),
      .fill_may_start (u_file.u_fill.event_valid &&
                       (!u_file.u_fill.cur_valid_q || u_file.u_fill.cur_finish) &&
                       !u_file.u_fill.head_view_i.merge_pending),
      .fill_start(u_file.u_fill.start),
      .wfirst_valid(u_file.u_wlist.first_valid_q),
      .wlist_valid(u_file.u_wlist.list_valid_q),
      .whead(u_file.u_wlist.head_q),
      .wtail(u_file.u_wlist.tail_q),
      .wnext(u_file.u_wlist.next_q),
      .wfree(u_file.u_wlist.free_q),
      .wfree_count(u_file.u_wlist.free_count_q),
      .kind_q(u_file.kind_q),
      .fetch_done_q(u_file.fetch_done_q),
      .wthru_done_q(u_file.wthru_done_q),
      .wmerged_q(u_file.wmerged_q),
      .half_resp_q(u_file.half_resp_q),
      .free_pend_q(u_file.free_pend_q),
      .done_valid_o(u_file.done_valid_o),
      .done_idx_o(u_file.done_idx_o),
      .done_line_o(u_file.done_line_o),
      .done_queue(u_file.u_done.u_fifo.mem_q),
      .done_rd_ptr(u_file.u_done.u_fifo.rd_ptr_q),
      .done_wr_ptr(u_file.u_done.u_fifo.wr_ptr_q),
      .done_count(u_file.u_done.u_fifo.count_q),
      .closed_q(u_file.closed_q),
      .half_done_q(u_file.half_done_q),
      .event_queue(u_file.u_fill.u_events.mem_q),
      .event_rd_ptr(u_file.u_fill.u_events.rd_ptr_q),
      .event_wr_ptr(u_file.u_fill.u_events.wr_ptr_q),
      .event_count(u_file.u_fill.u_events.count_q),
      .cur_valid_q(u_file.u_fill.cur_valid_q),
      .cur_event(u_file.u_fill.cur_q),
      .cur_other_done_q(u_file.u_fill.cur_other_done_q),
      .todo_q(u_file.u_fill.todo_q)
  );

  // A first beat closes its entry in the cycle after it arrives.
  logic [NumMshrs-1:0] closed_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_before_q <= '0;
    end else begin
      closed_before_q <= u_file.closed_q;
    end
  end

  // INDUCTION INVARIANTS
  // These relate the harness's own pipeline and memory model to the MSHR
  // file, so they have no counterpart in the slice testbench.
  function automatic logic [Cfg.NumWays-1:0] reserved_in(logic [SetW-1:0] set);
    logic [Cfg.NumWays-1:0] ways;
    ways = '0;
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      if (u_file.valid_q[idx] && u_file.has_way_q[idx] && set_of(u_file.line_q[idx]) == set) begin
        ways[u_file.way_q[idx]] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic logic stage_hit_ok(stage_t stage);
    return !(stage.valid && stage.hit) ||
        (u_file.valid_q[stage.idx] && u_file.line_q[stage.idx] == stage.line);
  endfunction

  function automatic logic stage_pass_ok(stage_t stage);
    return !(stage.valid && stage.pass) ||
        (stage.hit && u_checker.queued_times[stage.idx] == '0 && u_checker.pass_ready(stage.idx) &&
        !u_file.free_pend_q[stage.idx] && u_checker.pending_times[stage.idx][0] == '0 &&
        u_checker.pending_times[stage.idx][1] == '0 && u_checker.pending_times[stage.idx][2] == '0);
  endfunction

  function automatic logic stage_miss_ok(stage_t stage);
    logic ok;
    ok = !(stage.write && stage.pf);
    ok = ok && (!(stage.valid && !stage.pass) ||
                (reserved_in(set_of(stage.line)) & ~stage.reserved) == '0);
    if (stage.valid && !stage.hit) begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        if (u_file.valid_q[idx] && u_file.line_q[idx] == stage.line) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  logic stages_hit_ok;
  logic stages_pass_ok;
  logic stages_miss_ok;

  assign stages_hit_ok  = stage_hit_ok(s1_q) && stage_hit_ok(s2_q) && stage_hit_ok(s3_q);
  assign stages_pass_ok = stage_pass_ok(s1_q) && stage_pass_ok(s2_q) && stage_pass_ok(s3_q);
  assign stages_miss_ok = stage_miss_ok(s1_q) && stage_miss_ok(s2_q) && stage_miss_ok(s3_q);

  if (Invariants) begin : g_invariants
    a_stage_sets_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(s1_q.valid && s2_q.valid && s1_set == s2_set) &&
                     !(s1_q.valid && s3_q.valid && s1_set == s3_set) &&
                     !(s2_q.valid && s3_q.valid && s2_set == s3_set));
    a_stage_hits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stages_hit_ok);
    a_stage_passes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stages_pass_ok);
    a_stage_misses :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stages_miss_ok);

    for (genvar i = 0; i < NumMshrs; i++) begin : g_entry
      logic [1:0] seen;  // halves returned, pending or installed

      assign seen[0] = u_checker.pending_times[i][0] != '0 || u_file.half_done_q[i][0];
      assign seen[1] = u_checker.pending_times[i][1] != '0 || u_file.half_done_q[i][1];

      a_data_owed_model :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       32'(data_owed_q[i]) == 32'(u_file.u_merge_buf.pending_q[i]));
      a_fresh_close_unstarted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !u_file.closed_q[i] || closed_before_q[i] ||
                       (u_file.half_done_q[i] == '0 &&
                        !(u_file.u_fill.cur_valid_q && u_file.u_fill.cur_q.idx == IdxW'(i))));
      a_beats_seen :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !rd_out_q[i] || (rd_beat_q[i] ?
                                        (seen == (2'b01 << u_file.crit_q[i]) && u_file.closed_q[i]) :
                                        (seen == '0 && !u_file.closed_q[i])));
    end

    // The file's own view assertion is compiled out under SYNTHESIS, so it is
    // repeated here. A first beat in the cycle after the view may close the
    // entry unseen.
    a_view_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(s3_q.valid && s3_q.hit) ||
                     (view_s3_idx_q == s3_q.idx &&
                      (view_closed_q == u_file.closed_q[s3_q.idx] ||
                       !closed_before_q[s3_q.idx]) &&
                      view_wmerged_q == u_file.wmerged_q[s3_q.idx] &&
                      view_kind_q == u_file.kind_q[s3_q.idx] &&
                      view_has_way_q == u_file.has_way_q[s3_q.idx] &&
                      view_targets_full_q == (&u_file.tvalid_q[s3_q.idx]) &&
                      view_way_q == u_file.way_q[s3_q.idx] &&
                      (view_wtargets_full_q || !u_file.wpending[s3_q.idx] ||
                       u_file.u_wlist.free_count_q != '0)));
    a_memory_model :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rd_out_q == u_checker.read_out_q && wr_out_q == u_checker.write_out_q);
  end

  // REACH
  // Cover points show what the bounded depth reaches.
  logic [NumMshrs-1:0] freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      freed_q <= freed_q | free;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      c_ack : cover (u_checker.ack_taken);
      c_reuse : cover (alloc && freed_q[alloc_idx]);
      c_pass_to_write_through : cover (pass && u_file.pass_to_wthru);
      c_merged_entry_frees : cover ((free & u_file.wmerged_q) != '0);
      c_start_held_back : cover (u_checker.held_back_q);
    end
  end

endmodule
