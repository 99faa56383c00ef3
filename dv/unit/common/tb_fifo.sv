// Testbench top with FIFOs of several depths, one of them carrying a struct.
module tb_fifo #(
    localparam int unsigned NumFifos  = 6,
    localparam int unsigned DataWidth = 16
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic [NumFifos-1:0]                flush_i,
    input  logic [NumFifos-1:0]                in_valid_i,
    output logic [NumFifos-1:0]                in_ready_o,
    input  logic [NumFifos-1:0][DataWidth-1:0] in_data_i,
    output logic [NumFifos-1:0]                out_valid_o,
    input  logic [NumFifos-1:0]                out_ready_i,
    output logic [NumFifos-1:0][DataWidth-1:0] out_data_o,
    output logic [NumFifos-1:0][          7:0] count_o
);

  localparam int unsigned Depths[NumFifos] = '{1, 2, 3, 4, 7, 2};

  typedef struct packed {
    logic [3:0]  tag;
    logic [11:0] payload;
  } entry_t;

  for (genvar i = 0; i < NumFifos - 1; i++) begin : g_fifo
    localparam int unsigned Depth = Depths[i];
    logic [$clog2(Depth + 1)-1:0] count;

    mxl_fifo #(
        .T    (logic [DataWidth-1:0]),
        .Depth(Depth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i[i]),
        .in_valid_i (in_valid_i[i]),
        .in_ready_o (in_ready_o[i]),
        .in_data_i  (in_data_i[i]),
        .out_valid_o(out_valid_o[i]),
        .out_ready_i(out_ready_i[i]),
        .out_data_o (out_data_o[i]),
        .count_o    (count)
    );

    assign count_o[i] = 8'(count);
  end

  // STRUCT PAYLOAD
  localparam int unsigned Last = NumFifos - 1;
  entry_t                                      struct_out;
  logic   [$clog2(Depths[NumFifos-1] + 1)-1:0] struct_count;

  mxl_fifo #(
      .T    (entry_t),
      .Depth(Depths[Last])
  ) u_struct_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i[Last]),
      .in_valid_i (in_valid_i[Last]),
      .in_ready_o (in_ready_o[Last]),
      .in_data_i  (entry_t'(in_data_i[Last])),
      .out_valid_o(out_valid_o[Last]),
      .out_ready_i(out_ready_i[Last]),
      .out_data_o (struct_out),
      .count_o    (struct_count)
  );

  assign out_data_o[Last] = struct_out;
  assign count_o[Last]    = 8'(struct_count);

endmodule
