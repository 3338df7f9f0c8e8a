// =============================================================================
// wry_syn_pctab_keyflt.sv : PC table and key filter, timed together
// =============================================================================

// Synthesis only. The two units are connected as in wry_top so that the
// filter answer (member_o) is timed with the logic on both sides.
module wry_syn_pctab_keyflt
  import wry_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input wry_cfg_t cfg_i,
    input logic     sampled_i,
    input logic     clear_i,

    // Rows handed on and completed commands
    input  logic                pred_done_i,
    input  logic [  PART_W-1:0] pred_done_part_i,
    input  logic [ STAMP_W-1:0] pred_done_stamp_i,
    input  logic [NUM_PART-1:0] walk_done_i,
    output logic [ STAMP_W-1:0] stamp_o,

    // Events
    input  logic       ev_valid_i,
    output logic       ev_ready_o,
    input  wry_event_t ev_i,

    // Metadata requests
    output logic                        md_req_valid_o,
    input  logic                        md_req_ready_i,
    output wry_md_req_t                 md_req_o,
    output logic                        md_req_wait_o,
    output logic        [REQ_CNT_W-1:0] req_count_o,

    // Translation requests and share
    output logic                           xreq_valid_o,
    input  logic                           xreq_ready_i,
    output wry_md_req_t                    xreq_o,
    output logic                           xreq_first_o,
    input  logic        [XSHARE_CNT_W-1:0] xlat_done_i,
    input  logic                           xlat_mdpf_sent_i,
    output logic                           xlat_room_o,
    output logic        [XSHARE_CNT_W-1:0] xlat_inflight_o,

    // Streams and triggers
    output wry_pc_state_t   [PC_ENTRIES-1:0] pc_state_o,
    input  logic            [  PC_IDX_W-1:0] keys_rd_idx_i,
    output wry_key_slot_t   [ KEY_SLOTS-1:0] keys_rd_data_o,
    input  logic                             stream_wr_valid_i,
    input  wry_stream_wr_t                   stream_wr_i,
    output logic                             trig_valid_o,
    output wry_batch_trig_t                  trig_o,
    input  logic            [TRIG_CNT_W-1:0] trig_count_i,
    input  logic                             key_take_valid_i,
    input  wry_key_take_t                    key_take_i,

    // Prefetch queries
    input  logic          pf_query_valid_i,
    output logic          pf_query_ready_o,
    input  wry_flt_hash_t pf_query_i,
    output logic          pf_member_valid_o,
    output logic          pf_member_o,

    // Status
    output logic           [NUM_PART-1:0] part_busy_o,
    output logic                          obs_acc_valid_o,
    output wry_obs_acc_t                  obs_acc_o,
    output wry_pmu_pctab_t                pmu_o
);

  // ===========================================================================
  // Filter queries and insertions
  // ===========================================================================
  logic          query_valid;
  wry_flt_hash_t query;
  logic          member;
  logic          insert_valid;
  wry_flt_hash_t insert;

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
      .stamp_o           (stamp_o),
      .ev_valid_i        (ev_valid_i),
      .ev_ready_o        (ev_ready_o),
      .ev_i              (ev_i),
      .flt_query_valid_o (query_valid),
      .flt_query_o       (query),
      .flt_member_i      (member),
      .flt_insert_valid_o(insert_valid),
      .flt_insert_o      (insert),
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
      .pc_state_o        (pc_state_o),
      .keys_rd_idx_i     (keys_rd_idx_i),
      .keys_rd_data_o    (keys_rd_data_o),
      .stream_wr_valid_i (stream_wr_valid_i),
      .stream_wr_i       (stream_wr_i),
      .trig_valid_o      (trig_valid_o),
      .trig_o            (trig_o),
      .trig_count_i      (trig_count_i),
      .key_take_valid_i  (key_take_valid_i),
      .key_take_i        (key_take_i),
      .obs_acc_valid_o   (obs_acc_valid_o),
      .obs_acc_o         (obs_acc_o),
      .part_busy_o       (part_busy_o),
      .pmu_o             (pmu_o)
  );

  wry_keyflt u_keyflt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .clear_i          (clear_i),
      .query_valid_i    (query_valid),
      .query_i          (query),
      .member_o         (member),
      .insert_valid_i   (insert_valid),
      .insert_i         (insert),
      .pf_query_valid_i (pf_query_valid_i),
      .pf_query_ready_o (pf_query_ready_o),
      .pf_query_i       (pf_query_i),
      .pf_member_valid_o(pf_member_valid_o),
      .pf_member_o      (pf_member_o)
  );

endmodule
