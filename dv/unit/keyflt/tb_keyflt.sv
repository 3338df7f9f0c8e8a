// =============================================================================
// tb_keyflt.sv : key filter testbench against the reference model
// =============================================================================

module tb_keyflt;
  import wry_pkg::*;

  `include "flt_model.svh"

  localparam int unsigned SEED = 11;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned POOL_SIZE = 96;
  localparam int unsigned POOL_WORDS = 12;
  localparam int unsigned TIMEOUT_NS = 2000000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic          clk_i;
  logic          rst_ni;
  wry_cfg_t      cfg;
  logic          clear;
  logic          query_valid;
  wry_flt_hash_t query;
  logic          member;
  logic          insert_valid;
  wry_flt_hash_t insert;
  logic          pf_query_valid;
  logic          pf_query_ready;
  wry_flt_hash_t pf_query;
  logic          pf_member_valid;
  logic          pf_member;

  wry_keyflt u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .clear_i          (clear),
      .query_valid_i    (query_valid),
      .query_i          (query),
      .member_o         (member),
      .insert_valid_i   (insert_valid),
      .insert_i         (insert),
      .pf_query_valid_i (pf_query_valid),
      .pf_query_ready_o (pf_query_ready),
      .pf_query_i       (pf_query),
      .pf_member_valid_o(pf_member_valid),
      .pf_member_o      (pf_member)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    #(TIMEOUT_NS);
    $display("tb_keyflt: time-out");
    $display("0 passed, 1 failed");
    $fatal(1);
  end

  // ===========================================================================
  // Checking state
  // ===========================================================================
  flt_model      model;
  int            errors;
  int            checks;
  logic          ask_ev_valid;
  wry_flt_hash_t ask_ev_hash;
  logic          ask_pf_valid;
  wry_flt_hash_t ask_pf_hash;
  logic          exp_ev_member;
  logic          exp_pf_member;
  logic          prev_read_valid;
  wry_flt_hash_t prev_read_hash;
  logic          prev2_read_valid;
  wry_flt_hash_t prev2_read_hash;
  logic          pf_pending;
  wry_flt_hash_t pf_pending_hash;
  wry_flt_hash_t pool            [POOL_SIZE];
  int            ev_members;
  int            pf_accepted;
  int            collisions;
  int            merged_hits;
  int            rotations;

  function automatic wry_flt_hash_t random_hash();
    wry_flt_hash_t h;
    h = wry_flt_hash_t'({$urandom(), $urandom()});
    return h;
  endfunction

  function automatic wry_flt_hash_t pick_hash();
    if ($urandom_range(99) < 70) return pool[$urandom_range(POOL_SIZE-1)];
    return random_hash();
  endfunction

  function automatic wry_flt_hash_t make_hash(int word, int b0, int b1, int b2);
    wry_flt_hash_t h;
    h.word      = FLT_WORD_W'(word);
    h.bitpos[0] = FLT_BIT_W'(b0);
    h.bitpos[1] = FLT_BIT_W'(b1);
    h.bitpos[2] = FLT_BIT_W'(b2);
    return h;
  endfunction

  // One clock cycle: drive this cycle's inputs, advance the model by this
  // cycle's insertion or clear, then check the answer to the previous
  // cycle's read, which reflects both.
  task automatic step(input logic qv, input wry_flt_hash_t qh, input logic iv,
                      input wry_flt_hash_t ih, input logic clr, input logic pf_new,
                      input wry_flt_hash_t pf_h);
    logic          pf_fire;
    logic          read_valid;
    wry_flt_hash_t read_hash;

    @(negedge clk_i);
    if (pf_new && !pf_pending) begin
      pf_pending      = 1'b1;
      pf_pending_hash = pf_h;
    end

    query_valid    = qv;
    query          = qh;
    insert_valid   = iv;
    insert         = ih;
    clear          = clr;
    pf_query_valid = pf_pending;
    pf_query       = pf_pending_hash;
    #1;

    checks++;
    if (pf_query_ready !== !qv) begin
      errors++;
      $display("%0t: pf ready %b with event query %b", $time, pf_query_ready, qv);
    end
    pf_fire    = pf_pending && !qv;
    read_valid = qv || pf_fire;
    read_hash  = qv ? qh : pf_pending_hash;
    if (iv && read_valid && ih.word == read_hash.word) collisions++;

    // Model update of this cycle
    if (clr) begin
      model.clear();
    end else if (iv) begin
      int active_before;
      active_before = model.active;
      model.insert(ih);
      if (model.active != active_before) rotations++;
    end

    // Answer to the previous cycle's read
    exp_ev_member = ask_ev_valid ? model.query(ask_ev_hash) : 1'b0;
    exp_pf_member = ask_pf_valid ? model.query(ask_pf_hash) : 1'b0;
    if (ask_ev_valid) begin
      checks++;
      if (member !== exp_ev_member) begin
        errors++;
        $display("%0t: member %b, expected %b", $time, member, exp_ev_member);
      end
      if (exp_ev_member) ev_members++;
    end
    checks++;
    if (pf_member_valid !== ask_pf_valid || (ask_pf_valid && pf_member !== exp_pf_member)) begin
      errors++;
      $display("%0t: pf member valid %b value %b, expected %b %b", $time, pf_member_valid,
               pf_member, ask_pf_valid, exp_pf_member);
    end

    ask_ev_valid = qv;
    ask_ev_hash  = qh;
    ask_pf_valid = pf_fire;
    ask_pf_hash  = pf_pending_hash;
    if (pf_fire) begin
      pf_accepted++;
      pf_pending = 1'b0;
    end
    prev2_read_valid = prev_read_valid;
    prev2_read_hash  = prev_read_hash;
    prev_read_valid  = read_valid;
    prev_read_hash   = read_hash;
  endtask

  // Cycles with an insertion held back by a read of its word
  always @(posedge clk_i) begin
    if (rst_ni && (u_dut.held_q[0].valid || u_dut.held_q[1].valid)) merged_hits++;
  end

  task automatic idle();
    step(1'b0, '0, 1'b0, '0, 1'b0, 1'b0, '0);
  endtask

  task automatic flush_checks();
    idle();
    idle();
  endtask

  // Query one hash in an idle cycle and compare the answer with a stated
  // expectation as well as with the model
  task automatic expect_member(input wry_flt_hash_t h, input logic expected, input string what);
    step(1'b1, h, 1'b0, '0, 1'b0, 1'b0, '0);
    idle();
    checks++;
    if (exp_ev_member !== expected) begin
      errors++;
      $display("%0t: %s: model says %b, expected %b", $time, what, exp_ev_member, expected);
    end
  endtask

  task automatic reset_dut(input int unsigned rotate_count);
    rst_ni           = 1'b0;
    query_valid      = 1'b0;
    insert_valid     = 1'b0;
    clear            = 1'b0;
    pf_query_valid   = 1'b0;
    query            = '0;
    insert           = '0;
    pf_query         = '0;
    cfg              = '0;
    cfg.rotate_count = 16'(rotate_count);
    ask_ev_valid     = 1'b0;
    ask_pf_valid     = 1'b0;
    prev_read_valid  = 1'b0;
    prev2_read_valid = 1'b0;
    pf_pending       = 1'b0;
    model            = new(rotate_count);
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  // Random traffic. An insertion is the hash read two cycles earlier, any
  // hash of the small word pool, or the word this cycle's read touches.
  task automatic run_random(input int unsigned cycles, input int unsigned rotate_count);
    reset_dut(rotate_count);
    for (int unsigned c = 0; c < cycles; c++) begin
      logic          qv;
      logic          iv;
      logic          clr;
      logic          pf_new;
      wry_flt_hash_t qh;
      wry_flt_hash_t ih;
      wry_flt_hash_t pf_h;
      wry_flt_hash_t read_hash;
      logic          read_valid;

      qv         = $urandom_range(99) < 60;
      qh         = pick_hash();
      pf_new     = $urandom_range(99) < 40;
      pf_h       = pick_hash();
      clr        = $urandom_range(4999) == 0;

      read_valid = qv || pf_pending || (pf_new && !pf_pending);
      read_hash  = qv ? qh : (pf_pending ? pf_pending_hash : pf_h);

      iv         = 1'b0;
      ih         = '0;
      if (prev2_read_valid && $urandom_range(99) < 45) begin
        iv = 1'b1;
        ih = prev2_read_hash;
      end else if ($urandom_range(99) < 30) begin
        iv = 1'b1;
        ih = pick_hash();
        if (read_valid && $urandom_range(2) == 0) ih.word = read_hash.word;
      end
      step(qv, qh, iv, ih, clr, pf_new, pf_h);
    end
    flush_checks();
  endtask

  // A word filled in bank 0 before the bank was cleared by rotation must not
  // revive its old bits when a new insertion makes it valid again.
  task automatic run_stale_word();
    wry_flt_hash_t old_a;
    wry_flt_hash_t old_b;
    wry_flt_hash_t fresh;
    wry_flt_hash_t fresh2;

    reset_dut(4);
    old_a  = make_hash(77, 1, 2, 3);
    old_b  = make_hash(77, 10, 11, 12);
    fresh  = make_hash(77, 40, 41, 42);
    fresh2 = make_hash(77, 50, 51, 52);

    // Bank 0: two insertions into word 77, two elsewhere, then rotation
    step(1'b0, '0, 1'b1, old_a, 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, old_b, 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(5, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(6, 1, 2, 3), 1'b0, 1'b0, '0);
    expect_member(old_a, 1'b1, "old line after first rotation");

    // Bank 1 takes four more, clearing bank 0 and making it active
    for (int i = 0; i < 4; i++) begin
      step(1'b0, '0, 1'b1, make_hash(100 + i, 7, 8, 9), 1'b0, 1'b0, '0);
    end
    expect_member(old_a, 1'b0, "old line after second rotation");

    // A new line in the same word, inserted two cycles after its query as a
    // key would be, while the old line is read
    step(1'b1, fresh, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, old_b, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, old_a, 1'b1, fresh, 1'b0, 1'b0, '0);
    idle();
    expect_member(old_a, 1'b0, "old line after new insertion");
    expect_member(old_b, 1'b0, "second old line after new insertion");
    expect_member(fresh, 1'b1, "new line");

    // A second insertion into the now valid word merges with the first
    step(1'b1, fresh2, 1'b0, '0, 1'b0, 1'b0, '0);
    idle();
    step(1'b0, '0, 1'b1, fresh2, 1'b0, 1'b0, '0);
    expect_member(fresh, 1'b1, "first new line after merge");
    expect_member(fresh2, 1'b1, "second new line after merge");
    expect_member(old_b, 1'b0, "old line after merge");
    flush_checks();
  endtask

  // A key that is its own successor: its insertion meets a query of the same
  // word in the same cycle, and answers the query of the cycle before.
  task automatic run_own_successor();
    wry_flt_hash_t key;
    wry_flt_hash_t other;

    reset_dut(1000);
    key   = make_hash(300, 4, 5, 6);
    other = make_hash(300, 20, 21, 22);

    // Into an invalid word
    step(1'b1, key, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, key, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, key, 1'b1, key, 1'b0, 1'b0, '0);
    checks++;
    if (exp_ev_member !== 1'b1) errors++;
    step(1'b1, key, 1'b0, '0, 1'b0, 1'b0, '0);
    checks++;
    if (exp_ev_member !== 1'b1) errors++;

    // Into a valid word, so the masked write meets the read
    step(1'b1, other, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, key, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, other, 1'b1, other, 1'b0, 1'b0, '0);
    step(1'b1, key, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, other, 1'b0, '0, 1'b0, 1'b0, '0);
    flush_checks();
    expect_member(key, 1'b1, "first key kept");
    expect_member(other, 1'b1, "second key");

    // Back to back on every cycle, each inserting the hash of two cycles ago
    for (int i = 0; i < 10; i++) begin
      wry_flt_hash_t h;
      h = make_hash(301, i, i + 8, i + 16);
      step(1'b1, h, i >= 2, make_hash(301, i - 2, i + 6, i + 14), 1'b0, 1'b0, '0);
    end
    flush_checks();
  endtask

  // Insertions that meet reads of their word for many cycles in a row are
  // held and merged, and every answer in between includes them.
  task automatic run_held();
    wry_flt_hash_t base;
    wry_flt_hash_t probe;

    reset_dut(1000);
    base  = make_hash(400, 1, 2, 3);
    probe = make_hash(400, 30, 31, 32);
    step(1'b0, '0, 1'b1, base, 1'b0, 1'b0, '0);
    idle();
    for (int i = 0; i < 12; i++) begin
      step(1'b1, probe, i < 6, make_hash(400, 10 + i, 20 + i, 40 + i), 1'b0, 1'b0, '0);
    end
    step(1'b1, probe, 1'b1, probe, 1'b0, 1'b0, '0);
    step(1'b1, probe, 1'b0, '0, 1'b0, 1'b0, '0);
    checks++;
    if (exp_ev_member !== 1'b1) errors++;
    flush_checks();
    expect_member(base, 1'b1, "first line after held insertions");
    expect_member(make_hash(400, 15, 25, 45), 1'b1, "last held line");
    expect_member(make_hash(400, 16, 26, 46), 1'b0, "line never inserted");

    // A held insertion into a word that was not valid hides the bits left
    // in the array from before the bank was cleared
    reset_dut(2);
    step(1'b0, '0, 1'b1, make_hash(401, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(402, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(403, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(404, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b1, make_hash(401, 1, 2, 3), 1'b1, make_hash(401, 7, 8, 9), 1'b0, 1'b0, '0);
    step(1'b1, make_hash(401, 1, 2, 3), 1'b0, '0, 1'b0, 1'b0, '0);
    checks++;
    if (exp_ev_member !== 1'b0) errors++;
    flush_checks();
    expect_member(make_hash(401, 1, 2, 3), 1'b0, "old bits under a held whole-word write");
    expect_member(make_hash(401, 7, 8, 9), 1'b1, "held whole-word write");
    flush_checks();
  endtask

  // Clear drops an insertion of the same cycle and answers the queries of
  // that cycle and the one before from the cleared filter.
  task automatic run_clear();
    wry_flt_hash_t a;
    wry_flt_hash_t b;

    reset_dut(3);
    a = make_hash(9, 1, 2, 3);
    b = make_hash(10, 1, 2, 3);
    step(1'b0, '0, 1'b1, a, 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(11, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(12, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(13, 1, 2, 3), 1'b0, 1'b0, '0);
    expect_member(a, 1'b1, "line in the inactive bank");
    step(1'b1, a, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, a, 1'b1, b, 1'b1, 1'b0, '0);
    checks++;
    if (exp_ev_member !== 1'b0) errors++;
    idle();
    checks++;
    if (exp_ev_member !== 1'b0) errors++;
    expect_member(a, 1'b0, "line after clear");
    expect_member(b, 1'b0, "line inserted with clear");

    // Count restarts at zero in bank 0
    step(1'b0, '0, 1'b1, a, 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, b, 1'b0, 1'b0, '0);
    expect_member(a, 1'b1, "line after clear and insertion");
    expect_member(b, 1'b1, "second line after clear and insertion");
    flush_checks();
  endtask

  // A clear between two accesses of the PC table: the insertion of the first
  // access, still held behind reads of its word, is lost, and the count
  // restarts so that rotation comes after exactly ROTATE new insertions.
  task automatic run_clear_held();
    wry_flt_hash_t x;
    wry_flt_hash_t y;

    reset_dut(3);
    x = make_hash(30, 4, 5, 6);
    y = make_hash(30, 7, 8, 9);
    step(1'b0, '0, 1'b1, make_hash(31, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(32, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b1, y, 1'b1, x, 1'b0, 1'b0, '0);
    step(1'b1, y, 1'b0, '0, 1'b1, 1'b0, '0);
    checks++;
    if (exp_ev_member !== 1'b0) errors++;
    idle();
    checks++;
    if (exp_ev_member !== 1'b0) errors++;
    expect_member(x, 1'b0, "held insertion before the clear");
    expect_member(make_hash(31, 1, 2, 3), 1'b0, "insertion before the clear");

    // Three insertions fill bank 0 and rotate, and three more clear it
    step(1'b0, '0, 1'b1, make_hash(40, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(41, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(42, 1, 2, 3), 1'b0, 1'b0, '0);
    expect_member(make_hash(40, 1, 2, 3), 1'b1, "first line after the clear, bank 0");
    step(1'b0, '0, 1'b1, make_hash(43, 1, 2, 3), 1'b0, 1'b0, '0);
    step(1'b0, '0, 1'b1, make_hash(44, 1, 2, 3), 1'b0, 1'b0, '0);
    expect_member(make_hash(40, 1, 2, 3), 1'b1, "first line after the clear, before rotation");
    step(1'b0, '0, 1'b1, make_hash(45, 1, 2, 3), 1'b0, 1'b0, '0);
    expect_member(make_hash(40, 1, 2, 3), 1'b0, "first line after the clear, after rotation");
    expect_member(make_hash(43, 1, 2, 3), 1'b1, "line of bank 1");
    flush_checks();
  endtask

  // Filter lookups of the issue queue wait while event queries use the port
  task automatic run_pf_priority();
    wry_flt_hash_t a;
    wry_flt_hash_t b;
    int            accepted_start;

    reset_dut(1000);
    a = make_hash(20, 1, 2, 3);
    b = make_hash(21, 4, 5, 6);
    step(1'b0, '0, 1'b1, a, 1'b0, 1'b0, '0);
    accepted_start = pf_accepted;
    step(1'b1, b, 1'b0, '0, 1'b0, 1'b1, a);
    step(1'b1, b, 1'b0, '0, 1'b0, 1'b0, '0);
    step(1'b1, a, 1'b0, '0, 1'b0, 1'b0, '0);
    checks++;
    if (pf_accepted != accepted_start || !pf_pending) errors++;
    step(1'b0, '0, 1'b0, '0, 1'b0, 1'b0, '0);
    checks++;
    if (pf_accepted != accepted_start + 1) errors++;
    idle();
    checks++;
    if (exp_pf_member !== 1'b1) errors++;
    step(1'b0, '0, 1'b0, '0, 1'b0, 1'b1, b);
    idle();
    checks++;
    if (exp_pf_member !== 1'b0) errors++;
    flush_checks();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int passed;
    int failed;
    int errors_start;

    void'($urandom(SEED));
    for (int i = 0; i < POOL_SIZE; i++) begin
      pool[i]      = random_hash();
      pool[i].word = FLT_WORD_W'(($urandom_range(POOL_WORDS - 1) * 37) % FLT_WORDS);
    end
    errors       = 0;
    checks       = 0;
    ev_members   = 0;
    pf_accepted  = 0;
    collisions   = 0;
    merged_hits  = 0;
    rotations    = 0;
    passed       = 0;
    failed       = 0;

    errors_start = errors;
    run_random(RANDOM_CYCLES, 37);
    run_random(RANDOM_CYCLES / 4, 1);
    run_random(RANDOM_CYCLES / 4, 400);
    if (errors == errors_start && ev_members > 1000 && collisions > 500 && merged_hits > 100 &&
        rotations > 100) begin
      passed++;
    end else begin
      failed++;
      $display("random: %0d errors, %0d members, %0d collisions, %0d held, %0d rotations",
               errors - errors_start, ev_members, collisions, merged_hits, rotations);
    end

    errors_start = errors;
    run_stale_word();
    if (errors == errors_start) passed++;
    else begin
      failed++;
      $display("stale word: %0d errors", errors - errors_start);
    end

    errors_start = errors;
    run_own_successor();
    if (errors == errors_start) passed++;
    else begin
      failed++;
      $display("own successor: %0d errors", errors - errors_start);
    end

    errors_start = errors;
    run_held();
    if (errors == errors_start) passed++;
    else begin
      failed++;
      $display("held insertions: %0d errors", errors - errors_start);
    end

    errors_start = errors;
    run_clear();
    if (errors == errors_start) passed++;
    else begin
      failed++;
      $display("clear: %0d errors", errors - errors_start);
    end

    errors_start = errors;
    run_clear_held();
    if (errors == errors_start) passed++;
    else begin
      failed++;
      $display("clear with a held insertion: %0d errors", errors - errors_start);
    end

    errors_start = errors;
    run_pf_priority();
    if (errors == errors_start) passed++;
    else begin
      failed++;
      $display("pf priority: %0d errors", errors - errors_start);
    end

    $display("tb_keyflt: %0d checks, %0d event members, %0d pf lookups, %0d collisions", checks,
             ev_members, pf_accepted, collisions);
    $display("tb_keyflt: %0d cycles with a held insertion, %0d rotations", merged_hits, rotations);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
