// Slice error records merged into one registered stream, with records that collide owed by kind.
module mxl_slice_err_log #(
    parameter type err_t = mxl_pkg::err_t,
    parameter int unsigned NumSources = mxl_slice_pkg::NumErrSources,
    parameter mxl_slice_pkg::err_kinds_t [NumSources-1:0] SourceKinds = mxl_slice_pkg::ErrSourceKinds
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [NumSources-1:0] push_i,
    input  err_t [NumSources-1:0] err_i,
    output logic                  err_valid_o,
    output err_t                  err_o
);

  import mxl_pkg::*;

  localparam int unsigned NumKinds = 32'(ErrWriteBackResp) + 1;
  localparam int unsigned OwedW = 16;  // as wide as the log's saturating counts

  // Kinds that a source other than the first can log
  function automatic logic [NumKinds-1:0] owed_kinds();
    owed_kinds = '0;
    for (int unsigned source = 1; source < NumSources; source++) begin
      owed_kinds |= SourceKinds[source][NumKinds-1:0];
    end
  endfunction

  localparam logic [NumKinds-1:0] OwedKinds = owed_kinds();

  // RECORD FIELDS
  // Both ways out clear the fields that the log does not record for a kind,
  // so an owed record reads like one sent at once. The set follows from the
  // line and the response of an internal error from its kind, so an owed
  // slot holds neither, and synthesis drops its constant flops. The kind is
  // passed apart from the record to make it a constant in each slot.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic err_t kept(err_kind_e kind, err_t err);
    logic ecc;
    logic poison;
    logic tag;
    logic resp;
    ecc           = kind inside {ErrEccCorrected, ErrEccCleanUncorr, ErrEccDirtyUncorr};
    poison        = kind inside {ErrPoisonRead, ErrPoisonFull};
    tag           = kind == ErrTagParity;
    resp          = kind inside {ErrFillResp, ErrWriteThruResp, ErrWriteBackResp};
    kept          = '0;
    kept.kind     = kind;
    kept.line     = (ecc || poison || resp) ? err.line : '0;
    kept.set      = tag ? err.set : '0;
    kept.way      = (ecc || tag) ? err.way : '0;
    kept.half     = (ecc || poison) ? err.half : 1'b0;
    kept.resp     = resp ? err.resp : RespOkay;
    kept.syndrome = ecc ? err.syndrome : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic err_t rebuilt(err_t err);
    rebuilt = err;
    if (err.kind != ErrTagParity) begin
      rebuilt.set = mxl_set_of(err.line);
    end
    if (err.kind inside {ErrEccDirtyUncorr, ErrPoisonRead, ErrPoisonFull}) begin
      rebuilt.resp = RespSlverr;
    end
  endfunction

  // COLLISIONS
  // The lowest source that pushes goes out next. Every other record of the
  // cycle is owed by its kind.
  logic [NumSources-1:0]                 source_spill;
  logic [  NumKinds-1:0][NumSources-1:0] spill_source;
  logic [  NumKinds-1:0]                 spill;
  err_t                                  spill_err    [NumKinds];

  always_comb begin
    logic lower;
    lower = 1'b0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      source_spill[source] = push_i[source] && lower;
      lower                = lower || push_i[source];
    end
  end

  // Sources log disjoint kinds, so at most one record of a kind spills per
  // cycle. A source is looked at only for its own kinds, to avoid a
  // multiplexer from every source into every owed slot.
  always_comb begin
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      spill_err[kind] = '0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        spill_source[kind][source] = SourceKinds[source][kind] && source_spill[source] &&
            32'(err_i[source].kind) == kind;
        if (spill_source[kind][source]) begin
          spill_err[kind] = err_i[source];
        end
      end
      spill[kind] = |spill_source[kind];
    end
  end

  // OWED RECORDS
  // The latest record of a kind gives the fields of all its owed records.
  logic [NumKinds-1:0][OwedW-1:0] owed_q;
  err_t [NumKinds-1:0]            owed_err_q;
  logic [NumKinds-1:0]            owed_send;

  for (genvar kind = 0; kind < NumKinds; kind++) begin : g_owed
    if (OwedKinds[kind]) begin : g_slot
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          owed_q[kind] <= '0;
        end else if (spill[kind] && owed_q[kind] != '1) begin
          owed_q[kind] <= owed_q[kind] + 1'b1;
        end else if (owed_send[kind]) begin
          owed_q[kind] <= owed_q[kind] - 1'b1;
        end
      end

      always_ff @(posedge clk_i) begin
        if (spill[kind]) begin
          owed_err_q[kind] <= kept(err_kind_e'(kind), spill_err[kind]);
        end
      end
    end else begin : g_none
      assign owed_q[kind]     = '0;
      assign owed_err_q[kind] = '0;
    end
  end

  // NEXT RECORD
  // A pushed record goes first. Owed records are sent, lowest kind first, in
  // cycles with no push.
  logic next_valid;
  err_t next_err;

  always_comb begin
    owed_send  = '0;
    next_valid = 1'b0;
    next_err   = owed_err_q[0];
    for (int kind = NumKinds - 1; kind >= 0; kind--) begin
      if (owed_q[kind] != '0) begin
        owed_send       = '0;
        owed_send[kind] = 1'b1;
        next_valid      = 1'b1;
        next_err        = owed_err_q[kind];
      end
    end
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (push_i[source]) begin
        owed_send  = '0;
        next_valid = 1'b1;
        next_err   = err_i[source];
      end
    end
  end

  // OUTPUT REGISTER
  // The record register has no enable, because the log reads it only with
  // its valid.
  logic err_valid_q;
  err_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= next_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= rebuilt(kept(next_err.kind, next_err));
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  // Fields rebuilt on the way out match those the sources give
  for (genvar source = 0; source < NumSources; source++) begin : g_source
    set_t      rebuilt_set;
    axi_resp_e rebuilt_resp;

    assign rebuilt_set  = rebuilt(kept(err_i[source].kind, err_i[source])).set;
    assign rebuilt_resp = rebuilt(kept(err_i[source].kind, err_i[source])).resp;

    a_kind_known :
    assert property (push_i[source] |-> 32'(err_i[source].kind) < NumKinds);
    a_kind_of_source :
    assert property (push_i[source] |-> SourceKinds[source][err_i[source].kind]);
    a_set_rebuilt :
    assert property (push_i[source] |-> rebuilt_set == err_i[source].set);
    a_resp_rebuilt :
    assert property (push_i[source] |-> rebuilt_resp == err_i[source].resp);
  end

  // A kind spills only in a cycle with a push, and owed records go out only
  // in a cycle without one.
  for (genvar kind = 0; kind < NumKinds; kind++) begin : g_spill
    a_spill_one_source :
    assert property ($onehot0(spill_source[kind]));
    a_spill_counted :
    assert property (spill[kind] |=> owed_q[kind] != '0);
    a_spill_not_sent :
    assert property (!(spill[kind] && owed_send[kind]));
  end

  // Nothing lost
  // Every record pushed has been sent, is in the output register or is owed,
  // counted by kind, until an owed count saturates.
  logic [NumKinds-1:0][31:0] pushed_q;
  logic [NumKinds-1:0][31:0] sent_q;
  logic                      saturated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q    <= '0;
      sent_q      <= '0;
      saturated_q <= 1'b0;
    end else begin
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        for (int unsigned source = 0; source < NumSources; source++) begin
          if (push_i[source] && 32'(err_i[source].kind) == kind) begin
            pushed_q[kind] <= pushed_q[kind] + 1;
          end
        end
        if (err_valid_o && 32'(err_o.kind) == kind) begin
          sent_q[kind] <= sent_q[kind] + 1;
        end
        if (spill[kind] && owed_q[kind] == '1) begin
          saturated_q <= 1'b1;
        end
      end
    end
  end

  for (genvar kind = 0; kind < NumKinds; kind++) begin : g_lost
    a_nothing_lost :
    assert property (!saturated_q |-> pushed_q[kind] == sent_q[kind] + 32'(owed_q[kind]) +
        32'(err_valid_o && 32'(err_o.kind) == kind));
  end
`endif

endmodule
