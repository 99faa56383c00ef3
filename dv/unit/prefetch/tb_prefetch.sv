// Testbench top for the stream prefetcher, with the struct fields split out.
module tb_prefetch
  import mxl_pkg::*;
#(
    localparam int unsigned AllocW = $clog2(MxlCfg.NumSlices + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // BUILD CONSTANTS
    output logic [15:0] num_streams_o,
    output logic [15:0] line_width_o,
    output logic [15:0] num_partitions_o,

    // CONFIGURATION
    input logic       pf_enable_i,
    input logic [7:0] pf_distance_i,

    // TRAINING
    input logic             train_valid_i,
    input logic [LineW-1:0] train_line_i,
    input logic [PartW-1:0] train_part_i,
    input logic [  IdW-1:0] train_id_i,

    // PREFETCH REQUESTS
    output logic             pf_valid_o,
    output logic [LineW-1:0] pf_line_o,
    output logic [PartW-1:0] pf_part_o,
    input  logic             pf_ready_i,
    input  logic             pf_sent_i,
    input  logic [      3:0] alloc_i
);

  cfg_bcast_t cfg;
  pf_train_t  train;
  pf_req_t    pf;

  assign num_streams_o    = 16'(MxlCfg.NumStreams);
  assign line_width_o     = 16'(LineW);
  assign num_partitions_o = 16'(MxlCfg.NumPartitions);

  // Fields the prefetcher does not read carry a fixed pattern
  always_comb begin
    cfg             = '1;
    cfg.pf_enable   = pf_enable_i;
    cfg.pf_distance = pf_distance_i;
  end

  assign train.line   = train_line_i;
  assign train.part   = train_part_i;
  assign train.axi_id = train_id_i;
  assign pf_line_o    = pf.line;
  assign pf_part_o    = pf.part;

  mxl_prefetch #(
      .Cfg        (MxlCfg),
      .pf_train_t (pf_train_t),
      .pf_req_t   (pf_req_t),
      .cfg_bcast_t(cfg_bcast_t)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .train_valid_i(train_valid_i),
      .train_i      (train),
      .pf_valid_o   (pf_valid_o),
      .pf_o         (pf),
      .pf_ready_i   (pf_ready_i),
      .pf_sent_i    (pf_sent_i),
      .alloc_i      (alloc_i[AllocW-1:0])
  );

endmodule
