// Burst kind, length class and beat size of every accepted AR or AW.
module mxl_cov_burst (
    input logic                      clk_i,
    input logic                      fire_i,
    input mxl_pkg::axi_burst_e       burst_i,
    input logic                [7:0] len_i,
    input logic                [2:0] size_i
);

  // Each kind is crossed with its own legal lengths. One cross of all three
  // cannot leave the impossible pairs out, because binsof is not supported.
  covergroup cp_burst_kind_len_size @(posedge clk_i);
    fixed_len: coverpoint len_i iff (fire_i && burst_i == mxl_pkg::BurstFixed) {
      bins one = {0}; bins many = {[1 : 15]};
    }
    incr_len: coverpoint len_i iff (fire_i && burst_i == mxl_pkg::BurstIncr) {
      bins one = {0}; bins short = {[1 : 15]}; bins long = {[16 : 255]};
    }
    wrap_len: coverpoint len_i iff (fire_i && burst_i == mxl_pkg::BurstWrap) {
      bins two = {1}; bins four = {3}; bins eight = {7}; bins sixteen = {15};
    }
    size: coverpoint size_i iff (fire_i) {
      bins b1 = {0}; bins b2 = {1}; bins b4 = {2}; bins b8 = {3}; bins b16 = {4}; bins b32 = {5};
    }
    fixed_size: cross fixed_len, size;
    incr_size: cross incr_len, size;
    wrap_size: cross wrap_len, size;
  endgroup

  cp_burst_kind_len_size burst_cover = new;

endmodule
