// =============================================================================
// wry_syn_evin_pctab.sv : event intake and PC table, timed together
// =============================================================================

// Synthesis only. The two units are connected as in wry_top, so that the L2
// valid is timed from the port through the intake into the way register and
// the history read address of the PC table.
module wry_syn_evin_pctab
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

    // L2 events
    input  logic                              ev_valid_i,
    output logic                              ev_ready_o,
    input  wry_l2_event_t                     ev_i,
    input  logic          [     NUM_PART-1:0] part_fence_i,
    input  logic          [      EPOCH_W-1:0] decay_epoch_i,
    output logic                              acc_valid_o,
    output wry_ev_type_e                      acc_type_o,
    output logic                              acc_late_o,
    output logic                              acc_xlat_o,
    output logic          [L2_SKID_CNT_W-1:0] skid_count_o,
    output logic          [     NUM_PART-1:0] evin_busy_o,
    output wry_pmu_evin_t                     evin_pmu_o,

    // MMU events
    input  logic           mmu_ev_valid_i,
    output logic           mmu_ev_ready_o,
    input  wry_mmu_event_t mmu_ev_i,
    output wry_obs_mmu_t   obs_mmu_o,

    // Filter queries and insertions
    output logic          flt_query_valid_o,
    output wry_flt_hash_t flt_query_o,
    input  logic          flt_member_i,
    output logic          flt_insert_valid_o,
    output wry_flt_hash_t flt_insert_o,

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

    // Status
    output logic           [NUM_PART-1:0] part_busy_o,
    output logic                          obs_acc_valid_o,
    output wry_obs_acc_t                  obs_acc_o,
    output wry_pmu_pctab_t                pmu_o
);

  // ===========================================================================
  // Events
  // ===========================================================================
  logic       pev_valid;
  logic       pev_ready;
  wry_event_t pev;

  // ===========================================================================
  // Units
  // ===========================================================================
  wry_evin u_evin (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .part_fence_i  (part_fence_i),
      .decay_epoch_i (decay_epoch_i),
      .ev_valid_i    (ev_valid_i),
      .ev_ready_o    (ev_ready_o),
      .ev_i          (ev_i),
      .mmu_ev_valid_i(mmu_ev_valid_i),
      .mmu_ev_ready_o(mmu_ev_ready_o),
      .mmu_ev_i      (mmu_ev_i),
      .ev_valid_o    (pev_valid),
      .ev_ready_i    (pev_ready),
      .ev_o          (pev),
      .acc_valid_o   (acc_valid_o),
      .acc_type_o    (acc_type_o),
      .acc_late_o    (acc_late_o),
      .acc_xlat_o    (acc_xlat_o),
      .skid_count_o  (skid_count_o),
      .part_busy_o   (evin_busy_o),
      .obs_mmu_o     (obs_mmu_o),
      .pmu_o         (evin_pmu_o)
  );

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
      .ev_valid_i        (pev_valid),
      .ev_ready_o        (pev_ready),
      .ev_i              (pev),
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

endmodule
