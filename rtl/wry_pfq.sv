// =============================================================================
// wry_pfq.sv : prefetch issue queue, recent filter and tag probe
// =============================================================================

module wry_pfq
  import wry_pkg::*;
#(
    parameter bit MDPF_EN  = 1'b1,
    parameter bit PROBE_EN = 1'b1
) (
    input  logic                           clk_i,
    input  logic                           clk_gated_i,
    input  logic                           rst_ni,
    input  wry_cfg_t                       cfg_i,
    input  logic                           sampled_i,
    input  logic          [  NUM_PART-1:0] part_fence_i,
    input  logic                           batch_valid_i,
    input  wry_batch_t                     batch_i,
    output logic                           pf_valid_o,
    input  logic                           pf_ready_i,
    output wry_pf_t                        pf_o,
    input  logic                           pf_credit_i,
    output logic                           mmu_pf_valid_o,
    input  logic                           mmu_pf_ready_i,
    output wry_xpf_t                       mmu_pf_o,
    input  logic                           xlat_room_i,
    output logic                           probe_req_valid_o,
    input  logic                           probe_req_ready_i,
    output wry_pf_t                        probe_req_o,
    input  logic                           probe_rsp_valid_i,
    input  logic                           probe_rsp_hit_i,
    output logic                           flt_query_valid_o,
    input  logic                           flt_query_ready_i,
    output wry_flt_hash_t                  flt_query_o,
    input  logic                           flt_member_valid_i,
    input  logic                           flt_member_i,
    output logic                           mdpf_valid_o,
    input  logic                           mdpf_ready_i,
    output wry_md_req_t                    mdpf_o,
    output logic                           idle_o,
    output logic                           probe_idle_o,
    output logic                           obs_valid_o,
    output wry_obs_pf_t                    obs_o,
    output logic                           obs_drop_valid_o,
    output logic          [PICK_CNT_W-1:0] obs_drop_count_o,
    output wry_pmu_pfq_t                   pmu_o
);

  `include "wry_assert.svh"

  localparam int unsigned SLOT_W = $clog2(PFQ_DEPTH);
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned PROBE_ID_W = $clog2(MAX_PROBES);
  localparam int unsigned PROBE_CNT_W = PROBE_ID_W + 1;
  localparam int unsigned PACK_SLOTS = PFQ_LANES;
  localparam int unsigned LANE_IDX_W = $clog2(PFQ_LANES);
  localparam int unsigned HEAD_REC = PFQ_LANES;

  typedef enum logic [2:0] {
    ENT_UNPROBED  = 3'd0,
    ENT_REQUESTED = 3'd1,
    ENT_PROBING   = 3'd2,
    ENT_READY     = 3'd3,
    ENT_HIT       = 3'd4
  } ent_state_e;

  typedef struct packed {
    wry_pf_t          pf;
    logic [SEQ_W-1:0] seq;
  } ent_t;

  logic probe_active;

  assign probe_active = PROBE_EN && cfg_i.probe_en;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  // Queue, on the gated clock
  ent_t       [  PFQ_DEPTH-1:0]                 ent_q;
  logic       [  PFQ_DEPTH-1:0]                 ent_valid_q;
  ent_state_e [  PFQ_DEPTH-1:0]                 ent_state_q;
  logic       [  PFQ_DEPTH-1:0][PROBE_ID_W-1:0] ent_probe_id_q;
  logic       [  PFQ_DEPTH-1:0][     AGE_W-1:0] ent_age_q;
  logic       [  PFQ_DEPTH-1:0]                 ent_flush_q;
  logic       [     SLOT_W-1:0]                 head_q;
  logic       [     SLOT_W-1:0]                 tail_q;
  logic       [    COUNT_W-1:0]                 count_q;
  logic       [    COUNT_W-1:0]                 count_d;
  logic       [     SLOT_W-1:0]                 probe_ptr_q;

  // Issue, credits and probe tracking, on the free-running clock
  logic                                         pf_valid_q;
  logic                                         pf_held_q;
  logic                                         head_stale_q;
  logic       [            7:0]                 stale_limit_q;
  wry_pf_t                                      pf_q;
  logic       [   CREDIT_W-1:0]                 outstanding_q;
  logic       [   CREDIT_W-1:0]                 outstanding_d;
  logic                                         probe_req_valid_q;
  wry_pf_t                                      probe_req_q;
  logic       [     SLOT_W-1:0]                 probe_req_slot_q;
  logic       [ MAX_PROBES-1:0][    SLOT_W-1:0] probe_slot_q;
  logic       [ PROBE_ID_W-1:0]                 probe_rd_q;
  logic       [ PROBE_ID_W-1:0]                 probe_wr_q;
  logic       [PROBE_CNT_W-1:0]                 probe_count_q;
  logic       [PROBE_CNT_W-1:0]                 probe_count_d;

  // ===========================================================================
  // Line buffer
  // ===========================================================================
  logic       [  PFQ_LANES-1:0]                 lane_valid;
  wry_pf_t    [  PFQ_LANES-1:0]                 lane_pf;
  logic       [  PFQ_LANES-1:0][     SEQ_W-1:0] lane_seq;
  logic       [  PFQ_LANES-1:0]                 lane_xlat;
  logic       [  PFQ_LANES-1:0][ PC_HASH_W-1:0] lane_ctx;
  wry_xpf_t   [  PFQ_LANES-1:0]                 lane_xpf;
  logic       [  PFQ_LANES-1:0]                 lane_flush;
  logic                                         lbuf_empty_next;
  logic       [ PICK_CNT_W-1:0]                 lbuf_overflow;

  wry_pfq_lbuf u_lbuf (
      .clk_i        (clk_gated_i),
      .rst_ni       (rst_ni),
      .sampled_i    (sampled_i),
      .batch_valid_i(batch_valid_i),
      .batch_i      (batch_i),
      .lane_valid_o (lane_valid),
      .lane_pf_o    (lane_pf),
      .lane_seq_o   (lane_seq),
      .lane_xlat_o  (lane_xlat),
      .lane_ctx_o   (lane_ctx),
      .lane_flush_o (lane_flush),
      .empty_next_o (lbuf_empty_next),
      .overflow_o   (lbuf_overflow)
  );

  assign obs_drop_valid_o = lbuf_overflow != '0;
  assign obs_drop_count_o = lbuf_overflow;

  always_comb begin
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      lane_xpf[lane] = '{
          vpn: lane_pf[lane].line,
          ctx: lane_ctx[lane],
          part: lane_pf[lane].part,
          ns: lane_pf[lane].ns
      };
    end
  end

  // ===========================================================================
  // Head of queue
  // ===========================================================================
  logic            head_valid;
  ent_state_e      head_state;
  logic            head_stale;
  logic            head_drop;
  wry_pf_outcome_e head_outcome;
  logic            credit_held;
  logic            credit_next;
  logic            pf_offer;
  logic            issue;
  logic            pop;

  assign head_valid = ent_valid_q[head_q];
  assign head_state = ent_state_q[head_q];

  // The stale verdict is registered with the request from the same compare,
  // so an ISSUE write that lowers the limit cannot drop a line that is up on
  // pf_valid_o. The head is judged by the limit of the previous cycle.
  assign head_stale = head_stale_q;

  // A held request stays up in the first cycle of sampled mode or a fence,
  // because a raised valid must not fall before its handshake. The credit
  // check uses the CREDITS of this cycle, so a lowered value can withdraw it.
  assign pf_offer = pf_valid_q && credit_held &&
                    (pf_held_q || !(sampled_i || part_fence_i[pf_q.part]));
  assign issue    = pf_offer && pf_ready_i;

  assign head_drop = head_valid && !issue &&
                     ((head_state == ENT_HIT) || ent_flush_q[head_q] || head_stale);

  always_comb begin
    if (head_state == ENT_HIT) begin
      head_outcome = PF_PROBE_HIT;
    end else if (ent_flush_q[head_q]) begin
      head_outcome = PF_FLUSHED;
    end else begin
      head_outcome = PF_STALE;
    end
  end

  assign pop = issue || head_drop;

  // ===========================================================================
  // Line check against the recent filter and the queue
  // ===========================================================================
  logic            [ PFQ_LANES-1:0]                 lane_filter_hit;
  logic            [ PFQ_LANES-1:0]                 lane_queued;
  logic            [ PFQ_LANES-1:0]                 lane_recent;
  logic            [ PFQ_LANES-1:0]                 lane_full;
  logic            [ PFQ_LANES-1:0]                 lane_enqueue;
  logic            [ PFQ_LANES-1:0]                 lane_drop;
  wry_pf_outcome_e [ PFQ_LANES-1:0]                 lane_outcome;
  logic            [ PFQ_LANES-1:0][LANE_IDX_W-1:0] lane_offset;
  logic            [   COUNT_W-1:0]                 enqueue_count;
  logic            [ PFQ_LANES-1:0]                 lane_xlat_hit;
  logic            [ PFQ_LANES-1:0]                 lane_xlat_enqueue;
  logic            [XPFQ_CNT_W-1:0]                 xlat_count;
  logic                                             xlat_transfer;
  logic                                             xlat_insert;
  wry_xpf_t                                         xlat_pf;
  wry_pf_t                                          xlat_line;

  wry_pfq_recent u_recent (
      .clk_i              (clk_gated_i),
      .rst_ni             (rst_ni),
      .lookup_i           (lane_pf),
      .lookup_xlat_i      (lane_xlat),
      .lookup_ctx_i       (lane_ctx),
      .hit_o              (lane_filter_hit),
      .insert_valid_i     (issue),
      .insert_i           (pf_q),
      .xlat_insert_valid_i(xlat_insert),
      .xlat_insert_i      (xlat_pf)
  );

  // Queued lines count whatever their probe state, because a line whose
  // probe hit stays in the queue until the head drops it.
  always_comb begin
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      logic data_hit;
      data_hit = 1'b0;
      for (int i = 0; i < PFQ_DEPTH; i++) begin
        if (ent_valid_q[i] && (ent_q[i].pf == lane_pf[lane])) begin
          data_hit = 1'b1;
        end
      end
      lane_queued[lane] = lane_xlat[lane] ? lane_xlat_hit[lane] : data_hit;
    end
  end

  // Lanes in order, each seeing the lines of its class enqueued by the lanes
  // before it. A line leaving a queue in this cycle makes no room until the
  // next.
  always_comb begin
    logic [ PFQ_LANES-1:0] taken_lane;
    logic [   COUNT_W-1:0] taken;
    logic [XPFQ_CNT_W-1:0] xlat_taken;
    taken_lane = '0;
    taken      = '0;
    xlat_taken = '0;
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      logic duplicate;
      duplicate = 1'b0;
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (taken_lane[earlier] && (lane_pf[earlier] == lane_pf[lane]) &&
            (lane_xlat[earlier] == lane_xlat[lane]) &&
            (!lane_xlat[lane] || (lane_ctx[earlier] == lane_ctx[lane]))) begin
          duplicate = 1'b1;
        end
      end
      lane_recent[lane] = lane_filter_hit[lane] || lane_queued[lane] || duplicate;
      if (lane_xlat[lane]) begin
        lane_full[lane] = (xlat_count + xlat_taken) >= XPFQ_CNT_W'(XPFQ_DEPTH);
      end else begin
        lane_full[lane] = (count_q + taken) >= COUNT_W'(PFQ_DEPTH);
      end
      lane_drop[lane]   = lane_valid[lane] &&
                          (lane_flush[lane] || lane_recent[lane] || lane_full[lane]);
      taken_lane[lane] = lane_valid[lane] && !lane_drop[lane];
      lane_offset[lane] = lane_xlat[lane] ? LANE_IDX_W'(xlat_taken) : LANE_IDX_W'(taken);
      taken = taken + COUNT_W'(taken_lane[lane] && !lane_xlat[lane]);
      xlat_taken = xlat_taken + XPFQ_CNT_W'(taken_lane[lane] && lane_xlat[lane]);
    end
    lane_enqueue      = taken_lane & ~lane_xlat;
    lane_xlat_enqueue = taken_lane & lane_xlat;
    enqueue_count     = taken;
  end

  always_comb begin
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      if (lane_flush[lane]) begin
        lane_outcome[lane] = PF_FLUSHED;
      end else if (lane_recent[lane]) begin
        lane_outcome[lane] = PF_RECENT;
      end else begin
        lane_outcome[lane] = PF_QUEUE_FULL;
      end
    end
  end

  // ===========================================================================
  // Enqueued lines packed in order
  // ===========================================================================
  logic     [PFQ_LANES-1:0]            pack_valid;
  ent_t     [PFQ_LANES-1:0]            pack;
  logic                                enqueue;
  logic     [PFQ_LANES-1:0]            xlat_pack_valid;
  wry_xpf_t [PFQ_LANES-1:0]            xlat_pack;
  logic     [PFQ_LANES-1:0][SEQ_W-1:0] xlat_pack_seq;

  always_comb begin
    pack_valid      = '0;
    pack            = '0;
    xlat_pack_valid = '0;
    xlat_pack       = '0;
    xlat_pack_seq   = '0;
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      if (lane_enqueue[lane]) begin
        pack_valid[lane_offset[lane]] = 1'b1;
        pack[lane_offset[lane]]       = '{pf: lane_pf[lane], seq: lane_seq[lane]};
      end
      if (lane_xlat_enqueue[lane]) begin
        xlat_pack_valid[lane_offset[lane]] = 1'b1;
        xlat_pack[lane_offset[lane]]       = lane_xpf[lane];
        xlat_pack_seq[lane_offset[lane]]   = lane_seq[lane];
      end
    end
  end

  assign enqueue = pack_valid[0];

  // ===========================================================================
  // Probe answers and requests
  // ===========================================================================
  logic                    rsp_take;
  logic       [SLOT_W-1:0] rsp_slot;
  logic                    rsp_apply;
  logic                    req_fire;
  logic                    req_free;
  logic                    req_room;
  logic                    ptr_valid;
  ent_state_e              ptr_state;
  logic                    ptr_popped;
  logic                    ptr_skip;
  logic                    ptr_at_offer;
  logic                    load_old;
  logic                    load_new;
  logic                    req_load;
  logic                    ptr_advance;

  assign rsp_take = probe_rsp_valid_i && (probe_count_q != '0);
  assign rsp_slot = probe_slot_q[probe_rd_q];
  assign rsp_apply = rsp_take && ent_valid_q[rsp_slot] && (ent_state_q[rsp_slot] == ENT_PROBING) &&
                     (ent_probe_id_q[rsp_slot] == probe_rd_q);

  assign req_fire = probe_req_valid_q && probe_req_ready_i;
  assign probe_count_d = probe_count_q + PROBE_CNT_W'(req_fire) - PROBE_CNT_W'(rsp_take);
  assign req_free = !probe_req_valid_q || req_fire;
  assign req_room = probe_count_d < PROBE_CNT_W'(MAX_PROBES);

  // The pointer walks the queue in order. It skips lines already past the
  // probe and follows the head when the head is dropped unprobed.
  assign ptr_valid = ent_valid_q[probe_ptr_q];
  assign ptr_state = ent_state_q[probe_ptr_q];
  assign ptr_popped = pop && (probe_ptr_q == head_q) && ptr_valid;
  assign ptr_skip = ptr_valid && (ptr_state != ENT_UNPROBED);

  // The pointer holds at an unprobed head while pf_valid_q is high, because
  // a probe hit would retire a line that is up on pf_valid_o. A head that is
  // withdrawn for want of a credit is probed once pf_valid_q falls.
  assign ptr_at_offer = pf_valid_q && (probe_ptr_q == head_q);
  assign load_old    = probe_active && req_free && req_room && ptr_valid &&
                       (ptr_state == ENT_UNPROBED) && !ptr_popped && !ptr_at_offer;
  assign load_new    = probe_active && req_free && req_room && !ptr_valid && enqueue &&
                       (probe_ptr_q == tail_q);
  assign req_load = load_old || load_new;
  assign ptr_advance = req_load || ptr_skip || ptr_popped;

  // ===========================================================================
  // Queue update
  // ===========================================================================
  assign count_d = count_q + enqueue_count - COUNT_W'(pop);

  always_ff @(posedge clk_gated_i) begin
    for (int slot = 0; slot < PACK_SLOTS; slot++) begin
      if (pack_valid[slot]) begin
        ent_q[tail_q+SLOT_W'(slot)] <= pack[slot];
      end
    end
  end

  always_ff @(posedge clk_gated_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q    <= '0;
      ent_state_q    <= {PFQ_DEPTH{ENT_UNPROBED}};
      ent_probe_id_q <= '0;
      ent_age_q      <= '0;
      ent_flush_q    <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      probe_ptr_q    <= '0;
    end else begin
      // Ageing and flush marks
      for (int i = 0; i < PFQ_DEPTH; i++) begin
        if (ent_age_q[i] != '1) begin
          ent_age_q[i] <= ent_age_q[i] + 1'b1;
        end
        if (ent_valid_q[i] && (sampled_i || part_fence_i[ent_q[i].pf.part])) begin
          ent_flush_q[i] <= 1'b1;
        end
      end

      // Probe progress
      if (rsp_apply) begin
        ent_state_q[rsp_slot] <= probe_rsp_hit_i ? ENT_HIT : ENT_READY;
      end
      if (req_fire && ent_valid_q[probe_req_slot_q] &&
          (ent_state_q[probe_req_slot_q] == ENT_REQUESTED)) begin
        ent_state_q[probe_req_slot_q]    <= ENT_PROBING;
        ent_probe_id_q[probe_req_slot_q] <= probe_wr_q;
      end

      // Retire and enqueue
      if (pop) begin
        ent_valid_q[head_q] <= 1'b0;
      end
      for (int slot = 0; slot < PACK_SLOTS; slot++) begin
        if (pack_valid[slot]) begin
          ent_valid_q[tail_q+SLOT_W'(slot)] <= 1'b1;
          ent_state_q[tail_q+SLOT_W'(slot)] <= ENT_UNPROBED;
          ent_age_q[tail_q+SLOT_W'(slot)]   <= '0;
          ent_flush_q[tail_q+SLOT_W'(slot)] <= sampled_i || part_fence_i[pack[slot].pf.part];
        end
      end
      if (req_load) begin
        ent_state_q[probe_ptr_q] <= ENT_REQUESTED;
      end

      head_q      <= head_q + SLOT_W'(pop);
      tail_q      <= tail_q + SLOT_W'(enqueue_count);
      count_q     <= count_d;
      probe_ptr_q <= probe_ptr_q + SLOT_W'(ptr_advance);
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================
  // A lowered CREDITS can leave more prefetches outstanding than its value,
  // up to 31. A pulse with none outstanding is ignored.
  logic credit_ret;

  assign credit_ret    = pf_credit_i && (outstanding_q != '0);
  assign outstanding_d = outstanding_q + CREDIT_W'(issue) - CREDIT_W'(credit_ret);
  assign credit_held   = outstanding_q < cfg_i.credits;
  assign credit_next   = outstanding_d < cfg_i.credits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  // ===========================================================================
  // Prefetch request register
  // ===========================================================================
  // The request is registered from the line that heads the queue after this
  // edge, which is the enqueued line itself when the queue runs empty.
  logic    [SLOT_W-1:0] next_head;
  logic                 next_is_new;
  logic                 next_ready;
  logic                 next_flush;
  logic    [ AGE_W-1:0] next_age;
  logic                 next_stale;
  logic                 head_kept;
  wry_pf_t              next_pf;

  assign next_head   = head_q + SLOT_W'(pop);
  assign next_is_new = (count_q - COUNT_W'(pop)) == '0;

  // An offered head stays ready while it waits, also when the probe is
  // switched on under it. A withdrawn one is judged by its probe state again.
  assign head_kept   = pf_offer && !issue;

  always_comb begin
    if (next_is_new) begin
      next_pf    = pack[0].pf;
      next_ready = !probe_active;
      next_flush = sampled_i || part_fence_i[pack[0].pf.part];
      next_age   = '0;
    end else begin
      next_pf = ent_q[next_head].pf;
      next_ready = (ent_state_q[next_head] == ENT_READY) ||
                   ((ent_state_q[next_head] == ENT_UNPROBED) && !probe_active) ||
                   (rsp_apply && (rsp_slot == next_head) && !probe_rsp_hit_i) || head_kept;
      next_flush = ent_flush_q[next_head] || sampled_i || part_fence_i[next_pf.part];
      next_age = (ent_age_q[next_head] == '1) ? ent_age_q[next_head] : ent_age_q[next_head] + 1'b1;
    end
  end

  assign next_stale = (cfg_i.stale_limit != '0) && (next_age >= cfg_i.stale_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_valid_q    <= 1'b0;
      pf_held_q     <= 1'b0;
      pf_q          <= '0;
      head_stale_q  <= 1'b0;
      stale_limit_q <= '0;
    end else begin
      pf_valid_q    <= (count_d != '0) && next_ready && !next_flush && !next_stale &&
                       credit_next;
      pf_held_q     <= pf_offer && !pf_ready_i;
      pf_q          <= next_pf;
      head_stale_q  <= next_stale;
      stale_limit_q <= cfg_i.stale_limit;
    end
  end

  assign pf_valid_o = pf_offer;
  assign pf_o       = pf_q;

  // ===========================================================================
  // Translation queue and port
  // ===========================================================================
  logic                        xlat_empty_next;
  logic            [SEQ_W-1:0] xlat_seq;
  logic                        xlat_drop;
  wry_pf_outcome_e             xlat_drop_outcome;
  wry_pf_t                     xlat_drop_pf;
  logic            [SEQ_W-1:0] xlat_drop_seq;

  // Translation lines are judged by the limit of the previous cycle as well
  wry_pfq_xlat u_xlat (
      .clk_i         (clk_i),
      .clk_gated_i   (clk_gated_i),
      .rst_ni        (rst_ni),
      .stale_limit_i (stale_limit_q),
      .sampled_i     (sampled_i),
      .part_fence_i  (part_fence_i),
      .lookup_i      (lane_xpf),
      .hit_o         (lane_xlat_hit),
      .count_o       (xlat_count),
      .push_valid_i  (xlat_pack_valid),
      .push_i        (xlat_pack),
      .push_seq_i    (xlat_pack_seq),
      .mmu_pf_valid_o(mmu_pf_valid_o),
      .mmu_pf_ready_i(mmu_pf_ready_i),
      .mmu_pf_o      (mmu_pf_o),
      .transfer_o    (xlat_transfer),
      .transfer_seq_o(xlat_seq),
      .drop_o        (xlat_drop),
      .drop_outcome_o(xlat_drop_outcome),
      .drop_pf_o     (xlat_drop_pf),
      .drop_seq_o    (xlat_drop_seq),
      .empty_next_o  (xlat_empty_next)
  );

  // A transfer in sampled mode is issued, but enters no filter and gets no
  // lookup.
  assign xlat_pf     = mmu_pf_o;
  assign xlat_line   = '{line: xlat_pf.vpn, part: xlat_pf.part, ns: xlat_pf.ns};
  assign xlat_insert = xlat_transfer && !sampled_i;

  // ===========================================================================
  // Probe request register and outstanding probes
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_req_valid_q <= 1'b0;
      probe_req_q       <= '0;
      probe_req_slot_q  <= '0;
      probe_slot_q      <= '0;
      probe_rd_q        <= '0;
      probe_wr_q        <= '0;
      probe_count_q     <= '0;
    end else begin
      if (req_load) begin
        probe_req_valid_q <= 1'b1;
        probe_req_q       <= load_old ? ent_q[probe_ptr_q].pf : pack[0].pf;
        probe_req_slot_q  <= probe_ptr_q;
      end else if (req_fire) begin
        probe_req_valid_q <= 1'b0;
      end
      if (req_fire) begin
        probe_slot_q[probe_wr_q] <= probe_req_slot_q;
        probe_wr_q               <= probe_wr_q + 1'b1;
      end
      if (rsp_take) begin
        probe_rd_q <= probe_rd_q + 1'b1;
      end
      probe_count_q <= probe_count_d;
    end
  end

  assign probe_req_valid_o = probe_req_valid_q;
  assign probe_req_o       = probe_req_q;

  // ===========================================================================
  // Metadata prefetch lookups
  // ===========================================================================
  logic       mdpf_sent;
  logic [1:0] mdpf_drop;
  logic       mdpf_share_drop;

  wry_pfq_mdpf #(
      .MDPF_EN(MDPF_EN)
  ) u_mdpf (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .part_fence_i      (part_fence_i),
      .issue_valid_i     (issue),
      .issue_pf_i        (pf_q),
      .issue_seq_i       (ent_q[head_q].seq),
      .xlat_issue_valid_i(xlat_insert),
      .xlat_issue_pf_i   (xlat_line),
      .xlat_issue_seq_i  (xlat_seq),
      .xlat_room_i       (xlat_room_i),
      .flt_query_valid_o (flt_query_valid_o),
      .flt_query_ready_i (flt_query_ready_i),
      .flt_query_o       (flt_query_o),
      .flt_member_valid_i(flt_member_valid_i),
      .flt_member_i      (flt_member_i),
      .mdpf_valid_o      (mdpf_valid_o),
      .mdpf_ready_i      (mdpf_ready_i),
      .mdpf_o            (mdpf_o),
      .sent_o            (mdpf_sent),
      .drop_o            (mdpf_drop),
      .share_drop_o      (mdpf_share_drop)
  );

  // ===========================================================================
  // Observation, counters and idle flags
  // ===========================================================================
  wry_pmu_pfq_t pmu_d;
  wry_obs_pf_t  obs_d;

  always_comb begin
    pmu_d              = '0;
    pmu_d.drop_probe   = head_drop && (head_outcome == PF_PROBE_HIT);
    pmu_d.drop_stale   = PFQ_LANE_W'(head_drop && (head_outcome != PF_PROBE_HIT));
    pmu_d.issued       = issue;
    pmu_d.mdpf_sent    = mdpf_sent;
    pmu_d.mdpf_drop    = mdpf_drop;
    pmu_d.x_share_drop = mdpf_share_drop;
    pmu_d.x_issued     = xlat_transfer;
    pmu_d.x_drop_stale = PFQ_LANE_W'(xlat_drop);
    if (batch_i.hdr.xlat) begin
      pmu_d.x_drop_overflow = lbuf_overflow;
    end else begin
      pmu_d.drop_overflow = lbuf_overflow;
    end
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      logic recent;
      logic full;
      logic flushed;
      recent  = lane_drop[lane] && (lane_outcome[lane] == PF_RECENT);
      full    = lane_drop[lane] && (lane_outcome[lane] == PF_QUEUE_FULL);
      flushed = lane_drop[lane] && (lane_outcome[lane] == PF_FLUSHED);
      if (lane_xlat[lane]) begin
        pmu_d.x_candidate += PFQ_LANE_W'(lane_valid[lane]);
        pmu_d.x_recent += PFQ_LANE_W'(recent);
        pmu_d.x_drop_full += PFQ_LANE_W'(full);
        pmu_d.x_drop_stale += PFQ_LANE_W'(flushed);
      end else begin
        pmu_d.candidate += PFQ_LANE_W'(lane_valid[lane]);
        pmu_d.filt_recent += PFQ_LANE_W'(recent);
        pmu_d.drop_full += PFQ_LANE_W'(full);
        pmu_d.drop_stale += PFQ_LANE_W'(flushed);
      end
    end
  end

  always_comb begin
    obs_d = '0;
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      obs_d.rec[lane] = '{
          valid: lane_drop[lane],
          pf: lane_pf[lane],
          seq: lane_seq[lane],
          outcome: lane_outcome[lane]
      };
      obs_d.xlat[lane] = lane_drop[lane] && lane_xlat[lane];
    end
    if (issue) begin
      obs_d.rec[HEAD_REC] = '{
          valid: 1'b1,
          pf: pf_q,
          seq: ent_q[head_q].seq,
          outcome: PF_ISSUED
      };
    end else if (head_drop) begin
      obs_d.rec[HEAD_REC] = '{
          valid: 1'b1,
          pf: ent_q[head_q].pf,
          seq: ent_q[head_q].seq,
          outcome: head_outcome
      };
    end
    if (xlat_transfer) begin
      obs_d.rec[PFQ_XLAT_REC] = '{
          valid: 1'b1,
          pf: xlat_line,
          seq: xlat_seq,
          outcome: PF_ISSUED
      };
    end else if (xlat_drop) begin
      obs_d.rec[PFQ_XLAT_REC] = '{
          valid: 1'b1,
          pf: xlat_drop_pf,
          seq: xlat_drop_seq,
          outcome: xlat_drop_outcome
      };
    end
    obs_d.xlat[PFQ_XLAT_REC] = xlat_transfer || xlat_drop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_valid_o  <= 1'b0;
      obs_o        <= '0;
      pmu_o        <= '0;
      idle_o       <= 1'b1;
      probe_idle_o <= 1'b1;
    end else begin
      obs_valid_o  <= issue || head_drop || (lane_drop != '0) || xlat_transfer || xlat_drop;
      obs_o        <= obs_d;
      pmu_o        <= pmu_d;
      idle_o       <= (count_d == '0) && lbuf_empty_next && xlat_empty_next;
      probe_idle_o <= (probe_count_d == '0) && !(req_load || (probe_req_valid_q && !req_fire));
    end
  end


  // ===========================================================================
  // Assertions
  // ===========================================================================
  // A raised request is withdrawn for want of a credit only after a CREDITS
  // change.
  `WRY_ASSERT(pfq_credit_withdraw, (pf_valid_q && !credit_held) |-> $changed(cfg_i.credits))
  `WRY_ASSERT(
      pfq_head_matches,
      pf_valid_o |-> (head_valid && (ent_q[head_q].pf == pf_o) && (head_state == ENT_READY || head_state == ENT_UNPROBED)))
  `WRY_ASSERT(pfq_pf_stable, (pf_valid_o && !pf_ready_i) |=> (!pf_valid_o || $stable(pf_o)))
  `WRY_ASSERT(pfq_pf_fall_drops,
              (pf_valid_o && !pf_ready_i) |=>
                  (pf_valid_o || !credit_held ||
                   (head_drop && (head_outcome != PF_PROBE_HIT) &&
                    (ent_q[head_q].pf == $past(pf_o)))))
  `WRY_ASSERT(pfq_offer_kept, pf_valid_q |-> !head_drop)
  `WRY_ASSUME_STABLE(pfq_probe_stable, probe_req_valid_o, probe_req_ready_i, probe_req_o)

  // An answer in the cycle of its own request handshake finds no probe
  // outstanding and is ignored, so every later answer would land on the line
  // before its own.
  `WRY_ASSERT(pfq_probe_rsp_expected, probe_rsp_valid_i |-> (probe_count_q != '0))
  `WRY_ASSERT(pfq_probe_limit, probe_count_q <= PROBE_CNT_W'(MAX_PROBES))
  `WRY_ASSERT(pfq_probe_off, (!probe_active && !probe_req_valid_o) |=> !probe_req_valid_o)
  `WRY_ASSERT(pfq_count_match, count_q == COUNT_W'($countones(ent_valid_q)))
  `WRY_ASSERT(pfq_count_bound, count_q <= COUNT_W'(PFQ_DEPTH))
  `WRY_ASSERT(pfq_lanes_in_order, $onehot0(pack_valid + 1'b1))
  for (genvar slot = 0; slot < PACK_SLOTS; slot++) begin : g_assert_slot
    `WRY_ASSERT(pfq_enqueue_room, pack_valid[slot] |-> !ent_valid_q[tail_q+SLOT_W'(slot)])
  end
  `WRY_ASSERT(pfq_no_batch_gated,
              (sampled_i && idle_o && probe_idle_o) |=> (!sampled_i || !batch_valid_i))
  `WRY_ASSERT_KNOWN(pfq_pf_valid_known, pf_valid_o)
  `WRY_ASSERT_KNOWN(pfq_obs_valid_known, obs_valid_o)

endmodule
