// =============================================================================
// wry_pfq_xlat.sv : translation prefetch queue and MMU port register
// =============================================================================

module wry_pfq_xlat
  import wry_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        clk_gated_i,
    input  logic                                        rst_ni,
    input  logic            [           7:0]            stale_limit_i,
    input  logic                                        sampled_i,
    input  logic            [  NUM_PART-1:0]            part_fence_i,
    input  wry_xpf_t        [ PFQ_LANES-1:0]            lookup_i,
    output logic            [ PFQ_LANES-1:0]            hit_o,
    output logic            [XPFQ_CNT_W-1:0]            count_o,
    input  logic            [ PFQ_LANES-1:0]            push_valid_i,
    input  wry_xpf_t        [ PFQ_LANES-1:0]            push_i,
    input  logic            [ PFQ_LANES-1:0][SEQ_W-1:0] push_seq_i,
    output logic                                        mmu_pf_valid_o,
    input  logic                                        mmu_pf_ready_i,
    output wry_xpf_t                                    mmu_pf_o,
    output logic                                        transfer_o,
    output logic            [     SEQ_W-1:0]            transfer_seq_o,
    output logic                                        drop_o,
    output wry_pf_outcome_e                             drop_outcome_o,
    output wry_pf_t                                     drop_pf_o,
    output logic            [     SEQ_W-1:0]            drop_seq_o,
    output logic                                        empty_next_o
);

  `include "wry_assert.svh"

  localparam int unsigned DEPTH = XPFQ_DEPTH;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = XPFQ_CNT_W;
  localparam int unsigned AGE_W = 8;

  typedef struct packed {
    wry_xpf_t         xpf;
    logic [SEQ_W-1:0] seq;
  } ent_t;

  // ===========================================================================
  // Waiting lines, on the gated clock
  // ===========================================================================
  ent_t [  DEPTH-1:0]            ent_q;
  logic [  DEPTH-1:0]            ent_valid_q;
  logic [  DEPTH-1:0][AGE_W-1:0] ent_age_q;
  logic [  DEPTH-1:0]            ent_flush_q;
  logic [ SLOT_W-1:0]            head_q;
  logic [ SLOT_W-1:0]            tail_q;
  logic [COUNT_W-1:0]            count_q;
  logic [COUNT_W-1:0]            count_d;

  // ===========================================================================
  // Presented line, on the free-running clock
  // ===========================================================================
  // The port register and its handshake must keep working while the issue
  // clock is stopped in sampled mode, because a presented line is held until
  // the MMU takes it.
  logic                          present_valid_q;
  ent_t                          present_q;

  // ===========================================================================
  // Recent check against the queue and the presented line
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      hit_o[lane] = present_valid_q && (present_q.xpf == lookup_i[lane]);
      for (int i = 0; i < DEPTH; i++) begin
        if (ent_valid_q[i] && (ent_q[i].xpf == lookup_i[lane])) begin
          hit_o[lane] = 1'b1;
        end
      end
    end
  end

  assign count_o = count_q + COUNT_W'(present_valid_q);

  // ===========================================================================
  // Next line
  // ===========================================================================
  logic next_valid;
  logic next_flush;
  logic next_stale;
  logic next_present;
  logic transfer;
  logic pop;

  assign transfer = present_valid_q && mmu_pf_ready_i;
  assign next_valid = count_q != '0;
  assign next_flush = ent_flush_q[head_q] || sampled_i || part_fence_i[ent_q[head_q].xpf.part];
  assign next_stale = (stale_limit_i != '0) && (ent_age_q[head_q] >= stale_limit_i);

  // A dropped line would leave in the same cycle as the transfer, so it waits.
  assign drop_o = next_valid && (next_flush || next_stale) && !transfer;
  assign next_present = next_valid && !next_flush && !next_stale && (!present_valid_q || transfer);
  assign pop = drop_o || next_present;

  assign drop_outcome_o = next_flush ? PF_FLUSHED : PF_STALE;
  assign drop_pf_o = '{
          line: ent_q[head_q].xpf.vpn,
          part: ent_q[head_q].xpf.part,
          ns: ent_q[head_q].xpf.ns
      };
  assign drop_seq_o = ent_q[head_q].seq;

  // ===========================================================================
  // Queue update
  // ===========================================================================
  logic [COUNT_W-1:0] push_count;

  always_comb begin
    push_count = '0;
    for (int slot = 0; slot < PFQ_LANES; slot++) begin
      push_count = push_count + COUNT_W'(push_valid_i[slot]);
    end
  end

  assign count_d      = count_q + push_count - COUNT_W'(pop);
  assign empty_next_o = count_d == '0;

  always_ff @(posedge clk_gated_i) begin
    for (int slot = 0; slot < PFQ_LANES; slot++) begin
      if (push_valid_i[slot]) begin
        ent_q[tail_q+SLOT_W'(slot)] <= '{xpf: push_i[slot], seq: push_seq_i[slot]};
      end
    end
  end

  always_ff @(posedge clk_gated_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      ent_age_q   <= '0;
      ent_flush_q <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
    end else begin
      // Ageing and flush marks
      for (int i = 0; i < DEPTH; i++) begin
        if (ent_age_q[i] != '1) begin
          ent_age_q[i] <= ent_age_q[i] + 1'b1;
        end
        if (ent_valid_q[i] && (sampled_i || part_fence_i[ent_q[i].xpf.part])) begin
          ent_flush_q[i] <= 1'b1;
        end
      end

      // Retire and enqueue
      if (pop) begin
        ent_valid_q[head_q] <= 1'b0;
      end
      for (int slot = 0; slot < PFQ_LANES; slot++) begin
        if (push_valid_i[slot]) begin
          ent_valid_q[tail_q+SLOT_W'(slot)] <= 1'b1;
          ent_age_q[tail_q+SLOT_W'(slot)]   <= '0;
          ent_flush_q[tail_q+SLOT_W'(slot)] <= sampled_i || part_fence_i[push_i[slot].part];
        end
      end

      head_q  <= head_q + SLOT_W'(pop);
      tail_q  <= tail_q + SLOT_W'(push_count);
      count_q <= count_d;
    end
  end

  // ===========================================================================
  // Port register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_valid_q <= 1'b0;
    end else if (next_present) begin
      present_valid_q <= 1'b1;
    end else if (transfer) begin
      present_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
    end else if (next_present) begin
      present_q <= ent_q[head_q];
    end
  end

  assign mmu_pf_valid_o = present_valid_q;
  assign mmu_pf_o       = present_q.xpf;
  assign transfer_o     = transfer;
  assign transfer_seq_o = present_q.seq;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSUME_STABLE(xpfq_port_stable, mmu_pf_valid_o, mmu_pf_ready_i, mmu_pf_o)
  `WRY_ASSERT(xpfq_count_match, count_q == COUNT_W'($countones(ent_valid_q)))
  `WRY_ASSERT(xpfq_count_bound, count_o <= COUNT_W'(DEPTH))
  `WRY_ASSERT(xpfq_one_leaves, !(transfer && drop_o))
  `WRY_ASSERT(xpfq_push_in_order, $onehot0(push_valid_i + 1'b1))
  `WRY_ASSERT(xpfq_push_room, (count_o + push_count) <= COUNT_W'(DEPTH))
  for (genvar slot = 0; slot < PFQ_LANES; slot++) begin : g_assert_slot
    `WRY_ASSERT(xpfq_enqueue_room, push_valid_i[slot] |-> !ent_valid_q[tail_q+SLOT_W'(slot)])
  end
  `WRY_ASSERT(xpfq_next_in_queue, next_present |-> ent_valid_q[head_q])
  `WRY_ASSERT_KNOWN(xpfq_valid_known, mmu_pf_valid_o)

endmodule
