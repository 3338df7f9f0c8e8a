// =============================================================================
// wry_top.sv : Wryneck-PF temporal prefetcher top level
// =============================================================================

module wry_top
  import wry_pkg::*;
#(
  parameter bit MDPF_EN  = 1'b1,
  parameter bit THIN_EN  = 1'b1,
  parameter bit DECAY_EN = 1'b1,
  parameter bit PROBE_EN = 1'b1,
  parameter bit VOTE_EN  = 1'b1
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     scan_mode_i,

  // L2 events
  input  logic                     ev_valid_i,
  output logic                     ev_ready_o,
  input  wry_l2_event_t            ev_i,

  // Prefetch requests
  output logic                     pf_valid_o,
  input  logic                     pf_ready_i,
  output wry_pf_t                  pf_o,
  input  logic                     pf_credit_i,

  // MMU events
  input  logic                     mmu_ev_valid_i,
  output logic                     mmu_ev_ready_o,
  input  wry_mmu_event_t           mmu_ev_i,

  // Translation prefetches
  output logic                     mmu_pf_valid_o,
  input  logic                     mmu_pf_ready_i,
  output wry_xpf_t                 mmu_pf_o,

  // L2 tag probe
  output logic                     probe_req_valid_o,
  input  logic                     probe_req_ready_i,
  output wry_pf_t                  probe_req_o,
  input  logic                     probe_rsp_valid_i,
  input  logic                     probe_rsp_hit_i,

  // Metadata AXI4 manager
  output logic                     m_axi_awvalid_o,
  input  logic                     m_axi_awready_i,
  output logic [AXI_ID_W-1:0]      m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]    m_axi_awaddr_o,
  output logic [7:0]               m_axi_awlen_o,
  output logic [2:0]               m_axi_awsize_o,
  output logic [1:0]               m_axi_awburst_o,
  output logic [3:0]               m_axi_awcache_o,
  output logic [2:0]               m_axi_awprot_o,
  output logic                     m_axi_wvalid_o,
  input  logic                     m_axi_wready_i,
  output logic [AXI_DATA_W-1:0]    m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]    m_axi_wstrb_o,
  output logic                     m_axi_wlast_o,
  input  logic                     m_axi_bvalid_i,
  output logic                     m_axi_bready_o,
  input  logic [AXI_ID_W-1:0]      m_axi_bid_i,
  input  logic [1:0]               m_axi_bresp_i,
  output logic                     m_axi_arvalid_o,
  input  logic                     m_axi_arready_i,
  output logic [AXI_ID_W-1:0]      m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]    m_axi_araddr_o,
  output logic [7:0]               m_axi_arlen_o,
  output logic [2:0]               m_axi_arsize_o,
  output logic [1:0]               m_axi_arburst_o,
  output logic [3:0]               m_axi_arcache_o,
  output logic [2:0]               m_axi_arprot_o,
  input  logic                     m_axi_rvalid_i,
  output logic                     m_axi_rready_o,
  input  logic [AXI_ID_W-1:0]      m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]    m_axi_rdata_i,
  input  logic [1:0]               m_axi_rresp_i,
  input  logic                     m_axi_rlast_i,

  // APB4 completer
  input  logic                     psel_i,
  input  logic                     penable_i,
  input  logic                     pwrite_i,
  input  logic [11:0]              paddr_i,
  input  logic [31:0]              pwdata_i,
  input  logic [3:0]               pstrb_i,
  input  logic [2:0]               pprot_i,
  output logic                     pready_o,
  output logic [31:0]              prdata_o,
  output logic                     pslverr_o,

  output logic                     irq_o,

  // Observation
  output logic                     obs_merge_valid_o,
  output wry_obs_merge_t           obs_merge_o,
  output logic                     obs_batch_valid_o,
  output wry_obs_batch_t           obs_batch_o,
  output logic                     obs_pf_valid_o,
  output wry_obs_pf_t              obs_pf_o,
  output logic                     obs_pfdrop_valid_o,
  output logic [PICK_CNT_W-1:0]    obs_pfdrop_count_o,
  output logic                     obs_upd_valid_o,
  output wry_obs_upd_t             obs_upd_o,
  output logic                     obs_acc_valid_o,
  output wry_obs_acc_t             obs_acc_o,
  output logic                     obs_drop_o,
  output logic [NUM_PART-1:0]      obs_part_off_o,
  output logic [NUM_PART-1:0]      obs_walk_done_o,
  output logic                     obs_sampled_o,
  output logic [5:0]               obs_degree_o,
  output wry_obs_req_t             obs_req_o,
  output wry_obs_mdc_t             obs_mdc_o,
  output wry_obs_mmu_t             obs_mmu_o
);

  // ===========================================================================
  // Reset and clocks
  // ===========================================================================
  logic rst_n;
  logic clk_pred;
  logic clk_pfq;
  logic cg_pred_en;
  logic cg_pfq_en;

  wry_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  wry_clk_gate u_cg_pred (
    .clk_i     (clk_i),
    .en_i      (cg_pred_en),
    .test_en_i (scan_mode_i),
    .clk_o     (clk_pred)
  );

  wry_clk_gate u_cg_pfq (
    .clk_i     (clk_i),
    .en_i      (cg_pfq_en),
    .test_en_i (scan_mode_i),
    .clk_o     (clk_pfq)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================
  wry_cfg_t                         cfg;
  logic [NUM_PART-1:0]              part_fence;
  logic [NUM_PART-1:0]              part_drop;
  logic [NUM_PART-1:0]              busy_evin;
  logic [NUM_PART-1:0]              busy_pctab;
  // The cache's own busy flags are not part of STATUS.BUSY.
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PART-1:0]              busy_mdc;
  // verilator lint_on UNUSEDSIGNAL
  logic                             flt_clear;
  logic                             method_load;

  logic                             walk_valid;
  wry_walk_cmd_t                    walk_cmd;
  logic                             walk_done;
  logic [NUM_PART-1:0]              bus_err;

  logic                             sampled;
  logic [STAMP_W-1:0]               pred_stamp;
  logic [NUM_PART-1:0]              walk_done_part;
  logic [EPOCH_W-1:0]               decay_epoch;
  logic [2:0]                       degree;
  logic [2:0]                       xdegree;
  logic                             ls_allow;

  logic                             ev_acc_valid;
  wry_ev_type_e                     ev_acc_type;
  logic                             ev_acc_late;
  logic                             ev_acc_xlat;
  logic [L2_SKID_CNT_W-1:0]         skid_count;

  logic                             pev_valid;
  logic                             pev_ready;
  wry_event_t                       pev;

  logic                             fq_valid;
  wry_flt_hash_t                    fq_hash;
  logic                             fq_member;
  logic                             fi_valid;
  wry_flt_hash_t                    fi_hash;
  logic                             pq_valid;
  logic                             pq_ready;
  wry_flt_hash_t                    pq_hash;
  logic                             pq_member_valid;
  logic                             pq_member;

  logic                             mreq_valid;
  logic                             mreq_ready;
  wry_md_req_t                      mreq;
  logic                             mreq_wait;
  logic                             mdpf_valid;
  logic                             mdpf_ready;
  wry_md_req_t                      mdpf;
  logic                             xreq_valid;
  logic                             xreq_ready;
  wry_md_req_t                      xreq;
  logic                             xreq_first;
  logic [XSHARE_CNT_W-1:0]          xlat_done;
  logic [XSHARE_CNT_W-1:0]          xlat_inflight;
  logic                             xlat_room;

  wry_pc_state_t [PC_ENTRIES-1:0]   pc_state;
  logic [PC_IDX_W-1:0]              keys_rd_idx;
  wry_key_slot_t [KEY_SLOTS-1:0]    keys_rd_data;
  logic                             swr_valid;
  wry_stream_wr_t                   swr;
  logic                             trig_valid;
  wry_batch_trig_t                  trig;
  logic [TRIG_CNT_W-1:0]            trig_count;
  logic                             key_take_valid;
  wry_key_take_t                    key_take;

  logic                             pred_next_valid;
  logic [PC_IDX_W-1:0]              pred_next_idx;
  logic                             pred_valid;
  logic                             pred_ready;
  logic                             pred_accept;
  wry_pred_rsp_t                    pred;
  logic                             pool_valid;
  wry_pool_in_t                     pool;
  logic                             batch_valid;
  wry_batch_t                       batch;

  logic                             upd_valid;
  logic                             upd_ready;
  wry_upd_cmd_t                     upd_cmd;
  wry_row_t                         upd_row;
  logic                             upd_res_valid;
  wry_upd_res_t                     upd_res;

  logic                             fill_req_valid;
  logic                             fill_req_ready;
  wry_fill_req_t                    fill_req;
  logic                             fill_rsp_valid;
  logic                             fill_rsp_ready;
  wry_fill_rsp_t                    fill_rsp;
  logic                             wb_req_valid;
  logic                             wb_req_ready;
  wry_wb_req_t                      wb_req;
  logic                             wb_rsp_valid;
  wry_wb_rsp_t                      wb_rsp;

  logic                             combine_idle;
  logic                             rank_idle;
  logic                             pfq_idle;
  logic                             probe_idle;

  wry_pmu_evin_t                    pmu_evin;
  wry_pmu_pctab_t                   pmu_pctab;
  wry_pmu_mdc_t                     pmu_mdc;
  wry_obs_mdc_t                     obs_mdc;
  logic [REQ_CNT_W-1:0]             req_count;
  wry_pmu_upd_t                     pmu_upd;
  wry_pmu_pred_t                    pmu_pred;
  wry_pmu_pred_t                    pmu_pred_batch;
  wry_pmu_pfq_t                     pmu_pfq;
  wry_pmu_mem_t                     pmu_mem;
  wry_pmu_thr_t                     pmu_thr;

  // ===========================================================================
  // Event intake
  // ===========================================================================
  wry_evin u_evin (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .part_fence_i   (part_fence),
    .decay_epoch_i  (DECAY_EN ? decay_epoch : '0),
    .ev_valid_i     (ev_valid_i),
    .ev_ready_o     (ev_ready_o),
    .ev_i           (ev_i),
    .mmu_ev_valid_i (mmu_ev_valid_i),
    .mmu_ev_ready_o (mmu_ev_ready_o),
    .mmu_ev_i       (mmu_ev_i),
    .ev_valid_o     (pev_valid),
    .ev_ready_i     (pev_ready),
    .ev_o           (pev),
    .acc_valid_o    (ev_acc_valid),
    .acc_type_o     (ev_acc_type),
    .acc_late_o     (ev_acc_late),
    .acc_xlat_o     (ev_acc_xlat),
    .skid_count_o   (skid_count),
    .part_busy_o    (busy_evin),
    .obs_mmu_o      (obs_mmu_o),
    .pmu_o          (pmu_evin)
  );

  // ===========================================================================
  // PC table and key filter
  // ===========================================================================
  wry_pctab u_pctab (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .sampled_i          (sampled),
    .pred_done_i        (pred_valid & pred_ready),
    .pred_done_part_i   (pred.part),
    .pred_done_stamp_i  (pred.pc.stamp),
    .walk_done_i        (walk_done_part),
    .flt_clear_i        (flt_clear),
    .stamp_o            (pred_stamp),
    .ev_valid_i         (pev_valid),
    .ev_ready_o         (pev_ready),
    .ev_i               (pev),
    .flt_query_valid_o  (fq_valid),
    .flt_query_o        (fq_hash),
    .flt_member_i       (fq_member),
    .flt_insert_valid_o (fi_valid),
    .flt_insert_o       (fi_hash),
    .md_req_valid_o     (mreq_valid),
    .md_req_ready_i     (mreq_ready),
    .md_req_o           (mreq),
    .md_req_wait_o      (mreq_wait),
    .req_count_o        (req_count),
    .xreq_valid_o       (xreq_valid),
    .xreq_ready_i       (xreq_ready),
    .xreq_o             (xreq),
    .xreq_first_o       (xreq_first),
    .xlat_done_i        (xlat_done),
    .xlat_mdpf_sent_i   (mdpf_valid & mdpf_ready & mdpf.xlat),
    .xlat_room_o        (xlat_room),
    .xlat_inflight_o    (xlat_inflight),
    .pc_state_o         (pc_state),
    .keys_rd_idx_i      (keys_rd_idx),
    .keys_rd_data_o     (keys_rd_data),
    .stream_wr_valid_i  (swr_valid),
    .stream_wr_i        (swr),
    .trig_valid_o       (trig_valid),
    .trig_o             (trig),
    .trig_count_i       (trig_count),
    .key_take_valid_i   (key_take_valid),
    .key_take_i         (key_take),
    .obs_acc_valid_o    (obs_acc_valid_o),
    .obs_acc_o          (obs_acc_o),
    .part_busy_o        (busy_pctab),
    .pmu_o              (pmu_pctab)
  );

  wry_keyflt u_keyflt (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .clear_i           (flt_clear),
    .query_valid_i     (fq_valid),
    .query_i           (fq_hash),
    .member_o          (fq_member),
    .insert_valid_i    (fi_valid),
    .insert_i          (fi_hash),
    .pf_query_valid_i  (pq_valid),
    .pf_query_ready_o  (pq_ready),
    .pf_query_i        (pq_hash),
    .pf_member_valid_o (pq_member_valid),
    .pf_member_o       (pq_member)
  );

  // ===========================================================================
  // Metadata cache, row update and DRAM port
  // ===========================================================================
  wry_mdc u_mdc (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .part_fence_i     (part_fence),
    .part_drop_i      (part_drop),
    .ls_allow_i       (ls_allow),
    .req_valid_i      (mreq_valid),
    .req_ready_o      (mreq_ready),
    .req_i            (mreq),
    .req_wait_i       (mreq_wait),
    .xreq_valid_i     (xreq_valid),
    .xreq_ready_o     (xreq_ready),
    .xreq_i           (xreq),
    .xreq_first_i     (xreq_first),
    .xlat_done_o      (xlat_done),
    .mdpf_valid_i     (mdpf_valid),
    .mdpf_ready_o     (mdpf_ready),
    .mdpf_i           (mdpf),
    .pred_next_valid_o(pred_next_valid),
    .pred_next_idx_o  (pred_next_idx),
    .pred_valid_o     (pred_valid),
    .pred_ready_i     (pred_ready),
    .pred_o           (pred),
    .upd_valid_o      (upd_valid),
    .upd_ready_i      (upd_ready),
    .upd_cmd_o        (upd_cmd),
    .upd_row_o        (upd_row),
    .upd_res_valid_i  (upd_res_valid),
    .upd_res_i        (upd_res),
    .fill_req_valid_o (fill_req_valid),
    .fill_req_ready_i (fill_req_ready),
    .fill_req_o       (fill_req),
    .fill_rsp_valid_i (fill_rsp_valid),
    .fill_rsp_ready_o (fill_rsp_ready),
    .fill_rsp_i       (fill_rsp),
    .wb_req_valid_o   (wb_req_valid),
    .wb_req_ready_i   (wb_req_ready),
    .wb_req_o         (wb_req),
    .wb_rsp_valid_i   (wb_rsp_valid),
    .wb_rsp_i         (wb_rsp),
    .walk_valid_i     (walk_valid),
    .walk_cmd_i       (walk_cmd),
    .walk_done_o      (walk_done),
    .part_busy_o      (busy_mdc),
    .pmu_o            (pmu_mdc),
    .obs_o            (obs_mdc)
  );

  wry_rowupd #(
    .THIN_EN  (THIN_EN),
    .DECAY_EN (DECAY_EN)
  ) u_rowupd (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .cfg_i       (cfg),
    .in_valid_i  (upd_valid),
    .in_ready_o  (upd_ready),
    .in_cmd_i    (upd_cmd),
    .in_row_i    (upd_row),
    .out_valid_o (upd_res_valid),
    .out_o       (upd_res),
    .pmu_o       (pmu_upd)
  );

  wry_mdmem u_mdmem (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .part_drop_i      (part_drop),
    .fill_req_valid_i (fill_req_valid),
    .fill_req_ready_o (fill_req_ready),
    .fill_req_i       (fill_req),
    .fill_rsp_valid_o (fill_rsp_valid),
    .fill_rsp_ready_i (fill_rsp_ready),
    .fill_rsp_o       (fill_rsp),
    .wb_req_valid_i   (wb_req_valid),
    .wb_req_ready_o   (wb_req_ready),
    .wb_req_i         (wb_req),
    .wb_rsp_valid_o   (wb_rsp_valid),
    .wb_rsp_o         (wb_rsp),
    .err_mask_o        (bus_err),
    .m_axi_awvalid_o  (m_axi_awvalid_o),
    .m_axi_awready_i  (m_axi_awready_i),
    .m_axi_awid_o     (m_axi_awid_o),
    .m_axi_awaddr_o   (m_axi_awaddr_o),
    .m_axi_awlen_o    (m_axi_awlen_o),
    .m_axi_awsize_o   (m_axi_awsize_o),
    .m_axi_awburst_o  (m_axi_awburst_o),
    .m_axi_awcache_o  (m_axi_awcache_o),
    .m_axi_awprot_o   (m_axi_awprot_o),
    .m_axi_wvalid_o   (m_axi_wvalid_o),
    .m_axi_wready_i   (m_axi_wready_i),
    .m_axi_wdata_o    (m_axi_wdata_o),
    .m_axi_wstrb_o    (m_axi_wstrb_o),
    .m_axi_wlast_o    (m_axi_wlast_o),
    .m_axi_bvalid_i   (m_axi_bvalid_i),
    .m_axi_bready_o   (m_axi_bready_o),
    .m_axi_bid_i      (m_axi_bid_i),
    .m_axi_bresp_i    (m_axi_bresp_i),
    .m_axi_arvalid_o  (m_axi_arvalid_o),
    .m_axi_arready_i  (m_axi_arready_i),
    .m_axi_arid_o     (m_axi_arid_o),
    .m_axi_araddr_o   (m_axi_araddr_o),
    .m_axi_arlen_o    (m_axi_arlen_o),
    .m_axi_arsize_o   (m_axi_arsize_o),
    .m_axi_arburst_o  (m_axi_arburst_o),
    .m_axi_arcache_o  (m_axi_arcache_o),
    .m_axi_arprot_o   (m_axi_arprot_o),
    .m_axi_rvalid_i   (m_axi_rvalid_i),
    .m_axi_rready_o   (m_axi_rready_o),
    .m_axi_rid_i      (m_axi_rid_i),
    .m_axi_rdata_i    (m_axi_rdata_i),
    .m_axi_rresp_i    (m_axi_rresp_i),
    .m_axi_rlast_i    (m_axi_rlast_i),
    .pmu_o            (pmu_mem)
  );

  // ===========================================================================
  // Prediction path
  // ===========================================================================
  logic pred_deliver;

  // Rows returning during sampled mode are not delivered, so nothing drives
  // the combiner while its clock may be stopped.
  assign pred_deliver = pred_valid & ~sampled;
  assign pred_ready   = sampled | pred_accept;

  wry_combine #(
    .VOTE_EN (VOTE_EN)
  ) u_combine (
    .clk_i              (clk_pred),
    .rst_ni             (rst_n),
    .cfg_i              (cfg),
    .sampled_i          (sampled),
    .stamp_i            (pred_stamp),
    .pred_next_valid_i  (pred_next_valid & ~sampled),
    .pred_next_idx_i    (pred_next_idx),
    .pred_valid_i       (pred_deliver),
    .pred_ready_o       (pred_accept),
    .pred_i             (pred),
    .trig_valid_i       (trig_valid),
    .trig_i             (trig),
    .trig_count_o       (trig_count),
    .key_take_valid_o   (key_take_valid),
    .key_take_o         (key_take),
    .pc_state_i         (pc_state),
    .keys_rd_idx_o      (keys_rd_idx),
    .keys_rd_data_i     (keys_rd_data),
    .stream_wr_valid_o  (swr_valid),
    .stream_wr_o        (swr),
    .pool_valid_o       (pool_valid),
    .pool_o             (pool),
    .idle_o             (combine_idle),
    .obs_valid_o        (obs_merge_valid_o),
    .obs_o              (obs_merge_o),
    .pmu_o              (pmu_pred)
  );

  wry_rank u_rank (
    .clk_i         (clk_pred),
    .rst_ni        (rst_n),
    .cfg_i         (cfg),
    .degree_i      (degree),
    .xdegree_i     (xdegree),
    .sampled_i     (sampled),
    .pool_valid_i  (pool_valid),
    .pool_i        (pool),
    .batch_valid_o (batch_valid),
    .batch_o       (batch),
    .idle_o        (rank_idle)
  );

  // Batches are counted as they leave the ranking stage, so one discarded
  // there at sampled-mode entry is not counted.
  always_comb begin
    pmu_pred_batch       = pmu_pred;
    pmu_pred_batch.batch = batch_valid;
  end

  assign obs_batch_valid_o = batch_valid;
  always_comb begin
    obs_batch_o.xlat        = batch.hdr.xlat;
    obs_batch_o.idx         = batch.hdr.idx;
    obs_batch_o.acc         = batch.hdr.acc;
    obs_batch_o.seq         = batch.hdr.seq;
    obs_batch_o.part        = batch.hdr.part;
    obs_batch_o.ns          = batch.hdr.ns;
    obs_batch_o.after_merge = batch.hdr.after_merge;
    obs_batch_o.count       = batch.count;
    obs_batch_o.line        = batch.line;
  end

  wry_pfq #(
    .MDPF_EN  (MDPF_EN),
    .PROBE_EN (PROBE_EN)
  ) u_pfq (
    .clk_i               (clk_i),
    .clk_gated_i         (clk_pfq),
    .rst_ni              (rst_n),
    .cfg_i               (cfg),
    .sampled_i           (sampled),
    .part_fence_i        (part_fence),
    .batch_valid_i       (batch_valid),
    .batch_i             (batch),
    .pf_valid_o          (pf_valid_o),
    .pf_ready_i          (pf_ready_i),
    .pf_o                (pf_o),
    .pf_credit_i         (pf_credit_i),
    .mmu_pf_valid_o      (mmu_pf_valid_o),
    .mmu_pf_ready_i      (mmu_pf_ready_i),
    .mmu_pf_o            (mmu_pf_o),
    .xlat_room_i         (xlat_room),
    .probe_req_valid_o   (probe_req_valid_o),
    .probe_req_ready_i   (probe_req_ready_i),
    .probe_req_o         (probe_req_o),
    .probe_rsp_valid_i   (probe_rsp_valid_i),
    .probe_rsp_hit_i     (probe_rsp_hit_i),
    .flt_query_valid_o   (pq_valid),
    .flt_query_ready_i   (pq_ready),
    .flt_query_o         (pq_hash),
    .flt_member_valid_i  (pq_member_valid),
    .flt_member_i        (pq_member),
    .mdpf_valid_o        (mdpf_valid),
    .mdpf_ready_i        (mdpf_ready),
    .mdpf_o              (mdpf),
    .idle_o              (pfq_idle),
    .probe_idle_o        (probe_idle),
    .obs_valid_o         (obs_pf_valid_o),
    .obs_o               (obs_pf_o),
    .obs_drop_valid_o    (obs_pfdrop_valid_o),
    .obs_drop_count_o    (obs_pfdrop_count_o),
    .pmu_o               (pmu_pfq)
  );

  // ===========================================================================
  // Throttle and registers
  // ===========================================================================
  wry_thr u_thr (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .acc_valid_i    (ev_acc_valid),
    .acc_type_i     (ev_acc_type),
    .acc_late_i     (ev_acc_late),
    .acc_xlat_i     (ev_acc_xlat),
    .method_load_i  (method_load),
    .upd_valid_i    (upd_res_valid),
    .upd_res_i      (upd_res),
    .combine_idle_i (combine_idle),
    .rank_idle_i    (rank_idle),
    .pfq_idle_i     (pfq_idle),
    .probe_idle_i   (probe_idle),
    .decay_epoch_o  (decay_epoch),
    .sampled_o      (sampled),
    .degree_o       (degree),
    .xdegree_o      (xdegree),
    .cg_pred_en_o   (cg_pred_en),
    .cg_pfq_en_o    (cg_pfq_en),
    .ls_allow_o     (ls_allow),
    .pmu_o          (pmu_thr)
  );

  wry_csr #(
    .MDPF_EN  (MDPF_EN),
    .THIN_EN  (THIN_EN),
    .DECAY_EN (DECAY_EN),
    .PROBE_EN (PROBE_EN),
    .VOTE_EN  (VOTE_EN)
  ) u_csr (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .paddr_i       (paddr_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .pready_o      (pready_o),
    .prdata_o      (prdata_o),
    .pslverr_o     (pslverr_o),
    .irq_o         (irq_o),
    .cfg_o         (cfg),
    .sampled_i     (sampled),
    .degree_i      (degree),
    .xdegree_i     (xdegree),
    .part_fence_o  (part_fence),
    .part_drop_o   (part_drop),
    .part_busy_i   (busy_evin | busy_pctab),
    .flt_clear_o   (flt_clear),
    .method_load_o (method_load),
    .walk_valid_o  (walk_valid),
    .walk_cmd_o    (walk_cmd),
    .walk_done_i   (walk_done),
    .bus_err_i     (bus_err),
    .pmu_evin_i    (pmu_evin),
    .pmu_pctab_i   (pmu_pctab),
    .pmu_mdc_i     (pmu_mdc),
    .pmu_upd_i     (pmu_upd),
    .pmu_pred_i    (pmu_pred_batch),
    .pmu_pfq_i     (pmu_pfq),
    .pmu_mem_i     (pmu_mem),
    .pmu_thr_i     (pmu_thr)
  );

  // ===========================================================================
  // Training observation
  // ===========================================================================
  assign obs_upd_valid_o   = upd_res_valid;
  assign obs_upd_o.xlat    = upd_res.xlat;
  assign obs_upd_o.seq     = upd_res.seq;
  assign obs_upd_o.part    = upd_res.part;
  assign obs_upd_o.outcome = upd_res.outcome;
  assign obs_drop_o        = pmu_evin.drop_full;
  assign obs_part_off_o    = ~cfg.part_en | part_fence | {NUM_PART{~cfg.enable}};
  assign obs_sampled_o     = sampled;
  assign obs_degree_o      = {xdegree, degree};

  // Command completion per partition, as the PC table counts predicts
  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      walk_done_part[p] = walk_done && (walk_cmd.part == PART_W'(p));
    end
  end

  // Request path load, one cycle late
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      obs_req_o <= '0;
      obs_mdc_o <= '0;
    end else begin
      obs_req_o.skid_count  <= skid_count;
      obs_req_o.xlat_inflight <= xlat_inflight;
      obs_req_o.trig_count  <= trig_count;
      obs_req_o.trig_queued <= trig_valid;
      obs_req_o.count       <= req_count;
      obs_req_o.admit_wait  <= mreq_valid && !mreq_ready;
      obs_req_o.head_op     <= mreq.op;
      obs_mdc_o            <= obs_mdc;
    end
  end

  // Command completion, in the cycle the key filter is cleared
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      obs_walk_done_o <= '0;
    end else begin
      for (int p = 0; p < NUM_PART; p++) begin
        obs_walk_done_o[p] <= walk_done && (walk_cmd.part == PART_W'(p));
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `include "wry_assert.svh"

  localparam int unsigned PROBES_OUT_W = 4;
  localparam int unsigned HEAD_REC = PFQ_HEAD_REC;

`ifndef SYNTHESIS
  logic                    pf_wait_q;
  wry_pf_t                 pf_wait_line_q;
  logic [    CREDIT_W-1:0] pf_out_q;
  logic [PROBES_OUT_W-1:0] probes_out_q;

  // Probe answers and credit pulses with nothing outstanding are ignored, so
  // they are not counted.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pf_wait_q      <= 1'b0;
      pf_wait_line_q <= '0;
      pf_out_q       <= '0;
      probes_out_q   <= '0;
    end else begin
      pf_wait_q      <= pf_valid_o && !pf_ready_i;
      pf_wait_line_q <= pf_o;
      pf_out_q       <= pf_out_q + CREDIT_W'(pf_valid_o && pf_ready_i) -
                        CREDIT_W'(pf_credit_i && (pf_out_q != '0));
      probes_out_q   <= probes_out_q + PROBES_OUT_W'(probe_req_valid_o && probe_req_ready_i) -
                        PROBES_OUT_W'(probe_rsp_valid_i && (probes_out_q != '0));
    end
  end
`endif

  `WRY_ASSERT(top_ev_ready_reset, !rst_n |-> !ev_ready_o)
  `WRY_ASSERT(top_pf_held, (pf_wait_q && pf_valid_o) |-> (pf_o == pf_wait_line_q))
  `WRY_ASSERT(top_pf_credit, pf_valid_o |-> (pf_out_q < cfg.credits))
  `WRY_ASSERT(top_pf_fall_listed,
              (pf_wait_q && !pf_valid_o && (pf_out_q < cfg.credits)) |=> (obs_pf_valid_o && obs_pf_o.rec[HEAD_REC].valid &&
                                              (obs_pf_o.rec[HEAD_REC].pf == $past(pf_wait_line_q)) &&
                                              (obs_pf_o.rec[HEAD_REC].outcome inside
                                               {PF_STALE, PF_FLUSHED})))
  `WRY_ASSERT(top_probe_limit, probes_out_q <= PROBES_OUT_W'(MAX_PROBES))
  `WRY_ASSUME_STABLE(top_probe_held, probe_req_valid_o, probe_req_ready_i, probe_req_o)
  `WRY_ASSUME_STABLE(top_aw_held, m_axi_awvalid_o, m_axi_awready_i,
                     {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o})
  `WRY_ASSUME_STABLE(top_w_held, m_axi_wvalid_o, m_axi_wready_i,
                     {m_axi_wdata_o, m_axi_wlast_o})
  `WRY_ASSUME_STABLE(top_ar_held, m_axi_arvalid_o, m_axi_arready_i,
                     {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o})
  `WRY_ASSERT(top_walk_done_one, $onehot0(obs_walk_done_o))

endmodule
