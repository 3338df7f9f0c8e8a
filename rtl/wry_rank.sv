// =============================================================================
// wry_rank.sv : pooled batch selection with a comparison-matrix sorter
// =============================================================================

module wry_rank
  import wry_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  wry_cfg_t     cfg_i,
  input  logic [2:0]   degree_i,
  input  logic         sampled_i,
  input  logic         pool_valid_i,
  input  wry_pool_in_t pool_i,
  output logic         batch_valid_o,
  output wry_batch_t   batch_o,
  output logic         idle_o
);

  assign batch_valid_o = 1'b0;
  assign batch_o       = '0;
  assign idle_o        = 1'b1;

endmodule
