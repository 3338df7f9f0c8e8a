// =============================================================================
// wry_combine_cut.sv : cuts a merged stream back to its array size
// =============================================================================

module wry_combine_cut
  import wry_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  logic                                start_i,
    input  logic             [    PC_IDX_W-1:0] idx_i,
    input  logic             [       ACC_W-1:0] base_i,
    input  logic             [       GEN_W-1:0] gen_i,
    input  logic                                order_ctx_i,
    input  wry_cand_t        [ MERGE_CANDS-1:0] cand_i,
    output logic                                order_valid_o,
    output logic             [    PC_IDX_W-1:0] order_idx_o,
    output logic                                wr_valid_o,
    output logic             [    PC_IDX_W-1:0] wr_idx_o,
    output logic             [       ACC_W-1:0] wr_base_o,
    output logic             [       GEN_W-1:0] wr_gen_o,
    output wry_stream_cand_t [STREAM_CANDS-1:0] wr_stream_o
);

  `include "wry_assert.svh"

  localparam int unsigned NUM_PAIRS = MERGE_CANDS * (MERGE_CANDS - 1) / 2;
  localparam int unsigned CAND_W = $bits(wry_cand_t);
  localparam int unsigned SEARCH_W = 1 << STREAM_ID_W;

  // Lowest set bit
  function automatic logic [STREAM_ID_W-1:0] lowest_set(input logic [STREAM_CANDS-1:0] bits);
    logic [SEARCH_W-1:0]                  found;
    logic [SEARCH_W-1:0][STREAM_ID_W-1:0] index;
    found = SEARCH_W'(bits);
    for (int i = 0; i < SEARCH_W; i++) begin
      index[i] = STREAM_ID_W'(i);
    end
    for (int width = SEARCH_W >> 1; width > 0; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1];
        found[i] = found[2*i] | found[2*i+1];
      end
    end
    return index[0];
  endfunction

  // ===========================================================================
  // Comparison matrix
  // ===========================================================================
  logic [NUM_PAIRS-1:0] ahead;

  wry_rank_matrix #(
      .NUM_CANDS(MERGE_CANDS)
  ) u_matrix (
      .cand_i     (cand_i),
      .order_ctx_i(order_ctx_i),
      .ahead_o    (ahead)
  );

  logic                        order_valid_q;
  logic      [   PC_IDX_W-1:0] order_idx_q;
  logic      [      ACC_W-1:0] order_base_q;
  logic      [      GEN_W-1:0] order_gen_q;
  logic      [  NUM_PAIRS-1:0] order_ahead_q;
  wry_cand_t [MERGE_CANDS-1:0] order_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= start_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      order_idx_q   <= idx_i;
      order_base_q  <= base_i;
      order_gen_q   <= gen_i;
      order_ahead_q <= ahead;
      order_cand_q  <= cand_i;
    end
  end

  // ===========================================================================
  // Placement of the first candidates in order
  // ===========================================================================
  logic [ MERGE_CANDS-1:0]             present;
  logic [STREAM_CANDS-1:0]             slot_valid;
  logic [STREAM_CANDS-1:0][CAND_W-1:0] slot_data;

  always_comb begin
    for (int i = 0; i < MERGE_CANDS; i++) begin
      present[i] = order_cand_q[i].valid;
    end
  end

  wry_rank_place #(
      .NUM_CANDS(MERGE_CANDS),
      .NUM_SLOTS(STREAM_CANDS),
      .DATA_W   (CAND_W)
  ) u_place (
      .valid_i     (present),
      .ahead_i     (order_ahead_q),
      .data_i      (order_cand_q),
      .slot_valid_o(slot_valid),
      .slot_data_o (slot_data)
  );

  // ===========================================================================
  // Line id renumbering
  // ===========================================================================
  // Ids stay below STREAM_CANDS in the array, which leaves the ids from
  // STREAM_CANDS up free for the new lines of the next merge.
  wry_cand_t        [STREAM_CANDS-1:0] placed;
  wry_stream_cand_t [STREAM_CANDS-1:0] stored;

  assign placed = slot_data;

  for (genvar s = 0; s < STREAM_CANDS; s++) begin : g_renumber
    logic [STREAM_CANDS-1:0] same_id;

    always_comb begin
      same_id = '0;
      for (int t = 0; t < s; t++) begin
        same_id[t] = placed[t].line_id == placed[s].line_id;
      end
      same_id[s]        = 1'b1;

      stored[s].valid   = placed[s].valid;
      stored[s].line    = placed[s].line;
      stored[s].line_id = lowest_set(same_id);
      stored[s].pos     = placed[s].pos;
      stored[s].conf    = placed[s].conf;
      stored[s].ctx     = placed[s].ctx;
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================
  logic                                wr_valid_q;
  logic             [    PC_IDX_W-1:0] wr_idx_q;
  logic             [       ACC_W-1:0] wr_base_q;
  logic             [       GEN_W-1:0] wr_gen_q;
  wry_stream_cand_t [STREAM_CANDS-1:0] wr_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= order_valid_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_valid_q) begin
      wr_idx_q    <= order_idx_q;
      wr_base_q   <= order_base_q;
      wr_gen_q    <= order_gen_q;
      wr_stream_q <= stored;
    end
  end

  assign order_valid_o = order_valid_q;
  assign order_idx_o   = order_idx_q;
  assign wr_valid_o    = wr_valid_q;
  assign wr_idx_o      = wr_idx_q;
  assign wr_base_o     = wr_base_q;
  assign wr_gen_o      = wr_gen_q;
  assign wr_stream_o   = wr_stream_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  function automatic logic slots_packed(input logic [STREAM_CANDS-1:0] valid);
    slots_packed = 1'b1;
    for (int s = 1; s < STREAM_CANDS; s++) begin
      if (valid[s] && !valid[s-1]) slots_packed = 1'b0;
    end
  endfunction

  function automatic logic flags_agree(input logic [STREAM_CANDS-1:0] valid,
                                       input wry_cand_t [STREAM_CANDS-1:0] stream);
    flags_agree = 1'b1;
    for (int s = 0; s < STREAM_CANDS; s++) begin
      if (stream[s].valid != valid[s]) flags_agree = 1'b0;
    end
  endfunction

  `WRY_ASSERT(a_slots_packed, order_valid_q |-> slots_packed(slot_valid))
  `WRY_ASSERT(a_slot_flags, order_valid_q |-> flags_agree(slot_valid, slot_data))

endmodule
