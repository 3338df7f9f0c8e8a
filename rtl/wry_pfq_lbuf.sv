// =============================================================================
// wry_pfq_lbuf.sv : batch line buffer ahead of the issue queue
// =============================================================================

module wry_pfq_lbuf
  import wry_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       sampled_i,
    input  logic                                       batch_valid_i,
    input  wry_batch_t                                 batch_i,
    output logic       [ PFQ_LANES-1:0]                lane_valid_o,
    output wry_pf_t    [ PFQ_LANES-1:0]                lane_pf_o,
    output logic       [ PFQ_LANES-1:0][    SEQ_W-1:0] lane_seq_o,
    output logic       [ PFQ_LANES-1:0]                lane_xlat_o,
    output logic       [ PFQ_LANES-1:0][PC_HASH_W-1:0] lane_ctx_o,
    output logic       [ PFQ_LANES-1:0]                lane_flush_o,
    output logic                                       empty_next_o,
    output logic       [PICK_CNT_W-1:0]                overflow_o
);

  `include "wry_assert.svh"

  localparam int unsigned DEPTH = LBUF_DEPTH;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = IDX_W + 1;
  localparam int unsigned PICK_W = $clog2(MAX_PICK);
  localparam int unsigned LANE_IDX_W = $clog2(PFQ_LANES);

  // A full buffer still takes a batch's first lines, because the lanes free
  // their slots in the same cycle.
  localparam int unsigned ROOM = DEPTH + PFQ_LANES;

  typedef struct packed {
    logic                 xlat;
    logic [PC_HASH_W-1:0] ctx;
    wry_pf_t              pf;
    logic [SEQ_W-1:0]     seq;
  } slot_t;

  slot_t [DEPTH-1:0] slot_q;
  logic  [DEPTH-1:0] flush_q;
  logic  [IDX_W-1:0] head_q;
  logic  [IDX_W-1:0] tail_q;
  logic  [CNT_W-1:0] count_q;
  logic  [CNT_W-1:0] count_d;

  // ===========================================================================
  // Batch intake
  // ===========================================================================
  logic              batch_lines;
  logic              batch_take;
  logic  [CNT_W-1:0] offered;
  logic  [CNT_W-1:0] room;
  logic  [CNT_W-1:0] taken;
  logic  [CNT_W-1:0] total;
  logic  [CNT_W-1:0] handled;

  assign batch_lines = batch_valid_i && (batch_i.count != '0);
  assign offered     = batch_lines ? CNT_W'(batch_i.count) : '0;
  assign room        = CNT_W'(ROOM) - count_q;
  assign taken       = (offered <= room) ? offered : room;
  assign batch_take  = taken != '0;
  assign overflow_o  = PICK_CNT_W'(offered - taken);

  assign total       = count_q + taken;
  assign handled     = (total < CNT_W'(PFQ_LANES)) ? total : CNT_W'(PFQ_LANES);

  // ===========================================================================
  // Lane rotation
  // ===========================================================================
  // Lane j carries the line that lands on a slot congruent to j, so every
  // slot picks one fixed lane and the write needs no per-slot mux.
  logic [PICK_W:0][MAX_PICK-1:0][LINE_W-1:0] rot;

  assign rot[0] = batch_i.line;

  for (genvar s = 0; s < PICK_W; s++) begin : g_rot_stage
    for (genvar j = 0; j < MAX_PICK; j++) begin : g_rot_lane
      assign rot[s+1][j] = tail_q[s] ? rot[s][(j-(1<<s))&(MAX_PICK-1)] : rot[s][j];
    end
  end

  // ===========================================================================
  // Slot writes
  // ===========================================================================
  // Every taken line is written, including those the lanes take in the same
  // cycle. Such a slot is free again at the edge, so the write is harmless.
  logic [DEPTH-1:0] write_en;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [IDX_W-1:0] offset;
      offset      = IDX_W'(e) - tail_q;
      write_en[e] = batch_take && (CNT_W'(offset) < taken);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (write_en[e]) begin
        slot_q[e].pf.line <= rot[PICK_W][e%MAX_PICK];
        slot_q[e].pf.part <= batch_i.hdr.part;
        slot_q[e].pf.ns   <= batch_i.hdr.ns;
        slot_q[e].seq     <= batch_i.hdr.seq;
        slot_q[e].xlat    <= batch_i.hdr.xlat;
        slot_q[e].ctx     <= batch_i.hdr.ctx;
      end
    end
  end

  // Sampled mode marks every waiting line, so a line that waits through a
  // short sampled period is still dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        flush_q[e] <= write_en[e] ? sampled_i : (flush_q[e] | sampled_i);
      end
    end
  end

  // ===========================================================================
  // Lanes, buffered lines first and then the batch
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < PFQ_LANES; lane++) begin
      logic [     IDX_W-1:0] slot;
      logic [LANE_IDX_W-1:0] pick;
      slot = head_q + IDX_W'(lane);
      pick = LANE_IDX_W'(lane) - LANE_IDX_W'(count_q);
      lane_valid_o[lane] = CNT_W'(lane) < handled;
      if (CNT_W'(lane) < count_q) begin
        lane_pf_o[lane]    = slot_q[slot].pf;
        lane_seq_o[lane]   = slot_q[slot].seq;
        lane_xlat_o[lane]  = slot_q[slot].xlat;
        lane_ctx_o[lane]   = slot_q[slot].ctx;
        lane_flush_o[lane] = flush_q[slot] | sampled_i;
      end else begin
        lane_pf_o[lane] = '{
            line: batch_i.line[pick],
            part: batch_i.hdr.part,
            ns: batch_i.hdr.ns
        };
        lane_seq_o[lane] = batch_i.hdr.seq;
        lane_xlat_o[lane] = batch_i.hdr.xlat;
        lane_ctx_o[lane] = batch_i.hdr.ctx;
        lane_flush_o[lane] = sampled_i;
      end
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================
  assign count_d      = total - handled;
  assign empty_next_o = count_d == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + IDX_W'(handled);
      tail_q  <= tail_q + IDX_W'(taken);
      count_q <= count_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(lbuf_batch_count, batch_valid_i |-> (batch_i.count <= PICK_CNT_W'(MAX_PICK)))
  `WRY_ASSERT(lbuf_count_range, count_q <= CNT_W'(DEPTH))
  `WRY_ASSERT(lbuf_tail_follows, tail_q == IDX_W'(head_q + IDX_W'(count_q)))
  `WRY_ASSERT(lbuf_lanes_full, (count_q >= CNT_W'(PFQ_LANES)) |-> (&lane_valid_o))
  `WRY_ASSERT(lbuf_loss_only_full, (overflow_o != '0) |-> (count_d == CNT_W'(DEPTH)))

endmodule
