// =============================================================================
// wry_pfq.sv : prefetch issue queue, recent filter and tag probe
// =============================================================================

module wry_pfq
  import wry_pkg::*;
#(
  parameter bit MDPF_EN  = 1'b1,
  parameter bit PROBE_EN = 1'b1
) (
  input  logic                clk_i,
  input  logic                clk_gated_i,
  input  logic                rst_ni,
  input  wry_cfg_t            cfg_i,
  input  logic                sampled_i,
  input  logic [NUM_PART-1:0] part_fence_i,
  input  logic                batch_valid_i,
  input  wry_batch_t          batch_i,
  output logic                pf_valid_o,
  input  logic                pf_ready_i,
  output wry_pf_t             pf_o,
  input  logic                pf_credit_i,
  output logic                probe_req_valid_o,
  input  logic                probe_req_ready_i,
  output wry_pf_t             probe_req_o,
  input  logic                probe_rsp_valid_i,
  input  logic                probe_rsp_hit_i,
  output logic                flt_query_valid_o,
  input  logic                flt_query_ready_i,
  output wry_flt_hash_t       flt_query_o,
  input  logic                flt_member_valid_i,
  input  logic                flt_member_i,
  output logic                mdpf_valid_o,
  input  logic                mdpf_ready_i,
  output wry_md_req_t         mdpf_o,
  output logic                idle_o,
  output logic                probe_idle_o,
  output logic                obs_valid_o,
  output wry_obs_pf_t         obs_o,
  output wry_pmu_pfq_t        pmu_o
);

  assign pf_valid_o        = 1'b0;
  assign pf_o              = '0;
  assign probe_req_valid_o = 1'b0;
  assign probe_req_o       = '0;
  assign flt_query_valid_o = 1'b0;
  assign flt_query_o       = '0;
  assign mdpf_valid_o      = 1'b0;
  assign mdpf_o            = '0;
  assign idle_o            = 1'b1;
  assign probe_idle_o      = 1'b1;
  assign obs_valid_o       = 1'b0;
  assign obs_o             = '0;
  assign pmu_o             = '0;

endmodule
