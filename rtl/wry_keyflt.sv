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
  // Held insertions
  // ===========================================================================
  // The arrays return garbage when a read meets a write of the same word, so
  // such a write is held for a later cycle instead. Each bank holds at most
  // one, because two held insertions of one bank always share the read word
  // and are merged.
  typedef struct packed {
    logic                  valid;
    logic [FLT_WORD_W-1:0] word;
    flt_word_t             bits;
    logic                  full;
  } held_t;

  held_t     [NUM_BANKS-1:0] held_q;
  held_t     [NUM_BANKS-1:0] held_d;
  held_t                     incoming;
  logic      [NUM_BANKS-1:0] bank_we;
  held_t     [NUM_BANKS-1:0] bank_write;
  flt_word_t [NUM_BANKS-1:0] ram_rdata;

  // A word that is not valid is written whole, so bits left from before the
  // bank was cleared never reappear.
  assign incoming.valid = insert_en;
  assign incoming.word  = insert_i.word;
  assign incoming.bits  = insert_bits;
  assign incoming.full  = ~insert_word_valid;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      held_t arriving;
      held_t merged;
      logic  held_blocked;
      logic  arriving_blocked;

      arriving         = incoming;
      arriving.valid   = insert_en & (active_q == 1'(b));
      merged           = held_q[b];
      merged.bits      = held_q[b].bits | arriving.bits;
      merged.full      = held_q[b].full | arriving.full;

      held_blocked     = read_en & (held_q[b].word == read_hash.word);
      arriving_blocked = read_en & (arriving.word == read_hash.word);

      bank_write[b]    = '0;
      held_d[b]        = held_q[b];

      if (held_q[b].valid && arriving.valid && (held_q[b].word == arriving.word)) begin
        if (held_blocked) begin
          held_d[b] = merged;
        end else begin
          bank_write[b] = merged;
          held_d[b]     = '0;
        end
      end else if (held_q[b].valid && !held_blocked) begin
        bank_write[b] = held_q[b];
        held_d[b]     = arriving;
      end else if (held_q[b].valid) begin
        if (arriving.valid) begin
          bank_write[b] = arriving;
        end
      end else if (arriving.valid && arriving_blocked) begin
        held_d[b] = arriving;
      end else begin
        bank_write[b] = arriving;
      end

      if (clear_i || (rotate && (active_q != 1'(b)))) begin
        held_d[b] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  // ===========================================================================
  // Filter arrays
  // ===========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_we[b] = bank_write[b].valid;

    wry_ram_1r1w #(
        .DEPTH(FLT_WORDS),
        .WIDTH(FLT_BITS)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (read_en),
        .raddr_i(read_hash.word),
        .rdata_o(ram_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(bank_write[b].word),
        .wmask_i(bank_write[b].full ? '1 : bank_write[b].bits),
        .wdata_i(bank_write[b].bits)
    );
  end

  // ===========================================================================
  // Response stage
  // ===========================================================================
  logic                       resp_valid_q;
  logic                       resp_event_q;
  logic      [FLT_WORD_W-1:0] resp_word_q;
  flt_word_t                  resp_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
      resp_event_q <= 1'b0;
      resp_word_q  <= '0;
      resp_mask_q  <= '0;
    end else begin
      resp_valid_q <= read_en;
      resp_event_q <= query_valid_i;
      if (read_en) begin
        resp_word_q <= read_hash.word;
        resp_mask_q <= bit_mask(read_hash.bitpos);
      end
    end
  end

  // Word as of the end of the answer cycle: the array word and the held
  // insertion of its word, then the insertion, rotation and clear of the
  // answer cycle itself.
  flt_word_t [NUM_BANKS-1:0] resp_data;
  logic      [NUM_BANKS-1:0] bank_member;
  logic                      member;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic      held_hit;
      flt_word_t base;
      flt_word_t word;

      held_hit = held_q[b].valid & (held_q[b].word == resp_word_q);
      base     = (held_hit && held_q[b].full) ? '0 : ram_rdata[b];
      if (held_hit) begin
        base = base | held_q[b].bits;
      end

      word = word_valid_q[b][resp_word_q] ? base : '0;
      if (insert_en && (active_q == 1'(b)) && (insert_i.word == resp_word_q)) begin
        word = word | insert_bits;
      end

      resp_data[b]   = word_valid_d[b][resp_word_q] ? word : '0;
      bank_member[b] = (resp_data[b] & resp_mask_q) == resp_mask_q;
    end
  end

  assign member            = |bank_member;
  assign member_o          = resp_event_q & member;
  assign pf_member_valid_o = resp_valid_q & ~resp_event_q;
  assign pf_member_o       = member;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT_KNOWN(a_query_valid_known, query_valid_i)
  `WRY_ASSERT_KNOWN(a_insert_valid_known, insert_valid_i)
  `WRY_ASSERT_KNOWN(a_member_known, member_o)
  `WRY_ASSERT(a_write_clear_of_read_bank0,
              (bank_we[0] && read_en) |-> (bank_write[0].word != read_hash.word))
  `WRY_ASSERT(a_write_clear_of_read_bank1,
              (bank_we[1] && read_en) |-> (bank_write[1].word != read_hash.word))
  `WRY_ASSERT(a_held_word_valid_bank0, held_q[0].valid |-> word_valid_q[0][held_q[0].word])
  `WRY_ASSERT(a_held_word_valid_bank1, held_q[1].valid |-> word_valid_q[1][held_q[1].word])
  `WRY_ASSERT(a_pf_answer, (pf_query_valid_i && pf_query_ready_o) |=> pf_member_valid_o)
  `WRY_ASSERT(a_pf_loses, query_valid_i |=> !pf_member_valid_o)

endmodule
