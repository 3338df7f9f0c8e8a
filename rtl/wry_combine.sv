// =============================================================================
// wry_combine.sv : merges key rows into the running prediction streams
// =============================================================================

module wry_combine
  import wry_pkg::*;
#(
  parameter bit VOTE_EN = 1'b1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  wry_cfg_t                        cfg_i,
  input  logic                            sampled_i,
  input  logic                            pred_next_valid_i,
  input  logic [PC_IDX_W-1:0]             pred_next_idx_i,
  input  logic                            pred_valid_i,
  output logic                            pred_ready_o,
  input  wry_pred_rsp_t                   pred_i,
  input  logic                            trig_valid_i,
  input  wry_batch_trig_t                 trig_i,
  input  wry_pc_state_t [PC_ENTRIES-1:0]  pc_state_i,
  output logic [PC_IDX_W-1:0]             keys_rd_idx_o,
  input  wry_key_slot_t [KEY_SLOTS-1:0]   keys_rd_data_i,
  output logic                            stream_wr_valid_o,
  output wry_stream_wr_t                  stream_wr_o,
  output logic                            batch_done_valid_o,
  output logic [PC_IDX_W-1:0]             batch_done_idx_o,
  output logic                            pool_valid_o,
  output wry_pool_in_t                    pool_o,
  output logic                            idle_o,
  output logic                            obs_valid_o,
  output wry_obs_merge_t                  obs_o,
  output wry_pmu_pred_t                   pmu_o
);

  assign pred_ready_o       = 1'b1;
  assign keys_rd_idx_o      = '0;
  assign stream_wr_valid_o  = 1'b0;
  assign stream_wr_o        = '0;
  assign batch_done_valid_o = 1'b0;
  assign batch_done_idx_o   = '0;
  assign pool_valid_o       = 1'b0;
  assign pool_o             = '0;
  assign idle_o             = 1'b1;
  assign obs_valid_o        = 1'b0;
  assign obs_o              = '0;
  assign pmu_o              = '0;

endmodule
