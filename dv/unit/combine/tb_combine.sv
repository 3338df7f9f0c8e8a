// =============================================================================
// tb_combine.sv : wry_combine testbench against a stream model
// =============================================================================

module tb_combine;
  import wry_pkg::*;

`ifdef NO_VOTE
  localparam bit VOTE_EN = 1'b0;
`else
  localparam bit VOTE_EN = 1'b1;
`endif

  localparam int NUM_PCS = 6;
  localparam int SUMCONF_MAX = (1 << SUMCONF_W) - 1;
  localparam int CTX_MAX = (1 << CTX_W) - 1;
  // Reallocations in the generation cases
  localparam int REALLOC_SPAN = 16;
  localparam int ACC_MOD = 1 << ACC_W;
  localparam int LIVE_SPAN = MAX_HIST;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  wry_cfg_t                         cfg;
  logic                             sampled;
  logic            [   STAMP_W-1:0] stamp_in;
  logic                             pred_next_valid;
  logic            [  PC_IDX_W-1:0] pred_next_idx;
  logic                             pred_valid;
  logic                             pred_ready;
  wry_pred_rsp_t                    pred;
  logic                             trig_valid;
  wry_batch_trig_t                  trig;
  logic            [TRIG_CNT_W-1:0] trig_count;
  logic                             key_take_valid;
  wry_key_take_t                    key_take;
  wry_pc_state_t   [PC_ENTRIES-1:0] pc_state;
  logic            [  PC_IDX_W-1:0] keys_rd_idx;
  wry_key_slot_t   [ KEY_SLOTS-1:0] keys_rd_data;
  logic                             stream_wr_valid;
  wry_stream_wr_t                   stream_wr;
  logic                             pool_valid;
  wry_pool_in_t                     pool;
  logic                             idle;
  logic                             obs_valid;
  wry_obs_merge_t                   obs;
  wry_pmu_pred_t                    pmu;

  always #5 clk = ~clk;

  wry_combine #(
      .VOTE_EN(VOTE_EN)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .sampled_i        (sampled),
      .stamp_i          (stamp_in),
      .pred_next_valid_i(pred_next_valid),
      .pred_next_idx_i  (pred_next_idx),
      .pred_valid_i     (pred_valid),
      .pred_ready_o     (pred_ready),
      .pred_i           (pred),
      .trig_valid_i     (trig_valid),
      .trig_i           (trig),
      .trig_count_o     (trig_count),
      .key_take_valid_o (key_take_valid),
      .key_take_o       (key_take),
      .pc_state_i       (pc_state),
      .keys_rd_idx_o    (keys_rd_idx),
      .keys_rd_data_i   (keys_rd_data),
      .stream_wr_valid_o(stream_wr_valid),
      .stream_wr_o      (stream_wr),
      .pool_valid_o     (pool_valid),
      .pool_o           (pool),
      .idle_o           (idle),
      .obs_valid_o      (obs_valid),
      .obs_o            (obs),
      .pmu_o            (pmu)
  );

  // ===========================================================================
  // Random numbers, fixed seed
  // ===========================================================================
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int rnd(input int range);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state[47:16] % 64'(range));
  endfunction

  // Classes and contexts draw from their own sequence, so the traffic of
  // the other cases does not depend on them
  longint unsigned class_state = 64'h2f1b_4c3d_8e5a_6f07;

  function automatic int rnd_class(input int range);
    class_state = class_state ^ (class_state << 13);
    class_state = class_state ^ (class_state >> 7);
    class_state = class_state ^ (class_state << 17);
    return int'(class_state[47:16] % 64'(range));
  endfunction

  // ===========================================================================
  // PC table model: entry state, key lists, stream base
  // ===========================================================================
  // A slot takes at most one row. Its serial counts the keys written into it,
  // so a take is applied only to the key that the merge read.
  typedef struct {
    bit                valid;
    logic [LINE_W-1:0] line;
    longint            acc;
    bit                taken;
    int                serial;
  } key_t;

  typedef struct {
    bit                   valid;
    int                   gen;
    longint               acc;
    longint               base;
    bit                   live;
    logic [PART_W-1:0]    part;
    bit                   ns;
    bit                   xlat;
    logic [PC_HASH_W-1:0] ctx;
    key_t                 keys[KEY_SLOTS];
    int                   key_next;
  } entry_t;

  localparam int HIST_DEPTH = 8;

  // Trigger urgency: queue count, and wait of the oldest trigger from its push
  localparam int TRIG_URGENT_COUNT = 12;
  localparam int TRIG_OLD_WAIT = 32;
  // Cycles from the take of a trigger to its pool, when the harness retires it
  localparam int TRIG_POOL_LAG = 4;

  entry_t ent[PC_ENTRIES];
  entry_t ent_prev[PC_ENTRIES];
  entry_t ent_ring[HIST_DEPTH][PC_ENTRIES];

  function automatic int pc_of(input int n);
    return n * 11 + 3;
  endfunction

  // ===========================================================================
  // Stream model: candidates keep the access count at which they fall due
  // ===========================================================================
  typedef struct {
    logic [LINE_W-1:0] line;
    longint            due;
    int                conf;
    int                ctx;
  } cand_t;

  typedef struct {
    logic [LINE_W-1:0] line;
    int                pos;
    int                conf;
    int                ctx;
  } view_t;

  cand_t  stream_model[PC_ENTRIES] [$];
  longint model_base  [PC_ENTRIES];

  // An allocation empties the stream at the edge, after the merge records of
  // the cycle that are still on their way out.
  int     clear_next  [         $];

  function automatic bit goes_first(input view_t a, input view_t b, input bit order_ctx);
    int a_major = order_ctx ? a.ctx : a.conf;
    int b_major = order_ctx ? b.ctx : b.conf;
    int a_minor = order_ctx ? a.conf : a.ctx;
    int b_minor = order_ctx ? b.conf : b.ctx;
    if (a_major != b_major) return a_major > b_major;
    if (a_minor != b_minor) return a_minor > b_minor;
    return a.pos < b.pos;
  endfunction

  function automatic void view_at(input int idx, input longint count, output view_t list[$]);
    list = {};
    foreach (stream_model[idx][n]) begin
      cand_t c = stream_model[idx][n];
      if (c.due - count >= 1)
        list.push_back('{line: c.line, pos: int'(c.due - count), conf: c.conf, ctx: c.ctx});
    end
  endfunction

  // Vote of one row into the stream, returns the pool before the cut
  function automatic void model_merge(input int idx, input longint count, input int age,
                                      input wry_row_t row, output view_t pool_list[$]);
    view_t list[$];
    view_t held;
    int    keep;
    if (VOTE_EN) view_at(idx, count, list);
    else list = {};
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      int p = int'(row.entry[j].pos) + 1;
      int c = int'(row.entry[j].conf);
      int q = p - age;
      bit found = 0;
      if (c == 0 || p > int'(cfg.hist) || q < 1) continue;
      foreach (list[n]) begin
        if (!found && list[n].line == row.entry[j].line && list[n].pos == q) begin
          list[n].conf = (list[n].conf + c > SUMCONF_MAX) ? SUMCONF_MAX : list[n].conf + c;
          list[n].ctx = (list[n].ctx + 1 > CTX_MAX) ? CTX_MAX : list[n].ctx + 1;
          found = 1;
        end
      end
      if (!found) list.push_back('{line: row.entry[j].line, pos: q, conf: c, ctx: 1});
    end
    pool_list = list;

    // Stored in the active ordering, ties kept in slot order, then cut
    for (int a = 1; a < list.size(); a++) begin
      int b = a - 1;
      held = list[a];
      while (b >= 0 && goes_first(
          held, list[b], cfg.order_ctx
      )) begin
        list[b+1] = list[b];
        b--;
      end
      list[b+1] = held;
    end
    keep = (list.size() > STREAM_CANDS) ? STREAM_CANDS : list.size();
    model_base[idx] = count;
    stream_model[idx] = {};
    for (int n = 0; n < keep; n++) begin
      stream_model[idx].push_back('{line: list[n].line, due: count + list[n].pos,
                                  conf: list[n].conf, ctx: list[n].ctx});
    end
  endfunction

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  typedef struct {
    wry_pred_rsp_t rsp;
    int            due;
    int            hint_mode;
  } row_req_t;

  typedef struct {
    wry_batch_trig_t trig;
    longint          acc;
    int              gen;
    bit              live_at_push;
    bit              write_behind;
    int              push_cycle;
  } trig_req_t;

  typedef struct {
    int seq;
    int idx;
    int age;
    bit hit;
    int due;
    bit xlat;
  } record_t;

  typedef struct {
    int     idx;
    longint base;
    int     gen;
  } write_req_t;

  row_req_t      row_queue                 [$];
  record_t       records_due               [$];
  row_req_t      row_now;
  bit            row_now_valid = 0;
  wry_pred_rsp_t rows_open                 [int];
  trig_req_t     trigs_open                [int];
  trig_req_t     trig_next_q               [$];
  write_req_t    writes_open               [$];
  int            seq_next = 1;
  bit            sampled_next = 0;
  bit            sampled_prev = 0;
  int            entries = 0;
  int            stamp = 1;
  bit            stamp_due = 0;
  int            cov_due_rows = 0;

  int            cov_old_rows = 0;
  int            cycle = 0;
  int            passed = 0;
  int            failed = 0;
  int            handshake_cycle           [int];

  // Coverage of the cases the test must reach
  int            cov_hit_age0 = 0;
  int            cov_late = 0;
  int            cov_stale_realloc = 0;
  int            cov_stale_realloc_listed = 0;
  int            cov_stale_gen_bit = 0;
  int            cov_trig_realloc_span = 0;
  int            cov_stale_key = 0;
  int            cov_tag_miss = 0;
  int            cov_cut = 0;
  int            cov_cut_tie = 0;
  int            cov_back_to_back = 0;
  int            cov_trig = 0;
  int            cov_trig_realloc = 0;
  int            cov_trig_dead = 0;
  int            cov_trig_write_behind = 0;
  int            cov_trig_after_merge = 0;
  int            cov_shared_id = 0;
  int            cov_cut_slot_tie = 0;
  int            cov_sampled_drop = 0;
  int            cov_fast_merge = 0;
  int            cov_trig_shed = 0;
  int            cov_trig_full = 0;
  int            cov_row_turn = 0;
  int            cov_take = 0;
  int            cov_take_two = 0;
  int            cov_take_rewritten = 0;
  int            cov_stale_taken = 0;
  int            cov_class_pool[2][2] = '{'{0, 0}, '{0, 0}};
  int            cov_stale_other_class = 0;
  int            row_wait_max = 0;
  int            trig_wait_max = 0;
  int            cov_row_ahead = 0;
  int            row_offer_cycle = -1;
  bit            trig_sent = 0;
  bit            must_stale                [int];
  bit            must_merge                [int];
  int            last_merge_idx = -1;
  int            last_merge_cycle = -10;

  assign stamp_in = stamp_due ? '0 : STAMP_W'(stamp);

  task automatic fail(input string msg);
    failed++;
    $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  // The model keeps whole generations, and each row its predict's
  bit                realloc_row   [int];
  int                row_gen       [int];

  function automatic wry_row_t make_row(input int idx, input int style);
    wry_row_t row;
    int       fill;
    row  = '0;
    fill = (style == 1) ? ROW_ENTRIES : rnd(ROW_ENTRIES + 1);
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      bit clash;
      if (j >= fill) continue;
      do begin
        clash = 0;
        row.entry[j].line = LINE_W'(idx * 256 + (style == 1 ? rnd(64) : rnd(40)));
        row.entry[j].pos = POS_W'(rnd(MAX_HIST));
        row.entry[j].conf = (style == 1) ? CONF_W'(2) : CONF_W'(rnd(8));
        for (int i = 0; i < j; i++) begin
          if (row.entry[i].conf != 0 && row.entry[i].line == row.entry[j].line &&
              row.entry[i].pos == row.entry[j].pos)
            clash = 1;
        end
      end while (clash && row.entry[j].conf != 0);
    end
    return row;
  endfunction

  // One access of a PC entry, optionally a key that sends a row back
  task automatic access (input int idx, input bit key, input int latency, input int style,
                         input bit tag_ok, input bit line_given = 0,
                         input logic [LINE_W-1:0] line_in = '0);
    longint index = ent[idx].acc;
    if (key) begin
      row_req_t              r;
      int                    slot = ent[idx].key_next;
      logic     [LINE_W-1:0] line = line_given ? line_in : LINE_W'(rnd(1 << 30));
      ent[idx].keys[slot].valid  = 1;
      ent[idx].keys[slot].line   = line;
      ent[idx].keys[slot].acc    = index;
      ent[idx].keys[slot].taken  = 0;
      ent[idx].keys[slot].serial = ent[idx].keys[slot].serial + 1;
      ent[idx].key_next          = (ent[idx].key_next + 1) % KEY_SLOTS;
      r.rsp                      = '0;
      r.rsp.pc.idx               = PC_IDX_W'(idx);
      r.rsp.pc.gen               = GEN_W'(ent[idx].gen);
      if (stamp_due) begin
        stamp     = stamp % 3 + 1;
        stamp_due = 0;
      end
      r.rsp.pc.stamp    = STAMP_W'(stamp);
      r.rsp.pc.key_line = line;
      r.rsp.pc.key_acc  = ACC_W'(index);
      r.rsp.seq         = SEQ_W'(seq_next++);
      r.rsp.part        = ent[idx].part;
      r.rsp.ns          = ent[idx].ns;
      r.rsp.xlat        = ent[idx].xlat;
      r.rsp.hit         = latency <= 1;
      r.rsp.tag_ok      = tag_ok;
      r.rsp.row         = make_row(idx, style);
      row_gen[int'(r.rsp.seq)] = ent[idx].gen;
      r.due             = cycle + latency;
      r.hint_mode       = rnd(10);
      row_queue.push_back(r);
    end
    ent[idx].acc++;
    if (ent[idx].live && ent[idx].acc - ent[idx].base >= LIVE_SPAN) ent[idx].live = 0;
  endtask

  // Another row of the last predict's key, as a late copy would bring
  task automatic repeat_row(input int latency, input bit tag_ok, input bit stale);
    row_req_t r = row_queue[$];
    r.rsp.seq    = SEQ_W'(seq_next++);
    row_gen[int'(r.rsp.seq)] = row_gen[int'(row_queue[$].rsp.seq)];
    r.rsp.hit    = latency <= 1;
    r.rsp.tag_ok = tag_ok;
    r.due        = cycle + latency;
    row_queue.push_back(r);
    if (stale) must_stale[int'(r.rsp.seq)] = 1;
    else must_merge[int'(r.rsp.seq)] = 1;
  endtask

  // A new owner takes a random class and context. The entry index is the
  // set, the low four bits of the context, above the way.
  task automatic allocate(input int idx);
    ent[idx].xlat     = rnd_class(2) == 1;
    ent[idx].ctx      = {PC_CTX_HI_W'(rnd_class(1 << PC_CTX_HI_W)), PC_SET_W'(idx / PC_WAYS)};
    ent[idx].valid    = 1;
    ent[idx].gen      = ent[idx].gen + 1;
    ent[idx].acc      = 0;
    ent[idx].live     = 0;
    ent[idx].key_next = 0;
    foreach (ent[idx].keys[s]) begin
      ent[idx].keys[s].valid = 0;
      ent[idx].keys[s].taken = 0;
    end
    clear_next.push_back(idx);
  endtask

  // The PC table sheds a trigger when the queue count of the cycle and the
  // triggers not yet pushed leave no room.
  task automatic trigger(input int idx);
    trig_req_t t;
    if (int'(trig_count) + trig_next_q.size() + int'(trig_sent) >= TRIG_DEPTH) begin
      cov_trig_shed++;
      return;
    end
    t.trig.idx     = PC_IDX_W'(idx);
    t.trig.gen     = GEN_W'(ent[idx].gen);
    t.trig.acc     = ACC_W'(ent[idx].acc);
    t.trig.seq     = SEQ_W'(seq_next++);
    t.acc          = ent[idx].acc;
    t.gen          = ent[idx].gen;
    t.live_at_push = ent[idx].live;
    t.write_behind = 0;
    trig_next_q.push_back(t);
  endtask

  // ===========================================================================
  // Input drive
  // ===========================================================================
  // Key list read one cycle after the index, with the list as it is now
  logic [PC_IDX_W-1:0] keys_idx_q;
  always_ff @(posedge clk) keys_idx_q <= keys_rd_idx;

  task automatic drive_inputs();
    bit next_valid;
    int next_idx;

    for (int i = 0; i < PC_ENTRIES; i++) begin
      pc_state[i].valid       = ent[i].valid;
      pc_state[i].gen         = GEN_W'(ent[i].gen);
      pc_state[i].acc         = ACC_W'(ent[i].acc);
      pc_state[i].stream_base = ACC_W'(ent[i].base);
      pc_state[i].stream_live = ent[i].live;
      pc_state[i].part        = ent[i].part;
      pc_state[i].ns          = ent[i].ns;
      pc_state[i].xlat        = ent[i].xlat;
      pc_state[i].ctx_hi      = ent[i].ctx[PC_HASH_W-1:PC_SET_W];
    end

    // Present the oldest row that is due
    if (!row_now_valid && row_queue.size() > 0 && row_queue[0].due <= cycle) begin
      row_now       = row_queue.pop_front();
      row_now_valid = 1;
    end
    pred_valid = row_now_valid && !sampled;
    pred       = row_now_valid ? row_now.rsp : '0;

    // Hint: mostly right, sometimes wrong or missing
    next_valid = 0;
    next_idx   = 0;
    if (row_now_valid && !pred_ready) begin
      next_valid = 1;
      next_idx   = row_now.rsp.pc.idx;
    end else if (row_queue.size() > 0 && row_queue[0].due <= cycle + 1) begin
      next_valid = 1;
      next_idx   = row_queue[0].rsp.pc.idx;
      if (row_queue[0].hint_mode == 0) next_valid = 0;
      if (row_queue[0].hint_mode == 1) next_idx = (next_idx + 1) % PC_ENTRIES;
    end
    pred_next_valid = next_valid && !sampled;
    pred_next_idx   = PC_IDX_W'(next_idx);

    for (int s = 0; s < KEY_SLOTS; s++) begin
      keys_rd_data[s].valid = ent[keys_idx_q].keys[s].valid && !ent[keys_idx_q].keys[s].taken;
      keys_rd_data[s].line  = ent[keys_idx_q].keys[s].line;
      keys_rd_data[s].acc   = ACC_W'(ent[keys_idx_q].keys[s].acc);
    end

    trig_valid = trig_next_q.size() > 0 && !sampled;
    trig       = trig_next_q.size() > 0 ? trig_next_q[0].trig : '0;
  endtask



  // ===========================================================================
  // Output checks
  // ===========================================================================
  function automatic longint unwrap(input longint now, input logic [ACC_W-1:0] value);
    return now - longint'((ACC_W'(now) - value) & (ACC_MOD - 1));
  endfunction

  // Valid candidates in slot order, with line ids that follow the lines
  task automatic compare_pool(input string what, input view_t expect_list[$]);
    view_t got[$];
    int    slot[$];
    bit    ok = 1;
    bit    ids_ok = 1;
    for (int i = 0; i < MERGE_CANDS; i++) begin
      if (pool.cand[i].valid) begin
        got.push_back('{line: pool.cand[i].line, pos: int'(pool.cand[i].pos),
                      conf: int'(pool.cand[i].conf), ctx: int'(pool.cand[i].ctx)});
        slot.push_back(i);
      end
    end
    if (got.size() != expect_list.size()) ok = 0;
    foreach (expect_list[n]) begin
      if (n < got.size() && got[n] != expect_list[n]) ok = 0;
    end

    foreach (slot[n]) begin
      for (int m = n + 1; m < slot.size(); m++) begin
        bit same_line = pool.cand[slot[n]].line == pool.cand[slot[m]].line;
        bit same_id = pool.cand[slot[n]].line_id == pool.cand[slot[m]].line_id;
        if (same_line != same_id) ids_ok = 0;
        if (same_line && same_id) cov_shared_id++;
      end
    end

    if (ok && ids_ok) begin
      passed++;
    end else begin
      fail($sformatf(
           "%s pool of entry %0d: %0d candidates, expected %0d%s",
           what,
           pool.hdr.idx,
           got.size(),
           expect_list.size(),
           ids_ok ? "" : ", line ids disagree with lines"
           ));
      foreach (expect_list[n])
      $display(
          "  expected line %h pos %0d conf %0d ctx %0d",
          expect_list[n].line,
          expect_list[n].pos,
          expect_list[n].conf,
          expect_list[n].ctx
      );
      foreach (got[m])
      $display(
          "  got      line %h pos %0d conf %0d ctx %0d id %0d slot %0d",
          got[m].line,
          got[m].pos,
          got[m].conf,
          got[m].ctx,
          pool.cand[slot[m]].line_id,
          slot[m]
      );
    end
  endtask

  // Slots that list the row's key, or only the free ones
  function automatic int key_matches(input wry_pred_rsp_t r, input entry_t e, input bit free_only);
    int count = 0;
    foreach (e.keys[s]) begin
      if (e.keys[s].valid && (!free_only || !e.keys[s].taken) &&
          e.keys[s].line == r.pc.key_line && ACC_W'(e.keys[s].acc) == r.pc.key_acc) begin
        count++;
      end
    end
    return count;
  endfunction

  // Free slots that list the row's key
  function automatic logic [KEY_SLOTS-1:0] key_take_mask(input wry_pred_rsp_t r, input entry_t e);
    logic [KEY_SLOTS-1:0] mask = '0;
    foreach (e.keys[s]) begin
      if (e.keys[s].valid && !e.keys[s].taken && e.keys[s].line == r.pc.key_line &&
          ACC_W'(e.keys[s].acc) == r.pc.key_acc) begin
        mask[s] = 1'b1;
      end
    end
    return mask;
  endfunction

  // Outcome of a row against the entry state of its merge cycle
  function automatic wry_merge_outcome_e judge_row(input wry_pred_rsp_t r, input entry_t e,
                                                   output int age);
    age = int'(ACC_W'(e.acc - 1 - longint'(r.pc.key_acc)));
    if (!e.valid || e.gen != row_gen[int'(r.seq)] || key_take_mask(r, e) == '0) begin
      return MERGE_STALE;
    end
    if (!r.tag_ok) return MERGE_TAG_MISS;
    return MERGE_DONE;
  endfunction

  task automatic check_outputs();
    bit take_due = 0;

    // Row wait, from the first cycle a row is offered to its handshake
    if (sampled || !pred_valid) begin
      row_offer_cycle = -1;
    end else begin
      int waited;
      if (row_offer_cycle < 0) row_offer_cycle = cycle;
      waited = cycle - row_offer_cycle;
      if (pred_ready) begin
        row_offer_cycle = -1;
        if (waited > row_wait_max) row_wait_max = waited;
        if (waited >= ROW_TURN) cov_row_turn++;
        if (trig_count >= 4 && trig_count < 12) cov_row_ahead++;
        if (waited < ROW_TURN) begin
          int oldest = -1;
          foreach (trigs_open[q]) begin
            if (oldest < 0 || trigs_open[q].push_cycle < oldest) oldest = trigs_open[q].push_cycle;
          end
          if (int'(trig_count) >= TRIG_URGENT_COUNT) begin
            fail($sformatf("row of seq %0d taken before its turn with %0d triggers waiting",
                           pred.seq, trig_count));
          end else if (oldest >= 0 && cycle - oldest > TRIG_OLD_WAIT + 1 + TRIG_POOL_LAG) begin
            fail($sformatf("row of seq %0d taken before its turn while a trigger waited %0d cycles",
                           pred.seq, cycle - oldest));
          end
        end
        if (waited >= ROW_WAIT_MAX) begin
          fail($sformatf(
               "row of seq %0d taken %0d cycles after it was first offered", pred.seq, waited));
        end
      end else if (waited == ROW_WAIT_MAX) begin
        fail($sformatf(
             "row of seq %0d still waits %0d cycles after it was first offered", pred.seq, waited));
      end
    end
    if (trig_count == TRIG_CNT_W'(TRIG_DEPTH)) cov_trig_full++;

    // Records are discarded in sampled mode
    if (sampled) begin
      if (pool_valid || obs_valid || stream_wr_valid || key_take_valid) begin
        fail("output in sampled mode");
      end
      return;
    end

    // Row handshake
    // A row whose predict came before the latest sampled-mode entry is
    // consumed without a record or a pool.
    if (pred_valid && pred_ready) begin
      if (stamp_due) cov_due_rows++;
      if (row_now.rsp.pc.stamp == stamp_in) begin
        handshake_cycle[int'(row_now.rsp.seq)] = cycle;
        rows_open[int'(row_now.rsp.seq)] = row_now.rsp;
      end else begin
        cov_old_rows++;
      end
      row_now_valid = 0;
    end

    // Stream write announcement
    if (stream_wr_valid) begin
      while (writes_open.size() > 0 && (ent[writes_open[0].idx].gen != writes_open[0].gen ||
                                        !ent[writes_open[0].idx].valid)) begin
        void'(writes_open.pop_front());
      end
      if (writes_open.size() == 0) begin
        fail("stream write without a merge");
      end else begin
        write_req_t w = writes_open.pop_front();
        if (int'(stream_wr.idx) != w.idx || stream_wr.base != ACC_W'(w.base)) begin
          fail($sformatf(
               "stream write idx %0d base %0d, expected idx %0d base %0d",
               stream_wr.idx,
               stream_wr.base,
               w.idx,
               ACC_W'(w.base)
               ));
        end else begin
          passed++;
        end
      end
    end

    // Merge pool, checked against the entry state of the merge cycle
    if (pool_valid && pool.hdr.after_merge) begin
      int seq = int'(pool.hdr.seq);
      if (!rows_open.exists(seq)) begin
        fail($sformatf("merge pool for unknown seq %0d", seq));
      end else begin
        wry_pred_rsp_t      r = rows_open[seq];
        int                 idx = int'(r.pc.idx);
        entry_t             e = ent_prev[idx];
        int                 age;
        wry_merge_outcome_e outcome = judge_row(r, e, age);
        view_t              expect_list                    [$];

        rows_open.delete(seq);
        if (outcome != MERGE_DONE) begin
          fail($sformatf("pool after a discarded row, seq %0d outcome %0d", seq, outcome));
        end else begin
          if (int'(pool.hdr.idx) != idx || pool.hdr.acc != ACC_W'(e.acc) ||
              pool.hdr.seq != r.seq || pool.hdr.part != r.part || pool.hdr.ns != r.ns) begin
            fail($sformatf("merge pool header of seq %0d", seq));
          end
          if (pool.hdr.xlat != e.xlat || pool.hdr.xlat != r.xlat || pool.hdr.ctx != e.ctx) begin
            fail($sformatf("merge pool of seq %0d: class %0d ctx %h, expected %0d %h", seq,
                           pool.hdr.xlat, pool.hdr.ctx, e.xlat, e.ctx));
          end else begin
            passed++;
            cov_class_pool[e.xlat][1]++;
          end
          if (age == 0 && r.hit) cov_hit_age0++;
          if (age > 0) cov_late++;
          if (handshake_cycle[seq] == cycle - 1) cov_fast_merge++;
          if (last_merge_idx == idx && cycle - last_merge_cycle <= 4) cov_back_to_back++;
          last_merge_idx   = idx;
          last_merge_cycle = cycle;

          model_merge(idx, e.acc, age, r.row, expect_list);
          if (expect_list.size() > STREAM_CANDS) begin
            cov_cut++;
            if (r.row.entry[0].conf == CONF_W'(2)) cov_cut_tie++;
            if (cut_tied(expect_list)) cov_cut_slot_tie++;
          end
          compare_pool("merge", expect_list);

          // The key's slots are taken in the model from the merge on. A key
          // written into a slot in the merge cycle is newer and stays free.
          begin
            logic [KEY_SLOTS-1:0] mask = key_take_mask(r, e);
            take_due = 1;
            if (!key_take_valid || int'(key_take.idx) != idx || key_take.mask != mask) begin
              fail($sformatf(
                   "key take of seq %0d: valid %0d idx %0d mask %b, expected %0d %b",
                   seq,
                   key_take_valid,
                   key_take.idx,
                   key_take.mask,
                   idx,
                   mask
                   ));
            end else begin
              passed++;
            end
            cov_take++;
            if ($countones(mask) > 1) cov_take_two++;
            foreach (mask[s]) begin
              if (!mask[s]) continue;
              if (ent[idx].keys[s].valid && ent[idx].keys[s].serial == e.keys[s].serial) begin
                ent[idx].keys[s].taken = 1;
              end else begin
                cov_take_rewritten++;
              end
            end
          end

          writes_open.push_back('{idx: idx, base: e.acc, gen: e.gen});
          records_due.push_back('{seq: seq, idx: idx, age: age, hit: r.hit,
                                due: cycle + RANK_DEPTH, xlat: r.xlat});
        end
      end
    end

    if (key_take_valid && !take_due) fail("key take without a merge");

    // Merge record, in the cycle the merge batch leaves the ranking stage
    if (obs_valid) begin
      int seq = int'(obs.seq);
      if (records_due.size() > 0 && records_due[0].seq == seq) begin
        record_t d = records_due.pop_front();
        if (must_stale.exists(seq)) fail($sformatf("seq %0d merged into a taken slot", seq));
        must_merge.delete(seq);
        if (d.due != cycle || int'(obs.idx) != d.idx || obs.outcome != MERGE_DONE ||
            obs.hit != d.hit || obs.age != ACC_W'(d.age) || obs.xlat != d.xlat) begin
          fail($sformatf(
               "merge record seq %0d: idx %0d outcome %0d age %0d, expected %0d %0d %0d at cycle %0d",
               seq,
               obs.idx,
               obs.outcome,
               obs.age,
               d.idx,
               MERGE_DONE,
               d.age,
               d.due
               ));
        end else begin
          passed++;
        end
      end else if (!rows_open.exists(seq)) begin
        fail($sformatf("merge record for unknown seq %0d", seq));
      end else begin
        wry_pred_rsp_t      r = rows_open[seq];
        int                 idx = int'(r.pc.idx);
        entry_t             e = ent_ring[(cycle-1-RANK_DEPTH)%HIST_DEPTH][idx];
        int                 age;
        wry_merge_outcome_e outcome = judge_row(r, e, age);
        bit                 listed;

        rows_open.delete(seq);
        // The record takes the class of the predict's key access, also when
        // the entry has a new owner of the other class by now.
        if (outcome == MERGE_DONE || int'(obs.idx) != idx || obs.outcome != outcome ||
            obs.hit != r.hit || obs.age != ACC_W'(age) || obs.xlat != r.xlat) begin
          fail($sformatf(
               "merge record seq %0d: idx %0d outcome %0d age %0d, expected %0d %0d %0d",
               seq,
               obs.idx,
               obs.outcome,
               obs.age,
               idx,
               outcome,
               age
               ));
        end else begin
          passed++;
        end
        if (must_merge.exists(seq)) fail($sformatf("seq %0d not merged with its slot free", seq));
        if (must_stale.exists(seq) && obs.outcome == MERGE_STALE) must_stale.delete(seq);
        listed = key_matches(r, e, 0) > 0;
        if (outcome == MERGE_STALE && e.valid && e.gen == row_gen[seq] && listed) begin
          cov_stale_taken++;
        end
        if (outcome == MERGE_STALE) begin
          if (realloc_row.exists(seq) && e.valid && e.gen - row_gen[seq] == REALLOC_SPAN) begin
            if (listed) cov_stale_realloc_listed++;
            else cov_stale_realloc++;
          end else if (e.valid && e.gen == row_gen[seq]) begin
            cov_stale_key++;
          end
        end
        if (outcome == MERGE_TAG_MISS) cov_tag_miss++;
        if (e.valid && e.xlat != r.xlat) cov_stale_other_class++;
      end
    end
    if (records_due.size() > 0 && records_due[0].due < cycle) begin
      fail($sformatf("merge record of seq %0d missing", records_due[0].seq));
      void'(records_due.pop_front());
    end

    // Trigger pool at the trigger's count, or at the base of a merge pooled
    // after the trigger and before this pool
    if (pool_valid && !pool.hdr.after_merge) begin
      int seq = int'(pool.hdr.seq);
      if (!trigs_open.exists(seq)) begin
        fail($sformatf("trigger pool for unknown seq %0d", seq));
      end else begin
        trig_req_t t = trigs_open[seq];
        int        idx = int'(t.trig.idx);
        entry_t    e = ent_prev[idx];
        longint    at = unwrap(e.acc, pool.hdr.acc);
        longint    expect_at = (model_base[idx] > t.acc) ? model_base[idx] : t.acc;
        view_t     expect_list                                                     [$];
        trigs_open.delete(seq);
        cov_trig++;
        if (cycle - 1 - t.push_cycle > trig_wait_max) trig_wait_max = cycle - 1 - t.push_cycle;
        if (int'(pool.hdr.idx) != idx || pool.hdr.part != e.part || pool.hdr.ns != e.ns ||
            pool.hdr.xlat != e.xlat || pool.hdr.ctx != e.ctx) begin
          fail($sformatf("trigger pool header of seq %0d: class %0d ctx %h, expected %0d %h", seq,
                         pool.hdr.xlat, pool.hdr.ctx, e.xlat, e.ctx));
        end else if (!e.valid || e.gen != t.gen) begin
          fail($sformatf("trigger seq %0d pooled after its entry was reallocated", seq));
        end else if (at != expect_at) begin
          fail($sformatf(
               "trigger seq %0d pooled at %0d, expected %0d (trigger at %0d, last merge at %0d)",
               seq,
               at,
               expect_at,
               t.acc,
               model_base[idx]
               ));
        end else begin
          cov_class_pool[e.xlat][0]++;
          view_at(idx, at, expect_list);
          if (at != t.acc) cov_trig_after_merge++;
          if (!e.live && expect_list.size() > 0) begin
            cov_trig_dead++;
            if (!t.live_at_push && t.write_behind) cov_trig_write_behind++;
          end
          compare_pool("trigger", expect_list);
        end
      end
    end
  endtask

  // True when two kept candidates tie up to the slot
  function automatic bit cut_tied(input view_t list[$]);
    for (int n = 0; n < STREAM_CANDS; n++) begin
      for (int m = n + 1; m < list.size(); m++) begin
        if (list[n].conf == list[m].conf && list[n].ctx == list[m].ctx &&
            list[n].pos == list[m].pos)
          return 1;
      end
    end
    return 0;
  endfunction

  // A trigger whose entry has a new owner in this cycle never pools, since
  // the stream it was raised for is gone.
  task automatic retire_orphans();
    int orphans[$];
    foreach (trigs_open[q]) begin
      int idx = int'(trigs_open[q].trig.idx);
      if (!ent[idx].valid || ent[idx].gen != trigs_open[q].gen) orphans.push_back(q);
    end
    foreach (orphans[n]) begin
      trigs_open.delete(orphans[n]);
      cov_trig_realloc++;
    end
  endtask

  // State changes that take effect at the coming edge
  task automatic commit_edge();
    if (!sampled && stream_wr_valid && ent[stream_wr.idx].gen == ent_prev[stream_wr.idx].gen) begin
      ent[stream_wr.idx].base = unwrap(ent[stream_wr.idx].acc, stream_wr.base);
      ent[stream_wr.idx].live = 1;
    end
    if (trig_valid) begin
      trig_req_t t = trig_next_q.pop_front();
      t.push_cycle                 = cycle;
      trigs_open[int'(t.trig.seq)] = t;
      trig_sent                    = 1;
    end
    if (!sampled && stream_wr_valid) begin
      foreach (trigs_open[q]) begin
        if (int'(trigs_open[q].trig.idx) == int'(stream_wr.idx) && unwrap(
                ent[stream_wr.idx].acc, stream_wr.base
            ) <= trigs_open[q].acc) begin
          trigs_open[q].write_behind = 1;
        end
      end
    end
  endtask

  task automatic enter_sampled();
    int dropped = rows_open.size() + trigs_open.size() + writes_open.size();
    if (dropped > 0) cov_sampled_drop++;
    rows_open.delete();
    records_due = {};
    trigs_open.delete();
    writes_open = {};
    for (int i = 0; i < PC_ENTRIES; i++) begin
      ent[i].live = 0;
      stream_model[i] = {};
      model_base[i] = -1000;
    end
    trig_next_q = {};

    // Rows still in memory return after the exit with an old stamp, and the
    // stamp reads 0 until the next predict takes a new one
    if (!sampled_prev) begin
      entries++;
      stamp_due = 1;
      if (row_now_valid) row_queue.push_front(row_now);
      row_now_valid = 0;
    end
  endtask

  // ===========================================================================
  // One cycle
  // ===========================================================================
  task automatic step(input int access_pct, input int key_pct, input int trig_pct,
                      input int alloc_pct, input int miss_pct, input int tagmiss_pct,
                      input int style, input int pcs);
    @(negedge clk);
    cycle++;
    trig_sent = 0;
    sampled   = sampled_next;
    drive_inputs();
    #1;
    check_outputs();
    if (!sampled) retire_orphans();
    foreach (clear_next[n]) begin
      stream_model[clear_next[n]] = {};
      model_base[clear_next[n]]   = -1000;
    end
    clear_next = {};
    ent_prev = ent;
    ent_ring[cycle%HIST_DEPTH] = ent;
    if (sampled) enter_sampled();
    sampled_prev = sampled;

    if (!sampled && rnd(100) < access_pct) begin
      int idx = pc_of(rnd(pcs));
      int latency = rnd(100) < miss_pct ? 2 + rnd(30) : 0;
      access (idx, rnd(100) < key_pct, latency, style, rnd(100) >= tagmiss_pct);
      if (rnd(100) < trig_pct) trigger(idx);
    end
    if (!sampled && rnd(1000) < alloc_pct) allocate(pc_of(rnd(pcs)));
    commit_edge();
  endtask

  task automatic drain();
    int guard = 0;
    while ((row_queue.size() > 0 || row_now_valid || rows_open.size() > 0 ||
            records_due.size() > 0 ||
            trigs_open.size() > 0 || trig_next_q.size() > 0 || !idle) && guard < 4000) begin
      step(0, 0, 0, 0, 0, 0, 0, 1);
      guard++;
    end
    if (guard == 4000) fail("drain timed out");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    cfg             = '0;
    cfg.hist        = 4'd4;
    cfg.batch       = 3'd2;
    sampled         = 1'b0;
    pred_valid      = 1'b0;
    pred_next_valid = 1'b0;
    pred_next_idx   = '0;
    pred            = '0;
    trig_valid      = 1'b0;
    trig            = '0;
    for (int i = 0; i < PC_ENTRIES; i++) begin
      ent[i].valid = 0;
      ent[i].gen   = 0;
      ent[i].acc   = 0;
      ent[i].base  = 0;
      ent[i].live  = 0;
      ent[i].part  = PART_W'(i % 4);
      ent[i].ns    = i[0];
      ent[i].xlat  = 0;
      ent[i].ctx   = '0;
      foreach (ent[i].keys[s])
      ent[i].keys[s] = '{valid: 0, line: '0, acc: 0, taken: 0, serial: 0};
      ent[i].key_next = 0;
    end
    for (int n = 0; n < NUM_PCS; n++) allocate(pc_of(n));
    drive_inputs();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Hit at age 0 with the hint, merged in the cycle the row arrives
    access (pc_of(0), 1, 0, 0, 1);
    repeat (4) step(0, 0, 0, 0, 0, 0, 0, 1);

    // Late row: three more accesses before it returns
    access (pc_of(1), 1, 12, 0, 1);
    repeat (3) step(100, 0, 0, 0, 0, 0, 0, 1);
    drain();

    // Stale: the entry is reallocated during the fill, key list emptied
    access (pc_of(2), 1, 40, 0, 1);
    realloc_row[seq_next-1] = 1;
    for (int n = 0; n < REALLOC_SPAN; n++) begin
      allocate(pc_of(2));
      step(0, 0, 0, 0, 0, 0, 0, 1);
    end
    drain();

    // Stale: the key left the list
    access (pc_of(3), 1, 30, 0, 1);
    for (int n = 0; n < KEY_SLOTS; n++) begin
      access (pc_of(3), 1, 60, 0, 1);
      step(0, 0, 0, 0, 0, 0, 0, 1);
    end
    drain();

    // Tag miss
    access (pc_of(4), 1, 0, 0, 0);
    drain();

    // Triggers whose entry is reallocated in the trigger cycle and while
    // queued behind a row stream
    access (pc_of(4), 0, 0, 0, 1);
    trigger(pc_of(4));
    allocate(pc_of(4));
    step(0, 0, 0, 0, 0, 0, 0, 1);
    for (int n = 0; n < 6; n++) begin
      access (pc_of(0), 1, 0, 0, 1);
      if (n == 0) trigger(pc_of(4));
      if (n == 2) allocate(pc_of(4));
      step(0, 0, 0, 0, 0, 0, 0, 1);
    end
    drain();
    if (cov_trig_realloc < 2) fail("reallocated triggers not reached");

    // Trigger held behind row traffic while a later merge of its PC lands
    cfg.hist = 4'd8;
    access (pc_of(2), 0, 0, 0, 1);
    trigger(pc_of(2));
    for (int n = 0; n < 10; n++) begin
      access (pc_of(n % 2), 1, 0, 0, 1);
      if (n == 1) access (pc_of(2), 1, 0, 1, 1);
      step(0, 0, 0, 0, 0, 0, 0, 1);
    end
    drain();
    if (cov_trig_after_merge == 0) fail("trigger after a later merge not reached");

    // Trigger raised before the write of an earlier merge, pooled after the
    // stream has died of age
    for (int n = 0; n < 10; n++) access (pc_of(2), 0, 0, 0, 1);
    step(0, 0, 0, 0, 0, 0, 0, 1);
    access (pc_of(2), 1, 0, 1, 1);
    step(0, 0, 0, 0, 0, 0, 0, 1);
    access (pc_of(2), 0, 0, 0, 1);
    trigger(pc_of(2));
    for (int n = 0; n < 10; n++) begin
      access (pc_of(n % 2), 1, 0, 0, 1);
      if (n >= 2 && n < 7) begin
        access (pc_of(2), 0, 0, 0, 1);
        access (pc_of(2), 0, 0, 0, 1);
      end
      step(0, 0, 0, 0, 0, 0, 0, 1);
    end
    drain();
    if (cov_trig_write_behind == 0) fail("trigger behind a late stream write not reached");
    cfg.hist = 4'd4;

    // Cut with ties, full rows merged back to back on one PC
    for (int order = 0; order < 2; order++) begin
      cfg.order_ctx = order[0];
      cfg.hist      = 4'd8;
      for (int n = 0; n < 12; n++) begin
        access (pc_of(5), 1, 0, 1, 1);
        step(0, 0, 0, 0, 0, 0, 1, 1);
      end
      drain();
    end

    // Random traffic over several settings
    for (int phase = 0; phase < 8; phase++) begin
      cfg.hist      = 4'(1 + rnd(MAX_HIST));
      cfg.order_ctx = rnd(2) == 1;
      for (int n = 0; n < 1500; n++) begin
        sampled_next = (phase % 4 == 3) && rnd(200) == 0;
        step(70, 40, 30, 3, 30, 5, rnd(4) == 0, NUM_PCS);
      end
      sampled_next = 1'b0;
      drain();
    end

    // Trigger bursts against a steady row stream
    cfg.hist = 4'd4;
    for (int n = 0; n < 600; n++) step(100, 60, 100, 0, 10, 0, 0, 2);
    drain();

    // A trigger every cycle while rows wait, pushed only when the queue has
    // room as the PC table judges it
    begin
      automatic int turns = cov_row_turn;
      automatic int sheds = cov_trig_shed;
      automatic int full = cov_trig_full;
      for (int n = 0; n < 800; n++) step(100, 50, 100, 0, 20, 0, 0, 3);
      drain();
      if (cov_row_turn == turns) fail("no row reached its turn under a trigger every cycle");
      if (cov_trig_shed == sheds || cov_trig_full == full) fail("trigger queue never full");
    end

    // Two rows of one key, back to back and apart: the second is stale
    access (pc_of(1), 1, 0, 0, 1);
    must_merge[seq_next-1] = 1;
    repeat_row(0, 1, 1);
    drain();
    access (pc_of(1), 1, 6, 0, 1);
    must_merge[seq_next-1] = 1;
    repeat_row(30, 1, 1);
    drain();

    // A tag miss takes nothing, so the next row of its key merges
    access (pc_of(3), 1, 0, 0, 0);
    repeat_row(0, 1, 0);
    drain();

    // Two keys of one line 256 accesses apart: the first row takes both
    // slots and the second row is stale
    access (pc_of(4), 1, 30, 0, 1, 1, LINE_W'(38'h1234567));
    must_merge[seq_next-1] = 1;
    for (int n = 0; n < 255; n++) access (pc_of(4), 0, 0, 0, 1);
    step(0, 0, 0, 0, 0, 0, 0, 1);
    access (pc_of(4), 1, 0, 0, 1, 1, LINE_W'(38'h1234567));
    must_stale[seq_next-1] = 1;
    drain();

    // The cases below come last, so the random traffic above does not
    // depend on them.

    // Stale: the row returns after the entry was reallocated, and the last
    // owner lists a key of the same line at the same index. The row is
    // stale with its tag and without.
    for (int tag_ok = 1; tag_ok >= 0; tag_ok--) begin
      allocate(pc_of(2));
      step(0, 0, 0, 0, 0, 0, 0, 1);
      access (pc_of(2), 1, 60, 0, tag_ok[0], 1, LINE_W'(38'h2345678 + tag_ok));
      realloc_row[seq_next-1] = 1;
      must_stale[seq_next-1]  = 1;
      for (int n = 0; n < REALLOC_SPAN; n++) begin
        allocate(pc_of(2));
        step(0, 0, 0, 0, 0, 0, 0, 1);
      end
      access (pc_of(2), 1, 120, 0, 1, 1, LINE_W'(38'h2345678 + tag_ok));
      must_merge[seq_next-1] = 1;
      drain();
    end
    if (cov_stale_realloc_listed != 2) fail("rows of a reallocated entry with the key listed");

    // Stale across one reallocation whose generation differs from the
    // predict's in a single bit, for every bit of the generation. The
    // generation is moved forward so that the bit is clear at the predict.
    for (int b = 0; b < GEN_W; b++) begin
      automatic logic [LINE_W-1:0] line = LINE_W'(38'h3456789 + b);
      ent[pc_of(2)].gen = (((ent[pc_of(2)].gen >> (b + 1)) + 1) << (b + 1)) - 1;
      allocate(pc_of(2));
      step(0, 0, 0, 0, 0, 0, 0, 1);
      access (pc_of(2), 1, 60, 0, 1, 1, line);
      realloc_row[seq_next-1] = 1;
      must_stale[seq_next-1]  = 1;
      ent[pc_of(2)].gen = ent[pc_of(2)].gen + (1 << b) - 1;
      allocate(pc_of(2));
      step(0, 0, 0, 0, 0, 0, 0, 1);
      access (pc_of(2), 1, 120, 0, 1, 1, line);
      must_merge[seq_next-1] = 1;
      drain();
      if (must_stale.exists(seq_next - 2)) begin
        fail($sformatf("row not stale across a generation differing in bit %0d", b));
      end else begin
        cov_stale_gen_bit++;
      end
    end

    // A trigger waits behind two row streams while its entry is reallocated
    begin
      automatic int orphans = cov_trig_realloc;
      access (pc_of(4), 0, 0, 0, 1);
      trigger(pc_of(4));
      for (int n = 0; n <= REALLOC_SPAN; n++) begin
        access (pc_of(0), 1, 0, 0, 1);
        access (pc_of(1), 1, 0, 0, 1);
        if (n > 0) allocate(pc_of(4));
        step(0, 0, 0, 0, 0, 0, 0, 1);
      end
      if (trigs_open.size() != 0 || cov_trig_realloc != orphans + 1) begin
        fail("trigger of the reallocated entry not retired");
      end
      drain();
      cov_trig_realloc_span = cov_trig_realloc - orphans;
    end

    // Closing checks
    if (must_stale.size() != 0 || must_merge.size() != 0) begin
      fail($sformatf(
           "%0d rows of a taken key and %0d other key-take rows not judged as required",
           must_stale.size(),
           must_merge.size()
           ));
    end
    if (rows_open.size() != 0) fail($sformatf("%0d rows never merged", rows_open.size()));
    foreach (rows_open[q]) begin
      $display("  seq %0d of entry %0d accepted in cycle %0d", q, rows_open[q].pc.idx,
               handshake_cycle[q]);
    end
    if (trigs_open.size() != 0) fail($sformatf("%0d triggers never pooled", trigs_open.size()));
    if (!idle) fail("not idle at the end");
    $display("tb_combine: hits at age 0 %0d, late %0d, reallocated stale %0d, key stale %0d,",
             cov_hit_age0, cov_late, cov_stale_realloc, cov_stale_key);
    $display("  stale with the key listed after %0d reallocations %0d, triggers retired %0d",
             REALLOC_SPAN, cov_stale_realloc_listed, cov_trig_realloc_span);
    $display("  stale across a generation differing in one bit %0d of %0d", cov_stale_gen_bit, GEN_W);
    $display("  tag miss %0d, cuts %0d (full-row ties %0d, kept ties %0d), back to back %0d,",
             cov_tag_miss, cov_cut, cov_cut_tie, cov_cut_slot_tie, cov_back_to_back);
    $display("  triggers %0d (after a later merge %0d, behind a dead stream %0d, behind a late",
             cov_trig, cov_trig_after_merge, cov_trig_dead);
    $display("  write %0d), reallocated triggers %0d, shared line ids %0d,", cov_trig_write_behind,
             cov_trig_realloc, cov_shared_id);
    $display("  sampled drops %0d, merged on arrival %0d, rows from before an entry %0d",
             cov_sampled_drop, cov_fast_merge, cov_old_rows);
    $display("  rows met while the stamp was due %0d", cov_due_rows);
    $display("  rows at their turn %0d, longest row wait %0d, triggers shed %0d, full queue %0d,",
             cov_row_turn, row_wait_max, cov_trig_shed, cov_trig_full);
    $display("  rows ahead of 4 to 11 triggers %0d, longest trigger wait %0d", cov_row_ahead,
             trig_wait_max);
    $display("  key takes %0d (two slots %0d, slot rewritten %0d), stale on a taken slot %0d",
             cov_take, cov_take_two, cov_take_rewritten, cov_stale_taken);
    $display("  data pools %0d merge %0d trigger, translation pools %0d merge %0d trigger,",
             cov_class_pool[0][1], cov_class_pool[0][0], cov_class_pool[1][1],
             cov_class_pool[1][0]);
    $display("  records of a row whose entry now has the other class %0d",
             cov_stale_other_class);
    if (cov_hit_age0 == 0 || cov_late == 0 || cov_stale_realloc == 0 || cov_stale_key == 0 ||
        cov_stale_realloc_listed == 0 || cov_trig_realloc_span == 0 ||
        cov_tag_miss == 0 || cov_back_to_back == 0 || cov_trig == 0 || cov_trig_dead == 0 ||
        cov_trig_after_merge == 0 || cov_trig_write_behind == 0 || cov_shared_id == 0 ||
        cov_sampled_drop == 0 || cov_fast_merge == 0 || cov_old_rows == 0 || cov_due_rows == 0 ||
        cov_row_turn == 0 || cov_row_ahead == 0 || cov_trig_shed == 0 || cov_take == 0 ||
        cov_take_two == 0 || cov_stale_taken == 0 || cov_stale_other_class == 0 ||
        cov_class_pool[0][0] == 0 || cov_class_pool[0][1] == 0 || cov_class_pool[1][0] == 0 ||
        cov_class_pool[1][1] == 0 ||
        (VOTE_EN && (cov_cut_tie == 0 || cov_cut_slot_tie == 0))) begin
      fail("a required case was not reached");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_combine failed");
    $finish;
  end

endmodule
