// =============================================================================
// tb_rank.sv : wry_rank testbench against a plain sorting model
// =============================================================================

module tb_rank;
  import wry_pkg::*;

  localparam int unsigned NUM_CANDS = MERGE_CANDS;
  localparam int unsigned LATENCY = 3;
  localparam int unsigned NUM_POOLS = 6000;
  localparam int unsigned SUMCONF_MAX = (1 << SUMCONF_W) - 1;
  localparam int unsigned CTX_MAX = (1 << CTX_W) - 1;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  wry_cfg_t           cfg;
  logic         [2:0] degree;
  logic         [2:0] xdegree;
  logic               sampled;
  logic               pool_valid;
  wry_pool_in_t       pool;
  logic               batch_valid;
  wry_batch_t         batch;
  logic               idle;

  always #5 clk = ~clk;

  wry_rank u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .degree_i     (degree),
      .xdegree_i    (xdegree),
      .sampled_i    (sampled),
      .pool_valid_i (pool_valid),
      .pool_i       (pool),
      .batch_valid_o(batch_valid),
      .batch_o      (batch),
      .idle_o       (idle)
  );

  // ===========================================================================
  // Random numbers, fixed seed
  // ===========================================================================
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state[47:16] % 64'(range));
  endfunction

  // ===========================================================================
  // Reference model: pool, combine, order, keep k x l
  // ===========================================================================
  typedef struct {
    logic [LINE_W-1:0] line;
    int unsigned       conf;
    int unsigned       ctx;
    int unsigned       pos;
    int unsigned       slot;
  } entry_t;

  function automatic bit goes_first(input entry_t a, input entry_t b, input bit order_ctx);
    int unsigned a_major = order_ctx ? a.ctx : a.conf;
    int unsigned b_major = order_ctx ? b.ctx : b.conf;
    int unsigned a_minor = order_ctx ? a.conf : a.ctx;
    int unsigned b_minor = order_ctx ? b.conf : b.ctx;
    if (a_major != b_major) return a_major > b_major;
    if (a_minor != b_minor) return a_minor > b_minor;
    if (a.pos != b.pos) return a.pos < b.pos;
    return a.slot < b.slot;
  endfunction

  // Statistics of the pools the model has seen
  int unsigned stat_slot_ties = 0;
  int unsigned stat_three_copies = 0;
  int unsigned stat_far_slot_first = 0;

  function automatic wry_batch_t model(input wry_pool_in_t in, input int unsigned k,
                                       input int unsigned l, input bit order_ctx);
    entry_t      list      [$];
    int unsigned copies    [$];
    int unsigned first_slot[$];
    entry_t      held;
    int unsigned take;
    bit          found;
    wry_batch_t  out;

    // Slot order, copies of a line folded into the first one found
    for (int i = 0; i < NUM_CANDS; i++) begin
      wry_cand_t c = in.cand[i];
      if (!c.valid || c.pos < 1 || c.pos > k) continue;
      found = 0;
      foreach (list[n]) begin
        if (list[n].line == c.line) begin
          list[n].conf = list[n].conf + c.conf;
          if (list[n].conf > SUMCONF_MAX) list[n].conf = SUMCONF_MAX;
          if (c.ctx > list[n].ctx) list[n].ctx = c.ctx;
          if (c.pos < list[n].pos) begin
            list[n].pos  = c.pos;
            list[n].slot = i;
          end
          copies[n]++;
          found = 1;
        end
      end
      if (!found) begin
        list.push_back('{line: c.line, conf: c.conf, ctx: c.ctx, pos: c.pos, slot: i});
        copies.push_back(1);
        first_slot.push_back(i);
      end
    end

    foreach (list[n]) begin
      if (copies[n] >= 3) stat_three_copies++;
      if (list[n].slot != first_slot[n]) stat_far_slot_first++;
      for (int m = n + 1; m < list.size(); m++) begin
        if (list[n].conf == list[m].conf && list[n].ctx == list[m].ctx &&
            list[n].pos == list[m].pos)
          stat_slot_ties++;
      end
    end

    // Selection sort on a strict order, so the result does not depend on it
    for (int a = 0; a < list.size(); a++) begin
      int best = a;
      for (int b = a + 1; b < list.size(); b++) begin
        if (goes_first(list[b], list[best], order_ctx)) best = b;
      end
      held       = list[a];
      list[a]    = list[best];
      list[best] = held;
    end

    take      = (k * l < list.size()) ? k * l : list.size();
    out       = '0;
    out.hdr   = in.hdr;
    out.count = PICK_CNT_W'(take);
    for (int s = 0; s < take; s++) out.line[s] = list[s].line;
    return out;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  logic [LINE_W-1:0] line_set[16];

  // One random id per line, distinct between lines, random on invalid slots
  function automatic void assign_ids(ref wry_pool_in_t p);
    logic [LINE_ID_W-1:0] id_of[logic          [LINE_W-1:0]];
    bit                   used [int unsigned];
    for (int i = 0; i < NUM_CANDS; i++) begin
      if (!p.cand[i].valid) begin
        p.cand[i].line_id = LINE_ID_W'(rnd(1 << LINE_ID_W));
      end else begin
        if (!id_of.exists(p.cand[i].line)) begin
          int unsigned id;
          do id = rnd(1 << LINE_ID_W); while (used.exists(id));
          used[id] = 1;
          id_of[p.cand[i].line] = LINE_ID_W'(id);
        end
        p.cand[i].line_id = id_of[p.cand[i].line];
      end
    end
  endfunction

  function automatic wry_pool_in_t make_pool(input int unsigned style);
    wry_pool_in_t p;
    int unsigned  fill;
    p                 = '0;
    p.hdr.idx         = PC_IDX_W'(rnd(PC_ENTRIES));
    p.hdr.acc         = ACC_W'(rnd(256));
    p.hdr.seq         = SEQ_W'(rnd(65536));
    p.hdr.part        = PART_W'(rnd(4));
    p.hdr.ns          = rnd(2) == 1;
    p.hdr.after_merge = rnd(2) == 1;
    p.hdr.xlat        = rnd(2) == 1;
    p.hdr.ctx         = PC_HASH_W'(rnd(1 << PC_HASH_W));
    case (style)
      0:       fill = 0;
      1:       fill = NUM_CANDS;
      default: fill = rnd(NUM_CANDS + 1);
    endcase
    for (int i = 0; i < NUM_CANDS; i++) begin
      wry_cand_t c;
      bit        clash;
      int        tries = 0;
      c.line  = rnd(3) == 0 ? {rnd(64) [5:0], 32'(rnd(32'hffff_ffff))} : line_set[rnd(16)];
      c.pos   = CPOS_W'(rnd(10));
      c.conf  = rnd(4) == 0 ? SUMCONF_W'(rnd(64)) : SUMCONF_W'(rnd(4));
      c.ctx   = rnd(4) == 0 ? CTX_W'(rnd(16)) : CTX_W'(rnd(3));
      c.valid = (i < fill) || rnd(8) == 0;
      // A reduced pool fills a batch only when nearly every candidate is
      // pooled with a line of its own, so its full pools are drawn that way.
      if (style == 1 && NUM_CANDS < 2 * MAX_PICK) begin
        c.line = {rnd(64) [5:0], 32'(rnd(32'hffff_ffff))};
        c.pos  = CPOS_W'(1 + rnd(MAX_BATCH));
      end
      // Keep valid candidates unique per line and position
      do begin
        clash = 0;
        for (int j = 0; j < i; j++) begin
          if (c.valid && p.cand[j].valid && p.cand[j].line == c.line && p.cand[j].pos == c.pos)
            clash = 1;
        end
        if (clash) begin
          c.pos = CPOS_W'(rnd(10));
          tries++;
          if (tries > 8) c.line = {6'd63, 32'(rnd(32'hffff_ffff))};
        end
      end while (clash);
      p.cand[i] = c;
    end
    // Shuffle so that duplicates are spread over the slots
    for (int i = NUM_CANDS - 1; i > 0; i--) begin
      int        j = int'(rnd(i + 1));
      wry_cand_t t = p.cand[i];
      p.cand[i] = p.cand[j];
      p.cand[j] = t;
    end
    assign_ids(p);
    return p;
  endfunction

  // ===========================================================================
  // Checking
  // ===========================================================================
  typedef struct {
    wry_batch_t  batch;
    int unsigned sent;
    bit          killed;
  } expect_t;

  expect_t     expected          [$];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned cycle = 0;
  int unsigned sent_pools = 0;
  int unsigned empty_batches = 0;
  int unsigned full_batches = 0;

  // Batches whose size tells the two degrees apart, by class
  int unsigned decisive[2] = '{0, 0};
  bit          sampled_hist      [4];

  task automatic check_cycle();
    bit in_flight = 0;

    // Sampled mode kills what is in flight
    if (sampled) begin
      foreach (expected[n]) if (expected[n].sent + LATENCY >= cycle) expected[n].killed = 1;
    end

    while (expected.size() > 0 && expected[0].killed && expected[0].sent + LATENCY <= cycle) begin
      void'(expected.pop_front());
    end

    foreach (expected[n]) if (!expected[n].killed && expected[n].sent < cycle) in_flight = 1;
    if (idle == in_flight) begin
      failed++;
      $display("FAIL cycle %0d: idle_o %0b with batches in flight %0b", cycle, idle, in_flight);
    end

    if (batch_valid) begin
      if (sampled) begin
        failed++;
        $display("FAIL cycle %0d: batch in sampled mode", cycle);
      end
      if (expected.size() == 0) begin
        failed++;
        $display("FAIL cycle %0d: unexpected batch", cycle);
      end else begin
        expect_t e = expected.pop_front();
        if (e.sent + LATENCY != cycle) begin
          failed++;
          $display("FAIL cycle %0d: batch of cycle %0d has latency %0d", cycle, e.sent,
                   cycle - e.sent);
        end else if (batch !== e.batch) begin
          failed++;
          $display("FAIL cycle %0d: batch mismatch, count %0d expected %0d", cycle, batch.count,
                   e.batch.count);
          for (int s = 0; s < MAX_PICK; s++) begin
            $display("  slot %0d: got %h expected %h", s, batch.line[s], e.batch.line[s]);
          end
        end else begin
          passed++;
          if (e.batch.count == 0) empty_batches++;
          if (e.batch.count == MAX_PICK) full_batches++;
        end
      end
    end else if (expected.size() > 0 && expected[0].sent + LATENCY == cycle) begin
      failed++;
      $display("FAIL cycle %0d: batch of cycle %0d missing", cycle, expected[0].sent);
      void'(expected.pop_front());
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    for (int i = 0; i < 16; i++) line_set[i] = LINE_W'(i * 3 + 1);
    line_set[15] = '1;
    cfg          = '0;
    degree       = 3'd1;
    xdegree      = 3'd1;
    sampled      = 1'b0;
    pool_valid   = 1'b0;
    pool         = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Phases: back to back, random gaps, sampled-mode bursts
    for (int phase = 0; phase < 3; phase++) begin
      automatic int unsigned budget = NUM_POOLS / 3;
      while (budget > 0) begin
        @(negedge clk);
        cycle++;
        check_cycle();

        sampled = (phase == 2) && rnd(10) == 0;
        if (!sampled && (phase == 0 || rnd(3) != 0)) begin
          automatic int unsigned style = rnd(10);
          automatic int unsigned l;
          automatic wry_batch_t  other;
          cfg.batch     = 3'(1 + rnd(4));
          cfg.order_ctx = rnd(2) == 1;
          degree        = 3'(1 + rnd(4));
          xdegree       = 3'(1 + rnd(4));
          pool          = make_pool(style < 1 ? 0 : style < 3 ? 1 : 2);
          if (style == 1) begin
            cfg.batch = 3'(MAX_BATCH);
            if (pool.hdr.xlat) xdegree = 3'(MAX_DEGREE);
            else degree = 3'(MAX_DEGREE);
          end
          pool_valid = 1'b1;

          // A batch takes the degree of its class in force in its pool cycle
          l = pool.hdr.xlat ? xdegree : degree;
          expected.push_back('{batch: model(pool, cfg.batch, l, cfg.order_ctx), sent: cycle,
                             killed: 0});
          other = model(pool, cfg.batch, pool.hdr.xlat ? degree : xdegree, cfg.order_ctx);
          if (other.count != expected[$].batch.count) decisive[pool.hdr.xlat]++;
          sent_pools++;
          budget--;
        end else begin
          pool_valid = 1'b0;
          pool       = make_pool(2);
          degree     = 3'(1 + rnd(4));
          xdegree    = 3'(1 + rnd(4));
        end
      end
    end

    @(negedge clk);
    cycle++;
    check_cycle();
    pool_valid = 1'b0;
    sampled    = 1'b0;
    repeat (LATENCY + 2) begin
      @(negedge clk);
      cycle++;
      check_cycle();
    end

    foreach (expected[n]) begin
      if (!expected[n].killed) begin
        failed++;
        $display("FAIL: batch of cycle %0d never emitted", expected[n].sent);
      end
    end
    if (empty_batches == 0 || full_batches == 0) begin
      failed++;
      $display("FAIL: stimulus missed empty (%0d) or full (%0d) batches", empty_batches,
               full_batches);
    end
    if (stat_slot_ties == 0 || stat_three_copies == 0 || stat_far_slot_first == 0) begin
      failed++;
      $display("FAIL: stimulus missed slot ties (%0d), lines with three copies (%0d) or a nearest",
               stat_slot_ties, stat_three_copies);
      $display("  copy in a later slot (%0d)", stat_far_slot_first);
    end
    if (decisive[0] < 100 || decisive[1] < 100) begin
      failed++;
      $display("FAIL: too few batches whose degree decides their size (data %0d, translation %0d)",
               decisive[0], decisive[1]);
    end
    $display("tb_rank: %0d pools sent, %0d empty and %0d full batches", sent_pools, empty_batches,
             full_batches);
    $display("  sized by the degree of their class: data %0d, translation %0d", decisive[0],
             decisive[1]);
    $display("  pairs tied up to the slot %0d, lines with three or more copies %0d,",
             stat_slot_ties, stat_three_copies);
    $display("  lines whose nearest copy follows a farther one %0d", stat_far_slot_first);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_rank failed");
    $finish;
  end

endmodule
