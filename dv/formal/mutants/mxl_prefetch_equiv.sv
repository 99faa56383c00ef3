// Miter of the stream prefetcher against its mutant copy at the layout configuration, for the formal tools only.
module mxl_prefetch_equiv #(
    parameter mxl_pkg::mxl_cfg_t Cfg = mxl_pkg::MxlLayoutCfg,
    localparam int unsigned AllocWidth = $clog2(Cfg.NumSlices + 1)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input mxl_pkg::cfg_bcast_t                  cfg_i,
    input logic                                 train_valid_i,
    input mxl_pkg::pf_train_t                   train_i,
    input logic                                 pf_ready_i,
    input logic                                 pf_sent_i,
    input logic                [AllocWidth-1:0] alloc_i
);

  localparam int unsigned NumStreams = Cfg.NumStreams;

  // BOTH COPIES
  logic             ref_pf_valid;
  mxl_pkg::pf_req_t ref_pf;
  logic             mut_pf_valid;
  mxl_pkg::pf_req_t mut_pf;

  mxl_prefetch #(
      .Cfg(Cfg)
  ) u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .train_valid_i(train_valid_i),
      .train_i      (train_i),
      .pf_valid_o   (ref_pf_valid),
      .pf_o         (ref_pf),
      .pf_ready_i   (pf_ready_i),
      .pf_sent_i    (pf_sent_i),
      .alloc_i      (alloc_i)
  );

  mxl_prefetch_mutant #(
      .Cfg(Cfg)
  ) u_mut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .train_valid_i(train_valid_i),
      .train_i      (train_i),
      .pf_valid_o   (mut_pf_valid),
      .pf_o         (mut_pf),
      .pf_ready_i   (pf_ready_i),
      .pf_sent_i    (pf_sent_i),
      .alloc_i      (alloc_i)
  );

  // START IN RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // EQUAL OUTPUTS
  always_comb begin
    assert (ref_pf_valid == mut_pf_valid);
    assert (ref_pf == mut_pf);
  end

  // STATE TIES
  // Every register matches between the copies, and the recency ranks of the
  // product copy are a permutation. The two together make the output checks
  // inductive.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned other = stream + 1; other < NumStreams; other++) begin
        assert (u_ref.age_q[stream] != u_ref.age_q[other]);
      end
    end
  end

  always_comb begin
    assert (u_ref.age_q == u_mut.age_q);
    assert (u_ref.stream_q == u_mut.stream_q);
    assert (u_ref.in_valid_q == u_mut.in_valid_q);
    assert (u_ref.in_line_q == u_mut.in_line_q);
    assert (u_ref.in_part_q == u_mut.in_part_q);
    assert (u_ref.train_q == u_mut.train_q);
    assert (u_ref.above_q == u_mut.above_q);
    assert (u_ref.pick_q == u_mut.pick_q);
    assert (u_ref.balance_q == u_mut.balance_q);
    assert (u_ref.gap_q == u_mut.gap_q);
    assert (u_ref.pending_q == u_mut.pending_q);
    assert (u_ref.out_valid_q == u_mut.out_valid_q);
    assert (u_ref.out_q == u_mut.out_q);
  end

endmodule
