// =============================================================================
// wry_pctab.sv : PC table, history and key decision
// =============================================================================

module wry_pctab
  import wry_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  wry_cfg_t                        cfg_i,
  input  logic                            sampled_i,
  input  logic                            ev_valid_i,
  output logic                            ev_ready_o,
  input  wry_event_t                      ev_i,
  output logic                            flt_query_valid_o,
  output wry_flt_hash_t                   flt_query_o,
  input  logic                            flt_member_i,
  output logic                            flt_insert_valid_o,
  output wry_flt_hash_t                   flt_insert_o,
  output logic                            md_req_valid_o,
  input  logic                            md_req_ready_i,
  output wry_md_req_t                     md_req_o,
  output wry_pc_state_t [PC_ENTRIES-1:0]  pc_state_o,
  input  logic [PC_IDX_W-1:0]             keys_rd_idx_i,
  output wry_key_slot_t [KEY_SLOTS-1:0]   keys_rd_data_o,
  input  logic                            stream_wr_valid_i,
  input  wry_stream_wr_t                  stream_wr_i,
  output logic                            trig_valid_o,
  output wry_batch_trig_t                 trig_o,
  input  logic                            batch_done_valid_i,
  input  logic [PC_IDX_W-1:0]             batch_done_idx_i,
  output logic [NUM_PART-1:0]             part_busy_o,
  output wry_pmu_pctab_t                  pmu_o
);

  assign ev_ready_o         = 1'b0;
  assign flt_query_valid_o  = 1'b0;
  assign flt_query_o        = '0;
  assign flt_insert_valid_o = 1'b0;
  assign flt_insert_o       = '0;
  assign md_req_valid_o     = 1'b0;
  assign md_req_o           = '0;
  assign pc_state_o         = '0;
  assign keys_rd_data_o     = '0;
  assign trig_valid_o       = 1'b0;
  assign trig_o             = '0;
  assign part_busy_o        = '0;
  assign pmu_o              = '0;

endmodule
