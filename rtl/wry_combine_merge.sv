// =============================================================================
// wry_combine_merge.sv : shifts a stream and adds one row
// =============================================================================

module wry_combine_merge
  import wry_pkg::*;
#(
    parameter bit VOTE_EN = 1'b1
) (
    input  wry_stream_cand_t [STREAM_CANDS-1:0] stream_i,
    input  logic                                stream_live_i,
    input  logic             [       ACC_W-1:0] shift_i,
    input  logic                                row_en_i,
    input  wry_row_entry_t   [ ROW_ENTRIES-1:0] entry_i,
    input  logic             [       ACC_W-1:0] age_i,
    input  logic             [             3:0] hist_i,
    output wry_cand_t        [ MERGE_CANDS-1:0] cand_o
);

  localparam int unsigned SUMCONF_MAX = (1 << SUMCONF_W) - 1;
  localparam int unsigned CTX_MAX = (1 << CTX_W) - 1;

  // ===========================================================================
  // Stream at the current access count
  // ===========================================================================
  logic [STREAM_CANDS-1:0]             alive;
  logic [STREAM_CANDS-1:0][CPOS_W-1:0] current;

  always_comb begin
    for (int i = 0; i < STREAM_CANDS; i++) begin
      alive[i]   = stream_live_i && stream_i[i].valid && shift_i < ACC_W'(stream_i[i].pos);
      current[i] = stream_i[i].pos - CPOS_W'(shift_i);
      if (!VOTE_EN && row_en_i) alive[i] = 1'b0;
    end
  end

  // ===========================================================================
  // Row entries shifted by the key's age
  // ===========================================================================
  logic [ROW_ENTRIES-1:0]             contributes;
  logic [ROW_ENTRIES-1:0][CPOS_W-1:0] target;

  always_comb begin
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      logic [CPOS_W-1:0] reach;
      reach = CPOS_W'(entry_i[j].pos) + CPOS_W'(1);
      contributes[j] = row_en_i && entry_i[j].conf != '0 && reach <= hist_i &&
                       age_i < ACC_W'(reach);
      target[j] = reach - CPOS_W'(age_i);
    end
  end

  // ===========================================================================
  // Matches of entries against candidates
  // ===========================================================================
  logic [STREAM_CANDS-1:0][ROW_ENTRIES-1:0] same_line;
  logic [STREAM_CANDS-1:0][ROW_ENTRIES-1:0] match;
  logic [ ROW_ENTRIES-1:0]                  matched;

  always_comb begin
    matched = '0;
    for (int i = 0; i < STREAM_CANDS; i++) begin
      for (int j = 0; j < ROW_ENTRIES; j++) begin
        same_line[i][j] = alive[i] && stream_i[i].line == entry_i[j].line;
        match[i][j]     = same_line[i][j] && contributes[j] && current[i] == target[j];
        matched[j]      = matched[j] | match[i][j];
      end
    end
  end

  // ===========================================================================
  // Line ids of new candidates
  // ===========================================================================
  // A line already in the stream keeps its id. Stream ids are below
  // STREAM_CANDS, so any other line takes STREAM_CANDS plus the index of its
  // first entry in the row without meeting a stream id.
  logic [ROW_ENTRIES-1:0][LINE_ID_W-1:0] entry_id;

  always_comb begin
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      logic                 known;
      logic [LINE_ID_W-1:0] known_id;
      known    = 1'b0;
      known_id = '0;
      for (int i = 0; i < STREAM_CANDS; i++) begin
        if (same_line[i][j]) begin
          known    = 1'b1;
          known_id = known_id | LINE_ID_W'(stream_i[i].line_id);
        end
      end

      entry_id[j] = LINE_ID_W'(STREAM_CANDS + j);
      for (int first = j - 1; first >= 0; first--) begin
        if (entry_i[first].line == entry_i[j].line) entry_id[j] = LINE_ID_W'(STREAM_CANDS + first);
      end
      if (known) entry_id[j] = known_id;
    end
  end

  // ===========================================================================
  // Merged candidates
  // ===========================================================================
  // A row holds one entry per line and position, so a candidate meets at most
  // one entry and the added confidence is an OR of the matching entries.
  always_comb begin
    for (int i = 0; i < STREAM_CANDS; i++) begin
      logic [ CONF_W-1:0] added;
      logic [SUMCONF_W:0] sum;
      added = '0;
      for (int j = 0; j < ROW_ENTRIES; j++) begin
        if (match[i][j]) added = added | entry_i[j].conf;
      end
      sum               = (SUMCONF_W + 1)'(stream_i[i].conf) + (SUMCONF_W + 1)'(added);
      cand_o[i].valid   = alive[i];
      cand_o[i].line    = stream_i[i].line;
      cand_o[i].line_id = LINE_ID_W'(stream_i[i].line_id);
      cand_o[i].pos     = alive[i] ? current[i] : '0;
      cand_o[i].conf    = sum[SUMCONF_W] ? SUMCONF_W'(SUMCONF_MAX) : sum[SUMCONF_W-1:0];
      cand_o[i].ctx     = stream_i[i].ctx;
      if (|match[i] && stream_i[i].ctx != CTX_W'(CTX_MAX)) begin
        cand_o[i].ctx = stream_i[i].ctx + CTX_W'(1);
      end
    end

    for (int j = 0; j < ROW_ENTRIES; j++) begin
      cand_o[STREAM_CANDS+j].valid   = contributes[j] && !matched[j];
      cand_o[STREAM_CANDS+j].line    = entry_i[j].line;
      cand_o[STREAM_CANDS+j].line_id = entry_id[j];
      cand_o[STREAM_CANDS+j].pos     = contributes[j] ? target[j] : '0;
      cand_o[STREAM_CANDS+j].conf    = SUMCONF_W'(entry_i[j].conf);
      cand_o[STREAM_CANDS+j].ctx     = CTX_W'(1);
    end
  end

endmodule
