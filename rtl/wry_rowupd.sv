// =============================================================================
// wry_rowupd.sv : pipelined row read-modify-write engine
// =============================================================================

module wry_rowupd
  import wry_pkg::*;
#(
  parameter bit THIN_EN  = 1'b1,
  parameter bit DECAY_EN = 1'b1
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  wry_cfg_t     cfg_i,
  input  logic         in_valid_i,
  output logic         in_ready_o,
  input  wry_upd_cmd_t in_cmd_i,
  input  wry_row_t     in_row_i,
  output logic         out_valid_o,
  output wry_upd_res_t out_o,
  output wry_pmu_upd_t pmu_o
);

  assign in_ready_o  = 1'b1;
  assign out_valid_o = 1'b0;
  assign out_o       = '0;
  assign pmu_o       = '0;

endmodule
