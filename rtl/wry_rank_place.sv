// =============================================================================
// wry_rank_place.sv : win count and placement into ordered slots
// =============================================================================

module wry_rank_place
  import wry_pkg::*;
#(
    parameter int unsigned NUM_CANDS = MERGE_CANDS,
    parameter int unsigned NUM_SLOTS = MAX_PICK,
    parameter int unsigned DATA_W    = LINE_W,
    parameter int unsigned NUM_PAIRS = NUM_CANDS * (NUM_CANDS - 1) / 2
) (
    input  logic [NUM_CANDS-1:0]             valid_i,
    input  logic [NUM_PAIRS-1:0]             ahead_i,
    input  logic [NUM_CANDS-1:0][DATA_W-1:0] data_i,
    output logic [NUM_SLOTS-1:0]             slot_valid_o,
    output logic [NUM_SLOTS-1:0][DATA_W-1:0] slot_data_o
);

  localparam int unsigned TREE_W = 1 << $clog2(NUM_CANDS);
  localparam int unsigned COUNT_W = $clog2(NUM_CANDS) + 1;

  // Balanced adder tree, so the count is log-deep
  function automatic logic [COUNT_W-1:0] count_ones(input logic [TREE_W-1:0] bits);
    logic [TREE_W-1:0][COUNT_W-1:0] level;
    for (int i = 0; i < TREE_W; i++) begin
      level[i] = COUNT_W'(bits[i]);
    end
    for (int width = TREE_W >> 1; width > 0; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i] + level[2*i+1];
      end
    end
    return level[0];
  endfunction

  function automatic int unsigned pair_index(input int unsigned first, input int unsigned second);
    return first * NUM_CANDS - first * (first + 1) / 2 + second - first - 1;
  endfunction

  // Losses of each candidate against the valid others
  logic [NUM_CANDS-1:0][COUNT_W-1:0] place;

  for (genvar i = 0; i < NUM_CANDS; i++) begin : g_count
    logic [TREE_W-1:0] beaten_by;

    always_comb begin
      beaten_by = '0;
      for (int j = 0; j < NUM_CANDS; j++) begin
        if (j < i) begin
          beaten_by[j] = valid_i[j] & ahead_i[pair_index(j, i)];
        end else if (j > i) begin
          beaten_by[j] = valid_i[j] & ~ahead_i[pair_index(i, j)];
        end
      end
      place[i] = count_ones(beaten_by);
    end
  end

  // Placement
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    always_comb begin
      slot_valid_o[s] = 1'b0;
      slot_data_o[s]  = '0;
      for (int i = 0; i < NUM_CANDS; i++) begin
        if (valid_i[i] && place[i] == COUNT_W'(s)) begin
          slot_valid_o[s] = 1'b1;
          slot_data_o[s]  = slot_data_o[s] | data_i[i];
        end
      end
    end
  end

endmodule
