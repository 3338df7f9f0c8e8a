// =============================================================================
// wry_evin.sv : L2 and MMU event intake with skid buffers
// =============================================================================

module wry_evin
  import wry_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // The unit reads only its own configuration fields.
    // verilator lint_off UNUSEDSIGNAL
    input  wry_cfg_t                     cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [NUM_PART-1:0] part_fence_i,
    input  logic          [ EPOCH_W-1:0] decay_epoch_i,
    input  logic                         ev_valid_i,
    output logic                         ev_ready_o,
    input  wry_l2_event_t                ev_i,
    input  logic                         mmu_ev_valid_i,
    output logic                         mmu_ev_ready_o,
    input  wry_mmu_event_t               mmu_ev_i,
    output logic                         ev_valid_o,
    input  logic                         ev_ready_i,
    output wry_event_t                   ev_o,
    output logic                         acc_valid_o,
    output wry_ev_type_e                 acc_type_o,
    output logic                         acc_late_o,
    output logic                         acc_xlat_o,
    output logic     [L2_SKID_CNT_W-1:0] skid_count_o,
    output logic          [NUM_PART-1:0] part_busy_o,
    output wry_obs_mmu_t                 obs_mmu_o,
    output wry_pmu_evin_t                pmu_o
);

  `include "wry_assert.svh"

  localparam int unsigned SKID_DEPTH  = L2_SKID_DEPTH;
  localparam int unsigned SKID_PTR_W  = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_CNT_W  = SKID_PTR_W + 1;
  localparam int unsigned XSKID_PTR_W = $clog2(XSKID_DEPTH);

  // ===========================================================================
  // Handshake and classification
  // ===========================================================================
  logic ready_q;
  logic accept;
  logic is_reserved;
  logic is_feedback;
  logic is_disabled;
  logic is_secure;
  logic class_reserved;
  logic class_feedback;
  logic class_disabled;
  logic class_secure;
  logic class_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign ev_ready_o     = ready_q;
  assign mmu_ev_ready_o = ready_q;
  assign accept         = ev_valid_i & ready_q;

  assign is_reserved = ev_i.ev_type == EV_RESERVED;
  assign is_feedback = ev_i.ev_type == EV_PF_UNUSED;
  assign is_disabled = ~cfg_i.enable | ~cfg_i.part_en[ev_i.part] | part_fence_i[ev_i.part];
  assign is_secure = ~ev_i.ns & ~cfg_i.secure_train;

  // First matching rule
  assign class_reserved = accept & is_reserved;
  assign class_feedback = accept & ~is_reserved & is_feedback;
  assign class_disabled = accept & ~is_reserved & ~is_feedback & is_disabled;
  assign class_secure = accept & ~is_reserved & ~is_feedback & ~is_disabled & is_secure;
  assign class_access = accept & ~is_reserved & ~is_feedback & ~is_disabled & ~is_secure;

  // ===========================================================================
  // MMU handshake classification
  // ===========================================================================
  // cfg_i.xlat_en is the CTRL flop itself, so a handshake at the edge that
  // ends a CTRL write still sees the old value.
  logic x_accept;
  logic x_filt_reserved;
  logic x_filt_off;
  logic x_queue;

  assign x_accept        = mmu_ev_valid_i & ready_q;
  assign x_filt_reserved = x_accept & (mmu_ev_i.ev_type == EV_RESERVED);
  assign x_filt_off      = x_accept & (mmu_ev_i.ev_type != EV_RESERVED) & ~cfg_i.xlat_en;
  assign x_queue         = x_accept & (mmu_ev_i.ev_type != EV_RESERVED) & cfg_i.xlat_en;

  // ===========================================================================
  // Sequence number and stamping
  // ===========================================================================
  logic       [SEQ_W-1:0] seq_q;
  logic                   x_enter;
  wry_event_t             stamped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (accept | x_enter) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  assign stamped.xlat  = 1'b0;
  assign stamped.ev    = ev_i;
  assign stamped.seq   = seq_q;
  assign stamped.epoch = decay_epoch_i;

  // ===========================================================================
  // Skid buffer
  // ===========================================================================
  wry_event_t [SKID_DEPTH-1:0] skid_q;
  logic       [SKID_DEPTH-1:0] skid_valid_q;
  logic       [SKID_PTR_W-1:0] rd_ptr_q;
  logic       [SKID_PTR_W-1:0] wr_ptr_q;
  logic       [SKID_CNT_W-1:0] count_q;
  logic                        skid_empty;
  logic                        skid_full;
  logic                        out_fire;
  logic                        bypass;
  logic                        pop;
  logic                        push;
  logic                        drop;

  assign skid_count_o = L2_SKID_CNT_W'(count_q);
  assign skid_empty   = count_q == '0;
  assign skid_full    = count_q == SKID_CNT_W'(SKID_DEPTH);

  assign out_fire = ev_valid_o & ev_ready_i;
  assign bypass   = out_fire & skid_empty;
  assign pop      = out_fire & ~skid_empty;
  assign push     = class_access & ~bypass & (~skid_full | pop);
  assign drop     = class_access & ~bypass & skid_full & ~pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_q       <= '0;
      skid_valid_q <= '0;
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      count_q      <= '0;
    end else begin
      // A push into a full buffer lands in the slot being popped, so the
      // push is applied last and keeps that slot valid.
      if (pop) begin
        skid_valid_q[rd_ptr_q] <= 1'b0;
        rd_ptr_q               <= rd_ptr_q + 1'b1;
      end
      if (push) begin
        skid_q[wr_ptr_q]       <= stamped;
        skid_valid_q[wr_ptr_q] <= 1'b1;
        wr_ptr_q               <= wr_ptr_q + 1'b1;
      end
      count_q <= count_q + SKID_CNT_W'(push) - SKID_CNT_W'(pop);
    end
  end

  // ===========================================================================
  // Translation skid buffer
  // ===========================================================================
  wry_mmu_event_t [XSKID_DEPTH-1:0] xskid_q;
  logic           [XSKID_PTR_W-1:0] x_rd_ptr_q;
  logic           [XSKID_PTR_W-1:0] x_wr_ptr_q;
  logic           [XSKID_CNT_W-1:0] x_count_q;
  logic                             x_empty;
  logic                             x_full;
  logic                             free;
  logic                             x_bypass;
  logic                             x_pop;
  logic                             x_push;
  logic                             x_drop;

  assign x_empty = x_count_q == '0;
  assign x_full  = x_count_q == XSKID_CNT_W'(XSKID_DEPTH);

  // The PC table holds ev_ready_i high in every cycle out of reset. It is
  // part of the free test all the same, so that a translation event is never
  // offered to a stalled PC table and ev_o needs no hold for it.
  assign free     = skid_empty & ~accept & ev_ready_i;
  assign x_enter  = free & (~x_empty | x_queue);
  assign x_bypass = x_enter & x_empty;
  assign x_pop    = x_enter & ~x_empty;
  assign x_push   = x_queue & ~x_bypass & (~x_full | x_pop);
  assign x_drop   = x_queue & x_full & ~x_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xskid_q    <= '0;
      x_rd_ptr_q <= '0;
      x_wr_ptr_q <= '0;
      x_count_q  <= '0;
    end else begin
      if (x_pop) begin
        x_rd_ptr_q <= x_rd_ptr_q + 1'b1;
      end
      if (x_push) begin
        xskid_q[x_wr_ptr_q] <= mmu_ev_i;
        x_wr_ptr_q          <= x_wr_ptr_q + 1'b1;
      end
      x_count_q <= x_count_q + XSKID_CNT_W'(x_push) - XSKID_CNT_W'(x_pop);
    end
  end

  // ===========================================================================
  // Pipeline entry of MMU events
  // ===========================================================================
  wry_mmu_event_t x_head;
  logic           x_feedback;
  logic           x_disabled;
  logic           x_secure;
  logic           x_access;
  wry_l2_event_t  x_event;

  assign x_head = x_empty ? mmu_ev_i : xskid_q[x_rd_ptr_q];

  assign x_feedback = x_head.ev_type == EV_PF_UNUSED;
  assign x_disabled = ~cfg_i.enable | ~cfg_i.part_en[x_head.part] | part_fence_i[x_head.part];
  assign x_secure   = ~x_head.ns & ~cfg_i.secure_train;
  assign x_access   = ~x_feedback & ~x_disabled & ~x_secure;

  assign x_event.ev_type = x_head.ev_type;
  assign x_event.late    = x_head.late;
  assign x_event.line    = x_head.vpn;
  assign x_event.pc_hash = x_head.ctx;
  assign x_event.part    = x_head.part;
  assign x_event.ns      = x_head.ns;

  // ===========================================================================
  // Output to the PC table
  // ===========================================================================
  // The L2 event keeps a single 2:1 select in front of ev_o. Everything
  // behind it is chosen by flops, and ev_i is don't-care whenever an MMU
  // event enters, because that cycle has no L2 handshake. Both ports number
  // from seq_q, so the stamp takes no select on ev_valid_i, which keeps the
  // fanout of that input down.
  logic          l2_select;
  wry_l2_event_t held;
  wry_event_t    skid_head;

  assign skid_head = skid_q[rd_ptr_q];
  assign l2_select = skid_empty & ev_valid_i;
  assign held      = skid_empty ? x_event : skid_head.ev;

  // An access in its handshake cycle flows straight through while the buffer
  // is empty. The PC table issues its filter query in that cycle, which keeps
  // the key decision one cycle ahead of its registered request.
  assign ev_valid_o = ~skid_empty | class_access | (x_enter & x_access);
  assign ev_o.xlat  = skid_empty ? ~ev_valid_i : skid_head.xlat;
  assign ev_o.ev    = (ev_i & {$bits(ev_i){l2_select}}) | (held & {$bits(held){~l2_select}});
  assign ev_o.seq   = skid_empty ? seq_q : skid_head.seq;
  assign ev_o.epoch = skid_empty ? decay_epoch_i : skid_head.epoch;

  assign acc_valid_o = accept | x_enter;
  assign acc_type_o  = ev_valid_i ? ev_i.ev_type : x_head.ev_type;
  assign acc_late_o  = ev_valid_i ? ev_i.late : x_head.late;
  assign acc_xlat_o  = x_enter;

  // ===========================================================================
  // Partition busy
  // ===========================================================================
  // MMU events still in the translation skid buffer are left out, so a flush
  // does not wait for them. One that has entered is counted by the PC table.
  always_comb begin
    part_busy_o = '0;
    for (int i = 0; i < SKID_DEPTH; i++) begin
      if (skid_valid_q[i]) begin
        part_busy_o[skid_q[i].ev.part] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // PMU pulses and MMU observation
  // ===========================================================================
  // Class pulses follow the handshake or the pipeline entry by one cycle. The
  // L2 drop pulse is held one cycle more, to two cycles after its handshake.
  wry_pmu_evin_t    pmu_q;
  logic             drop_q;
  logic             entered_q;
  logic [SEQ_W-1:0] entered_seq_q;
  wry_obs_mmu_t     obs_mmu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmu_q         <= '0;
      drop_q        <= 1'b0;
      entered_q     <= 1'b0;
      entered_seq_q <= '0;
      obs_mmu_q     <= '0;
    end else begin
      drop_q              <= drop;
      pmu_q.accepted      <= accept;
      pmu_q.filt_reserved <= class_reserved;
      pmu_q.feedback      <= class_feedback;
      pmu_q.filt_disabled <= class_disabled;
      pmu_q.filt_secure   <= class_secure;
      pmu_q.drop_full     <= drop_q;

      pmu_q.x_accepted      <= x_accept;
      pmu_q.x_filt_reserved <= x_filt_reserved;
      pmu_q.x_filt_off      <= x_filt_off;
      pmu_q.x_drop_full     <= x_drop;
      pmu_q.x_feedback      <= x_enter & x_feedback;
      pmu_q.x_filt_disabled <= x_enter & ~x_feedback & x_disabled;
      pmu_q.x_filt_secure   <= x_enter & ~x_feedback & ~x_disabled & x_secure;

      entered_q <= x_enter;
      if (x_enter) begin
        entered_seq_q <= seq_q;
      end

      obs_mmu_q.filtered <= pmu_q.x_filt_reserved | pmu_q.x_filt_off;
      obs_mmu_q.dropped  <= pmu_q.x_drop_full;
      obs_mmu_q.entered  <= entered_q;
      obs_mmu_q.seq      <= entered_seq_q;
    end
  end

  assign pmu_o     = pmu_q;
  assign obs_mmu_o = obs_mmu_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic             out_seen_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic [SEQ_W-1:0] out_seq_step;
  logic             accept_empty;

  assign out_seq_step = ev_o.seq - out_seq_q;
  assign accept_empty = accept && (skid_valid_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_seen_q <= 1'b0;
      out_seq_q  <= '0;
    end else if (out_fire) begin
      out_seen_q <= 1'b1;
      out_seq_q  <= ev_o.seq;
    end
  end
`endif

  `WRY_ASSERT(a_skid_bound, count_q <= SKID_CNT_W'(SKID_DEPTH))
  `WRY_ASSERT(a_skid_count, $countones(skid_valid_q) == 32'(count_q))
  `WRY_ASSERT(a_skid_push_free, (push && !pop) |-> !skid_valid_q[wr_ptr_q])
  `WRY_ASSERT(a_skid_pop_held, pop |-> skid_valid_q[rd_ptr_q])
  `WRY_ASSERT(a_drop_only_full, drop |-> ((&skid_valid_q) && !ev_ready_i))
  `WRY_ASSERT(a_out_in_order,
              (out_fire && out_seen_q) |-> (out_seq_step != '0) && !out_seq_step[SEQ_W-1])
  `WRY_ASSERT(a_no_feedback_out,
              (accept_empty && (ev_i.ev_type inside {EV_RESERVED, EV_PF_UNUSED})) |-> !ev_valid_o)
  `WRY_ASSERT(a_no_disabled_out,
              (accept_empty && !(cfg_i.enable && cfg_i.part_en[ev_i.part])) |-> !ev_valid_o)
  `WRY_ASSUME_STABLE(a_out_stable, ev_valid_o, ev_ready_i, ev_o)
  `WRY_ASSERT_KNOWN(a_out_valid_known, ev_valid_o)

  `WRY_ASSERT(a_mmu_ready_with_l2, mmu_ev_ready_o == ev_ready_o)
  `WRY_ASSERT(a_xskid_bound, x_count_q <= XSKID_CNT_W'(XSKID_DEPTH))
  `WRY_ASSERT(a_xskid_wrap, (x_wr_ptr_q - x_rd_ptr_q) == XSKID_PTR_W'(x_count_q))
  `WRY_ASSERT(a_xdrop_only_full, x_drop |-> (x_count_q == XSKID_CNT_W'(XSKID_DEPTH)) && !x_enter)
  `WRY_ASSERT(a_xenter_free_only, x_enter |-> (count_q == '0) && !ev_valid_i && ev_ready_i)
  `WRY_ASSERT(a_one_number, !(accept && x_enter))
  `WRY_ASSERT(a_xlat_out_access,
              (ev_valid_o && ev_o.xlat) |->
              (ev_o.ev.ev_type inside {EV_DEMAND_MISS, EV_PF_HIT}) && cfg_i.enable &&
              cfg_i.part_en[ev_o.ev.part] && !part_fence_i[ev_o.ev.part] &&
              (ev_o.ev.ns || cfg_i.secure_train) && ev_ready_i)
  `WRY_ASSERT(a_xlat_acc_flag, acc_xlat_o |-> acc_valid_o && !accept)
  `WRY_ASSERT_KNOWN(a_xenter_known, x_enter)

endmodule
