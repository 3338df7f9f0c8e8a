// =============================================================================
// wry_pfq_lbuf.sv : batch line buffer ahead of the issue queue
// =============================================================================

module wry_pfq_lbuf
  import wry_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   sampled_i,
    input  logic                   batch_valid_i,
    input  wry_batch_t             batch_i,
    input  logic                   pop_i,
    output logic                   line_valid_o,
    output wry_pf_t                line_pf_o,
    output logic       [SEQ_W-1:0] line_seq_o,
    output logic                   line_flush_o,
    output logic                   empty_next_o,
    output logic  [PICK_CNT_W-1:0] overflow_o
);

  `include "wry_assert.svh"

  localparam int unsigned DEPTH = 32;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = IDX_W + 1;
  localparam int unsigned LANE_W = $clog2(MAX_PICK);

  typedef struct packed {
    wry_pf_t          pf;
    logic [SEQ_W-1:0] seq;
  } slot_t;

  slot_t [DEPTH-1:0] slot_q;
  logic  [DEPTH-1:0] flush_q;
  logic  [IDX_W-1:0] head_q;
  logic  [IDX_W-1:0] tail_q;
  logic  [CNT_W-1:0] count_q;
  logic  [CNT_W-1:0] count_d;

  logic              batch_lines;
  logic              batch_take;
  logic  [CNT_W-1:0] batch_count;
  logic  [CNT_W-1:0] offered;
  logic  [CNT_W-1:0] free;

  // A batch that does not fit keeps its first lines and loses the
  // lowest-ranked ones, which are reported as queue full in the batch cycle.
  assign offered     = CNT_W'(batch_i.count);
  assign free        = CNT_W'(DEPTH) - count_q;
  assign batch_count = (offered <= free) ? offered : free;
  assign batch_lines = batch_valid_i && (batch_i.count != '0);
  assign batch_take  = batch_lines && (batch_count != '0);
  assign overflow_o  = batch_lines ? PICK_CNT_W'(offered - batch_count) : '0;

  // ===========================================================================
  // Lane rotation
  // ===========================================================================
  // Lane j carries the line that lands on a slot congruent to j, so every
  // slot picks one fixed lane and the write needs no per-slot mux.
  logic [LANE_W:0][MAX_PICK-1:0][LINE_W-1:0] rot;

  assign rot[0] = batch_i.line;

  for (genvar s = 0; s < LANE_W; s++) begin : g_rot_stage
    for (genvar j = 0; j < MAX_PICK; j++) begin : g_rot_lane
      assign rot[s+1][j] = tail_q[s] ? rot[s][(j-(1<<s))&(MAX_PICK-1)] : rot[s][j];
    end
  end

  // ===========================================================================
  // Slot writes
  // ===========================================================================
  logic [DEPTH-1:0] write_en;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic [IDX_W-1:0] offset;
      offset      = IDX_W'(e) - tail_q;
      write_en[e] = batch_take && (CNT_W'(offset) < batch_count);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (write_en[e]) begin
        slot_q[e].pf.line <= rot[LANE_W][e%MAX_PICK];
        slot_q[e].pf.part <= batch_i.hdr.part;
        slot_q[e].pf.ns   <= batch_i.hdr.ns;
        slot_q[e].seq     <= batch_i.hdr.seq;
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
  // Pointers
  // ===========================================================================
  assign count_d = count_q + (batch_take ? batch_count : '0) - CNT_W'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + IDX_W'(pop_i);
      tail_q  <= tail_q + (batch_take ? IDX_W'(batch_count) : '0);
      count_q <= count_d;
    end
  end

  // ===========================================================================
  // Current line, bypassed from the batch when the buffer is empty
  // ===========================================================================
  always_comb begin
    if (count_q != '0) begin
      line_valid_o = 1'b1;
      line_pf_o    = slot_q[head_q].pf;
      line_seq_o   = slot_q[head_q].seq;
      line_flush_o = flush_q[head_q] | sampled_i;
    end else begin
      line_valid_o = batch_take;
      line_pf_o    = '{line: batch_i.line[0], part: batch_i.hdr.part, ns: batch_i.hdr.ns};
      line_seq_o   = batch_i.hdr.seq;
      line_flush_o = sampled_i;
    end
  end

  assign empty_next_o = count_d == '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(lbuf_batch_count, batch_valid_i |-> (batch_i.count <= PICK_CNT_W'(MAX_PICK)))
  `WRY_ASSERT(lbuf_take_bound, batch_take |-> (batch_count <= free))
  `WRY_ASSERT(lbuf_pop_valid, pop_i |-> line_valid_o)
  `WRY_ASSERT(lbuf_count_range, count_q <= CNT_W'(DEPTH))

endmodule
