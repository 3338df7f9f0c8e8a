// =============================================================================
// wry_thr.sv : accuracy throttle, sampled mode and clock-gate enables
// =============================================================================

module wry_thr
  import wry_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  input  wry_cfg_t           cfg_i,
  input  logic               acc_valid_i,
  input  wry_ev_type_e       acc_type_i,
  input  logic               acc_late_i,
  input  logic               pf_issued_i,
  input  logic               upd_valid_i,
  input  wry_upd_res_t       upd_res_i,
  input  logic               combine_idle_i,
  input  logic               rank_idle_i,
  input  logic               pfq_idle_i,
  input  logic               probe_idle_i,
  output logic [EPOCH_W-1:0] decay_epoch_o,
  output logic               sample_skip_o,
  output logic               sampled_o,
  output logic [2:0]         degree_o,
  output logic               cg_pred_en_o,
  output logic               cg_pfq_en_o,
  output logic               ls_allow_o,
  output wry_pmu_thr_t       pmu_o
);

  assign decay_epoch_o = '0;
  assign sample_skip_o = 1'b0;
  assign sampled_o     = 1'b0;
  assign degree_o      = cfg_i.degree;
  assign cg_pred_en_o  = 1'b1;
  assign cg_pfq_en_o   = 1'b1;
  assign ls_allow_o    = 1'b0;
  assign pmu_o         = '0;

endmodule
