// =============================================================================
// wry_evin.sv : L2 event intake and skid buffer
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

  localparam int unsigned SKID_DEPTH = 16;
  localparam int unsigned SKID_PTR_W = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_CNT_W = SKID_PTR_W + 1;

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

  assign ev_ready_o = ready_q;
  assign mmu_ev_ready_o = ready_q;
  assign accept = ev_valid_i & ready_q;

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

  assign acc_valid_o = accept;
  assign acc_type_o = ev_i.ev_type;
  assign acc_late_o = ev_i.late;
  assign acc_xlat_o = 1'b0;

  // ===========================================================================
  // Sequence number and stamping
  // ===========================================================================
  logic       [SEQ_W-1:0] seq_q;
  wry_event_t             stamped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (accept) begin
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
  assign skid_empty = count_q == '0;
  assign skid_full  = count_q == SKID_CNT_W'(SKID_DEPTH);

  // An access in its handshake cycle flows straight through while the buffer
  // is empty. The PC table issues its filter query in that cycle, which keeps
  // the key decision one cycle ahead of its registered request.
  assign ev_valid_o = ~skid_empty | class_access;
  assign ev_o       = skid_empty ? stamped : skid_q[rd_ptr_q];
  assign out_fire   = ev_valid_o & ev_ready_i;
  assign bypass     = out_fire & skid_empty;
  assign pop        = out_fire & ~skid_empty;
  assign push       = class_access & ~bypass & (~skid_full | pop);
  assign drop       = class_access & ~bypass & skid_full & ~pop;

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
  // Partition busy
  // ===========================================================================
  always_comb begin
    part_busy_o = '0;
    for (int i = 0; i < SKID_DEPTH; i++) begin
      if (skid_valid_q[i]) begin
        part_busy_o[skid_q[i].ev.part] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // PMU pulses
  // ===========================================================================
  // Class pulses follow the handshake by one cycle. The drop pulse is held
  // one cycle more, to two cycles after its handshake.
  wry_pmu_evin_t pmu_q;
  logic          drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmu_q  <= '0;
      drop_q <= 1'b0;
    end else begin
      drop_q              <= drop;
      pmu_q.accepted      <= accept;
      pmu_q.filt_reserved <= class_reserved;
      pmu_q.feedback      <= class_feedback;
      pmu_q.filt_disabled <= class_disabled;
      pmu_q.filt_secure   <= class_secure;
      pmu_q.drop_full     <= drop_q;
      pmu_q.x_accepted      <= 1'b0;
      pmu_q.x_filt_reserved <= 1'b0;
      pmu_q.x_filt_off      <= 1'b0;
      pmu_q.x_drop_full     <= 1'b0;
      pmu_q.x_feedback      <= 1'b0;
      pmu_q.x_filt_disabled <= 1'b0;
      pmu_q.x_filt_secure   <= 1'b0;
    end
  end

  assign pmu_o     = pmu_q;
  assign obs_mmu_o = '0;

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

endmodule
