// Behavioural memory array with one read and one write port, read like a macro.
module mxl_ram_array #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? unsigned'($clog2(Depth)) : 1
) (
    input  logic                 clk_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  logic [Width-1:0] mem_q     [Depth];
  logic [Width-1:0] rd_data_q;

  // ACCESS
  // A read of the address being written returns the old word.
`ifdef SYNTHESIS
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end
`else
  // The simulation model writes the array from a plain always block, because
  // its start-up fill and the testbench also write it. Like a macro, it has no
  // defined output after a cycle without a read, so that a wrapper sampling it
  // then is caught.
  always @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end else begin
      rd_data_q <= 'x;
    end
  end
`endif

  assign rd_data_o = rd_data_q;

  // TESTBENCH ACCESS
  // The testbench reaches the contents through DPI-C in 32-bit chunks of a
  // word, after svSetScope to the instance registered at start-up.
`ifndef SYNTHESIS
  localparam int unsigned ChunkWidth = 32;
  localparam int unsigned NumChunks = (Width + ChunkWidth - 1) / ChunkWidth;
  localparam int unsigned PadWidth = NumChunks * ChunkWidth;

  typedef logic [PadWidth-1:0] padded_t;

  import "DPI-C" context function void mxl_ram_register(
    input string       name,
    input int unsigned depth,
    input int unsigned width
  );

  export "DPI-C" function mxl_ram_peek;
  export "DPI-C" function mxl_ram_poke;

  function automatic int unsigned mxl_ram_peek(input int unsigned addr, input int unsigned chunk);
    padded_t word;
    word = padded_t'(mem_q[addr]);
    return word[chunk*ChunkWidth+:ChunkWidth];
  endfunction

  function automatic void mxl_ram_poke(input int unsigned addr, input int unsigned chunk,
                                       input int unsigned value);
    padded_t word;
    word = padded_t'(mem_q[addr]);
    word[chunk*ChunkWidth+:ChunkWidth] = value;
    mem_q[addr] = Width'(word);
  endfunction

  // Start from random contents so that no test reads free zeroes.
  initial begin
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      for (int unsigned chunk = 0; chunk < NumChunks; chunk++) begin
        mxl_ram_poke(addr, chunk, $urandom);
      end
    end
    mxl_ram_register($sformatf("%m"), Depth, Width);
  end
`endif

endmodule
