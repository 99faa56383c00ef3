// Merge buffer: bytes of writes merged into pending MSHRs, with their halves and counts.
module mxl_mshr_merge_buf #(
    parameter int unsigned NumMshrs = 48,
    parameter int unsigned NumStore = 96,
    parameter int unsigned DataW = 256,
    localparam int unsigned IdxW = $clog2(NumMshrs),
    localparam int unsigned StrbW = DataW / 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // MERGES FROM S3
    input  logic                     alloc_i,
    input  logic [    IdxW-1:0]      alloc_idx_i,
    input  logic                     merge_i,
    input  logic [    IdxW-1:0]      merge_idx_i,
    input  logic [         1:0]      merge_halves_i,
    // WRITES FROM THE DATA PIPELINE
    input  logic                     wr_i,
    input  logic [    IdxW-1:0]      wr_idx_i,
    input  logic                     wr_half_i,
    input  logic [   DataW-1:0]      wr_data_i,
    input  logic [   StrbW-1:0]      wr_mask_i,
    input  logic                     wr_last_i,
    input  logic [    IdxW-1:0]      held_idx_i,
    input  logic                     held_half_i,
    output logic                     held_o,
    // READS FROM THE DATA PIPELINE AND THE WRITE-BEAT ENGINE
    input  logic                     rd_i,
    input  logic [    IdxW-1:0]      rd_idx_i,
    input  logic                     rd_half_i,
    input  logic                     beat_rd_i,
    input  logic [    IdxW-1:0]      beat_rd_idx_i,
    input  logic                     beat_rd_half_i,
    output logic                     beat_rd_gnt_o,
    output logic [   DataW-1:0]      rd_data_o,
    output logic [   StrbW-1:0]      rd_mask_o,
    output logic [         1:0]      beat_halves_o,
    // PER ENTRY
    output logic [NumMshrs-1:0][1:0] halves_o,
    output logic [NumMshrs-1:0]      pending_o        // merges not yet written
);

  // Merges still to be written are bounded by the targets an entry can hold.
  localparam int unsigned PendW = $clog2(NumStore + 2);

  logic [      PendW-1:0] pending_q [NumMshrs];
  logic [            1:0] halves_q  [NumMshrs];
  logic [            1:0] held_q    [NumMshrs];  // halves written by a merge

  // ARRAY
  logic [DataW+StrbW-1:0] rd_word;
  logic                   port_rd;
  logic [       IdxW-1:0] port_idx;
  logic                   port_half;

  assign beat_rd_gnt_o = beat_rd_i && !rd_i;
  assign port_rd       = rd_i || beat_rd_i;
  assign port_idx      = rd_i ? rd_idx_i : beat_rd_idx_i;
  assign port_half     = rd_i ? rd_half_i : beat_rd_half_i;
  assign beat_halves_o = halves_q[beat_rd_idx_i];

  // The half is named a cycle ahead of its use, so the flag is registered with
  // this cycle's allocation and write already applied.
  logic held_next;

  always_comb begin
    held_next = held_q[held_idx_i][held_half_i];
    if (alloc_i && alloc_idx_i == held_idx_i) begin
      held_next = 1'b0;
    end
    if (wr_i && wr_idx_i == held_idx_i && wr_half_i == held_half_i) begin
      held_next = 1'b1;
    end
  end

  mxl_ram_1r1w #(
      .Depth (2 * NumMshrs),
      .Width (DataW + StrbW),
      .CmdReg(1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (port_rd),
      .rd_addr_i({port_idx, port_half}),
      .rd_data_o(rd_word),
      .wr_req_i (wr_i),
      .wr_addr_i({wr_idx_i, wr_half_i}),
      .wr_data_i({wr_mask_i, wr_data_i})
  );

  assign {rd_mask_o, rd_data_o} = rd_word;

  always_comb begin
    for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
      halves_o[idx]  = halves_q[idx];
      pending_o[idx] = pending_q[idx] != '0;
    end
  end

  // ENTRY STATE
  // Merges accumulate their halves and bytes until the fill closes the
  // entry, and each merge is counted until its last half is written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        pending_q[idx] <= '0;
        halves_q[idx]  <= '0;
        held_q[idx]    <= '0;
      end
    end else begin
      if (alloc_i) begin
        halves_q[alloc_idx_i] <= '0;
        held_q[alloc_idx_i]   <= '0;
      end

      if (merge_i) begin
        if (alloc_i && alloc_idx_i == merge_idx_i) begin
          halves_q[merge_idx_i] <= merge_halves_i;
        end else begin
          halves_q[merge_idx_i] <= halves_q[merge_idx_i] | merge_halves_i;
        end
      end

      for (int unsigned idx = 0; idx < NumMshrs; idx++) begin
        logic merge_in;
        logic merge_out;
        merge_in  = merge_i && 32'(merge_idx_i) == idx;
        merge_out = wr_i && wr_last_i && 32'(wr_idx_i) == idx;
        if (alloc_i && 32'(alloc_idx_i) == idx) begin
          pending_q[idx] <= PendW'(merge_in);
        end else begin
          pending_q[idx] <= pending_q[idx] + PendW'(merge_in) - PendW'(merge_out);
        end
      end

      if (wr_i) begin
        held_q[wr_idx_i][wr_half_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_o <= 1'b0;
    end else begin
      held_o <= held_next;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_merge_written_once :
  assert property (wr_i && wr_last_i |-> pending_q[wr_idx_i] != '0);
`endif

endmodule
