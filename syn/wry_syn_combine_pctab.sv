// =============================================================================
// wry_syn_combine_pctab.sv : combiner and PC table, timed together
// =============================================================================

// Synthesis only. The two units are connected as in wry_top, so the key
// array address (keys_rd_idx_o) is timed into the macros of the PC table.
module wry_syn_combine_pctab
  import wry_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input wry_cfg_t cfg_i,
    input logic     sampled_i,
    input logic     clear_i,

    // Rows handed on and completed commands
    input logic                pred_done_i,
    input logic [  PART_W-1:0] pred_done_part_i,
    input logic [ STAMP_W-1:0] pred_done_stamp_i,
    input logic [NUM_PART-1:0] walk_done_i,

    // Events and filter
    input  logic          ev_valid_i,
    output logic          ev_ready_o,
    input  wry_event_t    ev_i,
    output logic          flt_query_valid_o,
    output wry_flt_hash_t flt_query_o,
    input  logic          flt_member_i,
    output logic          flt_insert_valid_o,
    output wry_flt_hash_t flt_insert_o,

    // Metadata requests and rows
    output logic                          md_req_valid_o,
    input  logic                          md_req_ready_i,
    output wry_md_req_t                   md_req_o,
    output logic                          md_req_wait_o,
    output logic          [REQ_CNT_W-1:0] req_count_o,
    input  logic                          pred_next_valid_i,
    input  logic          [ PC_IDX_W-1:0] pred_next_idx_i,
    input  logic                          pred_valid_i,
    output logic                          pred_ready_o,
    input  wry_pred_rsp_t                 pred_i,

    // Translation requests and share
    output logic                           xreq_valid_o,
    input  logic                           xreq_ready_i,
    output wry_md_req_t                    xreq_o,
    output logic                           xreq_first_o,
    input  logic        [XSHARE_CNT_W-1:0] xlat_done_i,
    input  logic                           xlat_mdpf_sent_i,
    output logic                           xlat_room_o,
    output logic        [XSHARE_CNT_W-1:0] xlat_inflight_o,

    // Pool and status
    output logic                          pool_valid_o,
    output wry_pool_in_t                  pool_o,
    output logic                          idle_o,
    output logic                          obs_valid_o,
    output wry_obs_merge_t                obs_o,
    output wry_pmu_pred_t                 pred_pmu_o,
    output logic           [NUM_PART-1:0] part_busy_o,
    output logic                          obs_acc_valid_o,
    output wry_obs_acc_t                  obs_acc_o,
    output wry_pmu_pctab_t                pctab_pmu_o
);

  // ===========================================================================
  // Streams and triggers
  // ===========================================================================
  wry_pc_state_t   [PC_ENTRIES-1:0] pc_state;
  logic            [  PC_IDX_W-1:0] keys_rd_idx;
  wry_key_slot_t   [ KEY_SLOTS-1:0] keys_rd_data;
  logic                             stream_wr_valid;
  wry_stream_wr_t                   stream_wr;
  logic                             trig_valid;
  wry_batch_trig_t                  trig;
  logic            [TRIG_CNT_W-1:0] trig_count;
  logic                             key_take_valid;
  wry_key_take_t                    key_take;
  logic            [   STAMP_W-1:0] stamp;

  // ===========================================================================
  // Units
  // ===========================================================================
  wry_pctab u_pctab (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .sampled_i         (sampled_i),
      .pred_done_i       (pred_done_i),
      .pred_done_part_i  (pred_done_part_i),
      .pred_done_stamp_i (pred_done_stamp_i),
      .walk_done_i       (walk_done_i),
      .flt_clear_i       (clear_i),
      .stamp_o           (stamp),
      .ev_valid_i        (ev_valid_i),
      .ev_ready_o        (ev_ready_o),
      .ev_i              (ev_i),
      .flt_query_valid_o (flt_query_valid_o),
      .flt_query_o       (flt_query_o),
      .flt_member_i      (flt_member_i),
      .flt_insert_valid_o(flt_insert_valid_o),
      .flt_insert_o      (flt_insert_o),
      .md_req_valid_o    (md_req_valid_o),
      .md_req_ready_i    (md_req_ready_i),
      .md_req_o          (md_req_o),
      .md_req_wait_o     (md_req_wait_o),
      .req_count_o       (req_count_o),
      .xreq_valid_o      (xreq_valid_o),
      .xreq_ready_i      (xreq_ready_i),
      .xreq_o            (xreq_o),
      .xreq_first_o      (xreq_first_o),
      .xlat_done_i       (xlat_done_i),
      .xlat_mdpf_sent_i  (xlat_mdpf_sent_i),
      .xlat_room_o       (xlat_room_o),
      .xlat_inflight_o   (xlat_inflight_o),
      .pc_state_o        (pc_state),
      .keys_rd_idx_i     (keys_rd_idx),
      .keys_rd_data_o    (keys_rd_data),
      .stream_wr_valid_i (stream_wr_valid),
      .stream_wr_i       (stream_wr),
      .trig_valid_o      (trig_valid),
      .trig_o            (trig),
      .trig_count_i      (trig_count),
      .key_take_valid_i  (key_take_valid),
      .key_take_i        (key_take),
      .obs_acc_valid_o   (obs_acc_valid_o),
      .obs_acc_o         (obs_acc_o),
      .part_busy_o       (part_busy_o),
      .pmu_o             (pctab_pmu_o)
  );

  wry_combine u_combine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .sampled_i        (sampled_i),
      .stamp_i          (stamp),
      .pred_next_valid_i(pred_next_valid_i),
      .pred_next_idx_i  (pred_next_idx_i),
      .pred_valid_i     (pred_valid_i),
      .pred_ready_o     (pred_ready_o),
      .pred_i           (pred_i),
      .trig_valid_i     (trig_valid),
      .trig_i           (trig),
      .trig_count_o     (trig_count),
      .key_take_valid_o (key_take_valid),
      .key_take_o       (key_take),
      .pc_state_i       (pc_state),
      .keys_rd_idx_o    (keys_rd_idx),
      .keys_rd_data_i   (keys_rd_data),
      .stream_wr_valid_o(stream_wr_valid),
      .stream_wr_o      (stream_wr),
      .pool_valid_o     (pool_valid_o),
      .pool_o           (pool_o),
      .idle_o           (idle_o),
      .obs_valid_o      (obs_valid_o),
      .obs_o            (obs_o),
      .pmu_o            (pred_pmu_o)
  );

endmodule
