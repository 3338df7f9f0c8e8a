// =============================================================================
// wry_rank_matrix.sv : pairwise order of candidates
// =============================================================================

module wry_rank_matrix
  import wry_pkg::*;
#(
    parameter int unsigned NUM_CANDS = MERGE_CANDS,
    parameter int unsigned NUM_PAIRS = NUM_CANDS * (NUM_CANDS - 1) / 2
) (
    input  wry_cand_t [NUM_CANDS-1:0] cand_i,
    input  logic                      order_ctx_i,
    output logic      [NUM_PAIRS-1:0] ahead_o
);

  localparam int unsigned KEY_W = SUMCONF_W + CTX_W + CPOS_W;

  // Ordering keys, larger first
  logic [NUM_CANDS-1:0][KEY_W-1:0] key;

  always_comb begin
    for (int i = 0; i < NUM_CANDS; i++) begin
      if (order_ctx_i) begin
        key[i] = {cand_i[i].ctx, cand_i[i].conf, ~cand_i[i].pos};
      end else begin
        key[i] = {cand_i[i].conf, cand_i[i].ctx, ~cand_i[i].pos};
      end
    end
  end

  // Upper triangle, row by row. The earlier slot wins a tie.
  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int i = 0; i < NUM_CANDS; i++) begin
      for (int j = i + 1; j < NUM_CANDS; j++) begin
        ahead_o[pair] = key[i] >= key[j];
        pair++;
      end
    end
  end

endmodule
