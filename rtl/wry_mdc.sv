// =============================================================================
// wry_mdc.sv : metadata cache
// =============================================================================

module wry_mdc
  import wry_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  wry_cfg_t            cfg_i,
  input  logic [NUM_PART-1:0] part_fence_i,
  input  logic                ls_allow_i,
  input  logic                req_valid_i,
  output logic                req_ready_o,
  input  wry_md_req_t         req_i,
  input  logic                mdpf_valid_i,
  output logic                mdpf_ready_o,
  input  wry_md_req_t         mdpf_i,
  output logic                pred_next_valid_o,
  output logic [PC_IDX_W-1:0] pred_next_idx_o,
  output logic                pred_valid_o,
  input  logic                pred_ready_i,
  output wry_pred_rsp_t       pred_o,
  output logic                upd_valid_o,
  input  logic                upd_ready_i,
  output wry_upd_cmd_t        upd_cmd_o,
  output wry_row_t            upd_row_o,
  input  logic                upd_res_valid_i,
  input  wry_upd_res_t        upd_res_i,
  output logic                fill_req_valid_o,
  input  logic                fill_req_ready_i,
  output wry_fill_req_t       fill_req_o,
  input  logic                fill_rsp_valid_i,
  output logic                fill_rsp_ready_o,
  input  wry_fill_rsp_t       fill_rsp_i,
  output logic                wb_req_valid_o,
  input  logic                wb_req_ready_i,
  output wry_wb_req_t         wb_req_o,
  input  logic                wb_rsp_valid_i,
  input  wry_wb_rsp_t         wb_rsp_i,
  input  logic                walk_valid_i,
  input  wry_walk_cmd_t       walk_cmd_i,
  output logic                walk_done_o,
  output logic [NUM_PART-1:0] part_busy_o,
  output wry_pmu_mdc_t        pmu_o
);

  assign req_ready_o      = 1'b0;
  assign mdpf_ready_o     = 1'b0;
  assign pred_next_valid_o = 1'b0;
  assign pred_next_idx_o  = '0;
  assign pred_valid_o     = 1'b0;
  assign pred_o           = '0;
  assign upd_valid_o      = 1'b0;
  assign upd_cmd_o        = '0;
  assign upd_row_o        = '0;
  assign fill_req_valid_o = 1'b0;
  assign fill_req_o       = '0;
  assign fill_rsp_ready_o = 1'b0;
  assign wb_req_valid_o   = 1'b0;
  assign wb_req_o         = '0;
  assign walk_done_o      = 1'b0;
  assign part_busy_o      = '0;
  assign pmu_o            = '0;

endmodule
