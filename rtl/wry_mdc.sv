// =============================================================================
// wry_mdc.sv : metadata cache
// =============================================================================

module wry_mdc
  import wry_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  wry_cfg_t                     cfg_i,
  input  logic          [NUM_PART-1:0] part_fence_i,
  input  logic          [NUM_PART-1:0] part_drop_i,
  input  logic                         ls_allow_i,
  input  logic                         req_valid_i,
  output logic                         req_ready_o,
  input  wry_md_req_t                  req_i,
  input  logic                         req_wait_i,
  input  logic                         xreq_valid_i,
  output logic                         xreq_ready_o,
  input  wry_md_req_t                  xreq_i,
  input  logic                         xreq_first_i,
  output logic      [XSHARE_CNT_W-1:0] xlat_done_o,
  input  logic                         mdpf_valid_i,
  output logic                         mdpf_ready_o,
  input  wry_md_req_t                  mdpf_i,
  output logic                         pred_next_valid_o,
  output logic          [PC_IDX_W-1:0] pred_next_idx_o,
  output logic                         pred_valid_o,
  input  logic                         pred_ready_i,
  output wry_pred_rsp_t                pred_o,
  output logic                         upd_valid_o,
  input  logic                         upd_ready_i,
  output wry_upd_cmd_t                 upd_cmd_o,
  output wry_row_t                     upd_row_o,
  input  logic                         upd_res_valid_i,
  input  wry_upd_res_t                 upd_res_i,
  output logic                         fill_req_valid_o,
  input  logic                         fill_req_ready_i,
  output wry_fill_req_t                fill_req_o,
  input  logic                         fill_rsp_valid_i,
  output logic                         fill_rsp_ready_o,
  input  wry_fill_rsp_t                fill_rsp_i,
  output logic                         wb_req_valid_o,
  input  logic                         wb_req_ready_i,
  output wry_wb_req_t                  wb_req_o,
  input  logic                         wb_rsp_valid_i,
  input  wry_wb_rsp_t                  wb_rsp_i,
  input  logic                         walk_valid_i,
  input  wry_walk_cmd_t                walk_cmd_i,
  output logic                         walk_done_o,
  output logic          [NUM_PART-1:0] part_busy_o,
  output wry_pmu_mdc_t                 pmu_o,
  output wry_obs_mdc_t                 obs_o
);

  `include "wry_assert.svh"

  localparam int unsigned KEY_W = PART_W + ROW_IDX_W;
  localparam int unsigned WAIT_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned CNT_W = MSHR_W + 1;
  localparam int unsigned WCNT_W = WAIT_W + 1;
  localparam int unsigned DISC_W = 6;
  // Progress check of the hold register. A fill can hold S1 until a write
  // response frees a writeback entry, which the memory latency rule allows
  // 4,096 cycles after the write is raised, so the check allows two of them.
  localparam int unsigned HOLD_BOUND = 8192;
  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_BOUND) + 1;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic                           hold_valid_q;
  wry_md_req_t                    hold_q;
  logic          [HOLD_CNT_W-1:0] hold_age_q;
  logic          [    DISC_W-1:0] disc_q;

  // Lookup stage
  logic                           s1_valid;
  wry_mdc_op_t                    s1_op;
  logic                           s1_adv;
  logic                           s1_rd;
  logic                           s1_wr;
  logic          [MDC_SLOT_W-1:0] s1_slot;
  logic                           s1_discard;
  wry_pmu_mdc_t                   pmu_s1;
  logic                           pred_space;
  logic                           upd_space;
  logic                           out_load;
  wry_mdc_out_e                   out_kind;
  logic                           out_hit;
  logic                           out_from_fr;
  logic                           out_settled;
  logic          [ KEY_TAG_W-1:0] out_key_tag;
  logic          [      WB_W-1:0] out_wb_idx;
  logic          [  NUM_PART-1:0] resp_drain_busy;
  logic          [  NUM_PART-1:0] resp_busy;
  logic                           cap_valid;
  logic          [      WB_W-1:0] cap_idx;

  // Miss handling
  logic                           mh_lk_hit;
  logic          [    MSHR_W-1:0] mh_lk_idx;
  logic          [    MSHR_W-1:0] mh_free_idx;
  logic          [     CNT_W-1:0] mh_free_cnt;
  logic          [    WCNT_W-1:0] mh_wait_free_cnt;
  logic                           mh_alloc;
  logic                           mh_alloc_from_wb;
  logic                           mh_wait;
  logic          [    MSHR_W-1:0] mh_wait_mshr;
  logic                           fop_valid;
  logic          [     KEY_W-1:0] fop_key;
  logic                           fop_take;
  logic                           fill_done;
  logic          [ MDC_WAY_W-1:0] fill_way;
  logic                           fop_defer;
  logic                           fr_defer;
  wry_row_t                       fr_row;
  logic                           rp_valid;
  wry_md_req_t                    rp_req;
  logic          [MDC_SLOT_W-1:0] rp_slot;
  logic                           rp_bypass;
  logic                           rp_take;
  logic          [      WB_W-1:0] wbf_idx;
  wry_row_t                       wbf_data;
  logic                           wb_unpin_valid;
  logic          [      WB_W-1:0] wb_unpin_idx;
  logic          [  NUM_PART-1:0] mh_busy;
  logic          [  NUM_PART-1:0] mh_fr_busy;
  logic                           mh_fill;
  logic                           mh_discard;
  logic                           mh_discard_xlat;
  logic                           mh_xlat_mdpf_done;
  logic                           mh_row_train;
  logic                           fop_dirty;
  logic                           fr_closed;
  logic          [     KEY_W-1:0] fr_key;

  // Write-around
  logic                           around_ok;
  logic                           around_busy;
  logic                           fill_around;
  logic                           around_drop;
  logic                           around_wb;
  logic                           ifq_around;
  logic                           res_around;
  logic                           res_around_changed;

  // Writeback buffer
  logic                           wb_miss_hit;
  logic          [      WB_W-1:0] wb_miss_idx;
  logic          [     KEY_W-1:0] vic_key;
  logic                           wb_vic_hit;
  logic          [      WB_W-1:0] wb_vic_idx;
  logic                           wb_vic_open;
  logic                           wb_free_valid;
  logic          [      WB_W-1:0] wb_free_idx;
  logic                           wb_alloc;
  logic                           wb_replace;
  logic          [  NUM_PART-1:0] wb_busy;
  logic                           wb_written;
  logic                           wb_discard;

  // Walker
  logic                           walk_step_valid;
  logic          [ MDC_SET_W-1:0] walk_step_set;
  logic                           walk_take;
  logic                           walk_clear;
  logic                           walk_retry;
  wry_walk_cmd_t                  walk_cmd;
  logic          [  NUM_PART-1:0] drain_busy;
  logic          [  NUM_PART-1:0] part_busy;
  logic          [  NUM_PART-1:0] part_busy_q;

  // Updates in flight and result writes
  logic                           ifq_push;
  logic                           ifq_install;
  logic          [  MDC_WAYS-1:0] ifq_ways;
  logic          [  MDC_WAYS-1:0] settled_ways;
  logic          [  MDC_WAYS-1:0] install_ways;
  logic                           ifq_slot_busy;
  logic                           settled_slot_busy;
  logic                           ifq_full;
  logic          [  NUM_PART-1:0] ifq_busy;
  logic                           data_lookup;
  logic                           res_done_xlat;
  logic                           res_changed;
  logic                           res_write;
  logic          [MDC_SLOT_W-1:0] res_slot;
  wry_row_t                       res_row;
  logic                           res_held;
  logic          [MDC_SLOT_W-1:0] res_held_slot;
  wry_row_t                       res_held_row;
  logic                           xrow_busy;
  logic                           xrow_flight;

  // Data array
  logic                           arr_ce;
  logic                           arr_we;
  logic          [MDC_SLOT_W-1:0] arr_slot;
  wry_row_t                       arr_wdata;
  wry_row_t                       arr_rdata;
  wry_row_t                       resp_upd_row;

  // ===========================================================================
  // Admission
  // ===========================================================================
  // Every request in the hold register or the lookup stage has an MSHR and a
  // waiter slot reserved, so a new request is taken only with one more free.
  logic          [     CNT_W-1:0] unresolved;
  logic                           admit_free;
  logic                           data_head;
  logic                           xfirst_hold;
  logic                           new_valid;
  wry_md_req_t                    new_req;
  logic                           xreq_take;
  logic                           s1_mdpf;
  logic                           mdpf_enter;
  logic                           mdpf_short;
  logic                           mdpf_drop;

  assign unresolved = CNT_W'(hold_valid_q) + CNT_W'(s1_valid && s1_op.kind == MDC_OP_REQ);
  assign admit_free = !hold_valid_q
                    && (mh_free_cnt > unresolved)
                    && (WCNT_W'(mh_wait_free_cnt) > WCNT_W'(unresolved));

  // Row order across the two queues
  // req_wait_i marks a data head with an older translation request of its
  // row still queued. That head is held, and the translation head, which is
  // older than every queued data request, goes in its place. The wait ends
  // once the older translation requests are taken, and each of them is held
  // only by work already inside, which never waits on admission.
  // xreq_first_i marks a translation head that has waited XLAT_AGE cycles
  // with no older data request of its row queued. The data head is held for
  // it only in a cycle in which it can go in, so data of other rows keeps
  // flowing while its row is busy. The row frees within the memory latency,
  // because req_wait_i holds the younger requests of the row and only work
  // admitted before the head keeps it busy.
  assign xfirst_hold = xreq_first_i && !xrow_busy;
  assign data_head   = req_valid_i && !req_wait_i && !xfirst_hold;
  assign req_ready_o = admit_free && !req_wait_i && !xfirst_hold;

  // Translation requests
  // The data request queue is empty at the start of a cycle exactly when
  // req_valid_i is low, because the PC table presents its head from flops.
  // A translation request also waits while a training of its row is anywhere
  // between admission and its result, to avoid a wait in S1 behind that
  // update. Every term of the row check is read from flops.
  logic [KEY_W-1:0] xreq_key;
  logic             xrow_s1;
  logic             xrow_hold;
  logic             xrow_replay;

  assign xreq_key    = {xreq_i.part, xreq_i.row};
  assign xrow_s1     = s1_valid && (s1_op.kind == MDC_OP_REQ || s1_op.kind == MDC_OP_REPLAY)
                    && s1_op.req.op == MD_TRAIN && s1_op.key == xreq_key;
  assign xrow_hold   = hold_valid_q && hold_q.op == MD_TRAIN && {hold_q.part, hold_q.row} == xreq_key;
  assign xrow_replay = rp_valid && rp_req.op == MD_TRAIN && {rp_req.part, rp_req.row} == xreq_key;
  assign xrow_busy   = xrow_s1 || xrow_hold || xrow_replay || mh_row_train || xrow_flight;

  assign xreq_ready_o = admit_free && !data_head && !xrow_busy;
  assign xreq_take    = xreq_valid_i && xreq_ready_o;

  // Metadata prefetches
  // A prefetch that cannot enter and could not get four MSHRs is dropped
  // here at once, to avoid waiting behind a PC-table request that waits for
  // an MSHR. The drop is held back while S1 holds a prefetch, which may drop
  // in the same cycle and would share the single counter pulse.
  // The drop reads the row check directly and not through xreq_take, because
  // data_head is low whenever admit_free is high and req_valid_i is low.
  logic mdpf_hold;
  logic mdpf_gate;

  assign s1_mdpf = s1_valid && s1_op.kind == MDC_OP_REQ && s1_op.req.op == MD_MDPF;
  assign mdpf_enter = admit_free && !req_valid_i && !xreq_take;
  assign mdpf_short = mh_free_cnt < CNT_W'(MDPF_MIN_FREE_MSHR) + unresolved;
  assign mdpf_hold  = !admit_free || req_valid_i;
  assign mdpf_gate  = mdpf_valid_i && mdpf_short && !s1_mdpf;
  assign mdpf_drop  = mdpf_gate && (mdpf_hold || (xreq_valid_i && !xrow_busy));
  assign mdpf_ready_o = mdpf_enter || (mdpf_short && !s1_mdpf);
  assign new_valid = (req_valid_i && req_ready_o) || xreq_take || (mdpf_valid_i && mdpf_enter);
  assign new_req   = data_head ? req_i : xreq_take ? xreq_i : mdpf_i;

  // ===========================================================================
  // Stage 0: source select and tag read
  // ===========================================================================
  // Replays, fills and walker steps go ahead of requests, so they never wait
  // behind a request held at admission.
  logic        s0_valid;
  wry_mdc_op_t s0_op;
  logic        s0_take;
  logic        s0_stall;
  logic        s0_go;
  logic        s0_closed;
  logic        sel_rp;
  logic        sel_fop;
  logic        sel_walk;
  logic        sel_hold;
  logic        sel_new;

  assign sel_rp   = rp_valid;
  assign sel_fop  = !sel_rp && fop_valid;
  assign sel_walk = !sel_rp && !sel_fop && walk_step_valid;
  assign sel_hold = !sel_rp && !sel_fop && !sel_walk && hold_valid_q;
  assign sel_new  = !sel_rp && !sel_fop && !sel_walk && !hold_valid_q && new_valid;
  assign s0_valid = sel_rp || sel_fop || sel_walk || sel_hold || sel_new;
  assign s0_go    = s0_valid && (!s1_valid || s1_adv) && !s0_stall;
  assign s0_take  = s0_go && !s0_closed;

  // The replay take compares the replay set with the result write itself.
  // Through s0_stall it would wait for the source select of a new request,
  // and with it for the row check of the translation head.
  logic rp_stall;

  assign rp_stall = res_write && (res_slot[MDC_SLOT_W-1:MDC_WAY_W] == rp_slot[MDC_SLOT_W-1:MDC_WAY_W]);

  // A request of the fill register's row waits in the hold register while
  // the waiter list is closed. Only replays drain the list, and they go
  // ahead of the hold register, so the wait ends without any admission.
  // Each source is compared apart, so that the compare runs beside the
  // admission select instead of after it.
  logic hold_closed;
  logic req_closed;
  logic xreq_closed;
  logic mdpf_closed;
  logic new_closed;

  assign hold_closed = {hold_q.part, hold_q.row} == fr_key;
  assign req_closed  = {req_i.part, req_i.row} == fr_key;
  assign xreq_closed = {xreq_i.part, xreq_i.row} == fr_key;
  assign mdpf_closed = {mdpf_i.part, mdpf_i.row} == fr_key;
  assign new_closed  = data_head ? req_closed : xreq_take ? xreq_closed : mdpf_closed;
  assign s0_closed   = fr_closed && ((sel_hold && hold_closed) || (sel_new && new_closed));

  `WRY_ASSERT(a_closed_row_held,
              s0_closed == ((sel_hold || sel_new) && fr_closed && s0_op.key == fr_key))

  always_comb begin
    s0_op = '0;
    if (sel_rp) begin
      s0_op.kind   = MDC_OP_REPLAY;
      s0_op.req    = rp_req;
      s0_op.key    = {rp_req.part, rp_req.row};
      s0_op.set    = rp_slot[MDC_SLOT_W-1:MDC_WAY_W];
      s0_op.slot   = rp_slot;
      s0_op.bypass = rp_bypass;
    end else if (sel_fop) begin
      s0_op.kind = MDC_OP_FILL;
      s0_op.key  = fop_key;
      s0_op.set  = fop_key[MDC_SET_W-1:0];
    end else if (sel_walk) begin
      s0_op.kind = MDC_OP_WALK;
      s0_op.set  = walk_step_set;
    end else begin
      s0_op.kind = MDC_OP_REQ;
      s0_op.req  = sel_hold ? hold_q : new_req;
      s0_op.key  = {s0_op.req.part, s0_op.req.row};
      s0_op.set  = s0_op.req.row[MDC_SET_W-1:0];
    end
  end

  assign rp_take   = sel_rp && (!s1_valid || s1_adv) && !rp_stall;
  assign fop_take  = s0_go && sel_fop;
  assign walk_take = s0_go && sel_walk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_q       <= '0;
      hold_age_q   <= '0;
    end else begin
      if (new_valid && !(sel_new && s0_take)) begin
        hold_valid_q <= 1'b1;
        hold_q       <= new_req;
      end else if (sel_hold && s0_take) begin
        hold_valid_q <= 1'b0;
      end
      hold_age_q <= hold_valid_q ? hold_age_q + HOLD_CNT_W'(1) : '0;
    end
  end

  // ===========================================================================
  // Stage 1: tag compare, miss handling and data-array access
  // ===========================================================================
  // Load observation
  logic [     3:0] obs_hold;
  logic [MSHR_W:0] obs_mshr_predict;
  logic [MSHR_W:0] obs_mshr_train;
  logic [MSHR_W:0] obs_mshr_mdpf;

  assign obs_o.mshr_predict = obs_mshr_predict;
  assign obs_o.mshr_train   = obs_mshr_train;
  assign obs_o.mshr_mdpf    = obs_mshr_mdpf;
  assign obs_o.hold_port    = obs_hold[0];
  assign obs_o.hold_slots   = obs_hold[1];
  assign obs_o.hold_out     = obs_hold[2];
  assign obs_o.hold_order   = obs_hold[3];

  // The lookup stage has no drop input. Dirty victims and walk rows of a
  // dropped partition go to the writeback buffer like any other, so that it
  // discards and counts each row once.
  wry_mdc_lookup u_lookup (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .part_fence_i      (part_fence_i),
      .s0_valid_i        (s0_valid),
      .s0_take_i         (s0_take),
      .s0_op_i           (s0_op),
      .s0_stall_o        (s0_stall),
      .valid_o           (s1_valid),
      .op_o              (s1_op),
      .adv_o             (s1_adv),
      .rd_o              (s1_rd),
      .wr_o              (s1_wr),
      .slot_o            (s1_slot),
      .res_write_i       (res_write),
      .res_changed_i     (res_changed),
      .res_slot_i        (res_slot),
      .res_row_i         (res_row),
      .fr_row_i          (fr_row),
      .pred_space_i      (pred_space),
      .upd_space_i       (upd_space),
      .out_load_o        (out_load),
      .out_kind_o        (out_kind),
      .out_hit_o         (out_hit),
      .out_from_fr_o     (out_from_fr),
      .out_settled_o     (out_settled),
      .out_key_tag_o     (out_key_tag),
      .out_wb_idx_o      (out_wb_idx),
      .mh_lk_hit_i       (mh_lk_hit),
      .mh_lk_idx_i       (mh_lk_idx),
      .mh_free_idx_i     (mh_free_idx),
      .mh_free_cnt_i     (mh_free_cnt),
      .mh_alloc_o        (mh_alloc),
      .mh_alloc_from_wb_o(mh_alloc_from_wb),
      .mh_wait_o         (mh_wait),
      .mh_wait_mshr_o    (mh_wait_mshr),
      .fill_done_o       (fill_done),
      .fill_way_o        (fill_way),
      .fill_defer_i      (fop_defer),
      .fill_dirty_i      (fop_dirty),
      .fr_defer_i        (fr_defer),
      .around_ok_i       (around_ok),
      .around_busy_i     (around_busy),
      .fill_around_o     (fill_around),
      .around_drop_o     (around_drop),
      .wb_miss_hit_i     (wb_miss_hit),
      .wb_vic_hit_i      (wb_vic_hit),
      .wb_vic_idx_i      (wb_vic_idx),
      .wb_vic_open_i     (wb_vic_open),
      .wb_free_valid_i   (wb_free_valid),
      .wb_free_idx_i     (wb_free_idx),
      .vic_key_o         (vic_key),
      .wb_alloc_o        (wb_alloc),
      .wb_replace_o      (wb_replace),
      .walk_cmd_i        (walk_cmd),
      .walk_clear_o      (walk_clear),
      .walk_retry_o      (walk_retry),
      .ifq_push_o        (ifq_push),
      .ifq_install_o     (ifq_install),
      .ifq_around_o      (ifq_around),
      .ifq_ways_i        (ifq_ways),
      .settled_ways_i    (settled_ways),
      .install_ways_i    (install_ways),
      .ifq_slot_busy_i   (ifq_slot_busy),
      .settled_slot_busy_i(settled_slot_busy),
      .ifq_full_i        (ifq_full),
      .data_lookup_o     (data_lookup),
      .discard_o         (s1_discard),
      .pmu_o             (pmu_s1),
      .obs_hold_o        (obs_hold)
  );

  // ===========================================================================
  // Updates in flight and result writes
  // ===========================================================================
  wry_mdc_update u_update (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_i             (ifq_push),
      .push_settled_i     (out_settled),
      .push_install_i     (ifq_install),
      .push_around_i      (ifq_around),
      .push_slot_i        (s1_slot),
      .push_key_i         (s1_op.key),
      .set_i              (s1_op.set),
      .slot_i             (s1_op.slot),
      .ways_o             (ifq_ways),
      .settled_ways_o     (settled_ways),
      .install_ways_o     (install_ways),
      .slot_busy_o        (ifq_slot_busy),
      .settled_slot_busy_o(settled_slot_busy),
      .full_o             (ifq_full),
      .row_key_i          (xreq_key),
      .row_busy_o         (xrow_flight),
      .res_valid_i        (upd_res_valid_i),
      .res_xlat_i         (upd_res_i.xlat),
      .res_changed_i      (upd_res_i.outcome == UPD_CHANGED),
      .res_slot_i         (upd_res_i.slot),
      .res_row_i          (upd_res_i.row),
      .data_lookup_i      (data_lookup),
      .done_xlat_o        (res_done_xlat),
      .write_o            (res_write),
      .changed_o          (res_changed),
      .slot_o             (res_slot),
      .row_o              (res_row),
      .around_done_o      (res_around),
      .around_changed_o   (res_around_changed),
      .held_o             (res_held),
      .held_slot_o        (res_held_slot),
      .held_row_o         (res_held_row),
      .busy_o             (ifq_busy)
  );

  // ===========================================================================
  // Data array: a result write takes the port unless it yields
  // ===========================================================================
  assign arr_ce    = res_write || s1_rd || s1_wr;
  assign arr_we    = res_write || s1_wr;
  assign arr_slot  = res_write ? res_slot : s1_slot;
  assign arr_wdata = res_write ? res_row : fr_row;

  wry_mdc_data u_data (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ls_allow_i(ls_allow_i),
      .ce_i      (arr_ce),
      .we_i      (arr_we),
      .slot_i    (arr_slot),
      .wdata_i   (arr_wdata),
      .rdata_o   (arr_rdata)
  );

  // ===========================================================================
  // Stage 2 and output queues
  // ===========================================================================
  wry_mdc_resp u_resp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_i           (out_load),
      .kind_i           (out_kind),
      .req_i            (s1_op.req),
      .hit_i            (out_hit),
      .slot_i           (s1_slot),
      .from_fr_i        (out_from_fr),
      .settled_i        (out_settled),
      .key_tag_i        (out_key_tag),
      .wb_idx_i         (out_wb_idx),
      .fr_row_i         (fr_row),
      .arr_rdata_i      (arr_rdata),
      .res_write_i      (res_write),
      .res_slot_i       (res_slot),
      .res_row_i        (res_row),
      .pred_space_o     (pred_space),
      .upd_space_o      (upd_space),
      .pred_next_valid_o(pred_next_valid_o),
      .pred_next_idx_o  (pred_next_idx_o),
      .pred_valid_o     (pred_valid_o),
      .pred_ready_i     (pred_ready_i),
      .pred_o           (pred_o),
      .upd_valid_o      (upd_valid_o),
      .upd_ready_i      (upd_ready_i),
      .upd_cmd_o        (upd_cmd_o),
      .upd_row_o        (resp_upd_row),
      .cap_valid_o      (cap_valid),
      .cap_idx_o        (cap_idx),
      .drain_busy_o     (resp_drain_busy),
      .part_busy_o      (resp_busy)
  );

  // A result held by a yield is not in the array yet, and the update engine
  // forwards only from its output of this cycle and the last one.
  assign upd_row_o = (res_held && res_held_slot == upd_cmd_o.slot) ? res_held_row : resp_upd_row;

  // ===========================================================================
  // Miss handling, writeback buffer and walker
  // ===========================================================================
  wry_mdc_miss u_miss (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .part_fence_i    (part_fence_i),
      .sampled_i       (ls_allow_i),
      .lk_key_i        (s1_op.key),
      .lk_hit_o        (mh_lk_hit),
      .lk_idx_o        (mh_lk_idx),
      .free_idx_o      (mh_free_idx),
      .free_cnt_o      (mh_free_cnt),
      .wait_free_cnt_o (mh_wait_free_cnt),
      .alloc_valid_i   (mh_alloc),
      .alloc_key_i     (s1_op.key),
      .alloc_from_wb_i (mh_alloc_from_wb),
      .alloc_wb_idx_i  (wb_miss_idx),
      .alloc_xlat_i    (s1_op.req.xlat),
      .wait_valid_i    (mh_wait),
      .wait_mshr_i     (mh_wait_mshr),
      .wait_req_i      (s1_op.req),
      .fop_valid_o     (fop_valid),
      .fop_key_o       (fop_key),
      .fop_take_i      (fop_take),
      .fill_done_i     (fill_done),
      .fill_way_i      (fill_way),
      .fop_defer_o     (fop_defer),
      .fop_dirty_o     (fop_dirty),
      .fr_defer_o      (fr_defer),
      .fr_row_o        (fr_row),
      .fr_in_use_i     (s1_valid && s1_op.kind == MDC_OP_REPLAY && s1_op.bypass),
      .fr_closed_o     (fr_closed),
      .fr_key_o        (fr_key),
      .around_ok_o     (around_ok),
      .fill_around_i   (fill_around),
      .around_busy_o   (around_busy),
      .around_drop_i   (around_drop),
      .res_around_i    (res_around),
      .res_changed_i   (res_around_changed),
      .res_row_i       (res_row),
      .around_wb_o     (around_wb),
      .rp_valid_o      (rp_valid),
      .rp_req_o        (rp_req),
      .rp_slot_o       (rp_slot),
      .rp_bypass_o     (rp_bypass),
      .rp_take_i       (rp_take),
      .wbf_idx_o       (wbf_idx),
      .wbf_data_i      (wbf_data),
      .wb_unpin_valid_o(wb_unpin_valid),
      .wb_unpin_idx_o  (wb_unpin_idx),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_req_o      (fill_req_o),
      .fill_rsp_valid_i(fill_rsp_valid_i),
      .fill_rsp_ready_o(fill_rsp_ready_o),
      .fill_rsp_i      (fill_rsp_i),
      .part_busy_o     (mh_busy),
      .fr_busy_o       (mh_fr_busy),
      .fill_o          (mh_fill),
      .discard_o       (mh_discard),
      .row_key_i       (xreq_key),
      .row_train_o     (mh_row_train),
      .discard_xlat_o  (mh_discard_xlat),
      .xlat_mdpf_done_o(mh_xlat_mdpf_done),
      .obs_predict_o   (obs_mshr_predict),
      .obs_train_o     (obs_mshr_train),
      .obs_mdpf_o      (obs_mshr_mdpf)
  );

  // A written-around row enters the buffer as an eviction would, with its
  // data in the next cycle, while the fill register still holds it. The
  // light-sleep allow of the data array is high exactly in sampled mode.
  logic [KEY_W-1:0] wb_key;
  logic             around_cap_q;
  logic [ WB_W-1:0] around_idx_q;

  assign wb_key = around_wb ? fop_key : vic_key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      around_cap_q <= 1'b0;
      around_idx_q <= '0;
    end else begin
      around_cap_q <= around_wb;
      if (around_wb) begin
        around_idx_q <= wb_free_idx;
      end
    end
  end

  wry_mdc_wb u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .part_drop_i    (part_drop_i),
      .miss_key_i     (s1_op.key),
      .miss_hit_o     (wb_miss_hit),
      .miss_idx_o     (wb_miss_idx),
      .vic_key_i      (wb_key),
      .vic_hit_o      (wb_vic_hit),
      .vic_idx_o      (wb_vic_idx),
      .vic_open_o     (wb_vic_open),
      .free_valid_o   (wb_free_valid),
      .free_idx_o     (wb_free_idx),
      .alloc_valid_i  (wb_alloc || around_wb),
      .alloc_idx_i    (wb_free_idx),
      .alloc_key_i    (wb_key),
      .replace_valid_i(wb_replace),
      .replace_idx_i  (wb_vic_idx),
      .cap_valid_i    (cap_valid || around_cap_q),
      .cap_idx_i      (around_cap_q ? around_idx_q : cap_idx),
      .cap_data_i     (around_cap_q ? fr_row : arr_rdata),
      .pin_valid_i    (mh_alloc && mh_alloc_from_wb),
      .pin_idx_i      (wb_miss_idx),
      .unpin_valid_i  (wb_unpin_valid),
      .unpin_idx_i    (wb_unpin_idx),
      .rd_idx_i       (wbf_idx),
      .rd_data_o      (wbf_data),
      .wb_req_valid_o (wb_req_valid_o),
      .wb_req_ready_i (wb_req_ready_i),
      .wb_req_o       (wb_req_o),
      .wb_rsp_valid_i (wb_rsp_valid_i),
      .wb_rsp_i       (wb_rsp_i),
      .part_busy_o    (wb_busy),
      .writeback_o    (wb_written),
      .discard_o      (wb_discard)
  );

  // Work that can still change a partition's rows
  always_comb begin
    drain_busy = mh_fr_busy | resp_drain_busy | ifq_busy;
    if (s1_valid && s1_op.kind == MDC_OP_FILL) begin
      drain_busy[s1_op.key[KEY_W-1:ROW_IDX_W]] = 1'b1;
    end
  end

  always_comb begin
    part_busy = drain_busy | mh_busy | wb_busy | resp_busy;
    if (hold_valid_q) begin
      part_busy[hold_q.part] = 1'b1;
    end
    if (s1_valid && (s1_op.kind == MDC_OP_REQ || s1_op.kind == MDC_OP_REPLAY)) begin
      part_busy[s1_op.req.part] = 1'b1;
    end
    if (rp_valid) begin
      part_busy[rp_req.part] = 1'b1;
    end
  end

  // The registered copy also covers a request taken in the last cycle, so it
  // is never low while work of the partition is inside.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_busy_q <= '0;
    end else begin
      part_busy_q <= part_busy;
      if (new_valid) begin
        part_busy_q[new_req.part] <= 1'b1;
      end
    end
  end

  assign part_busy_o = part_busy_q;

  wry_mdc_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .walk_valid_i  (walk_valid_i),
      .walk_cmd_i    (walk_cmd_i),
      .drain_busy_i  (drain_busy),
      .part_busy_i   (part_busy),
      .step_in_pipe_i(s1_valid && s1_op.kind == MDC_OP_WALK),
      .step_valid_o  (walk_step_valid),
      .step_set_o    (walk_step_set),
      .step_take_i   (walk_take),
      .step_done_i   (walk_clear),
      .step_retry_i  (walk_retry),
      .wb_free_i     (wb_free_valid),
      .cmd_o         (walk_cmd),
      .walk_done_o   (walk_done_o)
  );

  // ===========================================================================
  // Performance counters
  // ===========================================================================
  // Fenced discards of the lookup stage and of the replay engine can meet in
  // one cycle, so they are counted out one per cycle from a small backlog.
  // The writeback buffer is the only source of buffer discards.
  logic         [DISC_W-1:0] disc_sum;
  wry_pmu_mdc_t              pmu_d;
  wry_pmu_mdc_t              pmu_q;

  assign disc_sum = disc_q + DISC_W'(s1_discard) + DISC_W'(mh_discard);

  always_comb begin
    pmu_d                = pmu_s1;
    pmu_d.mdpf_drop      = pmu_s1.mdpf_drop || mdpf_drop;
    pmu_d.fill           = mh_fill;
    pmu_d.writeback      = wb_written;
    pmu_d.data_access    = arr_ce;
    pmu_d.fenced_discard = (disc_sum != '0);
    pmu_d.wb_discard     = wb_discard;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_q <= '0;
      pmu_q  <= '0;
    end else begin
      disc_q <= (disc_sum != '0) ? disc_sum - DISC_W'(1) : '0;
      pmu_q  <= pmu_d;
    end
  end

  assign pmu_o = pmu_q;

  // ===========================================================================
  // Translation requests completed
  // ===========================================================================
  // A predict completes when its row is handed on, a training when its result
  // leaves the write stage, a metadata prefetch at its hit, drop or install,
  // and any of them when it is discarded.
  logic [XSHARE_CNT_W-1:0] xlat_done;
  logic                    xdone_s1;
  logic                    xdone_pred;
  logic                    xdone_mdpf;
  logic                    xdone_mdpf_busy;
  logic                    xdone_mdpf_free;
  logic [XSHARE_CNT_W-1:0] xdone_early;
  logic [XSHARE_CNT_W-1:0] xdone_plus1;
  logic [XSHARE_CNT_W-1:0] xdone_plus2;
  logic [XSHARE_CNT_W-1:0] xdone_low;
  logic [XSHARE_CNT_W-1:0] xdone_high;
  logic [XSHARE_CNT_W-1:0] xdone_busy;
  logic [XSHARE_CNT_W-1:0] xdone_free;

  assign xdone_s1 = s1_valid && s1_op.req.xlat && (s1_op.kind == MDC_OP_REQ || s1_op.kind == MDC_OP_REPLAY)
                 && (s1_discard || (s1_mdpf && !mh_alloc));
  assign xdone_pred = pred_valid_o && pred_ready_i && pred_o.xlat;
  assign xdone_mdpf = mdpf_drop && mdpf_i.xlat;

  // Sum, latest terms last
  // The waiter drop follows the replay take and the admission drop follows
  // the row check of the translation head, so both are added by selects
  // after the other four terms. The sum is formed for both values of the
  // row check, which then selects it at the port.
  assign xdone_mdpf_busy = mdpf_gate && mdpf_i.xlat && mdpf_hold;
  assign xdone_mdpf_free = mdpf_gate && mdpf_i.xlat && (mdpf_hold || xreq_valid_i);

  assign xdone_early = XSHARE_CNT_W'(xdone_pred) + XSHARE_CNT_W'(res_done_xlat)
                     + XSHARE_CNT_W'(mh_xlat_mdpf_done) + XSHARE_CNT_W'(xdone_s1);
  assign xdone_plus1 = xdone_early + XSHARE_CNT_W'(1);
  assign xdone_plus2 = xdone_early + XSHARE_CNT_W'(2);

  assign xdone_low  = mh_discard_xlat ? xdone_plus1 : xdone_early;
  assign xdone_high = mh_discard_xlat ? xdone_plus2 : xdone_plus1;
  assign xdone_busy = xdone_mdpf_busy ? xdone_high : xdone_low;
  assign xdone_free = xdone_mdpf_free ? xdone_high : xdone_low;
  assign xlat_done  = xrow_busy ? xdone_busy : xdone_free;
  assign xlat_done_o = xlat_done;

  // Inputs and fields the cache does not use
  logic unused;

  assign unused = ^{cfg_i, upd_res_i.part, upd_res_i.seq, upd_res_i.all_present,
                    upd_res_i.ins_dropped};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_disc_no_overflow, disc_sum != '1)
  `WRY_ASSERT(a_hold_progress, hold_age_q < HOLD_CNT_W'(HOLD_BOUND))
  `WRY_ASSERT(a_mdpf_single_drop, !(mdpf_drop && pmu_s1.mdpf_drop))
  `WRY_ASSERT(a_one_admission, !(req_valid_i && req_ready_o && xreq_take))
  `WRY_ASSERT(a_xreq_data_first, xreq_take |-> (!req_valid_i || req_wait_i || xreq_first_i))
  `WRY_ASSERT(a_xreq_first_valid, xreq_first_i |-> xreq_valid_i)
  `WRY_ASSERT(a_xreq_first_taken, (xreq_first_i && admit_free && !xrow_busy) |-> xreq_take)
  `WRY_ASSERT(a_data_past_busy_xrow, (admit_free && !req_wait_i && xrow_busy) |-> req_ready_o)
  `WRY_ASSERT(a_data_held_for_xreq,
              (req_valid_i && admit_free && !req_wait_i && !req_ready_o) |-> xreq_take)
  `WRY_ASSERT(a_data_not_past_xlat, (req_valid_i && req_ready_o) |-> !req_wait_i)
  `WRY_ASSERT(a_xreq_row_free, xreq_take |-> !xrow_busy)
  `WRY_ASSERT(a_rp_take_go, rp_take == (s0_go && sel_rp))
  `WRY_ASSERT(a_xlat_done_sum,
              xlat_done == XSHARE_CNT_W'(xdone_s1) + XSHARE_CNT_W'(xdone_pred) + XSHARE_CNT_W'(res_done_xlat)
                         + XSHARE_CNT_W'(mh_discard_xlat) + XSHARE_CNT_W'(xdone_mdpf)
                         + XSHARE_CNT_W'(mh_xlat_mdpf_done))

  // A fill is never requested while a write of its row is buffered or
  // outstanding; such a miss is served from the buffer.
  `WRY_ASSERT(a_fill_not_behind_write, (mh_alloc && !mh_alloc_from_wb) |-> !wb_miss_hit)

  // A written-around row takes a free buffer entry while no eviction uses
  // the buffer
  `WRY_ASSERT(a_around_wb_free, around_wb |-> (wb_free_valid && !wb_alloc && !wb_replace && !cap_valid))
  `WRY_ASSERT(a_around_cap_alone, around_cap_q |-> !cap_valid)

  // Translation requests in the unit, for the completion count only
`ifndef SYNTHESIS
  localparam int unsigned XPIPE_W = 8;

  logic [XPIPE_W-1:0] xlat_pipe_q;
  logic [XPIPE_W-1:0] xlat_taken;

  assign xlat_taken = XPIPE_W'(xreq_take) + XPIPE_W'(mdpf_valid_i && mdpf_ready_o && mdpf_i.xlat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlat_pipe_q <= '0;
    end else begin
      xlat_pipe_q <= xlat_pipe_q + xlat_taken - XPIPE_W'(xlat_done);
    end
  end

  `WRY_ASSERT(a_xlat_done_bound, XPIPE_W'(xlat_done) <= xlat_pipe_q + xlat_taken)
`endif

`ifdef FORMAL
  f_fill_not_behind_write :
  assert property (@(posedge clk_i) !rst_ni || !(mh_alloc && !mh_alloc_from_wb && wb_miss_hit));
`endif

endmodule
