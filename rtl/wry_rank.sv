// =============================================================================
// wry_rank.sv : pooled batch selection with a comparison-matrix sorter
// =============================================================================

module wry_rank
  import wry_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    // Only the batch size and the ordering are taken from the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wry_cfg_t           cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [2:0] degree_i,
    input  logic         [2:0] xdegree_i,
    input  logic               sampled_i,
    input  logic               pool_valid_i,
    input  wry_pool_in_t       pool_i,
    output logic               batch_valid_o,
    output wry_batch_t         batch_o,
    output logic               idle_o
);

  `include "wry_assert.svh"

  localparam int unsigned NUM_CANDS = MERGE_CANDS;
  localparam int unsigned NUM_PAIRS = NUM_CANDS * (NUM_CANDS - 1) / 2;
  localparam int unsigned SIZE_W = $clog2(NUM_CANDS + 1);
  localparam int unsigned SUM_W = SUMCONF_W + 2;
  localparam int unsigned SUMCONF_MAX = (1 << SUMCONF_W) - 1;

  // ===========================================================================
  // Stage 1: pool and duplicate merge
  // ===========================================================================
  wry_cand_t [NUM_CANDS-1:0]                cand;
  logic      [NUM_CANDS-1:0]                pooled;
  logic      [MAX_BATCH-1:0][NUM_CANDS-1:0] at_pos;
  logic      [NUM_CANDS-1:0][NUM_CANDS-1:0] same_line;
  wry_cand_t [NUM_CANDS-1:0]                merged;

  assign cand = pool_i.cand;

  always_comb begin
    for (int i = 0; i < NUM_CANDS; i++) begin
      pooled[i] = cand[i].valid && cand[i].pos != '0 && cand[i].pos <= CPOS_W'(cfg_i.batch);
      for (int p = 0; p < MAX_BATCH; p++) begin
        at_pos[p][i] = pooled[i] && cand[i].pos == CPOS_W'(p + 1);
      end
    end
  end

  // Line ids stand for the lines, so six bits are compared instead of 38
  always_comb begin
    for (int i = 0; i < NUM_CANDS; i++) begin
      same_line[i][i] = 1'b1;
      for (int j = i + 1; j < NUM_CANDS; j++) begin
        same_line[i][j] = cand[i].line_id == cand[j].line_id;
        same_line[j][i] = same_line[i][j];
      end
    end
  end

  // Copies of a line sit at distinct positions, so each pooled position adds
  // at most one term. The copy at the nearest position stands for the line
  // and keeps its slot.
  for (genvar i = 0; i < NUM_CANDS; i++) begin : g_merge
    logic [MAX_BATCH-1:0]                present;
    logic [MAX_BATCH-1:0][SUMCONF_W-1:0] conf_at;
    logic [MAX_BATCH-1:0][    CTX_W-1:0] ctx_at;
    logic [    SUM_W-1:0]                sum;
    logic                                nearest;

    always_comb begin
      present = '0;
      conf_at = '0;
      ctx_at  = '0;
      for (int p = 0; p < MAX_BATCH; p++) begin
        for (int j = 0; j < NUM_CANDS; j++) begin
          if (same_line[i][j] && at_pos[p][j]) begin
            present[p] = 1'b1;
            conf_at[p] = conf_at[p] | cand[j].conf;
            ctx_at[p]  = ctx_at[p] | cand[j].ctx;
          end
        end
      end

      nearest = pooled[i];
      for (int p = 0; p < MAX_BATCH; p++) begin
        if (present[p] && CPOS_W'(p + 1) < cand[i].pos) nearest = 1'b0;
      end

      sum = '0;
      for (int p = 0; p < MAX_BATCH; p++) begin
        sum = sum + SUM_W'(conf_at[p]);
      end

      merged[i]       = cand[i];
      merged[i].valid = nearest;
      merged[i].conf  = (sum > SUM_W'(SUMCONF_MAX)) ? SUMCONF_W'(SUMCONF_MAX) : sum[SUMCONF_W-1:0];
      merged[i].ctx   = '0;
      for (int p = 0; p < MAX_BATCH; p++) begin
        if (ctx_at[p] > merged[i].ctx) merged[i].ctx = ctx_at[p];
      end
    end
  end

  // Stage 1 registers
  logic                            s1_valid_q;
  wry_batch_hdr_t                  s1_hdr_q;
  logic                            s1_order_ctx_q;
  logic           [PICK_CNT_W-1:0] s1_pick_q;
  wry_cand_t      [ NUM_CANDS-1:0] s1_cand_q;
  logic           [PICK_CNT_W-1:0] data_pick;
  logic           [PICK_CNT_W-1:0] xlat_pick;
  logic           [PICK_CNT_W-1:0] pick;

  // The class selects between two products of registered values, so it adds
  // one mux to the pick path and none to the multiply.
  assign data_pick = PICK_CNT_W'(cfg_i.batch) * PICK_CNT_W'(degree_i);
  assign xlat_pick = PICK_CNT_W'(cfg_i.batch) * PICK_CNT_W'(xdegree_i);
  assign pick      = pool_i.hdr.xlat ? xlat_pick : data_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pool_valid_i && !sampled_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pool_valid_i) begin
      s1_hdr_q       <= pool_i.hdr;
      s1_order_ctx_q <= cfg_i.order_ctx;
      s1_pick_q      <= pick;
      s1_cand_q      <= merged;
    end
  end

  // ===========================================================================
  // Stage 2: comparison matrix
  // ===========================================================================
  logic [NUM_PAIRS-1:0] ahead;
  logic [NUM_CANDS-1:0] s1_present;
  logic [SIZE_W-1:0]    pool_size;
  logic [PICK_CNT_W-1:0] count;

  wry_rank_matrix #(
      .NUM_CANDS(NUM_CANDS)
  ) u_matrix (
      .cand_i     (s1_cand_q),
      .order_ctx_i(s1_order_ctx_q),
      .ahead_o    (ahead)
  );

  always_comb begin
    pool_size = '0;
    for (int i = 0; i < NUM_CANDS; i++) begin
      s1_present[i] = s1_cand_q[i].valid;
      pool_size     = pool_size + SIZE_W'(s1_present[i]);
    end
    count = (pool_size < SIZE_W'(s1_pick_q)) ? PICK_CNT_W'(pool_size) : s1_pick_q;
  end

  // Stage 2 registers
  logic                                        s2_valid_q;
  wry_batch_hdr_t                              s2_hdr_q;
  logic           [PICK_CNT_W-1:0]             s2_count_q;
  logic           [ NUM_PAIRS-1:0]             s2_ahead_q;
  logic           [ NUM_CANDS-1:0]             s2_present_q;
  logic           [ NUM_CANDS-1:0][LINE_W-1:0] s2_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !sampled_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_hdr_q     <= s1_hdr_q;
      s2_count_q   <= count;
      s2_ahead_q   <= ahead;
      s2_present_q <= s1_present;
      for (int i = 0; i < NUM_CANDS; i++) begin
        s2_line_q[i] <= s1_cand_q[i].line;
      end
    end
  end

  // ===========================================================================
  // Stage 3: win count and placement
  // ===========================================================================
  logic [MAX_PICK-1:0]             slot_valid;
  logic [MAX_PICK-1:0][LINE_W-1:0] slot_line;
  logic [MAX_PICK-1:0][LINE_W-1:0] picked;

  wry_rank_place #(
      .NUM_CANDS(NUM_CANDS),
      .NUM_SLOTS(MAX_PICK),
      .DATA_W   (LINE_W)
  ) u_place (
      .valid_i     (s2_present_q),
      .ahead_i     (s2_ahead_q),
      .data_i      (s2_line_q),
      .slot_valid_o(slot_valid),
      .slot_data_o (slot_line)
  );

  logic [MAX_PICK-1:0] in_count;

  always_comb begin
    for (int s = 0; s < MAX_PICK; s++) begin
      in_count[s] = PICK_CNT_W'(s) < s2_count_q;
      picked[s]   = in_count[s] ? slot_line[s] : '0;
    end
  end

  // Output registers
  logic       s3_valid_q;
  wry_batch_t s3_batch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !sampled_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_batch_q.hdr   <= s2_hdr_q;
      s3_batch_q.count <= s2_count_q;
      s3_batch_q.line  <= picked;
    end
  end

  assign batch_valid_o = s3_valid_q && !sampled_i;
  assign batch_o       = s3_batch_q;
  assign idle_o        = !(s1_valid_q || s2_valid_q || s3_valid_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Valid candidates are unique per line and position, and share a line id
  // exactly when they share a line.
  function automatic logic pool_unique(input wry_cand_t [NUM_CANDS-1:0] pool);
    pool_unique = 1'b1;
    for (int i = 0; i < NUM_CANDS; i++) begin
      for (int j = i + 1; j < NUM_CANDS; j++) begin
        if (pool[i].valid && pool[j].valid) begin
          if (pool[i].line == pool[j].line && pool[i].pos == pool[j].pos) pool_unique = 1'b0;
          if ((pool[i].line == pool[j].line) != (pool[i].line_id == pool[j].line_id)) begin
            pool_unique = 1'b0;
          end
        end
      end
    end
  endfunction

`ifndef SYNTHESIS
  logic [RANK_DEPTH-1:0] sampled_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_hist_q <= '0;
    end else begin
      sampled_hist_q <= {sampled_hist_q[RANK_DEPTH-2:0], sampled_i};
    end
  end
`endif

  `WRY_ASSERT(a_pool_unique, pool_valid_i |-> pool_unique(cand))
  `WRY_ASSERT(a_pick_range, pool_valid_i |-> (pick != '0 && pick <= PICK_CNT_W'(MAX_PICK)))
  `WRY_ASSERT(a_slots_filled, s2_valid_q |-> ((in_count & ~slot_valid) == '0))
  `WRY_ASSERT(a_no_batch_sampled, batch_valid_o |-> !(sampled_i || (sampled_hist_q != '0)))
  `WRY_ASSERT(a_depth, batch_valid_o |-> $past(pool_valid_i, RANK_DEPTH))
  `WRY_ASSERT_KNOWN(a_batch_valid_known, batch_valid_o)

endmodule
