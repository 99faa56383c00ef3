// Maintenance engine: runs one clean, invalidate, way-disable or trim operation at a time.
module mxl_maint #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    parameter type maint_req_t = mxl_pkg::maint_req_t,
    parameter type maint_status_t = mxl_pkg::maint_status_t,
    parameter type maint_cmd_t = mxl_pkg::maint_cmd_t,
    parameter type cfg_bcast_t = mxl_pkg::cfg_bcast_t,
    localparam int unsigned NumSlices = Cfg.NumSlices,
    localparam int unsigned NumWays = Cfg.NumWays,
    localparam int unsigned PwrGroups = Cfg.NumWays / Cfg.PwrGroupWays
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Only the hash mode, way disable, partition masks and wake time are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_bcast_t                    cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // CONTROL
    input  logic                          req_valid_i,
    input  maint_req_t                    req_i,
    output logic                          req_ready_o,
    output maint_status_t                 status_o,
    // SLICES
    output logic          [NumSlices-1:0] slice_valid_o,
    output maint_cmd_t                    slice_cmd_o,
    input  logic          [NumSlices-1:0] slice_ready_i,
    input  logic          [NumSlices-1:0] slice_done_i,
    input  logic          [NumSlices-1:0] slice_wb_err_i,
    // POWER
    output logic          [  NumWays-1:0] way_hold_o,
    output logic          [PwrGroups-1:0] pwr_down_o
);

  import mxl_pkg::*;
  localparam int unsigned GroupWays = Cfg.PwrGroupWays;
  // A partition-table write reaches the broadcast a few cycles after the
  // request for its trim, so Begin waits that long and then reads the mask.
  localparam logic [2:0] Settle = 3'd4;
  // A range of more lines than the cache holds is walked set by set instead.
  localparam line_addr_t CacheLines = line_addr_t'(Cfg.NumSlices * Cfg.NumSets * Cfg.NumWays);

  if (Cfg.NumSlices != MxlCfg.NumSlices || Cfg.NumWays != MxlCfg.NumWays) begin : g_cfg_check
    $error("mxl_maint: Cfg must match the package build");
  end

  typedef enum logic [2:0] {
    StIdle,
    StBegin,
    StLines,
    StEnd,
    StWait,
    StDone
  } state_e;

  // OPERATION REGISTERS
  state_e                       state_q;
  maint_op_e                    op_q;
  maint_scope_e                 scope_q;
  line_addr_t                   line_q;
  line_addr_t                   last_q;
  part_t                        part_q;
  slice_t                       slice_q;
  set_t                         set_q;
  way_t                         way_q;
  logic         [  NumWays-1:0] ways_q;
  logic         [NumSlices-1:0] sent_q;  // slices that took the broadcast step
  logic         [NumSlices-1:0] done_q;
  logic                         wb_err_q;
  logic         [  NumWays-1:0] walked_q;  // disabled ways whose walk has completed
  logic         [  NumWays-1:0] hold_q;
  logic         [         15:0] wake_q;
  logic         [          2:0] settle_q;

  // START
  logic                         start_req;
  logic                         range_empty;
  logic         [  NumWays-1:0] req_ways;
  logic                         cfg_seen;

  assign req_ready_o = state_q == StIdle;
  assign start_req   = req_ready_o && req_valid_i;
  assign range_empty = req_i.scope == ScopeLine && req_i.last < req_i.first;

  always_comb begin
    req_ways = '1;
    unique case (req_i.scope)
      ScopeSetWay: begin
        req_ways            = '0;
        req_ways[req_i.way] = 1'b1;
      end
      ScopeTrim: req_ways = ~cfg_i.part[req_i.part].way_mask;
      ScopeWayDisable: req_ways = req_i.ways;
      ScopeLine: req_ways = '0;
      ScopePartition, ScopeAll, ScopeRange: ;
    endcase
  end

  // BROADCAST FIELDS ON THE OUTPUT PATHS
  // The block's outputs are driven from registers only, so the fields that
  // steer the slice commands are taken a cycle late. The hash mode never
  // changes during an operation, and Begin waits for Settle cycles anyway.
  logic               hash_plain_q;
  logic [NumWays-1:0] way_disable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_plain_q  <= 1'b0;
      way_disable_q <= '0;
    end else begin
      hash_plain_q  <= cfg_i.hash_plain;
      way_disable_q <= cfg_i.way_disable;
    end
  end

  // SLICE COMMANDS
  slice_t                 line_slice;
  logic   [NumSlices-1:0] sent_now;
  logic                   all_sent;
  logic   [NumSlices-1:0] done_now;
  logic                   line_sent;

  assign line_slice = mxl_slice_of(line_q, hash_plain_q);

  always_comb begin
    slice_cmd_o       = '0;
    slice_cmd_o.op    = op_q;
    slice_cmd_o.scope = scope_q;
    slice_cmd_o.line  = line_q;
    slice_cmd_o.part  = part_q;
    slice_cmd_o.set   = set_q;
    slice_cmd_o.way   = way_q;
    slice_cmd_o.ways  = ways_q;
    slice_cmd_o.slice = slice_q;
    slice_cmd_o.last  = last_q;
    slice_cmd_o.step  = MaintBegin;
    slice_valid_o     = '0;
    unique case (state_q)
      StBegin:                slice_valid_o = (cfg_seen && settle_q == Settle) ? ~sent_q : '0;
      StLines: begin
        slice_cmd_o.step          = MaintLine;
        slice_valid_o[line_slice] = 1'b1;
      end
      StEnd: begin
        slice_cmd_o.step = MaintEnd;
        slice_valid_o    = ~sent_q;
      end
      StIdle, StWait, StDone: ;
    endcase
  end

  // A way-disable walk starts only once the slices allocate nothing into its
  // ways, which the broadcast shows a few cycles after the register write.
  assign cfg_seen  = scope_q != ScopeWayDisable || (ways_q & ~way_disable_q) == '0;
  assign sent_now  = sent_q | (slice_valid_o & slice_ready_i);
  assign all_sent  = &sent_now;
  assign done_now  = done_q | slice_done_i;
  assign line_sent = slice_ready_i[line_slice];

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= StIdle;
      op_q     <= MaintClean;
      scope_q  <= ScopeLine;
      line_q   <= '0;
      last_q   <= '0;
      part_q   <= '0;
      slice_q  <= '0;
      set_q    <= '0;
      way_q    <= '0;
      ways_q   <= '0;
      sent_q   <= '0;
      done_q   <= '0;
      wb_err_q <= 1'b0;
      settle_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          sent_q   <= '0;
          done_q   <= '0;
          wb_err_q <= 1'b0;
          settle_q <= '0;
          if (start_req) begin
            op_q    <= (req_i.scope inside {ScopeTrim, ScopeWayDisable}) ? MaintCleanInvalidate :
                req_i.op;
            scope_q <= req_i.scope;
            line_q <= req_i.first;
            last_q <= req_i.last;
            part_q <= req_i.part;
            slice_q <= req_i.slice;
            set_q <= req_i.set;
            way_q <= req_i.way;
            ways_q <= req_ways;
            state_q <= range_empty ? StDone : StBegin;
          end
        end
        StBegin: begin
          sent_q <= sent_now;
          done_q <= done_now;
          if (settle_q != Settle) begin
            settle_q <= settle_q + 1'b1;
          end
          if (settle_q == Settle - 1'b1 && scope_q == ScopeTrim) begin
            ways_q <= ~cfg_i.part[part_q].way_mask;
          end
          if (settle_q == '0 && scope_q == ScopeLine && last_q - line_q >= CacheLines) begin
            scope_q <= ScopeRange;
            ways_q  <= '1;
          end
          if (all_sent) begin
            sent_q  <= '0;
            state_q <= (scope_q == ScopeLine) ? StLines : StEnd;
          end
        end
        StLines: begin
          if (line_sent) begin
            if (line_q == last_q) begin
              state_q <= StEnd;
            end else begin
              line_q <= line_q + 1'b1;
            end
          end
        end
        StEnd: begin
          sent_q <= sent_now;
          done_q <= done_now;
          if (all_sent) begin
            state_q <= StWait;
          end
        end
        StWait: begin
          done_q <= done_now;
          if (&done_now) begin
            state_q <= StDone;
          end
        end
        StDone: begin
          state_q <= StIdle;
        end
      endcase
      if (state_q != StIdle) begin
        wb_err_q <= wb_err_q || (|slice_wb_err_i);
      end
    end
  end

  // WAY POWER
  // A way whose walk completed stays off until its disable bit clears. It is
  // then held out of allocation for the wake time, because its data macros
  // start from unknown contents and need that long to power up. The hold
  // covers every walked way, not only the waking ones, so it does not depend
  // on this cycle's broadcast. A walked way that is not waking is disabled
  // anyway.
  logic [NumWays-1:0] waking;
  logic               finish_disable;

  assign waking         = walked_q & ~cfg_i.way_disable;
  assign finish_disable = state_q == StDone && scope_q == ScopeWayDisable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walked_q <= '0;
      hold_q   <= '0;
      wake_q   <= '0;
    end else begin
      walked_q <= (walked_q | (finish_disable ? ways_q : '0)) & cfg_i.way_disable;
      if (waking != '0) begin
        hold_q <= hold_q | waking;
        wake_q <= cfg_i.pwr_wake;
      end else if (wake_q != '0) begin
        wake_q <= wake_q - 1'b1;
      end else begin
        hold_q <= '0;
      end
    end
  end

  assign way_hold_o = hold_q | walked_q;

  for (genvar g = 0; g < PwrGroups; g++) begin : g_pwr
    assign pwr_down_o[g] = &walked_q[g*GroupWays+:GroupWays];
  end

  // STATUS
  always_comb begin
    status_o             = '0;
    status_o.busy        = state_q != StIdle;
    status_o.done        = state_q == StDone && scope_q != ScopeTrim;
    status_o.wb_error    = state_q == StDone && wb_err_q;
    status_o.trim_busy   = state_q != StIdle && scope_q == ScopeTrim;
    status_o.ways_walked = walked_q;
    status_o.pwr_down    = pwr_down_o;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_cmd_held :
  assert property (state_q == StLines && !line_sent |=> state_q == StLines && $stable(line_q));
  a_done_while_ending :
  assert property (slice_done_i != '0 |-> state_q inside {StEnd, StWait});
  a_one_line_target :
  assert property (state_q == StLines |-> $onehot(slice_valid_o));
  a_walked_disabled :
  assert property ((walked_q & ~cfg_i.way_disable) == '0 || $changed(cfg_i.way_disable));
  a_range_order :
  assert property (state_q == StLines |-> line_q <= last_q);
`endif

endmodule
