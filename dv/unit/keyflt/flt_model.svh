// =============================================================================
// flt_model.svh : reference model of the key filter
// =============================================================================

class flt_model;

  bit          [63:0] bits   [2][512];
  bit                 valid  [2][512];
  int                 active;
  int                 count;
  int unsigned        rotate;

  function new(int unsigned rotate_count);
    rotate = rotate_count;
    clear();
  endfunction

  function void clear();
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < 512; w++) begin
        valid[b][w] = 1'b0;
        bits[b][w]  = '0;
      end
    end
    active = 0;
    count  = 0;
  endfunction

  function void clear_bank(int b);
    for (int w = 0; w < 512; w++) begin
      valid[b][w] = 1'b0;
      bits[b][w]  = '0;
    end
  endfunction

  // Sets the three bits in the active bank and rotates after the programmed
  // number of insertions.
  function void insert(wry_pkg::wry_flt_hash_t h);
    if (!valid[active][h.word]) begin
      bits[active][h.word]  = '0;
      valid[active][h.word] = 1'b1;
    end
    for (int k = 0; k < 3; k++) begin
      bits[active][h.word][h.bitpos[k]] = 1'b1;
    end
    count++;
    if (count >= int'(rotate)) begin
      active = 1 - active;
      clear_bank(active);
      count = 0;
    end
  endfunction

  function bit query(wry_pkg::wry_flt_hash_t h);
    for (int b = 0; b < 2; b++) begin
      bit all_set;
      all_set = valid[b][h.word];
      for (int k = 0; k < 3; k++) begin
        if (!bits[b][h.word][h.bitpos[k]]) all_set = 1'b0;
      end
      if (all_set) return 1'b1;
    end
    return 1'b0;
  endfunction

endclass
