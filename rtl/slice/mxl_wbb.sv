// Write-back buffer: dirty victims on their way to memory, with data in a RAM.
module mxl_wbb #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlCfg,
    localparam int unsigned NumWbb = Cfg.NumWbb,
    localparam int unsigned IdxW = $clog2(Cfg.NumWbb),
    localparam int unsigned LineW = Cfg.AddrWidth - unsigned'($clog2(Cfg.LineBytes)),
    localparam int unsigned DataW = Cfg.DataWidth,
    localparam int unsigned ReadsW = 3
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // LOOKUP IN S0
    input  logic [ LineW-1:0] cam_line_i,
    output logic              cam_hit_o,
    output logic [  IdxW-1:0] cam_idx_o,
    output logic [NumWbb-1:0] busy_o,
    output logic [NumWbb-1:0] unsent_o,         // holds a victim not yet offered to memory
    // UPDATES FROM S3
    input  logic              alloc_i,
    input  logic [  IdxW-1:0] alloc_idx_i,
    input  logic [ LineW-1:0] alloc_line_i,
    input  logic              read_book_i,      // a read will be served from the entry
    input  logic [  IdxW-1:0] read_book_idx_i,
    input  logic [NumWbb-1:0] pin_i,
    // DATA PIPELINE
    input  logic              vic_wr_i,
    input  logic [  IdxW-1:0] vic_idx_i,
    input  logic              vic_half_i,
    input  logic [ DataW-1:0] vic_data_i,
    input  logic              vic_poison_i,
    input  logic              rd_i,
    input  logic [  IdxW-1:0] rd_idx_i,
    input  logic              rd_half_i,
    input  logic              rd_done_i,        // final read of a booked read
    output logic [ DataW-1:0] rd_data_o,
    output logic [       1:0] rd_poison_o,      // of the entry read at D0, a cycle later
    // MEMORY WRITE
    output logic [NumWbb-1:0] ready_o,
    input  logic              sent_i,
    input  logic [  IdxW-1:0] sent_idx_i,
    input  logic [  IdxW-1:0] view_idx_i,
    output logic [ LineW-1:0] view_line_o,
    input  logic              beat_rd_i,
    input  logic [  IdxW-1:0] beat_rd_idx_i,
    input  logic              beat_rd_half_i,
    output logic              beat_rd_gnt_o,
    output logic [       1:0] beat_poison_o,
    input  logic              wdone_i,          // both W beats accepted
    input  logic [  IdxW-1:0] wdone_idx_i,
    // RELEASED SLOTS
    output logic [NumWbb-1:0] free_o
);

  logic [NumWbb-1:0] valid_q;  // searched by lookups
  logic [NumWbb-1:0] busy_q;  // slot held
  logic [NumWbb-1:0] sent_q;
  logic [ LineW-1:0] line_q                          [NumWbb];
  logic [       1:0] filled_q                        [NumWbb];
  logic [       1:0] poison_q                        [NumWbb];
  logic [ReadsW-1:0] reads_q                         [NumWbb];
  logic [NumWbb-1:0] release_ok;

  // LOOKUP
  always_comb begin
    cam_hit_o = 1'b0;
    cam_idx_o = '0;
    for (int unsigned idx = 0; idx < NumWbb; idx++) begin
      if (valid_q[idx] && line_q[idx] == cam_line_i) begin
        cam_hit_o = 1'b1;
        cam_idx_o = IdxW'(idx);
      end
    end
  end

  assign busy_o   = busy_q;
  assign unsent_o = valid_q & ~sent_q;

  always_comb begin
    for (int unsigned idx = 0; idx < NumWbb; idx++) begin
      ready_o[idx]    = valid_q[idx] && (&filled_q[idx]) && !sent_q[idx];
      release_ok[idx] = busy_q[idx] && !valid_q[idx] && reads_q[idx] == '0;
    end
  end

  // A slot is released only after its W beats, its booked reads and every
  // request holding it in S0 to S3 are through.
  assign free_o        = release_ok & ~pin_i;
  assign view_line_o   = line_q[view_idx_i];
  assign beat_poison_o = poison_q[beat_rd_idx_i];

  // DATA
  assign beat_rd_gnt_o = beat_rd_i && !rd_i;

  mxl_ram_1r1w #(
      .Depth (2 * NumWbb),
      .Width (DataW),
      .CmdReg(1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_req_i (rd_i || beat_rd_i),
      .rd_addr_i(rd_i ? {rd_idx_i, rd_half_i} : {beat_rd_idx_i, beat_rd_half_i}),
      .rd_data_o(rd_data_o),
      .wr_req_i (vic_wr_i),
      .wr_addr_i({vic_idx_i, vic_half_i}),
      .wr_data_i(vic_data_i)
  );

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      busy_q  <= '0;
      sent_q  <= '0;
      for (int unsigned idx = 0; idx < NumWbb; idx++) begin
        filled_q[idx] <= '0;
        poison_q[idx] <= '0;
        reads_q[idx]  <= '0;
      end
    end else begin
      busy_q <= busy_q & ~free_o;

      if (alloc_i) begin
        valid_q[alloc_idx_i]  <= 1'b1;
        busy_q[alloc_idx_i]   <= 1'b1;
        sent_q[alloc_idx_i]   <= 1'b0;
        filled_q[alloc_idx_i] <= '0;
        poison_q[alloc_idx_i] <= '0;
      end

      if (vic_wr_i) begin
        filled_q[vic_idx_i][vic_half_i] <= 1'b1;
        poison_q[vic_idx_i][vic_half_i] <= vic_poison_i;
      end

      if (read_book_i && !(rd_done_i && rd_idx_i == read_book_idx_i)) begin
        reads_q[read_book_idx_i] <= reads_q[read_book_idx_i] + 1'b1;
      end
      if (rd_done_i && !(read_book_i && rd_idx_i == read_book_idx_i)) begin
        reads_q[rd_idx_i] <= reads_q[rd_idx_i] - 1'b1;
      end

      if (sent_i) begin
        sent_q[sent_idx_i] <= 1'b1;
      end
      if (wdone_i) begin
        valid_q[wdone_idx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[alloc_idx_i] <= alloc_line_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_poison_o <= '0;
    end else begin
      rd_poison_o <= poison_q[rd_idx_i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  // verilog_format: off
  default disable iff (!rst_ni);
  // verilog_format: on

  a_alloc_free :
  assert property (alloc_i |-> !busy_q[alloc_idx_i]);
  a_victim_to_live :
  assert property (vic_wr_i |-> valid_q[vic_idx_i]);
  a_send_ready :
  assert property (sent_i |-> ready_o[sent_idx_i]);
  a_wdone_sent :
  assert property (wdone_i |-> valid_q[wdone_idx_i] && sent_q[wdone_idx_i]);
  a_book_live :
  assert property (read_book_i |-> busy_q[read_book_idx_i]);
  a_reads_bounded :
  assert property (read_book_i |-> reads_q[read_book_idx_i] != '1);
  a_read_booked :
  assert property (rd_done_i |-> reads_q[rd_idx_i] != '0);

  for (genvar i = 0; i < NumWbb; i++) begin : g_unique
    for (genvar j = i + 1; j < NumWbb; j++) begin : g_pair
      a_line_once :
      assert property (!(valid_q[i] && valid_q[j] && line_q[i] == line_q[j]));
    end
  end
`endif

endmodule
