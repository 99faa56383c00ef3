// Random drive of the input-queue proof harness in simulation.
module tb_slice_inq_formal;

  localparam int unsigned NumSets = 4;
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned LineW = SetW + 2;
  localparam int unsigned VerdictW = mxl_slice_pkg::VerdictW;
  localparam int unsigned TakeWait = 1;
  localparam int unsigned BusyRun = 2;
  localparam int unsigned PassLimit = 4;
  localparam int unsigned TakeBound = 8;
  localparam int unsigned Depth = 3;
  localparam int unsigned Cycles = 200_000;
  localparam int unsigned ResetEvery = 300;  // each reset frees both marks again

  logic                          clk;
  logic                          rst_n;
  logic                          open;
  logic [         3:0]           busy_valid;
  logic [         3:0][SetW-1:0] busy_set;
  logic                          head_hold;
  logic [    SetW-1:0]           hold_set;
  logic                          in_valid;
  logic [         1:0]           in_mark;
  logic [   LineW-1:0]           in_line;
  logic                          in_port;
  logic [VerdictW-1:0]           in_verdict;
  logic                          out_take;

  mxl_slice_inq_formal #(
      .Depth     (Depth),
      .PassLimit (PassLimit),
      .NumSets   (NumSets),
      .Fair      (1'b1),
      .TakeWait  (TakeWait),
      .BusyRun   (BusyRun),
      .TakeBound (TakeBound),
      .LeaveBound((Depth + PassLimit) * TakeBound + 1)
  ) u_formal (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .open_i      (open),
      .busy_valid_i(busy_valid),
      .busy_set_i  (busy_set),
      .head_hold_i (head_hold),
      .hold_set_i  (hold_set),
      .in_valid_i  (in_valid),
      .in_mark_i   (in_mark),
      .in_line_i   (in_line),
      .in_port_i   (in_port),
      .in_verdict_i(in_verdict),
      .out_take_i  (out_take)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // STIMULUS
  // Inputs change just after the rising edge and follow the harness's
  // assumptions, so that they run here as checks of this driver.
  int unsigned cycle;
  int unsigned taken;
  int unsigned stage;

  initial begin
    rst_n      = 1'b0;
    open       = 1'b0;
    busy_valid = '0;
    busy_set   = '0;
    head_hold  = 1'b0;
    hold_set   = '0;
    in_valid   = 1'b0;
    in_mark    = '0;
    in_line    = '0;
    in_port    = 1'b0;
    in_verdict = '0;
    out_take   = 1'b0;
    taken      = 0;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      if (out_take) taken++;
      rst_n      = (cycle % ResetEvery) != 0;
      open       = ($urandom % 8) != 0;

      // Busy sets and holds
      // A set or the head is held again as soon as its last run allows it.
      busy_valid = '0;
      busy_set   = '0;
      stage      = 0;
      for (int set = 0; set < NumSets; set++) begin
        if (stage < 4 && u_formal.g_fair.held_run_q[set] < BusyRun && ($urandom % 3) != 0) begin
          busy_valid[stage] = 1'b1;
          busy_set[stage]   = SetW'(set);
          stage++;
        end
      end
      hold_set  = SetW'($urandom);
      head_hold = u_formal.g_fair.held_run_q[hold_set] < BusyRun && ($urandom % 4) == 0;

      // Requests
      if (!(u_formal.stall_q && rst_n)) begin
        in_valid   = ($urandom % 4) != 0;
        in_line    = LineW'($urandom);
        in_port    = 1'($urandom);
        in_verdict = '0;
        in_mark    = '0;
        if (!u_formal.first_in_q && ($urandom % 8) == 0) begin
          in_mark = 2'd1;
        end else if (u_formal.first_in_q && !u_formal.second_in_q && ($urandom % 4) == 0) begin
          in_mark = 2'd2;
          in_port = u_formal.first_req_q.port;
          if (($urandom % 2) == 0) begin
            in_port = 1'($urandom);
            in_line[1+:SetW] = u_formal.first_req_q.line[1+:SetW];
          end
        end
      end

      // S0
      #1;
      out_take = u_formal.out_valid && (($urandom % 3) == 0 ||
                 u_formal.g_fair.head_free &&
                 int'(u_formal.g_fair.take_wait_q) == TakeWait - 1);
    end
    $display("tb_slice_inq_formal: %0d cycles, %0d requests taken", Cycles, taken);
    if (taken < Cycles / 8) $fatal(1, "tb_slice_inq_formal: too few requests taken");
    $finish;
  end

endmodule
