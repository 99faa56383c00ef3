// Data-store scheduler: books half-line accesses in order and runs them through D0 to D2.
module mxl_data_sched #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type line_req_t = mxl_pkg::line_req_t,
    parameter type xbar_rsp_t = mxl_pkg::xbar_rsp_t,
    parameter type err_t = mxl_pkg::err_t,
    parameter type op_t = mxl_slice_pkg::op_t,
    parameter type micro_t = mxl_slice_pkg::micro_t,
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned StrbW = Cfg.DataWidth / 8,
    localparam int unsigned EccW = mxl_pkg::EccW,
    localparam int unsigned SetW = $clog2(Cfg.NumSets),
    localparam int unsigned WayW = $clog2(Cfg.NumWays),
    localparam int unsigned DsAddrW = WayW + SetW,
    localparam int unsigned MshrIdxW = $clog2(Cfg.NumMshrs),
    localparam int unsigned WbbIdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned SlotW = mxl_slice_pkg::WslotW,
    localparam int unsigned QueueDepth = mxl_slice_pkg::OpQueueDepth,
    localparam int unsigned RoomW = $clog2(QueueDepth + 1),
    localparam int unsigned PortW = mxl_pkg::PortW,
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned GroupNum = mxl_slice_pkg::QueryGroups
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // BOOKING FROM S3
    input  logic                                           op_valid_i,
    input  op_t                                            op_i,
    output logic           [       RoomW-1:0]              op_room_o,
    // READS STILL TO BE CHECKED, PER QUERY GROUP
    output logic           [    GroupNum-1:0]              query_hit_o,
    output logic           [    GroupNum-1:0]              query_all_o,
    // FILL WORK, AHEAD OF BOOKED WORK
    input  logic                                           fill_valid_i,
    input  micro_t                                         fill_micro_i,
    output logic                                           fill_ready_o,
    // RESPONSE-QUEUE ROOM AND ERROR-RETRY ROOM
    input  logic           [Cfg.NumPorts-1:0]              rsp_room_i,
    output logic                                           rsp_book_o,
    output logic           [       PortW-1:0]              rsp_book_port_o,
    input  logic           [             2:0]              ecc_room_i,
    // DATA-STORE COMMAND FOR THE NEXT CYCLE, PER HALF
    output logic           [             1:0]              ds_req_o,
    output logic           [             1:0]              ds_we_o,
    output logic           [             1:0][DsAddrW-1:0] ds_addr_o,
    // READS FROM D0
    output logic                                           wbuf_rd_o,
    output logic           [       SlotW-1:0]              wbuf_rd_slot_o,
    output logic                                           wbuf_rd_half_o,
    output logic                                           fill_rd_o,
    output logic                                           mb_rd_o,
    output logic           [    MshrIdxW-1:0]              mshr_rd_idx_o,
    output logic                                           mshr_rd_half_o,
    output logic                                           wbb_rd_o,
    output logic           [     WbbIdxW-1:0]              wbb_rd_idx_o,
    output logic                                           wbb_rd_half_o,
    output logic                                           wbb_rd_done_o,
    input  logic           [             1:0]              wbb_rd_poison_i,
    // DATA IN D2
    input  logic           [       DataW-1:0]              ds_data_i,
    input  logic           [        EccW-1:0]              ds_syndrome_i,
    input  logic                                           ds_corr_i,
    input  logic                                           ds_uncorr_i,
    input  logic           [       DataW-1:0]              wbuf_data_i,
    input  logic           [       StrbW-1:0]              wbuf_strb_i,
    input  logic           [       DataW-1:0]              fill_data_i,
    input  logic           [       DataW-1:0]              mb_data_i,
    input  logic           [       StrbW-1:0]              mb_mask_i,
    input  logic                                           mb_held_i,
    output logic           [    MshrIdxW-1:0]              mb_held_idx_o,
    output logic                                           mb_held_half_o,
    input  logic           [       DataW-1:0]              wbb_data_i,
    // WRITE REGISTERS
    output logic           [       DataW-1:0]              ds_wr_data_o,
    output logic           [        EccW-1:0]              ds_wr_check_o,
    output logic           [       DataW-1:0]              wr_data_o,
    output logic                                           wbb_wr_o,
    output logic           [     WbbIdxW-1:0]              wbb_wr_idx_o,
    output logic                                           wbb_wr_half_o,
    output logic                                           wbb_wr_poison_o,
    output logic                                           mb_wr_o,
    output logic           [    MshrIdxW-1:0]              mb_wr_idx_o,
    output logic                                           mb_wr_half_o,
    output logic           [       StrbW-1:0]              mb_wr_mask_o,
    output logic                                           mb_wr_last_o,
    // RESULTS
    output logic                                           rsp_valid_o,
    output xbar_rsp_t                                      rsp_o,
    output logic                                           rsp_drop_o,
    output logic                                           wslot_free_o,
    output logic           [       SlotW-1:0]              wslot_free_idx_o,
    output logic                                           ecc_retry_o,
    output line_req_t                                      ecc_retry_req_o,
    output logic           [        WayW-1:0]              ecc_retry_way_o,
    output logic           [       SlotW-1:0]              ecc_retry_wslot_o,
    output logic                                           ecc_retry_scrub_o,  // invalidate only
    output logic                                           poison_ins_o,
    output logic           [       LineW-1:0]              poison_ins_line_o,
    output logic                                           poison_ins_half_o,
    output logic                                           hit_event_o,
    output mxl_pkg::part_t                                 hit_event_part_o,
    output logic                                           hit_event_pf_o,
    output logic                                           err_valid_o,
    output err_t                                           err_o
);

  import mxl_pkg::*;
  import mxl_slice_pkg::*;

  typedef struct packed {
    op_t              op;
    logic [OpIdW-1:0] id;
  } entry_t;

  // FILL SEEN
  // The miss side keeps offering a fill it could not hand over, so the fill
  // of the last cycle tells which set, way and merge buffer the fill of this
  // cycle needs. The fill window is then decided from registers alone, and
  // no path runs from the fill input to its ready.
  logic                  fill_seen_valid_q;
  micro_t                fill_seen_q;

  // OP QUEUE
  logic                  head_valid;
  logic                  bypass;
  op_t                   head_op;
  logic   [   OpIdW-1:0] head_id;
  entry_t                head;
  logic                  head_take;
  logic                  second_take;
  logic                  pop;
  logic                  second_valid;
  op_t                   second_op;
  logic   [   OpIdW-1:0] second_id;
  logic   [GroupNum-1:0] queue_hit;
  logic   [GroupNum-1:0] queue_all;
  logic                  queue_fill_conflict;
  logic                  queue_fill_any_conflict;
  logic   [         3:0] done_steps_q;  // steps of the head already issued

  mxl_data_queue #(
      .Cfg (Cfg),
      .op_t(op_t)
  ) u_queue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .op_valid_i         (op_valid_i),
      .op_i               (op_i),
      .op_room_o          (op_room_o),
      .head_valid_o       (head_valid),
      .head_bypass_o      (bypass),
      .head_op_o          (head_op),
      .head_id_o          (head_id),
      .head_take_i        (head_take),
      .second_take_i      (second_take),
      .pop_o              (pop),
      .second_valid_o     (second_valid),
      .second_op_o        (second_op),
      .second_id_o        (second_id),
      .query_hit_o        (queue_hit),
      .query_all_o        (queue_all),
      .fill_set_i         (fill_seen_q.op.set),
      .fill_way_i         (fill_seen_q.op.way),
      .fill_conflict_o    (queue_fill_conflict),
      .fill_any_conflict_o(queue_fill_any_conflict)
  );

  assign head = entry_t'{op: head_op, id: head_id};

  // STEPS OF THE HEAD OP
  // Steps 0 and 1 move a victim to the WBB, steps 2 and 3 are the op's own
  // halves, first half first.
  logic   [3:0] head_steps;
  logic   [3:0] head_left;
  logic   [3:0] step_onehot;
  logic   [1:0] step_idx;
  micro_t       head_micro;
  logic         head_last_step;

  always_comb begin
    head_steps    = '0;
    head_steps[0] = head.op.victim;
    head_steps[1] = head.op.victim;
    unique case (head.op.kind)
      OpAck: head_steps[2] = 1'b1;
      OpVictim: ;
      OpRead, OpWrite, OpWbbRead, OpMerge, OpScrub: begin
        head_steps[2] = |head.op.halves;
        head_steps[3] = &head.op.halves;
      end
    endcase
  end

  assign head_left = head_steps & ~(bypass ? 4'b0 : done_steps_q);

  always_comb begin
    step_onehot = '0;
    step_idx    = '0;
    for (int step = 3; step >= 0; step--) begin
      if (head_left[step]) begin
        step_onehot       = '0;
        step_onehot[step] = 1'b1;
        step_idx          = 2'(unsigned'(step));
      end
    end
  end

  assign head_last_step = (head_left & ~step_onehot) == '0;

  function automatic micro_t step_micro(entry_t entry, logic [1:0] step, logic last);
    micro_t micro;
    logic   main_half;
    main_half = (&entry.op.halves) ? (step[0] ? !entry.op.first : entry.op.first) :
        entry.op.halves[1];
    micro = '0;
    micro.op = entry.op;
    micro.op_id = entry.id;
    micro.other_sent = step == 2'd3;
    micro.count_hit = last && entry.op.hit_event;
    if (step < 2'd2) begin
      micro.kind = MicroVictim;
      micro.half = step[0];
    end else begin
      micro.half = main_half;
      unique case (entry.op.kind)
        OpRead: begin
          micro.kind     = MicroDsRead;
          micro.rsp      = 1'b1;
          micro.rsp_last = last;
        end
        OpWrite: begin
          micro.kind       = entry.op.full[main_half] ? MicroDsWrite : MicroDsRmw;
          micro.rsp        = last && entry.op.ack;
          micro.rsp_last   = 1'b1;
          micro.free_wslot = last;
        end
        OpWbbRead: begin
          micro.kind     = MicroWbbRead;
          micro.rsp      = 1'b1;
          micro.rsp_last = last;
        end
        OpMerge: begin
          micro.kind       = MicroMerge;
          micro.free_wslot = last;
          micro.rsp_last   = last;
        end
        OpScrub: micro.kind = MicroScrub;
        OpAck, OpVictim: begin
          micro.kind       = MicroAck;
          micro.rsp        = 1'b1;
          micro.rsp_last   = 1'b1;
          micro.free_wslot = entry.op.free_wslot;
        end
      endcase
    end
    return micro;
  endfunction

  assign head_micro = step_micro(head, step_idx, head_last_step);

  // OWN WRITE BESIDE THE VICTIM READ
  // A full half of a write may issue beside the victim read of the same or
  // the other half once the victim read of its own half has issued or issues
  // now. Its write reaches the macro three cycles after that read.
  logic   [3:0] own_onehot;
  logic   [1:0] own_step;
  logic         own_ready;
  logic         own_last;
  micro_t       own_micro;

  always_comb begin
    own_onehot = '0;
    own_step   = '0;
    for (int step = 3; step >= 2; step--) begin
      logic half;
      logic victim_read;  // of that half, issued before or now
      half = (&head.op.halves) ? ((step == 3) ? !head.op.first : head.op.first) : head.op.halves[1];
      victim_read = !head_left[{1'b0, half}] || step_onehot[{1'b0, half}];
      if (head_left[step] && head.op.full[half] && victim_read) begin
        own_onehot       = '0;
        own_onehot[step] = 1'b1;
        own_step         = 2'(unsigned'(step));
      end
    end
  end

  assign own_ready = head.op.kind == OpWrite && head_micro.kind == MicroVictim &&
      own_onehot != '0 && !(own_micro.rsp && !rsp_room_i[own_micro.op.port]);
  assign own_last = (head_left & ~step_onehot & ~own_onehot) == '0;
  assign own_micro = step_micro(head, own_step, own_last);

  // SECOND OP
  // One full half of a write queued right behind the head may be written
  // beside a read of the head. When the first half of a partial write is a
  // read-modify-write, the full other half goes ahead of it. A full last half
  // may follow only beside a victim read, which gives no beat, hit event or
  // slot release in D2, and the finished op then leaves the queue together
  // with the head.
  entry_t       second;
  logic         second_started_q;  // one half already issued beside the head
  logic         second_done_q;  // both halves issued beside the head
  logic         second_ready;
  logic   [1:0] second_first;
  logic   [1:0] second_step;
  micro_t       second_micro;

  assign second = entry_t'{op: second_op, id: second_id};
  assign second_first = second.op.full[second.op.first] ? 2'd2 : 2'd3;
  assign second_step = second_started_q ? {1'b1, !second_first[0]} : second_first;
  assign second_micro = step_micro(second, second_step, second_started_q);
  assign second_ready = second_valid && !second_done_q && second.op.kind == OpWrite &&
      !second.op.victim && (&second.op.halves) && (|second.op.full) &&
      !(second.op.set == head.op.set && second.op.way == head.op.way) &&
      (!second_started_q || (head_micro.kind == MicroVictim && second_micro.kind == MicroDsWrite &&
                             !(second_micro.rsp && !rsp_room_i[second_micro.op.port])));

  // PIPELINE REGISTERS
  logic   [2:0] stage_valid_q;  // D0, D1, D2
  micro_t       stage_q                               [3];
  logic   [2:0] stage_killed_q;
  logic   [1:0] wbb_poison_q;  // D2
  logic   [2:0] side_valid_q;  // write lane, D0 to D2
  micro_t       side_q                                [3];

  // HAZARDS
  logic         head_blocked;
  logic         fill_blocked;
  logic         merge_in_flight;
  logic   [2:0] reads_in_flight;
  micro_t       fill_seen_merged;

  // A fill may start to merge written bytes while it waits, so the seen
  // install is checked as if it did.
  always_comb begin
    fill_seen_merged = fill_seen_q;
    if (fill_seen_q.kind == MicroFill) begin
      fill_seen_merged.merged = 1'b1;
    end
  end

  mxl_data_hazard #(
      .Cfg    (Cfg),
      .micro_t(micro_t)
  ) u_hazard (
      .stage_valid_i    (stage_valid_q),
      .stage_i          (stage_q),
      .side_valid_i     (side_valid_q),
      .side_i           (side_q),
      .rsp_room_i       (rsp_room_i),
      .head_micro_i     (head_micro),
      .fill_micro_i     (fill_seen_merged),
      .head_blocked_o   (head_blocked),
      .fill_blocked_o   (fill_blocked),
      .merge_in_flight_o(merge_in_flight),
      .reads_in_flight_o(reads_in_flight)
  );

  function automatic logic killable(micro_e kind);
    return kind == MicroDsRead || kind == MicroDsWrite || kind == MicroDsRmw || kind == MicroScrub;
  endfunction

  // FILL WINDOW
  // A fill must not pass older booked work on its way and set. A fill that
  // was not seen last cycle may be any fill, so it waits for a queue with no
  // such work, no merge in flight and room on every port.
  logic fill_open;
  logic fill_open_seen;
  logic fill_open_any;

  assign fill_open_seen = !(queue_fill_conflict && fill_seen_q.kind == MicroFill) && !fill_blocked;
  assign fill_open_any = !queue_fill_any_conflict && !merge_in_flight && (&rsp_room_i);
  assign fill_open = fill_seen_valid_q ? fill_open_seen : fill_open_any;

  // ISSUE
  // The head lane takes any access. The write lane takes a fill, a write half
  // of the head op or a full half of the second op, and only beside a
  // head read that needs neither the data-store write register, the
  // write-data buffer nor the fill RAM, so every shared port still has one
  // user per cycle.
  logic kill;
  logic [OpIdW-1:0] kill_id;
  logic head_killed;
  logic head_retry;
  logic [2:0] checks_pending;
  logic head_ok;
  logic head_reads;
  logic fill_ok;
  logic fill_beside;
  logic fill_go;
  logic head_go;
  logic own_go;
  logic second_go;
  logic head_done;
  logic issue;
  micro_t issue_micro;
  logic side_issue;
  micro_t side_micro;

  assign head_killed = kill && head_valid && head.id == kill_id &&
      (head.op.kind == OpRead || head.op.kind == OpWrite || head.op.kind == OpScrub);
  assign head_retry = micro_may_retry(head_micro.kind, head_micro.op.dirty);
  // A registered retry is not yet counted in the retry queue's room.
  assign checks_pending = reads_in_flight + 3'(ecc_retry_o);
  assign head_ok = head_valid && !head_killed && !head_blocked && !(head_retry && ecc_room_i <= checks_pending);
  assign head_reads = head_micro.kind == MicroDsRead || head_micro.kind == MicroWbbRead ||
      head_micro.kind == MicroVictim;

  // A booking that arrives with an empty queue is not in the conflict search
  // yet, so the fill is not placed beside it on the same way.
  assign fill_ok = fill_valid_i && fill_open;
  assign fill_beside = fill_ok && fill_micro_i.kind == MicroFill && head_ok && head_reads &&
      !(bypass && head.op.set == fill_micro_i.op.set && head.op.way == fill_micro_i.op.way);
  assign fill_go = fill_ok;
  assign head_go = head_ok && (!fill_ok || fill_beside);
  assign own_go = head_go && !fill_beside && own_ready;
  assign second_go = head_go && head_reads && !fill_beside && !own_ready && second_ready;
  assign head_done = head_go && ((head_left & ~step_onehot & ~(own_go ? own_onehot : 4'b0)) == '0);

  assign fill_ready_o = fill_open;
  assign issue = fill_go || head_go;
  assign issue_micro = (fill_ok && !fill_beside) ? fill_micro_i : head_micro;
  assign side_issue = fill_beside || own_go || second_go;
  assign side_micro = fill_beside ? fill_micro_i : (own_go ? own_micro : second_micro);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_seen_valid_q <= 1'b0;
    end else begin
      fill_seen_valid_q <= fill_valid_i && !fill_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      fill_seen_q <= fill_micro_i;
    end
  end

  // QUEUE UPDATE
  assign head_take   = head_killed || head_done;
  assign second_take = second_done_q || (second_go && second_started_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_steps_q     <= '0;
      second_started_q <= 1'b0;
      second_done_q    <= 1'b0;
    end else begin
      if (pop) begin
        second_started_q <= 1'b0;
        second_done_q    <= 1'b0;
      end else if (second_go) begin
        second_started_q <= 1'b1;
        second_done_q    <= second_started_q;
      end

      if (pop) begin
        done_steps_q <= {second_first == 2'd3, second_first == 2'd2, 2'b00} &
            {4{(second_started_q || second_go) && !second_take}};
      end else if (bypass && head_take) begin
        done_steps_q <= '0;
      end else if (bypass) begin
        done_steps_q <= head_go ? (step_onehot | (own_go ? own_onehot : 4'b0)) : '0;
      end else if (head_go) begin
        done_steps_q <= done_steps_q | step_onehot | (own_go ? own_onehot : 4'b0);
      end
    end
  end

  // QUERY
  // A younger write to a set waits while a read of that set has not left D2.
  // The stages are counted a cycle ahead, as D0 and D1 move on to D1 and D2.
  // The access issued now is counted by the queue, which still holds it or
  // takes it as the booking of this cycle.
  logic [GroupNum-1:0] staged_hit_q;
  logic [GroupNum-1:0] staged_all_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_hit_q <= '0;
      staged_all_q <= '0;
    end else begin
      staged_hit_q <= '0;
      staged_all_q <= '0;
      for (int unsigned stage = 0; stage < 2; stage++) begin
        if (stage_valid_q[stage] && (stage_q[stage].kind == MicroDsRead ||
                                     stage_q[stage].kind == MicroScrub)) begin
          staged_hit_q[query_group(stage_q[stage].op.set)] <= 1'b1;
        end
        if (stage_valid_q[stage] && stage_q[stage].kind == MicroDsRmw && !stage_q[stage].op.dirty) begin
          staged_all_q[query_group(stage_q[stage].op.set)] <= 1'b1;
        end
      end
    end
  end

  assign query_hit_o = queue_hit | staged_hit_q;
  assign query_all_o = queue_all | staged_all_q;

  // D2
  micro_t d2;
  logic   d2_valid;
  logic   d2_killed;
  logic   d2_ds_write;

  assign d2             = stage_q[2];
  assign d2_valid       = stage_valid_q[2];
  assign d2_killed      = stage_killed_q[2];
  assign kill_id        = d2.op_id;
  assign mb_held_idx_o  = stage_q[1].op.mshr_idx;
  assign mb_held_half_o = stage_q[1].half;

  micro_t side_d2;
  logic   side_d2_valid;

  assign side_d2       = side_q[2];
  assign side_d2_valid = side_valid_q[2];

  mxl_data_check #(
      .Cfg       (Cfg),
      .line_req_t(line_req_t),
      .xbar_rsp_t(xbar_rsp_t),
      .err_t     (err_t),
      .micro_t   (micro_t)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .d2_valid_i       (d2_valid),
      .d2_killed_i      (d2_killed),
      .d2_i             (d2),
      .side_valid_i     (side_d2_valid),
      .side_i           (side_d2),
      .wbb_poison_i     (wbb_poison_q),
      .ds_data_i        (ds_data_i),
      .ds_syndrome_i    (ds_syndrome_i),
      .ds_corr_i        (ds_corr_i),
      .ds_uncorr_i      (ds_uncorr_i),
      .wbuf_data_i      (wbuf_data_i),
      .wbuf_strb_i      (wbuf_strb_i),
      .fill_data_i      (fill_data_i),
      .mb_data_i        (mb_data_i),
      .mb_mask_i        (mb_mask_i),
      .mb_held_i        (mb_held_i),
      .wbb_data_i       (wbb_data_i),
      .kill_o           (kill),
      .ds_write_o       (d2_ds_write),
      .ds_wr_data_o     (ds_wr_data_o),
      .ds_wr_check_o    (ds_wr_check_o),
      .wr_data_o        (wr_data_o),
      .wbb_wr_o         (wbb_wr_o),
      .wbb_wr_idx_o     (wbb_wr_idx_o),
      .wbb_wr_half_o    (wbb_wr_half_o),
      .wbb_wr_poison_o  (wbb_wr_poison_o),
      .mb_wr_o          (mb_wr_o),
      .mb_wr_idx_o      (mb_wr_idx_o),
      .mb_wr_half_o     (mb_wr_half_o),
      .mb_wr_mask_o     (mb_wr_mask_o),
      .mb_wr_last_o     (mb_wr_last_o),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .rsp_drop_o       (rsp_drop_o),
      .wslot_free_o     (wslot_free_o),
      .wslot_free_idx_o (wslot_free_idx_o),
      .ecc_retry_o      (ecc_retry_o),
      .ecc_retry_req_o  (ecc_retry_req_o),
      .ecc_retry_way_o  (ecc_retry_way_o),
      .ecc_retry_wslot_o(ecc_retry_wslot_o),
      .ecc_retry_scrub_o(ecc_retry_scrub_o),
      .poison_ins_o     (poison_ins_o),
      .poison_ins_line_o(poison_ins_line_o),
      .poison_ins_half_o(poison_ins_half_o),
      .hit_event_o      (hit_event_o),
      .hit_event_part_o (hit_event_part_o),
      .hit_event_pf_o   (hit_event_pf_o),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o)
  );

  // RAM COMMANDS
  // The two lanes never write the data store in the same cycle, because the
  // head access beside a write-lane access only reads.
  logic   [1:0] rd_next;
  logic   [1:0] wr_next;
  /* verilator lint_off UNUSEDSIGNAL */
  micro_t       writer;
  /* verilator lint_on UNUSEDSIGNAL */

  assign writer = side_d2_valid ? side_d2 : d2;

  mxl_data_cmd #(
      .Cfg    (Cfg),
      .micro_t(micro_t)
  ) u_cmd (
      .issue_i        (head_go),
      .issue_micro_i  (head_micro),
      .d0_valid_i     (stage_valid_q[0]),
      .d0_i           (stage_q[0]),
      .side_d0_valid_i(side_valid_q[0]),
      .side_d0_i      (side_q[0]),
      .ds_write_i     (d2_ds_write),
      .writer_i       (writer),
      .ds_req_o       (ds_req_o),
      .ds_we_o        (ds_we_o),
      .ds_addr_o      (ds_addr_o),
      .rd_next_o      (rd_next),
      .wr_next_o      (wr_next),
      .wbuf_rd_o      (wbuf_rd_o),
      .wbuf_rd_slot_o (wbuf_rd_slot_o),
      .wbuf_rd_half_o (wbuf_rd_half_o),
      .fill_rd_o      (fill_rd_o),
      .mb_rd_o        (mb_rd_o),
      .mshr_rd_idx_o  (mshr_rd_idx_o),
      .mshr_rd_half_o (mshr_rd_half_o),
      .wbb_rd_o       (wbb_rd_o),
      .wbb_rd_idx_o   (wbb_rd_idx_o),
      .wbb_rd_half_o  (wbb_rd_half_o),
      .wbb_rd_done_o  (wbb_rd_done_o)
  );

  // STAGES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= '0;
      stage_killed_q <= '0;
      side_valid_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1:0], issue};
      side_valid_q <= {side_valid_q[1:0], side_issue};
      stage_killed_q[0] <= 1'b0;
      stage_killed_q[1] <= stage_killed_q[0] || (kill && stage_q[0].op_id == kill_id && killable(
          stage_q[0].kind
      ));
      stage_killed_q[2] <= stage_killed_q[1] || (kill && stage_q[1].op_id == kill_id && killable(
          stage_q[1].kind
      ));
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0]   <= issue_micro;
    stage_q[1]   <= stage_q[0];
    stage_q[2]   <= stage_q[1];
    side_q[0]    <= side_micro;
    side_q[1]    <= side_q[0];
    side_q[2]    <= side_q[1];
    wbb_poison_q <= wbb_rd_poison_i;
  end

  // RESPONSE BOOKING
  // A response beat books its queue entry when its access is issued, so D2
  // never waits. A beat dropped in D2 gives the entry back. A write-lane
  // acknowledgement issues only beside a victim read, which has no beat.
  logic fill_alone;
  logic own_book;
  logic second_book;

  assign fill_alone = fill_ok && !fill_beside;
  assign own_book = own_go && own_micro.rsp;
  assign second_book = second_go && second_micro.rsp;
  assign rsp_book_o = (fill_alone && fill_micro_i.rsp) || (head_go && head_micro.rsp) || own_book ||
      second_book;
  assign rsp_book_port_o = own_book ? own_micro.op.port :
      (second_book ? second_micro.op.port :
      (fill_alone ? fill_micro_i.op.port : head_micro.op.port));

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_rsp_booked :
  assert property (rsp_book_o |-> rsp_room_i[rsp_book_port_o]);
  a_ds_port :
  assert property ((rd_next & wr_next) == '0);
  a_one_read :
  assert property (!(&rd_next));
  a_fill_unseen_safe :
  assert property (fill_go && !fill_seen_valid_q |->
                   !queue_fill_any_conflict && !merge_in_flight && (&rsp_room_i));
  a_fill_seen_held :
  assert property (fill_seen_valid_q |-> fill_valid_i && fill_micro_i.kind == fill_seen_q.kind &&
                   fill_micro_i.half == fill_seen_q.half && fill_micro_i.rsp == fill_seen_q.rsp &&
                   fill_micro_i.op.set == fill_seen_q.op.set &&
                   fill_micro_i.op.way == fill_seen_q.op.way &&
                   fill_micro_i.op.port == fill_seen_q.op.port &&
                   fill_micro_i.op.mshr_idx == fill_seen_q.op.mshr_idx);
  a_side_beside_read :
  assert property (side_issue |-> head_go && head_reads);
  a_side_quiet :
  assert property (side_issue && (side_micro.rsp || side_micro.count_hit || side_micro.free_wslot)
                   |-> head_micro.kind == MicroVictim);
  a_side_writes :
  assert property (side_issue |-> side_micro.kind == MicroDsWrite || side_micro.kind == MicroFill);
  a_one_writer :
  assert property (side_d2_valid |-> !(d2_valid && micro_wr_loc(d2).space == LocDs));
  for (genvar stage = 0; stage < 3; stage++) begin : g_query_covers
    a_query_covers_stage :
    assert property (stage_valid_q[stage] |-> (query_hit_o[query_group(
        stage_q[stage].op.set
    )] || !(stage_q[stage].kind inside {MicroDsRead, MicroScrub})) && (query_all_o[query_group(
        stage_q[stage].op.set
    )] || !(stage_q[stage].kind == MicroDsRmw && !stage_q[stage].op.dirty)));
  end
  a_done_second_waits :
  assert property (second_done_q |-> second_valid);
  a_one_book :
  assert property ($onehot0(
      {(fill_alone && fill_micro_i.rsp), (head_go && head_micro.rsp), own_book, second_book}
  ));
  c_second_whole_beside_head :
  cover property (second_go && second_started_q);
  c_partial_beside_read :
  cover property (second_go && (second_micro.op.halves & ~second_micro.op.full) != '0);
  c_read_beside_write :
  cover property ((rd_next != '0) && (wr_next != '0));
`endif

endmodule
