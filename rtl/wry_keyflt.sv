// =============================================================================
// wry_keyflt.sv : two-bank blocked Bloom filter for key membership
// =============================================================================

module wry_keyflt
  import wry_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  wry_cfg_t      cfg_i,
  input  logic          clear_i,
  input  logic          query_valid_i,
  input  wry_flt_hash_t query_i,
  output logic          member_o,
  input  logic          insert_valid_i,
  input  wry_flt_hash_t insert_i,
  input  logic          pf_query_valid_i,
  output logic          pf_query_ready_o,
  input  wry_flt_hash_t pf_query_i,
  output logic          pf_member_valid_o,
  output logic          pf_member_o
);

  assign member_o          = 1'b0;
  assign pf_query_ready_o  = 1'b0;
  assign pf_member_valid_o = 1'b0;
  assign pf_member_o       = 1'b0;

endmodule
