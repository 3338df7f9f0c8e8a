// =============================================================================
// wry_keyflt.sv : two-bank blocked Bloom filter for key membership
// =============================================================================

module wry_keyflt
  import wry_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // The unit reads only its own configuration fields.
    // verilator lint_off UNUSEDSIGNAL
    input  wry_cfg_t      cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          clear_i,
    input  logic          query_valid_i,
    input  wry_flt_hash_t query_i,
    output logic          member_o,
    input  logic          insert_valid_i,
    input  wry_flt_hash_t insert_i,
    input  logic          pf_query_valid_i,
    output logic          pf_query_ready_o,
    input  wry_flt_hash_t pf_query_i,
    output logic          pf_member_valid_o,
    output logic          pf_member_o
);

  `include "wry_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned COUNT_W = $bits(cfg_i.rotate_count);

  typedef logic [FLT_BITS-1:0] flt_word_t;

  function automatic flt_word_t bit_mask(input logic [2:0][FLT_BIT_W-1:0] bitpos);
    bit_mask = '0;
    for (int k = 0; k < 3; k++) begin
      bit_mask[bitpos[k]] = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Bank state
  // ===========================================================================
  logic      [NUM_BANKS-1:0][FLT_WORDS-1:0] word_valid_q;
  logic      [NUM_BANKS-1:0][FLT_WORDS-1:0] word_valid_d;
  logic                                     active_q;
  logic                                     active_d;
  logic      [  COUNT_W-1:0]                count_q;
  logic      [  COUNT_W-1:0]                count_d;

  logic                                     insert_en;
  logic                                     insert_word_valid;
  flt_word_t                                insert_bits;
  logic                                     rotate;

  assign insert_en         = insert_valid_i & ~clear_i;
  assign insert_word_valid = word_valid_q[active_q][insert_i.word];
  assign insert_bits       = bit_mask(insert_i.bitpos);
  assign rotate            = insert_en & ({1'b0, count_q} + 1'b1 >= {1'b0, cfg_i.rotate_count});

  // Insertion, then rotation, then clear. A clear in the cycle of an
  // insertion therefore drops it.
  always_comb begin
    word_valid_d = word_valid_q;
    active_d     = active_q;
    count_d      = count_q;

    if (insert_en) begin
      word_valid_d[active_q][insert_i.word] = 1'b1;
      count_d                               = count_q + 1'b1;
    end

    if (rotate) begin
      word_valid_d[~active_q] = '0;
      active_d                = ~active_q;
      count_d                 = '0;
    end

    if (clear_i) begin
      word_valid_d = '0;
      active_d     = 1'b0;
      count_d      = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= '0;
      active_q     <= 1'b0;
      count_q      <= '0;
    end else begin
      word_valid_q <= word_valid_d;
      active_q     <= active_d;
      count_q      <= count_d;
    end
  end

  // ===========================================================================
  // Read port arbitration
  // ===========================================================================
  logic          pf_read;
  logic          read_en;
  wry_flt_hash_t read_hash;

  assign pf_query_ready_o = ~query_valid_i;
  assign pf_read          = pf_query_valid_i & ~query_valid_i;
  assign read_en          = query_valid_i | pf_read;
  assign read_hash        = query_valid_i ? query_i : pf_query_i;

  // ===========================================================================
  // Filter arrays
  // ===========================================================================
  // An insertion into a word that is not valid writes the whole word, so bits
  // left from before the bank was cleared never reappear.
  logic      [NUM_BANKS-1:0] bank_we;
  logic      [NUM_BANKS-1:0] bank_hit;
  flt_word_t                 write_mask;
  flt_word_t [NUM_BANKS-1:0] ram_rdata;

  assign write_mask = insert_word_valid ? insert_bits : '1;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_we[b]  = insert_en & (active_q == 1'(b));
    assign bank_hit[b] = bank_we[b] & read_en & (insert_i.word == read_hash.word);

    wry_ram_1r1w #(
        .DEPTH(FLT_WORDS),
        .WIDTH(FLT_BITS)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (read_en),
        .raddr_i(read_hash.word),
        .rdata_o(ram_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(insert_i.word),
        .wmask_i(write_mask),
        .wdata_i(insert_bits)
    );
  end

  // ===========================================================================
  // Response stage
  // ===========================================================================
  logic                       resp_valid_q;
  logic                       resp_event_q;
  logic      [FLT_WORD_W-1:0] resp_word_q;
  flt_word_t                  resp_mask_q;
  logic      [ NUM_BANKS-1:0] fwd_hit_q;
  logic                       fwd_full_q;
  flt_word_t                  fwd_bits_q;
  flt_word_t                  fwd_old_q;
  logic                       prev_valid_q;
  logic      [FLT_WORD_W-1:0] prev_word_q;
  flt_word_t [ NUM_BANKS-1:0] prev_data_q;

  // The PC table inserts a line two cycles after its query, so the answer it
  // got one cycle before the insertion holds the word as it stood. That
  // answer stands in for the array when the insertion meets a read of its
  // word and the array returns garbage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_event_q <= 1'b0;
      resp_word_q  <= '0;
      resp_mask_q  <= '0;
      fwd_hit_q    <= '0;
      fwd_full_q   <= 1'b0;
      fwd_bits_q   <= '0;
      fwd_old_q    <= '0;
    end else begin
      resp_valid_q <= read_en;
      resp_event_q <= query_valid_i;
      fwd_hit_q    <= bank_hit;
      if (read_en) begin
        resp_word_q <= read_hash.word;
        resp_mask_q <= bit_mask(read_hash.bitpos);
        fwd_full_q  <= ~insert_word_valid;
        fwd_bits_q  <= insert_bits;
        fwd_old_q   <= prev_data_q[active_q];
      end
    end
  end

  // Word as of the end of the answer cycle: the array word, the insertion of
  // the query cycle when it hit the word, then the insertion, rotation and
  // clear of the answer cycle itself.
  flt_word_t [NUM_BANKS-1:0] resp_data;
  logic      [NUM_BANKS-1:0] bank_member;
  logic                      member;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      flt_word_t base;
      flt_word_t word;
      if (!fwd_hit_q[b]) begin
        base = ram_rdata[b];
      end else if (fwd_full_q) begin
        base = '0;
      end else begin
        base = fwd_old_q;
      end

      word = '0;
      if (word_valid_q[b][resp_word_q]) begin
        word = base | (fwd_hit_q[b] ? fwd_bits_q : '0);
      end
      if (bank_we[b] && (insert_i.word == resp_word_q)) begin
        word = word | insert_bits;
      end

      resp_data[b]   = word_valid_d[b][resp_word_q] ? word : '0;
      bank_member[b] = (resp_data[b] & resp_mask_q) == resp_mask_q;
    end
  end

  assign member = |bank_member;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_word_q  <= '0;
      prev_data_q  <= '0;
    end else begin
      prev_valid_q <= resp_valid_q;
      if (resp_valid_q) begin
        prev_word_q <= resp_word_q;
        prev_data_q <= resp_data;
      end
    end
  end

  assign member_o          = resp_event_q & member;
  assign pf_member_valid_o = resp_valid_q & ~resp_event_q;
  assign pf_member_o       = member;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT_KNOWN(a_query_valid_known, query_valid_i)
  `WRY_ASSERT_KNOWN(a_insert_valid_known, insert_valid_i)
  `WRY_ASSERT_KNOWN(a_member_known, member_o)
  `WRY_ASSERT(a_insert_has_old_word,
              (|bank_hit && insert_word_valid) |-> (prev_valid_q && (prev_word_q == insert_i.word)))
  `WRY_ASSERT(a_pf_answer, (pf_query_valid_i && pf_query_ready_o) |=> pf_member_valid_o)
  `WRY_ASSERT(a_pf_loses, query_valid_i |=> !pf_member_valid_o)

endmodule
