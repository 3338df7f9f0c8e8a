// =============================================================================
// tb_pfq.sv : issue queue testbench with an issue-rule model
// =============================================================================

module tb_pfq;
  import wry_pkg::*;

  localparam int unsigned SEED = 5;
  localparam int unsigned LBUF_LINES = LBUF_DEPTH;
  localparam int unsigned LANES = PFQ_LANES;
  localparam int unsigned QUEUE_LINES = PFQ_DEPTH;
  localparam int unsigned XLAT_LINES = XPFQ_DEPTH;
  localparam int unsigned XLAT_REC = LANES + 1;
  localparam int unsigned SETS = RECENT_SETS;
  localparam int unsigned WAYS = RECENT_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TIMEOUT_NS = 20000000;
  localparam int unsigned DRAIN_MAX = 3000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                           clk;
  logic                           clk_gated;
  logic                           rst_n;
  wry_cfg_t                       cfg;
  logic                           sampled;
  logic          [  NUM_PART-1:0] fence;
  logic                           batch_valid;
  wry_batch_t                     batch;
  logic                           pf_valid;
  logic                           pf_ready;
  wry_pf_t                        pf;
  logic                           pf_credit;
  logic                           mmu_pf_valid;
  logic                           mmu_pf_ready;
  wry_xpf_t                       mmu_pf;
  logic                           xlat_room;
  logic                           probe_req_valid;
  logic                           probe_req_ready;
  wry_pf_t                        probe_req;
  logic                           probe_rsp_valid;
  logic                           probe_rsp_hit;
  logic                           flt_valid;
  logic                           flt_ready;
  wry_flt_hash_t                  flt_query;
  logic                           flt_member_valid;
  logic                           flt_member;
  logic                           mdpf_valid;
  logic                           mdpf_ready;
  wry_md_req_t                    mdpf;
  logic                           idle;
  logic                           probe_idle;
  logic                           obs_valid;
  wry_obs_pf_t                    obs;
  logic                           obs_drop_valid;
  logic          [PICK_CNT_W-1:0] obs_drop_count;
  wry_pmu_pfq_t                   pmu;

  wry_pfq #(
      .MDPF_EN (1'b1),
      .PROBE_EN(1'b1)
  ) u_dut (
      .clk_i             (clk),
      .clk_gated_i       (clk_gated),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .sampled_i         (sampled),
      .part_fence_i      (fence),
      .batch_valid_i     (batch_valid),
      .batch_i           (batch),
      .pf_valid_o        (pf_valid),
      .pf_ready_i        (pf_ready),
      .pf_o              (pf),
      .pf_credit_i       (pf_credit),
      .mmu_pf_valid_o    (mmu_pf_valid),
      .mmu_pf_ready_i    (mmu_pf_ready),
      .mmu_pf_o          (mmu_pf),
      .xlat_room_i       (xlat_room),
      .probe_req_valid_o (probe_req_valid),
      .probe_req_ready_i (probe_req_ready),
      .probe_req_o       (probe_req),
      .probe_rsp_valid_i (probe_rsp_valid),
      .probe_rsp_hit_i   (probe_rsp_hit),
      .flt_query_valid_o (flt_valid),
      .flt_query_ready_i (flt_ready),
      .flt_query_o       (flt_query),
      .flt_member_valid_i(flt_member_valid),
      .flt_member_i      (flt_member),
      .mdpf_valid_o      (mdpf_valid),
      .mdpf_ready_i      (mdpf_ready),
      .mdpf_o            (mdpf),
      .idle_o            (idle),
      .probe_idle_o      (probe_idle),
      .obs_valid_o       (obs_valid),
      .obs_o             (obs),
      .obs_drop_valid_o  (obs_drop_valid),
      .obs_drop_count_o  (obs_drop_count),
      .pmu_o             (pmu)
  );

  // ===========================================================================
  // Stage built without the probe, driven only by its own case
  // ===========================================================================
  logic       bare_batch_valid;
  wry_batch_t bare_batch;
  logic       bare_pf_valid;
  logic       bare_pf_ready;
  wry_pf_t    bare_pf;
  logic       bare_credit;
  logic       bare_probe_valid;
  int         bare_probes = 0;

  wry_pfq #(
      .MDPF_EN (1'b1),
      .PROBE_EN(1'b0)
  ) u_bare (
      .clk_i             (clk),
      .clk_gated_i       (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .sampled_i         (1'b0),
      .part_fence_i      ('0),
      .batch_valid_i     (bare_batch_valid),
      .batch_i           (bare_batch),
      .pf_valid_o        (bare_pf_valid),
      .pf_ready_i        (bare_pf_ready),
      .pf_o              (bare_pf),
      .pf_credit_i       (bare_credit),
      .mmu_pf_valid_o    (),
      .mmu_pf_ready_i    (1'b1),
      .mmu_pf_o          (),
      .xlat_room_i       (1'b1),
      .probe_req_valid_o (bare_probe_valid),
      .probe_req_ready_i (1'b1),
      .probe_req_o       (),
      .probe_rsp_valid_i (1'b0),
      .probe_rsp_hit_i   (1'b0),
      .flt_query_valid_o (),
      .flt_query_ready_i (1'b0),
      .flt_query_o       (),
      .flt_member_valid_i(1'b0),
      .flt_member_i      (1'b0),
      .mdpf_valid_o      (),
      .mdpf_ready_i      (1'b0),
      .mdpf_o            (),
      .idle_o            (),
      .probe_idle_o      (),
      .obs_valid_o       (),
      .obs_o             (),
      .obs_drop_valid_o  (),
      .obs_drop_count_o  (),
      .pmu_o             ()
  );

  always @(posedge clk) begin
    if (rst_n && bare_probe_valid) bare_probes <= bare_probes + 1;
  end

  // ===========================================================================
  // Clocks, with the gate rule of the throttle unit
  // ===========================================================================
  logic sampled_next;
  logic gate_en_q;
  logic gate_latch;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_en_q <= 1'b1;
    end else begin
      gate_en_q <= !(sampled && sampled_next && idle && probe_idle);
    end
  end

  always @(negedge clk) gate_latch <= gate_en_q;
  assign clk_gated = clk & gate_latch;

  initial begin
    #(TIMEOUT_NS);
    $display("tb_pfq: time-out");
    $display("0 passed, 1 failed");
    $fatal(1);
  end

  // ===========================================================================
  // Independent hashes
  // ===========================================================================
  function automatic wry_flt_hash_t ref_flt_hash(wry_pf_t p, bit c);
    logic [41:0] x;
    x                      = {c, p.part, p.ns, p.line};
    ref_flt_hash.word      = x[8:0] ^ x[17:9] ^ x[26:18] ^ x[35:27] ^ {3'd0, x[41:36]};
    ref_flt_hash.bitpos[0] = x[5:0] ^ x[23:18] ^ x[40:35];
    ref_flt_hash.bitpos[1] = x[11:6] ^ x[29:24] ^ {x[34:30], x[17]};
    ref_flt_hash.bitpos[2] = x[17:12] ^ x[35:30] ^ x[10:5];
  endfunction

  function automatic logic [17:0] ref_row(wry_pf_t p, int size, bit c);
    logic [17:0] h;
    logic [37:0] l;
    l = p.line;
    h = l[17:0] ^ {l[26:18], l[35:27]} ^ {14'd0, c, p.ns, l[37:36]};
    for (int b = 0; b < 18; b++) begin
      if (b >= size) h[b] = 1'b0;
    end
    return h;
  endfunction

  function automatic logic [19:0] ref_key_tag(wry_pf_t p, bit c);
    logic [37:0] l;
    l = p.line;
    return l[37:18] ^ {l[7:0], l[17:8], p.ns, !c};
  endfunction

  // The filter model calls a line a key when this parity bit is set.
  function automatic bit ref_member(wry_flt_hash_t h);
    return ^{h.word, h.bitpos[0]};
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================
  typedef struct {
    wry_pf_t          pf;
    logic [SEQ_W-1:0] seq;
    int               offered;
    bit               xlat;
    logic [15:0]      ctx;
  } line_t;

  typedef struct {
    wry_xpf_t         xpf;
    logic [SEQ_W-1:0] seq;
    int               enq;
    bit               flushed;
  } xentry_t;

  typedef struct {
    wry_pf_t pf;
    bit      xlat;
    int      at;
    bit      off;
  } lookup_t;

  // Probe state: 0 none, 1 requested, 2 outstanding, 3 missed, 4 hit
  typedef struct {
    int               id;
    wry_pf_t          pf;
    logic [SEQ_W-1:0] seq;
    int               enq;
    bit               flushed;
    int               probe;
    bit               bare;
  } entry_t;

  typedef struct {
    int id;
    int due;
    bit hit;
  } probe_t;

  typedef struct {
    bit               valid;
    wry_pf_t          pf;
    logic [SEQ_W-1:0] seq;
    wry_pf_outcome_e  outcome;
    bit               xlat;
  } rec_t;

  localparam rec_t NO_REC = '{valid: 1'b0, pf: '0, seq: '0, outcome: PF_ISSUED, xlat: 1'b0};

  line_t   offered_q          [$];
  entry_t  queue_q            [$];
  wry_pf_t recent_line        [SETS][WAYS];
  bit      recent_xlat        [SETS][WAYS];
  logic    [15:0] recent_ctx  [SETS][WAYS];
  bit      recent_valid       [SETS][WAYS];
  xentry_t xq_q               [$];
  bit      xpres_valid;
  xentry_t xpres;
  rec_t    expect_xrec;
  int      xcount_by_outcome  [6];
  int      xpmu_count         [8];
  int      xlines_handled;
  int      xlines_lost;
  int      xlost_pmu;
  int      xissued_sampled;
  int      share_drops;
  int      xlookups_taken;
  int      both_set_inserts;
  int      recent_oldest      [SETS];
  wry_batch_t directed_q      [$];
  probe_t  l2_probe_q         [$];
  lookup_t lookup_q           [$];
  int      lookup_at_q        [$];
  lookup_t mdpf_exp_q         [$];
  bit      flt_answer_pending;
  lookup_t flt_answer_pf;

  int      cycle;
  int      errors;
  int      checks;
  int      next_id;
  int      model_outst;
  int      credits_last;
  int      withdrawals;
  int      idle_pulses;
  bit      exact_offer;
  int      limit_last;
  int      limit_before;
  bit      probe_last;
  rec_t    expect_rec;
  rec_t    expect_lane        [LANES];
  int      buffer_peak;
  int      must_retire_id;
  bit      prev_pf_valid;
  wry_pf_t prev_pf;
  bit      prev_pf_ready;
  int      eligible_run;
  int      outstanding;
  bit      req_seen;
  int      req_id;
  int      lookups_taken;
  int      mdpf_drops_seen;
  int      mdpf_withdrawn;
  int      mdpf_blocked;
  int      mdpf_off_share;
  int      count_by_outcome   [6];
  int      pmu_count          [8];
  int      lines_offered;
  int      lines_handled;
  int      lines_lost;
  int      recent_behind_hit;
  int      lost_expect;
  int      lost_pmu;

  // Stimulus knobs
  int      k_batch_pct;
  int      k_batch_max;
  int      k_addr_range;
  int      k_ready_pct;
  int      k_credit_pct;
  int      k_probe_min;
  int      k_probe_max;
  int      k_hit_pct;
  int      k_probe_ready_pct;
  int      k_flt_ready_pct;
  int      k_mdpf_ready_pct;
  bit      k_batches_on;
  bit      k_overflow;
  int      k_batch_min;
  int      k_xlat_pct;
  int      k_ctx_range;
  int      k_mmu_ready_pct;
  int      k_room_pct;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("tb_pfq: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic string pf_str(wry_pf_t p);
    return $sformatf("%0h/%0d/%0d", p.line, p.part, p.ns);
  endfunction

  // Lookups are made only for enabled partitions without a fence. After the
  // lookup only a disabled partition stops the prefetch, and a fenced one is
  // left to the cache.
  function automatic bit part_on(logic [PART_W-1:0] part);
    return cfg.part_en[part] && !fence[part];
  endfunction

  function automatic int find_entry(int id);
    foreach (queue_q[i]) begin
      if (queue_q[i].id == id) return i;
    end
    return -1;
  endfunction

  // Recent filter: low 16 line bits folded to the set, oldest line replaced
  function automatic int recent_set(wry_pf_t p);
    int set;
    set = 0;
    for (int i = 0; i < 16; i += SET_W) set = set ^ int'(p.line[i+:SET_W]);
    return set;
  endfunction

  // Entries hold the class, and translation entries the context as well
  function automatic bit in_recent(wry_pf_t p, bit c = 1'b0, logic [15:0] ctx = '0);
    int set;
    set = recent_set(p);
    for (int way = 0; way < WAYS; way++) begin
      if (recent_valid[set][way] && recent_line[set][way] == p && recent_xlat[set][way] == c &&
          (!c || recent_ctx[set][way] == ctx))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void recent_insert(wry_pf_t p, bit c = 1'b0, logic [15:0] ctx = '0);
    int set;
    set = recent_set(p);
    recent_line[set][recent_oldest[set]]  = p;
    recent_xlat[set][recent_oldest[set]]  = c;
    recent_ctx[set][recent_oldest[set]]   = ctx;
    recent_valid[set][recent_oldest[set]] = 1'b1;
    recent_oldest[set]                    = (recent_oldest[set] + 1) % WAYS;
  endfunction

  function automatic wry_pf_t xpf_line(wry_xpf_t x);
    return '{line: x.vpn, part: x.part, ns: x.ns};
  endfunction

  function automatic wry_xpf_t line_xpf(wry_pf_t p, logic [15:0] ctx);
    return '{vpn: p.line, ctx: ctx, part: p.part, ns: p.ns};
  endfunction

  // Translation check: filter, queue with its presented line, and the lines
  // enqueued earlier in the cycle, which the model has already queued
  function automatic bit is_xrecent(wry_xpf_t x);
    if (in_recent(xpf_line(x), 1'b1, x.ctx)) return 1'b1;
    if (xpres_valid && xpres.xpf == x) return 1'b1;
    foreach (xq_q[i]) begin
      if (xq_q[i].xpf == x) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Staleness in a cycle is judged by the limit of the cycle before
  function automatic bit stale_by(int enq, int at, int limit);
    return limit != 0 && (at - enq - 1) >= limit;
  endfunction

  function automatic bit xq_stale(xentry_t e);
    return stale_by(e.enq, cycle, limit_last);
  endfunction

  function automatic bit is_recent(wry_pf_t p);
    if (in_recent(p)) return 1'b1;
    foreach (queue_q[i]) begin
      if (queue_q[i].pf == p) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A line that is recent only because of a queued line whose probe hit
  function automatic bit behind_hit(wry_pf_t p);
    bit hit_copy;
    if (in_recent(p)) return 1'b0;
    hit_copy = 1'b0;
    foreach (queue_q[i]) begin
      if (queue_q[i].pf == p) begin
        if (queue_q[i].probe != 4) return 1'b0;
        hit_copy = 1'b1;
      end
    end
    return hit_copy;
  endfunction

  function automatic bit is_stale(entry_t e);
    return stale_by(e.enq, cycle, limit_last);
  endfunction

  function automatic bit probe_on();
    return cfg.probe_en;
  endfunction

  // ===========================================================================
  // Per-cycle check, run on the values before each rising edge
  // ===========================================================================
  function automatic void check_cycle();
    rec_t next_rec;
    bit   issue;
    bit   credit_held;
    int   idx;

    next_rec = NO_REC;
    issue    = pf_valid && pf_ready;

    // Line records of the previous cycle
    for (int lane = 0; lane < LANES; lane++) begin
      wry_obs_pf_rec_t r;
      r = obs.rec[lane];
      if (expect_lane[lane].valid || r.valid) begin
        checks++;
        if (!r.valid || !expect_lane[lane].valid || r.pf != expect_lane[lane].pf ||
            r.seq != expect_lane[lane].seq || r.outcome != expect_lane[lane].outcome ||
            obs.xlat[lane] != expect_lane[lane].xlat) begin
          fail($sformatf(
               "record %0d: expected valid %0d %s seq %0d outcome %0d class %0d, got valid %0d %s seq %0d outcome %0d class %0d",
               lane, expect_lane[lane].valid, pf_str(expect_lane[lane].pf), expect_lane[lane].seq,
               expect_lane[lane].outcome, expect_lane[lane].xlat, r.valid, pf_str(r.pf), r.seq,
               r.outcome, obs.xlat[lane]));
        end
      end
    end

    // Translation queue record of the previous cycle
    if (expect_xrec.valid || obs.rec[XLAT_REC].valid) begin
      wry_obs_pf_rec_t r;
      r = obs.rec[XLAT_REC];
      checks++;
      if (!r.valid || !expect_xrec.valid || r.pf != expect_xrec.pf || r.seq != expect_xrec.seq ||
          r.outcome != expect_xrec.outcome || !obs.xlat[XLAT_REC]) begin
        fail($sformatf(
             "record 5: expected valid %0d %s seq %0d outcome %0d, got valid %0d %s seq %0d outcome %0d class %0d",
             expect_xrec.valid, pf_str(expect_xrec.pf), expect_xrec.seq, expect_xrec.outcome,
             r.valid, pf_str(r.pf), r.seq, r.outcome, obs.xlat[XLAT_REC]));
      end
    end
    if (obs.rec[LANES].valid && obs.xlat[LANES]) fail("record 4 marked as translation");
    begin
      bit any;
      any = 1'b0;
      for (int r = 0; r < PFQ_OBS_RECS; r++) any |= obs.rec[r].valid;
      if (obs_valid != any) fail("obs_pf_valid_o differs from the record valid bits");
    end

    // Head record of the previous cycle
    if (expect_rec.valid) begin
      checks++;
      if (!obs.rec[LANES].valid || obs.rec[LANES].pf != expect_rec.pf ||
          obs.rec[LANES].seq != expect_rec.seq || obs.rec[LANES].outcome != expect_rec.outcome) begin
        fail($sformatf(
             "expected head record %s seq %0d outcome %0d, got valid %0d %s outcome %0d",
             pf_str(expect_rec.pf), expect_rec.seq, expect_rec.outcome, obs.rec[LANES].valid,
             pf_str(obs.rec[LANES].pf), obs.rec[LANES].outcome));
      end
      if (must_retire_id >= 0) fail("head retire and an issue in one cycle");
    end else if (obs.rec[LANES].valid) begin
      wry_obs_pf_rec_t head;
      head = obs.rec[LANES];
      idx = -1;
      foreach (queue_q[i]) begin
        if (idx < 0 && queue_q[i].pf == head.pf && queue_q[i].seq == head.seq) idx = i;
      end
      checks++;
      if (idx < 0) begin
        fail($sformatf("record %s outcome %0d for no queued line", pf_str(head.pf), head.outcome));
      end else begin
        if (idx != 0) fail("queue line retired out of order");
        case (head.outcome)
          PF_PROBE_HIT: if (queue_q[idx].probe != 4) fail("probe-hit drop without a hit");
          PF_FLUSHED: if (!queue_q[idx].flushed) fail("flush drop of an unmarked line");
          PF_STALE: begin
            if (!stale_by(queue_q[idx].enq, cycle - 1, limit_before)) begin
              fail("stale drop of a fresh line");
            end
            if (prev_pf_valid && prev_pf == head.pf) fail("stale drop of an offered line");
          end
          default: fail($sformatf("unexpected queue outcome %0d", head.outcome));
        endcase
        if (must_retire_id >= 0 && queue_q[idx].id != must_retire_id) begin
          fail("head that had to retire was kept");
        end
        count_by_outcome[head.outcome]++;
        queue_q.delete(idx);
      end
    end else if (must_retire_id >= 0) begin
      fail("head that had to retire was kept");
    end
    expect_rec     = NO_REC;
    must_retire_id = -1;

    // Input buffer: the batch of this cycle queues behind the waiting lines,
    // and what exceeds 32 waiting lines after four are handled is lost.
    lost_expect = 0;
    if (batch_valid && batch.count != 0) begin
      int n;
      int keep;
      n           = int'(batch.count);
      lost_expect = offered_q.size() + n - int'(LBUF_LINES + LANES);
      if (lost_expect < 0) lost_expect = 0;
      keep = n - lost_expect;
      for (int i = 0; i < keep; i++) begin
        offered_q.push_back('{pf: '{line: batch.line[i], part: batch.hdr.part, ns: batch.hdr.ns},
                            seq: batch.hdr.seq, offered: cycle, xlat: batch.hdr.xlat,
                            ctx: batch.hdr.ctx});
      end
      lines_offered += keep;
      if (batch.hdr.xlat) xlines_lost += lost_expect;
      else lines_lost += lost_expect;
    end
    if (lost_expect != 0 || obs_drop_valid) begin
      checks++;
      if (!obs_drop_valid || int'(obs_drop_count) != lost_expect) begin
        fail($sformatf(
             "expected %0d lines lost at the buffer, got valid %0d count %0d",
             lost_expect,
             obs_drop_valid,
             obs_drop_count
             ));
      end
    end

    // Request stability
    if (prev_pf_valid && !prev_pf_ready && pf_valid && pf != prev_pf) begin
      fail("prefetch request changed while waiting");
    end

    // Credits
    credit_held = model_outst < int'(cfg.credits);
    if (pf_valid && !credit_held) begin
      fail($sformatf("prefetch request with %0d outstanding of %0d credits", model_outst,
                     cfg.credits));
    end

    // Lines handled in this cycle, checked against the queue and filter as
    // they stand before this edge
    for (int lane = 0; lane < LANES; lane++) begin
      expect_lane[lane] = NO_REC;
    end
    for (int lane = 0; lane < LANES && offered_q.size() != 0; lane++) begin
      line_t l;
      checks++;
      l = offered_q.pop_front();
      if (l.xlat) begin
        wry_xpf_t x;
        x = line_xpf(l.pf, l.ctx);
        xlines_handled++;
        if (sampled_since(l.offered)) begin
          expect_lane[lane] = '{valid: 1'b1, pf: l.pf, seq: l.seq, outcome: PF_FLUSHED, xlat: 1'b1};
        end else if (is_xrecent(x)) begin
          expect_lane[lane] = '{valid: 1'b1, pf: l.pf, seq: l.seq, outcome: PF_RECENT, xlat: 1'b1};
        end else if (xq_q.size() + int'(xpres_valid) >= XLAT_LINES) begin
          expect_lane[lane] = '{
              valid: 1'b1, pf: l.pf, seq: l.seq, outcome: PF_QUEUE_FULL, xlat: 1'b1
          };
        end else begin
          xq_q.push_back('{xpf: x, seq: l.seq, enq: cycle, flushed: 1'b0});
        end
        if (expect_lane[lane].valid) xcount_by_outcome[expect_lane[lane].outcome]++;
        continue;
      end
      lines_handled++;
      if (sampled_since(l.offered)) begin
        expect_lane[lane] = '{valid: 1'b1, pf: l.pf, seq: l.seq, outcome: PF_FLUSHED, xlat: 1'b0};
      end else if (is_recent(l.pf)) begin
        expect_lane[lane] = '{valid: 1'b1, pf: l.pf, seq: l.seq, outcome: PF_RECENT, xlat: 1'b0};
        recent_behind_hit += int'(behind_hit(l.pf));
      end else if (queue_q.size() >= QUEUE_LINES) begin
        expect_lane[lane] = '{valid: 1'b1, pf: l.pf, seq: l.seq, outcome: PF_QUEUE_FULL, xlat: 1'b0};
      end else begin
        entry_t e;
        e.id      = next_id++;
        e.pf      = l.pf;
        e.seq     = l.seq;
        e.enq     = cycle;
        e.flushed = 1'b0;
        e.probe   = 0;
        e.bare    = 1'b0;
        queue_q.push_back(e);
      end
      if (expect_lane[lane].valid) count_by_outcome[expect_lane[lane].outcome]++;
    end
    if (offered_q.size() > buffer_peak) buffer_peak = offered_q.size();

    // Head that must retire now
    if (queue_q.size() != 0 && !issue && (queue_q[0].probe == 4 || queue_q[0].flushed || is_stale(
            queue_q[0]
        ))) begin
      must_retire_id = queue_q[0].id;
    end

    // A request withdrawn without a transfer must be dropped at once, also
    // in the first cycle of sampled mode. A new CREDITS value that leaves no
    // credit withdraws it too, and then the line stays at the head.
    if (prev_pf_valid && !prev_pf_ready && !pf_valid &&
        (must_retire_id < 0 || queue_q[0].pf != prev_pf)) begin
      if (!credit_held && queue_q.size() != 0 && queue_q[0].pf == prev_pf) begin
        withdrawals++;
        queue_q[0].bare = 1'b0;
        if (int'(cfg.credits) == credits_last) begin
          fail("request withdrawn for want of a credit without a CREDITS change");
        end
      end else begin
        fail("prefetch request withdrawn without a drop");
      end
    end

    // A line offered in the first cycle with the probe switched on is issued
    // unprobed while it stays offered. Once a CREDITS write withdraws it, or
    // when it was offered only while the probe was off, it is probed like
    // any other.
    if (pf_valid && probe_on() && !probe_last && queue_q.size() != 0 &&
        queue_q[0].pf == pf) begin
      queue_q[0].bare = 1'b1;
    end

    // Exact offer, for directed cases without sampled mode, fences or a
    // change of PROBE_EN under a waiting head. The request register is
    // loaded under the CREDITS value of the cycle before, so a raised value
    // is seen one cycle later.
    if (exact_offer) begin
      bit      want;
      wry_pf_t head;
      head = queue_q.size() != 0 ? queue_q[0].pf : wry_pf_t'('0);
      want = queue_q.size() != 0 && queue_q[0].enq < cycle && !queue_q[0].flushed &&
             !is_stale(queue_q[0]) && queue_q[0].probe != 4 &&
             (queue_q[0].probe == 3 || queue_q[0].bare ||
              (!probe_on() && queue_q[0].probe == 0)) &&
             credit_held && model_outst < credits_last;
      checks++;
      if (pf_valid != want || (want && pf != head)) begin
        fail($sformatf("request %0d %s, expected %0d %s with %0d outstanding of %0d credits",
                       pf_valid, pf_str(pf), want, pf_str(head), model_outst, cfg.credits));
      end
    end

    // Issue
    if (issue) begin
      checks++;
      if (queue_q.size() == 0) begin
        fail($sformatf("issue of %s with an empty queue", pf_str(pf)));
      end else begin
        entry_t e;
        e = queue_q.pop_front();
        if (e.pf != pf) fail($sformatf("issued %s, head is %s", pf_str(pf), pf_str(e.pf)));
        if (probe_on() && e.probe != 3 && !e.bare) fail("line issued before its probe missed");
        if (e.flushed) fail("flushed line issued");
        if ((sampled || fence[e.pf.part]) &&
            !(prev_pf_valid && !prev_pf_ready && prev_pf == e.pf)) begin
          fail("line issued as sampled mode or its fence began, without an earlier offer");
        end
        if (is_stale(e)) fail("stale line issued");
        next_rec = '{valid: 1'b1, pf: e.pf, seq: e.seq, outcome: PF_ISSUED, xlat: 1'b0};
        count_by_outcome[PF_ISSUED]++;
        recent_insert(e.pf);
        if (cfg.mdpf_en && part_on(e.pf.part)) begin
          lookup_q.push_back('{pf: e.pf, xlat: 1'b0, at: cycle, off: 1'b0});
          lookup_at_q.push_back(cycle);
        end
      end
    end
    expect_rec = next_rec;

    // Translation port: the presented line must be exactly the model's
    checks++;
    if (mmu_pf_valid != xpres_valid) begin
      fail($sformatf("translation prefetch valid %0d, expected %0d", mmu_pf_valid, xpres_valid));
    end else if (mmu_pf_valid && mmu_pf != xpres.xpf) begin
      fail($sformatf("translation prefetch %0h/%0h, expected %0h/%0h", mmu_pf.vpn, mmu_pf.ctx,
                     xpres.xpf.vpn, xpres.xpf.ctx));
    end
    begin
      bit      transfer;
      bit      presented;
      xentry_t taken;
      transfer    = xpres_valid && mmu_pf_ready;
      presented   = 1'b0;
      expect_xrec = NO_REC;
      taken       = xpres;

      // Transfer, inserted and looked up in full mode only, after a data
      // issue of the same cycle
      if (transfer) begin
        expect_xrec = '{valid: 1'b1, pf: xpf_line(taken.xpf), seq: taken.seq, outcome: PF_ISSUED,
                        xlat: 1'b1};
        xcount_by_outcome[PF_ISSUED]++;
        if (sampled) begin
          xissued_sampled++;
        end else begin
          if (issue && recent_set(pf) == recent_set(xpf_line(taken.xpf))) both_set_inserts++;
          recent_insert(xpf_line(taken.xpf), 1'b1, taken.xpf.ctx);
          if (cfg.mdpf_en && part_on(taken.xpf.part)) begin
            lookup_q.push_back('{pf: xpf_line(taken.xpf), xlat: 1'b1, at: cycle, off: 1'b0});
            lookup_at_q.push_back(cycle);
          end
        end
      end

      // Next line, examined once it was in the queue at the start of the cycle
      if (xq_q.size() != 0 && xq_q[0].enq < cycle) begin
        xentry_t e;
        bit      flushed;
        bit      stale;
        e       = xq_q[0];
        flushed = e.flushed || sampled || fence[e.xpf.part];
        stale   = xq_stale(e);
        if (flushed || stale) begin
          if (!transfer) begin
            expect_xrec = '{valid: 1'b1, pf: xpf_line(e.xpf), seq: e.seq,
                            outcome: flushed ? PF_FLUSHED : PF_STALE, xlat: 1'b1};
            xcount_by_outcome[expect_xrec.outcome]++;
            void'(xq_q.pop_front());
          end
        end else if (!xpres_valid || transfer) begin
          xpres     = xq_q.pop_front();
          presented = 1'b1;
        end
      end
      if (presented) xpres_valid = 1'b1;
      else if (transfer) xpres_valid = 1'b0;

      foreach (xq_q[i]) begin
        if (sampled || fence[xq_q[i].xpf.part]) xq_q[i].flushed = 1'b1;
      end
    end

    // Issue progress: an eligible head with a credit is offered within a cycle.
    // A line whose probe is in flight waits for the answer, also when the
    // probe has been switched off. The credit must be held under the CREDITS
    // value of the cycle before as well, since the request is registered.
    if (queue_q.size() != 0 && credit_held && model_outst < credits_last &&
        !queue_q[0].flushed && !is_stale(queue_q[0]) &&
        (queue_q[0].probe == 3 || (!probe_on() && queue_q[0].probe == 0)) && !sampled &&
        fence == '0) begin
      eligible_run++;
      if (eligible_run > 2 && !pf_valid) fail("eligible head not offered");
    end else begin
      eligible_run = 0;
    end

    // Probe requests
    if (probe_req_valid && !req_seen) begin
      int first;
      first = -1;
      foreach (queue_q[i]) begin
        if (first < 0 && queue_q[i].probe == 0 && !queue_q[i].bare) first = i;
      end
      checks++;
      if (!probe_on()) fail("probe request while the probe is off");
      if (first < 0) begin
        fail($sformatf("probe request %s with no line to probe", pf_str(probe_req)));
        req_id = -1;
      end else begin
        if (queue_q[first].pf != probe_req) begin
          fail($sformatf("probe of %s, expected %s", pf_str(probe_req), pf_str(queue_q[first].pf)));
        end
        queue_q[first].probe = 1;
        req_id = queue_q[first].id;
      end
      req_seen = 1'b1;
    end
    if (probe_req_valid && probe_req_ready) begin
      int due;
      idx = find_entry(req_id);
      if (idx >= 0) queue_q[idx].probe = 2;
      due = cycle + k_probe_min + ($urandom % (k_probe_max - k_probe_min + 1));
      if (l2_probe_q.size() != 0 && due <= l2_probe_q[$].due) due = l2_probe_q[$].due + 1;
      l2_probe_q.push_back('{id: req_id, due: due, hit: ($urandom % 100) < k_hit_pct});
      outstanding++;
      if (outstanding > MAX_PROBES) fail("more than four probes outstanding");
      req_seen = 1'b0;
    end
    if (probe_rsp_valid) begin
      probe_t p;
      p = l2_probe_q.pop_front();
      outstanding--;
      idx = find_entry(p.id);
      if (idx >= 0) queue_q[idx].probe = p.hit ? 4 : 3;
    end

    // Flush marks
    foreach (queue_q[i]) begin
      if (sampled || fence[queue_q[i].pf.part]) queue_q[i].flushed = 1'b1;
    end

    // Prefetches outstanding in the next cycle. A pulse returns one only if
    // one was outstanding at the start of the cycle.
    if (pf_credit && model_outst != 0) model_outst--;
    else if (pf_credit) idle_pulses++;
    if (issue) model_outst++;

    // Metadata prefetch of a disabled partition
    checks++;
    if (mdpf_valid && !cfg.part_en[mdpf.part]) begin
      fail($sformatf("metadata prefetch offered for partition %0d while disabled", mdpf.part));
    end
    if (mdpf_valid && mdpf.xlat && !xlat_room) fail("translation metadata prefetch without room");
    if (mdpf_exp_q.size() != 0 && (!cfg.part_en[mdpf_exp_q[0].pf.part] || mdpf_exp_q[0].off)) begin
      if (mdpf_exp_q[0].at < cycle && mdpf_exp_q[0].xlat && !xlat_room && mdpf_ready) begin
        mdpf_off_share++;
      end
      void'(mdpf_exp_q.pop_front());
      mdpf_withdrawn++;
    end else if (mdpf_exp_q.size() != 0 && mdpf_exp_q[0].at < cycle && mdpf_exp_q[0].xlat &&
                 !xlat_room && mdpf_ready) begin
      // Share full in a cycle the cache would take it
      checks++;
      if (mdpf_valid) fail("translation metadata prefetch offered while the share is full");
      void'(mdpf_exp_q.pop_front());
      share_drops++;
    end

    // Key lookups and metadata prefetches
    if (flt_answer_pending) begin
      if (ref_member(ref_flt_hash(flt_answer_pf.pf, flt_answer_pf.xlat))) begin
        if (cfg.part_en[flt_answer_pf.pf.part]) begin
          mdpf_exp_q.push_back('{pf: flt_answer_pf.pf, xlat: flt_answer_pf.xlat, at: cycle,
                                 off: 1'b0});
        end
        else mdpf_blocked++;
      end
      flt_answer_pending = 1'b0;
    end
    if (flt_valid && flt_ready) begin
      int skip;
      // An older lookup of the same line may have been dropped by the unit
      // and still be listed here, so the first one still within its wait is
      // taken.
      skip = -1;
      foreach (lookup_q[i]) begin
        if (skip < 0 && ref_flt_hash(lookup_q[i].pf, lookup_q[i].xlat) == flt_query &&
            cycle - lookup_at_q[i] - 1 < int'(cfg.mdpf_wait)) begin
          skip = i;
        end
      end
      foreach (lookup_q[i]) begin
        if (skip < 0 && ref_flt_hash(lookup_q[i].pf, lookup_q[i].xlat) == flt_query) skip = i;
      end
      checks++;
      if (skip < 0) begin
        fail("filter query for no issued line");
      end else begin
        mdpf_drops_seen += skip;
        flt_answer_pf = lookup_q[skip];
        if (cycle - lookup_at_q[skip] - 1 >= int'(cfg.mdpf_wait))
          fail("lookup granted after its wait");
        for (int i = 0; i <= skip; i++) begin
          void'(lookup_q.pop_front());
          void'(lookup_at_q.pop_front());
        end
        flt_answer_pending = 1'b1;
        lookups_taken++;
        if (flt_answer_pf.xlat) xlookups_taken++;
      end
    end
    if (mdpf_valid && mdpf_ready) begin
      checks++;
      if (int'(mdpf.row) >= (1 << int'(cfg.part_size[mdpf.part]))) begin
        fail($sformatf("metadata prefetch of row %0d outside the %0d rows of partition %0d",
                       mdpf.row, 1 << int'(cfg.part_size[mdpf.part]), mdpf.part));
      end
      if (mdpf_exp_q.size() == 0) begin
        fail("metadata prefetch with no member lookup");
      end else begin
        lookup_t m;
        wry_pf_t p;
        m = mdpf_exp_q.pop_front();
        p = m.pf;
        if (mdpf.op != MD_MDPF || mdpf.xlat != m.xlat || mdpf.part != p.part || mdpf.ns != p.ns ||
            mdpf.row != ref_row(p, int'(cfg.part_size[p.part]), m.xlat) ||
            mdpf.key_tag != ref_key_tag(p, m.xlat)) begin
          fail($sformatf("metadata prefetch fields wrong for %s class %0d", pf_str(p), m.xlat));
        end
      end
    end

    // A partition disabled while its prefetches wait loses them all, also
    // when it is enabled again before they reach the head
    foreach (mdpf_exp_q[i]) begin
      if (!cfg.part_en[mdpf_exp_q[i].pf.part]) mdpf_exp_q[i].off = 1'b1;
    end

    // Counter pulses
    pmu_count[0] += int'(pmu.candidate);
    pmu_count[1] += int'(pmu.filt_recent);
    pmu_count[2] += int'(pmu.drop_full);
    pmu_count[3] += int'(pmu.drop_probe);
    pmu_count[4] += int'(pmu.drop_stale);
    pmu_count[5] += int'(pmu.issued);
    pmu_count[6] += int'(pmu.mdpf_sent);
    pmu_count[7] += int'(pmu.mdpf_drop);
    lost_pmu += int'(pmu.drop_overflow);
    xpmu_count[0] += int'(pmu.x_candidate);
    xpmu_count[1] += int'(pmu.x_recent);
    xpmu_count[2] += int'(pmu.x_drop_full);
    xpmu_count[4] += int'(pmu.x_drop_stale);
    xpmu_count[5] += int'(pmu.x_issued);
    xpmu_count[6] += int'(pmu.x_share_drop);
    xlost_pmu += int'(pmu.x_drop_overflow);

    prev_pf_ready = pf_ready;
    prev_pf_valid = pf_valid;
    prev_pf       = pf;
    limit_before  = limit_last;
    limit_last    = int'(cfg.stale_limit);
    credits_last  = int'(cfg.credits);
    probe_last    = cfg.probe_en;
  endfunction

  // Sampled history, for lines waiting in the buffer
  int sampled_cycles[$];

  function automatic bit sampled_since(int from);
    foreach (sampled_cycles[i]) begin
      if (sampled_cycles[i] >= from) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  logic [SEQ_W-1:0] seq_q;
  int               pending_lines;

  function automatic wry_pf_t random_pf();
    wry_pf_t p;
    p.line = LINE_W'(32'h1000 + ($urandom % k_addr_range));
    p.part = PART_W'($urandom % NUM_PART);
    p.ns   = 1'b1;
    return p;
  endfunction

  task automatic drive_cycle();
    int      n;
    wry_pf_t lines[$];

    // Batches, kept within the line buffer unless overflow is allowed
    batch_valid <= 1'b0;
    pending_lines = offered_q.size();
    if (directed_q.size() != 0) begin
      batch_valid <= 1'b1;
      batch       <= directed_q.pop_front();
    end else if (k_batches_on && !sampled && ($urandom % 100) < k_batch_pct) begin
      n = k_batch_min + ($urandom % (k_batch_max - k_batch_min + 1));
      if (pending_lines + n <= LBUF_LINES || k_overflow) begin
        wry_batch_t b;
        b = '0;
        while (lines.size() < n) begin
          wry_pf_t p;
          bit      dup;
          p   = random_pf();
          dup = 1'b0;
          if (lines.size() != 0) p.part = lines[0].part;
          foreach (lines[i]) if (lines[i] == p) dup = 1'b1;
          if (!dup) lines.push_back(p);
        end
        b.hdr.seq  = seq_q;
        b.hdr.part = lines[0].part;
        b.hdr.ns   = lines[0].ns;
        b.count    = PICK_CNT_W'(n);
        foreach (lines[i]) b.line[i] = lines[i].line;
        if (($urandom % 100) < k_xlat_pct) begin
          b.hdr.xlat = 1'b1;
          b.hdr.ctx  = PC_HASH_W'(16'h0A00 + ($urandom % k_ctx_range));
        end else begin
          b.hdr.ctx = PC_HASH_W'($urandom);
        end
        seq_q++;
        batch_valid <= 1'b1;
        batch       <= b;
      end
    end

    pf_ready        <= ($urandom % 100) < k_ready_pct;
    pf_credit       <= ($urandom % 100) < k_credit_pct;
    probe_req_ready <= ($urandom % 100) < k_probe_ready_pct;
    flt_ready       <= ($urandom % 100) < k_flt_ready_pct;
    mdpf_ready      <= ($urandom % 100) < k_mdpf_ready_pct;
    mmu_pf_ready    <= ($urandom % 100) < k_mmu_ready_pct;
    xlat_room       <= ($urandom % 100) < k_room_pct;

    // Probe answers in order, one per cycle
    if (l2_probe_q.size() != 0 && l2_probe_q[0].due <= cycle + 1) begin
      probe_rsp_valid <= 1'b1;
      probe_rsp_hit   <= l2_probe_q[0].hit;
    end else begin
      probe_rsp_valid <= 1'b0;
      probe_rsp_hit   <= 1'b0;
    end

    // Filter answer one cycle after a grant
    flt_member_valid <= flt_valid && flt_ready;
    flt_member       <= ref_member(flt_query);
  endtask

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  // The model and the stimulus run once per edge in their own process, and
  // step() waits for it. Inlined into step(), they would be copied into each
  // of its many call sites, which takes Verilator minutes to build.
  bit   driver_on;
  event stepped;

  // A timed process rather than an always block, so that a waiting scenario
  // resumes before the nonblocking writes of the edge land
  initial begin
    forever begin
      @(posedge clk);
      if (driver_on) begin
        if (sampled) sampled_cycles.push_back(cycle);
        check_cycle();
        sampled <= sampled_next;
        drive_cycle();
        cycle++;
        ->stepped;
      end
    end
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic set_defaults();
    k_batch_pct       = 30;
    k_batch_min       = 1;
    k_batch_max       = 4;
    k_addr_range      = 4096;
    k_ready_pct       = 80;
    k_credit_pct      = 30;
    k_probe_min       = 1;
    k_probe_max       = 3;
    k_hit_pct         = 10;
    k_probe_ready_pct = 90;
    k_flt_ready_pct   = 70;
    k_mdpf_ready_pct  = 80;
    k_batches_on      = 1'b1;
    k_overflow        = 1'b0;
    k_xlat_pct        = 25;
    k_ctx_range       = 3;
    k_mmu_ready_pct   = 70;
    k_room_pct        = 70;
  endtask

  task automatic drain(string name);
    int n;
    k_batches_on      = 1'b0;
    k_ready_pct       = 100;
    k_credit_pct      = 50;
    k_probe_ready_pct = 100;
    k_flt_ready_pct   = 100;
    k_mdpf_ready_pct  = 100;
    k_mmu_ready_pct   = 100;
    k_room_pct        = 100;
    sampled_next      = 1'b0;
    fence       <= '0;
    cfg.part_en <= '1;
    n = 0;
    while ((directed_q.size() != 0 || offered_q.size() != 0 || queue_q.size() != 0 ||
            l2_probe_q.size() != 0 || xq_q.size() != 0 || xpres_valid ||
            mdpf_exp_q.size() != 0 || !idle || !probe_idle) && n < DRAIN_MAX) begin
      step();
      n++;
    end
    repeat (8) step();
    checks++;
    if (n >= DRAIN_MAX) begin
      fail($sformatf(
           "%s: did not drain (%0d offered, %0d queued)", name, offered_q.size(), queue_q.size()));
      offered_q.delete();
      queue_q.delete();
      xq_q.delete();
    end
    set_defaults();
  endtask

  task automatic run_phase(string name, int cycles);
    int errors_before;
    errors_before = errors;
    repeat (cycles) step();
    drain(name);
    $display("tb_pfq: %-14s %0d lines, %0d errors", name, lines_offered, errors - errors_before);
  endtask

  // ===========================================================================
  // Directed latency case
  // ===========================================================================
  task automatic latency_case();
    wry_batch_t b;
    int         start;
    int         rise_probe;
    int         rise_pf;

    k_batches_on = 1'b0;
    k_ready_pct  = 100;
    k_probe_min  = 1;
    k_probe_max  = 1;
    k_hit_pct    = 0;
    k_credit_pct = 0;
    k_probe_ready_pct = 100;
    repeat (4) step();

    b          = '0;
    b.hdr.seq  = 16'h77;
    b.hdr.part = 2'd1;
    b.hdr.ns   = 1'b1;
    b.count    = 5'd2;
    b.line[0]  = 38'h5_0000;
    b.line[1]  = 38'h5_0040;

    // Batch driven by hand over the idle one of the step
    step();
    batch_valid <= 1'b1;
    batch       <= b;
    start      = cycle;
    rise_probe = -1;
    rise_pf    = -1;
    repeat (10) begin
      step();
      if (probe_req_valid && rise_probe < 0) rise_probe = cycle - 1 - start;
      if (pf_valid && rise_pf < 0) rise_pf = cycle - 1 - start;
    end
    checks++;
    if (rise_probe != 1 || rise_pf != 3) begin
      fail($sformatf(
           "latency: probe request after %0d cycles, prefetch after %0d", rise_probe, rise_pf));
    end
    drain("latency");
    $display("tb_pfq: %-14s probe after %0d, prefetch after %0d cycles", "latency", rise_probe,
             rise_pf);
  endtask

  // ===========================================================================
  // Held request at sampled-mode entry or at a fence
  // ===========================================================================
  // One line, probe off, held by pf_ready low for four cycles. Sampled mode
  // or a fence of its partition then begins with pf_ready at ready_at_start.
  task automatic held_case(string name, bit use_fence, bit ready_at_start);
    wry_pf_t lines[$];
    int      issued_before;
    int      flushed_before;
    int      errors_before;
    int      held;
    int      waited;
    errors_before = errors;
    k_batches_on  = 1'b0;
    k_ready_pct   = 0;
    k_credit_pct  = 0;
    repeat (4) step();

    issued_before  = count_by_outcome[PF_ISSUED];
    flushed_before = count_by_outcome[PF_FLUSHED];
    lines.push_back('{line: LINE_W'(32'h00A1_0000 + 64 * seq_q), part: 2'd3, ns: 1'b1});
    directed_q.push_back(make_batch(lines));
    held   = 0;
    waited = 0;
    while (held < 4 && waited < 40) begin
      step();
      held   = pf_valid ? held + 1 : 0;
      waited++;
    end
    checks++;
    if (held < 4) fail($sformatf("%s: request not held", name));

    // Start in the cycle after the next edge, with pf_ready set for it
    k_ready_pct = ready_at_start ? 100 : 0;
    if (use_fence) begin
      step();
      fence <= 4'b1000;
      k_ready_pct = 0;
      step();
      fence <= '0;
    end else begin
      sampled_next = 1'b1;
      step();
      k_ready_pct = 0;
      step();
      repeat (6) step();
      sampled_next = 1'b0;
    end
    drain(name);
    k_batches_on = 1'b0;

    checks++;
    if (count_by_outcome[PF_ISSUED] - issued_before != int'(ready_at_start) ||
        count_by_outcome[PF_FLUSHED] - flushed_before != int'(!ready_at_start)) begin
      fail($sformatf("%s: %0d issued, %0d flushed, expected %0d issued", name,
                     count_by_outcome[PF_ISSUED] - issued_before,
                     count_by_outcome[PF_FLUSHED] - flushed_before, ready_at_start));
    end
    $display("tb_pfq: %-14s %0d issued, %0d flushed, %0d errors", name,
             count_by_outcome[PF_ISSUED] - issued_before,
             count_by_outcome[PF_FLUSHED] - flushed_before, errors - errors_before);
  endtask

  // ===========================================================================
  // ISSUE writes under a held request
  // ===========================================================================
  function automatic int queued_at(wry_pf_t p);
    foreach (queue_q[i]) if (queue_q[i].pf == p) return queue_q[i].enq;
    return -1;
  endfunction

  // An ISSUE write of the limit, 16 credits and MDPF_WAIT 16, seen by the
  // unit from the next cycle
  task automatic issue_write(int limit, bit ready);
    cfg.stale_limit <= 8'(limit);
    cfg.credits     <= 5'd16;
    cfg.mdpf_wait   <= 8'd16;
    pf_ready        <= ready;
    step();
  endtask

  // One line, probe off and no limit, held by pf_ready low for a given number
  // of cycles. The limit is then lowered, and pf_ready is high or low in the
  // first cycle of the write. The line must stay up in that cycle and then
  // fall with its drop. A second line, when asked for, is handled two cycles
  // before the write and is offered after the drop.
  task automatic lowered_case(string name, int limit, int held_for, bit second, bit ready_first);
    wry_pf_t first;
    wry_pf_t next;
    wry_pf_t lines[$];
    int      issued_before;
    int      stale_before;
    int      errors_before;
    int      waited;
    errors_before = errors;
    k_batches_on  = 1'b0;
    k_ready_pct   = 0;
    k_credit_pct  = 0;
    cfg.stale_limit <= 8'd0;
    repeat (4) step();

    issued_before = count_by_outcome[PF_ISSUED];
    stale_before  = count_by_outcome[PF_STALE];
    first = '{line: LINE_W'(38'h32_0a56_ca9b + 64 * seq_q), part: 2'd1, ns: 1'b1};
    next  = '{line: LINE_W'(38'h1a_8615_613d + 64 * seq_q), part: 2'd1, ns: 1'b1};
    lines.push_back(first);
    directed_q.push_back(make_batch(lines));
    waited = 0;
    while (!(pf_valid && pf == first) && waited < 20) begin
      step();
      waited++;
    end
    repeat (held_for - (second ? 3 : 1)) step();
    if (second) begin
      lines.delete();
      lines.push_back(next);
      directed_q.push_back(make_batch(lines));
      repeat (2) step();
    end

    issue_write(limit, ready_first);
    checks++;
    if (!pf_valid || pf != first) fail($sformatf("%s: request not held in the write cycle", name));
    step();
    checks++;
    if (!ready_first && pf_valid) fail($sformatf("%s: stale request still up", name));
    if (second) begin
      step();
      checks++;
      if (!pf_valid || pf != next) fail($sformatf("%s: second line not offered", name));
    end
    repeat (4) step();
    drain(name);
    k_batches_on = 1'b0;
    cfg.stale_limit <= 8'd0;

    checks++;
    if (count_by_outcome[PF_ISSUED] - issued_before != int'(ready_first) + int'(second) ||
        count_by_outcome[PF_STALE] - stale_before != int'(!ready_first)) begin
      fail($sformatf("%s: %0d issued, %0d stale", name,
                     count_by_outcome[PF_ISSUED] - issued_before,
                     count_by_outcome[PF_STALE] - stale_before));
    end
    $display("tb_pfq: %-14s %0d issued, %0d stale, %0d errors", name,
             count_by_outcome[PF_ISSUED] - issued_before,
             count_by_outcome[PF_STALE] - stale_before, errors - errors_before);
  endtask

  // A held line turns stale under a limit of 20 in the first cycle of a write
  // that raises the limit. The request falls as the line is judged by the
  // old limit, so the line must be dropped in that cycle.
  task automatic raised_case(string name, int limit);
    wry_pf_t first;
    wry_pf_t lines[$];
    int      stale_before;
    int      errors_before;
    int      enq;
    int      waited;
    errors_before = errors;
    k_batches_on  = 1'b0;
    k_ready_pct   = 0;
    k_credit_pct  = 0;
    cfg.stale_limit <= 8'd20;
    repeat (4) step();

    stale_before = count_by_outcome[PF_STALE];
    first = '{line: LINE_W'(38'h07_7c00_0040 + 64 * seq_q), part: 2'd2, ns: 1'b1};
    lines.push_back(first);
    directed_q.push_back(make_batch(lines));
    enq    = -1;
    waited = 0;
    while (enq < 0 && waited < 20) begin
      step();
      enq = queued_at(first);
      waited++;
    end
    while (cycle < enq + 21) step();
    checks++;
    if (!pf_valid || pf != first) fail($sformatf("%s: request not up before the write", name));

    issue_write(limit, 1'b0);
    checks++;
    if (pf_valid) fail($sformatf("%s: request up after the old limit", name));
    repeat (4) step();
    drain(name);
    k_batches_on = 1'b0;
    cfg.stale_limit <= 8'd0;

    checks++;
    if (count_by_outcome[PF_STALE] - stale_before != 1) begin
      fail($sformatf("%s: %0d stale", name, count_by_outcome[PF_STALE] - stale_before));
    end
    $display("tb_pfq: %-14s %0d stale, %0d errors", name,
             count_by_outcome[PF_STALE] - stale_before, errors - errors_before);
  endtask

  // Line x is probed, and its request is held while the probe is switched
  // off, so line y behind it stays unprobed. The probe of x then hits, y is
  // offered, and the probe is switched on with pf_ready low. y must stay up
  // and is issued unprobed.
  task automatic probe_on_case();
    wry_pf_t lines[$];
    int      issued_before;
    int      hits_before;
    int      errors_before;
    int      waited;
    errors_before     = errors;
    k_batches_on      = 1'b0;
    k_ready_pct       = 0;
    k_credit_pct      = 0;
    k_probe_ready_pct = 0;
    k_hit_pct         = 100;
    cfg.probe_en <= 1'b1;
    repeat (4) step();

    issued_before = count_by_outcome[PF_ISSUED];
    hits_before   = count_by_outcome[PF_PROBE_HIT];
    lines.push_back('{line: LINE_W'(38'h02_5100_0000 + 64 * seq_q), part: 2'd0, ns: 1'b1});
    lines.push_back('{line: LINE_W'(38'h02_5100_1000 + 64 * seq_q), part: 2'd0, ns: 1'b1});
    directed_q.push_back(make_batch(lines));
    repeat (4) step();
    cfg.probe_en <= 1'b0;
    repeat (2) step();
    k_probe_ready_pct = 100;
    waited = 0;
    while (!(pf_valid && pf == lines[1]) && waited < 40) begin
      step();
      waited++;
    end
    repeat (3) step();
    checks++;
    if (!pf_valid || pf != lines[1]) fail("probe on: second line not offered");

    cfg.probe_en <= 1'b1;
    repeat (6) begin
      step();
      checks++;
      if (!pf_valid || pf != lines[1]) fail("probe on: request not held");
    end
    k_ready_pct = 100;
    repeat (4) step();
    drain("probe on");
    k_batches_on = 1'b0;

    checks++;
    if (count_by_outcome[PF_ISSUED] - issued_before != 1 ||
        count_by_outcome[PF_PROBE_HIT] - hits_before != 1) begin
      fail($sformatf("probe on: %0d issued, %0d probe hits",
                     count_by_outcome[PF_ISSUED] - issued_before,
                     count_by_outcome[PF_PROBE_HIT] - hits_before));
    end
    $display("tb_pfq: %-14s %0d issued, %0d probe hits, %0d errors", "probe on",
             count_by_outcome[PF_ISSUED] - issued_before,
             count_by_outcome[PF_PROBE_HIT] - hits_before, errors - errors_before);
  endtask

  // ===========================================================================
  // Credits across ISSUE writes
  // ===========================================================================
  // pf_ready and pf_credit are driven for the cycle that begins at the edge
  // just taken. The knobs stay at zero, so these writes win over the driver.
  task automatic cycle_with(bit ready, bit credit);
    pf_ready  <= ready;
    pf_credit <= credit;
    step();
  endtask

  function automatic void expect_offer(string name, bit valid, wry_pf_t line = '0);
    checks++;
    if (pf_valid != valid || (valid && pf != line)) begin
      fail($sformatf("%s: request %0d %s, expected %0d %s", name, pf_valid, pf_str(pf), valid,
                     pf_str(line)));
    end
  endfunction

  function automatic wry_pf_t credit_line(int n);
    return '{line: LINE_W'(38'h2c_4400_0000 + 38'h1040 * (64 * seq_q + n)), part: 2'd1, ns: 1'b1};
  endfunction

  task automatic credit_lines(int n, output wry_pf_t lines[$]);
    lines.delete();
    for (int i = 0; i < n; i++) lines.push_back(credit_line(i));
    directed_q.push_back(make_batch(lines));
  endtask

  // Pulses until nothing is outstanding
  task automatic return_credits();
    int n;
    n = 0;
    while (model_outst != 0 && n < 40) begin
      cycle_with(1'b0, 1'b1);
      n++;
    end
    cycle_with(1'b0, 1'b0);
  endtask

  // Steps with pf_ready high and no pulse until the model holds the given
  // number outstanding
  task automatic issue_until(int outst);
    int n;
    n = 0;
    while (model_outst < outst && n < 40) begin
      cycle_with(1'b1, 1'b0);
      n++;
    end
  endtask

  task automatic credit_setup(int credits);
    exact_offer  = 1'b1;
    k_batches_on = 1'b0;
    k_ready_pct  = 0;
    k_credit_pct = 0;
    cfg.probe_en    <= 1'b0;
    cfg.stale_limit <= 8'd0;
    cfg.credits     <= 5'(credits);
    repeat (2) cycle_with(1'b0, 1'b0);
    return_credits();
  endtask

  task automatic credit_done(string name, int errors_before, int issued_before, int issued,
                             int stale_before, int stale);
    exact_offer = 1'b0;
    return_credits();
    cfg.credits     <= 5'd16;
    cfg.stale_limit <= 8'd0;
    cfg.mdpf_wait   <= 8'd16;
    drain(name);
    k_batches_on = 1'b0;
    expect_delta({name, ": issued"}, count_by_outcome[PF_ISSUED] - issued_before, issued);
    expect_delta({name, ": stale"}, count_by_outcome[PF_STALE] - stale_before, stale);
    $display("tb_pfq: %-14s %0d issued, %0d stale, %0d errors", name,
             count_by_outcome[PF_ISSUED] - issued_before,
             count_by_outcome[PF_STALE] - stale_before, errors - errors_before);
  endtask

  // CREDITS 4 with four prefetches outstanding. Two writes of other ISSUE
  // fields, one with the fifth line waiting for a credit and one with it
  // held, change neither. The fifth line comes in its own batch, because the
  // queue of the layout size set holds only four.
  task automatic credit_same_case();
    wry_pf_t lines[$];
    wry_pf_t more[$];
    int      issued_before;
    int      stale_before;
    int      errors_before;
    int      withdrawn_before;
    errors_before    = errors;
    issued_before    = count_by_outcome[PF_ISSUED];
    stale_before     = count_by_outcome[PF_STALE];
    withdrawn_before = withdrawals;
    credit_setup(4);

    credit_lines(4, lines);
    issue_until(4);
    credit_lines(1, more);
    lines.push_back(more[0]);
    repeat (4) cycle_with(1'b1, 1'b0);
    expect_offer("credit same", 1'b0);

    cfg.stale_limit <= 8'd100;
    cfg.mdpf_wait   <= 8'd20;
    repeat (8) begin
      cycle_with(1'b1, 1'b0);
      expect_offer("credit same, waiting line after the write", 1'b0);
    end

    cycle_with(1'b0, 1'b1);
    cycle_with(1'b0, 1'b0);
    expect_offer("credit same, after one returned credit", 1'b1, lines[4]);
    cfg.stale_limit <= 8'd0;
    cfg.mdpf_wait   <= 8'd16;
    repeat (8) begin
      cycle_with(1'b0, 1'b0);
      expect_offer("credit same, held line after the write", 1'b1, lines[4]);
    end
    cycle_with(1'b1, 1'b0);
    expect_offer("credit same, issue", 1'b1, lines[4]);
    expect_delta("credit same: withdrawals", withdrawals - withdrawn_before, 0);
    credit_done("credit same", errors_before, issued_before, 5, stale_before, 0);
  endtask

  // Three outstanding under CREDITS 3, so the fourth line waits. CREDITS 4
  // raises it, and CREDITS 3, written while it is held and pf_ready is high,
  // withdraws it. CREDITS 2 then needs two returned credits before the same
  // line is offered again.
  task automatic credit_lower_case();
    wry_pf_t lines[$];
    int      issued_before;
    int      stale_before;
    int      errors_before;
    int      withdrawn_before;
    errors_before = errors;
    issued_before = count_by_outcome[PF_ISSUED];
    stale_before  = count_by_outcome[PF_STALE];
    credit_setup(3);

    credit_lines(4, lines);
    issue_until(3);
    repeat (3) cycle_with(1'b1, 1'b0);
    expect_offer("credit lower, fourth line", 1'b0);

    cfg.credits <= 5'd4;
    cycle_with(1'b0, 1'b0);
    expect_offer("credit lower, first cycle of CREDITS 4", 1'b0);
    repeat (4) begin
      cycle_with(1'b0, 1'b0);
      expect_offer("credit lower, held under CREDITS 4", 1'b1, lines[3]);
    end

    withdrawn_before = withdrawals;
    cfg.credits <= 5'd3;
    cycle_with(1'b1, 1'b0);
    expect_offer("credit lower, first cycle of CREDITS 3", 1'b0);
    expect_delta("credit lower: withdrawals", withdrawals - withdrawn_before, 1);
    repeat (5) begin
      cycle_with(1'b1, 1'b0);
      expect_offer("credit lower, withdrawn", 1'b0);
    end

    cfg.credits <= 5'd2;
    cycle_with(1'b0, 1'b1);
    expect_offer("credit lower, first pulse", 1'b0);
    cycle_with(1'b0, 1'b0);
    expect_offer("credit lower, two outstanding of 2", 1'b0);
    cycle_with(1'b0, 1'b1);
    expect_offer("credit lower, second pulse", 1'b0);
    repeat (3) begin
      cycle_with(1'b0, 1'b0);
      expect_offer("credit lower, offered again", 1'b1, lines[3]);
    end
    cycle_with(1'b1, 1'b0);
    expect_offer("credit lower, issue", 1'b1, lines[3]);
    credit_done("credit lower", errors_before, issued_before, 4, stale_before, 0);
  endtask

  // As above under STALE_LIMIT 30, with no credit returned. The withdrawn
  // line is dropped as stale when it ages, and a later line is issued.
  task automatic credit_stale_case();
    wry_pf_t lines[$];
    wry_pf_t later[$];
    int      issued_before;
    int      stale_before;
    int      errors_before;
    int      enq;
    errors_before = errors;
    issued_before = count_by_outcome[PF_ISSUED];
    stale_before  = count_by_outcome[PF_STALE];
    credit_setup(2);
    cfg.stale_limit <= 8'd30;
    cycle_with(1'b0, 1'b0);

    credit_lines(3, lines);
    issue_until(2);
    enq = queued_at(lines[2]);
    cfg.credits <= 5'd3;
    repeat (3) cycle_with(1'b0, 1'b0);
    expect_offer("credit stale, held under CREDITS 3", 1'b1, lines[2]);
    cfg.credits <= 5'd2;
    cycle_with(1'b0, 1'b0);
    expect_offer("credit stale, first cycle of CREDITS 2", 1'b0);
    while (cycle < enq + 40) cycle_with(1'b1, 1'b0);
    checks++;
    if (queued_at(lines[2]) >= 0) fail("credit stale: withdrawn line not dropped as stale");
    expect_delta("credit stale: stale", count_by_outcome[PF_STALE] - stale_before, 1);

    cycle_with(1'b0, 1'b1);
    credit_lines(1, later);
    repeat (3) begin
      cycle_with(1'b0, 1'b0);
    end
    expect_offer("credit stale, later line", 1'b1, later[0]);
    cycle_with(1'b1, 1'b0);
    credit_done("credit stale", errors_before, issued_before, 3, stale_before, 1);
  endtask

  // CREDITS 2 to 5 with two outstanding and pf_ready high. The waiting line
  // is offered from the second cycle of the new value, two more follow, and
  // the sixth line waits for a returned credit.
  task automatic credit_raise_case();
    wry_pf_t lines[$];
    wry_pf_t more[$];
    int      issued_before;
    int      stale_before;
    int      errors_before;
    int      issued_at;
    errors_before = errors;
    issued_before = count_by_outcome[PF_ISSUED];
    stale_before  = count_by_outcome[PF_STALE];
    credit_setup(2);

    // The last two lines follow the first two issues, so that four lines
    // at most wait in the queue
    credit_lines(4, lines);
    issue_until(2);
    credit_lines(2, more);
    lines = {lines, more};
    repeat (2) cycle_with(1'b1, 1'b0);
    expect_offer("credit raise, third line", 1'b0);

    cfg.credits <= 5'd5;
    cycle_with(1'b1, 1'b0);
    expect_offer("credit raise, first cycle of CREDITS 5", 1'b0);
    for (int i = 2; i < 5; i++) begin
      cycle_with(1'b1, 1'b0);
      expect_offer("credit raise, issue", 1'b1, lines[i]);
    end
    repeat (3) begin
      cycle_with(1'b1, 1'b0);
      expect_offer("credit raise, five outstanding", 1'b0);
    end
    cycle_with(1'b1, 1'b1);
    cycle_with(1'b1, 1'b0);
    expect_offer("credit raise, after a returned credit", 1'b1, lines[5]);
    credit_done("credit raise", errors_before, issued_before, 6, stale_before, 0);
  endtask

  // Pulses with nothing outstanding return nothing, also in the cycle of an
  // issue
  task automatic credit_idle_case();
    wry_pf_t lines[$];
    int      issued_before;
    int      stale_before;
    int      errors_before;
    int      ignored_before;
    errors_before  = errors;
    issued_before  = count_by_outcome[PF_ISSUED];
    stale_before   = count_by_outcome[PF_STALE];
    credit_setup(2);

    ignored_before = idle_pulses;
    repeat (12) cycle_with(1'b0, 1'b1);
    expect_delta("credit idle: pulses ignored", idle_pulses - ignored_before, 12);
    credit_lines(4, lines);
    issue_until(2);
    repeat (4) begin
      cycle_with(1'b1, 1'b0);
      expect_offer("credit idle, two outstanding of 2", 1'b0);
    end
    return_credits();

    // CREDITS 1 with a pulse in every cycle. The pulse of the issue cycle
    // returns nothing, so the lines go every other cycle.
    cfg.credits <= 5'd1;
    cycle_with(1'b0, 1'b0);
    cycle_with(1'b1, 1'b1);
    expect_offer("credit idle, issue with a pulse", 1'b1, lines[2]);
    cycle_with(1'b1, 1'b1);
    expect_offer("credit idle, one outstanding of 1", 1'b0);
    cycle_with(1'b1, 1'b1);
    expect_offer("credit idle, next issue", 1'b1, lines[3]);
    credit_done("credit idle", errors_before, issued_before, 4, stale_before, 0);
  endtask

  // New CREDITS values in cycles that also issue or would issue, and that
  // return a credit
  task automatic credit_same_cycle_case();
    wry_pf_t lines[$];
    int      issued_before;
    int      stale_before;
    int      errors_before;
    errors_before = errors;
    issued_before = count_by_outcome[PF_ISSUED];
    stale_before  = count_by_outcome[PF_STALE];
    credit_setup(3);

    credit_lines(4, lines);
    issue_until(2);
    cycle_with(1'b0, 1'b0);
    expect_offer("credit cycle, held", 1'b1, lines[2]);

    // CREDITS 2 with pf_ready high and a pulse: withdrawn, then issued in the
    // next cycle on the returned credit
    cfg.credits <= 5'd2;
    cycle_with(1'b1, 1'b1);
    expect_offer("credit cycle, lowered with a pulse", 1'b0);
    cycle_with(1'b1, 1'b0);
    expect_offer("credit cycle, issue after the pulse", 1'b1, lines[2]);
    cycle_with(1'b1, 1'b1);
    expect_offer("credit cycle, two outstanding of 2", 1'b0);

    // CREDITS 4 in the cycle of an issue and a pulse
    cfg.credits <= 5'd4;
    cycle_with(1'b1, 1'b1);
    expect_offer("credit cycle, raised with an issue and a pulse", 1'b1, lines[3]);
    checks++;
    if (model_outst != 1) fail($sformatf("credit cycle: %0d outstanding", model_outst));
    credit_done("credit cycle", errors_before, issued_before, 4, stale_before, 0);
  endtask

  // 31 outstanding under CREDITS 31, then CREDITS 1. Only the last of 31
  // returned credits lets the waiting line go.
  task automatic credit_full_case();
    wry_pf_t lines[$];
    wry_pf_t last;
    int      issued_before;
    int      stale_before;
    int      errors_before;
    errors_before = errors;
    issued_before = count_by_outcome[PF_ISSUED];
    stale_before  = count_by_outcome[PF_STALE];
    credit_setup(31);

    // Each batch enters once the lines before it have issued
    for (int b = 0; b < 8; b++) begin
      issue_until(4 * b);
      credit_lines(4, lines);
      repeat (4) cycle_with(1'b1, 1'b0);
    end
    last = lines[3];
    issue_until(31);
    repeat (6) cycle_with(1'b1, 1'b0);
    expect_offer("credit full, 31 outstanding", 1'b0);
    expect_delta("credit full: issued", count_by_outcome[PF_ISSUED] - issued_before, 31);

    cfg.credits <= 5'd1;
    repeat (30) begin
      cycle_with(1'b0, 1'b1);
      expect_offer("credit full, returning", 1'b0);
    end
    cycle_with(1'b0, 1'b0);
    expect_offer("credit full, one outstanding of 1", 1'b0);
    cycle_with(1'b0, 1'b1);
    cycle_with(1'b1, 1'b0);
    expect_offer("credit full, last line", 1'b1, last);
    credit_done("credit full", errors_before, issued_before, 32, stale_before, 0);
  endtask

  // A line held across a CTRL write that sets PROBE_EN is withdrawn by
  // CREDITS 1, so it is probed before it can be offered again, and every
  // probe hits. It was queued unprobed behind a line whose probe hits, as in
  // the probe on case. With pulse_first the credit returns in the first
  // cycle of CREDITS 1, which must not raise the line again unprobed.
  task automatic credit_probe_case(string name, bit pulse_first);
    wry_pf_t first[$];
    wry_pf_t lines[$];
    int      issued_before;
    int      hits_before;
    int      errors_before;
    int      withdrawn_before;
    int      waited;
    errors_before     = errors;
    issued_before     = count_by_outcome[PF_ISSUED];
    hits_before       = count_by_outcome[PF_PROBE_HIT];
    withdrawn_before  = withdrawals;
    credit_setup(2);
    credit_lines(1, first);
    issue_until(1);

    // Line 1 stays unprobed behind the held probe request of line 0
    exact_offer       = 1'b0;
    k_probe_ready_pct = 0;
    k_hit_pct         = 100;
    cfg.probe_en <= 1'b1;
    repeat (2) cycle_with(1'b0, 1'b0);
    credit_lines(2, lines);
    repeat (5) cycle_with(1'b0, 1'b0);
    cfg.probe_en <= 1'b0;
    repeat (2) cycle_with(1'b0, 1'b0);
    k_probe_ready_pct = 100;
    waited = 0;
    while (!(pf_valid && pf == lines[1]) && waited < 40) begin
      cycle_with(1'b0, 1'b0);
      waited++;
    end
    expect_offer({name, ", held with the probe off"}, 1'b1, lines[1]);

    exact_offer = 1'b1;
    cfg.probe_en <= 1'b1;
    repeat (3) begin
      cycle_with(1'b0, 1'b0);
      expect_offer({name, ", held with the probe on"}, 1'b1, lines[1]);
    end

    cfg.credits <= 5'd1;
    cycle_with(1'b1, pulse_first);
    expect_offer({name, ", first cycle of CREDITS 1"}, 1'b0);
    expect_delta({name, ": withdrawals"}, withdrawals - withdrawn_before, 1);
    if (!pulse_first) begin
      repeat (10) begin
        cycle_with(1'b1, 1'b0);
        expect_offer({name, ", withdrawn"}, 1'b0);
      end
      cycle_with(1'b0, 1'b1);
    end
    repeat (10) begin
      cycle_with(1'b1, 1'b0);
      expect_offer({name, ", probed after the returned credit"}, 1'b0);
    end

    exact_offer = 1'b0;
    return_credits();
    cfg.credits <= 5'd16;
    drain(name);
    k_batches_on = 1'b0;
    expect_delta({name, ": issued"}, count_by_outcome[PF_ISSUED] - issued_before, 1);
    expect_delta({name, ": probe hits"}, count_by_outcome[PF_PROBE_HIT] - hits_before, 2);
    $display("tb_pfq: %-14s %0d issued, %0d probe hits, %0d errors", name,
             count_by_outcome[PF_ISSUED] - issued_before,
             count_by_outcome[PF_PROBE_HIT] - hits_before, errors - errors_before);
  endtask

  // Two lines queued with the probe off under CREDITS 2. The first is issued
  // and the second is held when PROBE_EN is set, then withdrawn by CREDITS 1.
  // After a returned credit it is probed, hits, and is dropped unissued.
  task automatic withdrawn_unprobed_case();
    wry_pf_t lines[$];
    int      issued_before;
    int      hits_before;
    int      errors_before;
    int      withdrawn_before;
    errors_before    = errors;
    issued_before    = count_by_outcome[PF_ISSUED];
    hits_before      = count_by_outcome[PF_PROBE_HIT];
    withdrawn_before = withdrawals;
    credit_setup(2);

    credit_lines(2, lines);
    issue_until(1);
    repeat (2) cycle_with(1'b0, 1'b0);
    expect_offer("withdrawn unprobed, held with the probe off", 1'b1, lines[1]);

    k_probe_ready_pct = 100;
    k_hit_pct         = 100;
    cfg.probe_en <= 1'b1;
    repeat (3) begin
      cycle_with(1'b0, 1'b0);
      expect_offer("withdrawn unprobed, held with the probe on", 1'b1, lines[1]);
    end

    cfg.credits <= 5'd1;
    cycle_with(1'b1, 1'b0);
    expect_offer("withdrawn unprobed, first cycle of CREDITS 1", 1'b0);
    expect_delta("withdrawn unprobed: withdrawals", withdrawals - withdrawn_before, 1);
    repeat (3) begin
      cycle_with(1'b1, 1'b0);
      expect_offer("withdrawn unprobed, withdrawn", 1'b0);
    end
    cycle_with(1'b0, 1'b1);
    repeat (10) begin
      cycle_with(1'b1, 1'b0);
      expect_offer("withdrawn unprobed, after the returned credit", 1'b0);
    end

    exact_offer = 1'b0;
    return_credits();
    cfg.credits <= 5'd16;
    drain("withdrawn unprobed");
    k_batches_on = 1'b0;
    expect_delta("withdrawn unprobed: issued", count_by_outcome[PF_ISSUED] - issued_before, 1);
    expect_delta("withdrawn unprobed: probe hits",
                 count_by_outcome[PF_PROBE_HIT] - hits_before, 1);
    $display("tb_pfq: %-14s %0d issued, %0d probe hits, %0d errors", "withdrawn unprobed",
             count_by_outcome[PF_ISSUED] - issued_before,
             count_by_outcome[PF_PROBE_HIT] - hits_before, errors - errors_before);
  endtask

  // ===========================================================================
  // Metadata prefetch across a partition resize
  // ===========================================================================
  // First member line of a partition from a fixed base whose row at SIZE 10
  // is at least min_row
  function automatic wry_pf_t member_line(int part, int min_row);
    for (int n = 0; n < 4096; n++) begin
      wry_pf_t p;
      p = '{line: LINE_W'(38'h31_2000_0000 + 38'h2c0 * n), part: PART_W'(part), ns: 1'b1};
      if (ref_member(ref_flt_hash(p, 1'b0)) && int'(ref_row(p, 10, 1'b0)) >= min_row) return p;
    end
    fail("mdpf resize: no member line found");
    return '0;
  endfunction

  // A partition 1 prefetch at row 16 or above under SIZE 10 waits behind a
  // held partition 0 prefetch. Partition 1 is disabled for 300 cycles, set
  // to SIZE 4 and enabled again, so its rows are 0 to 15. The waiting
  // prefetch must be discarded at the head and only the other one sent.
  task automatic mdpf_resize_case();
    wry_pf_t  head[$];
    wry_pf_t  behind[$];
    wry_cfg_t saved;
    int       errors_before;
    int       sent_before;
    int       withdrawn_before;
    int       waited;
    errors_before    = errors;
    saved            = cfg;
    quiet();
    k_hit_pct         = 0;
    k_probe_ready_pct = 100;
    k_flt_ready_pct   = 100;
    k_mdpf_ready_pct  = 0;
    cfg.part_size[1] <= 5'd10;
    repeat (4) step();

    sent_before      = pmu_count[6];
    withdrawn_before = mdpf_withdrawn;
    head.push_back(member_line(0, 0));
    behind.push_back(member_line(1, 16));
    directed_q.push_back(make_batch(head));
    directed_q.push_back(make_batch(behind));
    waited = 0;
    while (mdpf_exp_q.size() < 2 && waited < 60) begin
      step();
      waited++;
    end
    expect_delta("mdpf resize: prefetches waiting", mdpf_exp_q.size(), 2);

    cfg.part_en[1] <= 1'b0;
    repeat (300) step();
    cfg.part_size[1] <= 5'd4;
    step();
    cfg.part_en[1] <= 1'b1;
    repeat (2) step();
    k_mdpf_ready_pct = 100;
    repeat (8) step();

    expect_delta("mdpf resize: sent", pmu_count[6] - sent_before, 1);
    expect_delta("mdpf resize: discarded", mdpf_withdrawn - withdrawn_before, 1);
    drain("mdpf resize");
    k_batches_on = 1'b0;
    cfg.part_size <= saved.part_size;
    repeat (2) step();
    $display("tb_pfq: %-14s row %0d at SIZE 10, %0d sent, %0d discarded, %0d errors",
             "mdpf resize", ref_row(behind[0], 10, 1'b0), pmu_count[6] - sent_before,
             mdpf_withdrawn - withdrawn_before, errors - errors_before);
  endtask

  // ===========================================================================
  // Withdrawal next to a drop
  // ===========================================================================
  // CREDITS 1 withdraws the held second line in its last cycle before it is
  // stale, or in the single cycle of a fence of its partition. The line is
  // kept in the withdrawal cycle and dropped at the head in the next one.
  task automatic withdrawn_drop_case(string name, bit use_fence);
    wry_pf_t         lines[$];
    wry_pf_outcome_e outcome;
    int              issued_before;
    int              stale_before;
    int              dropped_before;
    int              errors_before;
    int              withdrawn_before;
    int              enq;
    outcome          = use_fence ? PF_FLUSHED : PF_STALE;
    errors_before    = errors;
    issued_before    = count_by_outcome[PF_ISSUED];
    stale_before     = count_by_outcome[PF_STALE];
    dropped_before   = count_by_outcome[outcome];
    withdrawn_before = withdrawals;
    credit_setup(2);
    cfg.stale_limit <= use_fence ? 8'd0 : 8'd20;
    repeat (2) cycle_with(1'b0, 1'b0);

    credit_lines(2, lines);
    issue_until(1);
    repeat (3) cycle_with(1'b0, 1'b0);
    expect_offer({name, ", held"}, 1'b1, lines[1]);
    enq = queued_at(lines[1]);

    if (!use_fence) begin
      while (cycle < enq + 20) cycle_with(1'b0, 1'b0);
      expect_offer({name, ", last fresh cycle next"}, 1'b1, lines[1]);
    end else begin
      fence <= 4'b0010;
    end
    cfg.credits <= 5'd1;
    cycle_with(1'b0, 1'b0);
    fence <= '0;
    expect_offer({name, ", withdrawal cycle"}, 1'b0);
    expect_delta({name, ": withdrawals"}, withdrawals - withdrawn_before, 1);
    cycle_with(1'b0, 1'b0);
    checks++;
    if (obs.rec[LANES].valid) fail({name, ": line dropped in the withdrawal cycle"});
    cycle_with(1'b0, 1'b0);
    checks++;
    if (!obs.rec[LANES].valid || obs.rec[LANES].pf != lines[1] ||
        obs.rec[LANES].outcome != outcome) begin
      fail({name, ": line not dropped in the cycle after the withdrawal"});
    end
    expect_delta({name, ": dropped"}, count_by_outcome[outcome] - dropped_before, 1);
    credit_done(name, errors_before, issued_before, 1, stale_before, use_fence ? 0 : 1);
  endtask

  // ===========================================================================
  // PROBE_EN cleared under probes
  // ===========================================================================
  // Line A's probe is taken and answers a hit after 30 cycles, and B's request
  // is up and not taken when PROBE_EN is cleared. B's request is held to its
  // handshake and answers a miss, A waits for its answer, and PROBE_EN is set
  // again before that answer. A must not be probed again and is dropped on
  // the hit, B is issued, and C behind them is probed and issued.
  task automatic probe_clear_case();
    wry_pf_t lines[$];
    int      issued_before;
    int      hits_before;
    int      errors_before;
    int      waited;
    errors_before = errors;
    quiet();
    k_ready_pct       = 0;
    k_probe_min       = 30;
    k_probe_max       = 30;
    k_hit_pct         = 100;
    k_probe_ready_pct = 100;
    cfg.probe_en    <= 1'b1;
    cfg.stale_limit <= 8'd0;
    repeat (2) step();

    issued_before = count_by_outcome[PF_ISSUED];
    hits_before   = count_by_outcome[PF_PROBE_HIT];
    for (int i = 0; i < 3; i++) begin
      lines.push_back('{line: LINE_W'(38'h07_3300_0000 + 38'h1000 * i + 64 * seq_q), part: 2'd0,
                        ns: 1'b1});
    end
    directed_q.push_back(make_batch(lines));
    waited = 0;
    while (!(probe_req_valid && probe_req == lines[0] && probe_req_ready) && waited < 20) begin
      step();
      waited++;
    end
    k_probe_ready_pct = 0;
    probe_req_ready <= 1'b0;
    repeat (3) step();
    checks++;
    if (!probe_req_valid || probe_req != lines[1] || probe_req_ready) begin
      fail("probe clear: second request not waiting");
    end

    cfg.probe_en <= 1'b0;
    repeat (6) begin
      step();
      checks++;
      if (!probe_req_valid || probe_req != lines[1]) fail("probe clear: request not held");
      if (pf_valid) fail("probe clear: head offered before its answer");
    end
    k_hit_pct         = 0;
    k_probe_ready_pct = 100;
    probe_req_ready <= 1'b1;
    repeat (4) step();
    checks++;
    if (probe_req_valid) fail("probe clear: request raised with the probe off");

    cfg.probe_en <= 1'b1;
    k_ready_pct = 100;
    repeat (40) step();
    drain("probe clear");
    k_batches_on = 1'b0;
    expect_delta("probe clear: issued", count_by_outcome[PF_ISSUED] - issued_before, 2);
    expect_delta("probe clear: probe hits", count_by_outcome[PF_PROBE_HIT] - hits_before, 1);
    $display("tb_pfq: %-14s %0d issued, %0d probe hits, %0d errors", "probe clear",
             count_by_outcome[PF_ISSUED] - issued_before,
             count_by_outcome[PF_PROBE_HIT] - hits_before, errors - errors_before);
  endtask

  // ===========================================================================
  // Withdrawn line in a stage built without the probe
  // ===========================================================================
  // PROBE_EN set, STALE_LIMIT 0 and CREDITS 2. A is issued, B is held and
  // withdrawn by CREDITS 1, and one returned credit must bring B back.
  task automatic bare_withdrawn_case();
    wry_pf_t lines[$];
    int      errors_before;
    int      issued;
    int      waited;
    errors_before = errors;
    quiet();
    cfg.probe_en    <= 1'b1;
    cfg.stale_limit <= 8'd0;
    cfg.credits     <= 5'd2;
    repeat (2) step();

    lines.push_back('{line: LINE_W'(38'h1b_7700_0000 + 64 * seq_q), part: 2'd2, ns: 1'b1});
    lines.push_back('{line: LINE_W'(38'h1b_7700_2000 + 64 * seq_q), part: 2'd2, ns: 1'b1});
    bare_batch       <= make_batch(lines);
    bare_batch_valid <= 1'b1;
    bare_pf_ready    <= 1'b0;
    step();
    bare_batch_valid <= 1'b0;
    waited = 0;
    while (!(bare_pf_valid && bare_pf == lines[0]) && waited < 20) begin
      step();
      waited++;
    end
    issued = 0;
    bare_pf_ready <= 1'b1;
    step();
    issued += int'(bare_pf_valid && bare_pf_ready);
    bare_pf_ready <= 1'b0;
    repeat (3) step();
    checks++;
    if (issued != 1 || !bare_pf_valid || bare_pf != lines[1]) begin
      fail("bare withdrawn: first line not issued or second not held");
    end

    cfg.credits <= 5'd1;
    repeat (6) begin
      step();
      checks++;
      if (bare_pf_valid) fail("bare withdrawn: request kept without a credit");
    end
    bare_credit <= 1'b1;
    step();
    bare_credit <= 1'b0;
    waited = 0;
    while (!bare_pf_valid && waited < 10) begin
      step();
      waited++;
    end
    checks++;
    if (!bare_pf_valid || bare_pf != lines[1] || waited != 1) begin
      fail($sformatf("bare withdrawn: line not offered in the cycle after the credit (%0d)",
                     waited));
    end
    bare_pf_ready <= 1'b1;
    step();
    issued += int'(bare_pf_valid && bare_pf_ready && bare_pf == lines[1]);
    bare_pf_ready <= 1'b0;
    bare_credit   <= 1'b1;
    step();
    bare_credit <= 1'b0;
    cfg.credits <= 5'd16;
    repeat (4) step();
    expect_delta("bare withdrawn: issued", issued, 2);
    expect_delta("bare withdrawn: probe requests", bare_probes, 0);
    $display("tb_pfq: %-14s offered again %0d cycle after the credit, %0d issued, %0d errors",
             "bare withdrawn", waited, issued, errors - errors_before);
  endtask

  // ===========================================================================
  // Metadata prefetch across mode and register changes
  // ===========================================================================
  // Member lines of a partition, told apart by their upper bits
  function automatic void member_lines(int part, int base, int count, output wry_pf_t lines[$]);
    lines.delete();
    for (int n = 0; n < 4096 && lines.size() < count; n++) begin
      wry_pf_t p;
      p = '{line: LINE_W'(38'h0e_5000_0000 + 38'h100_0000 * base + 38'h2c0 * n),
            part: PART_W'(part), ns: 1'b1};
      if (ref_member(ref_flt_hash(p, 1'b0))) lines.push_back(p);
    end
  endfunction

  task automatic wait_issued(int want, int issued_before);
    int waited;
    waited = 0;
    while (count_by_outcome[PF_ISSUED] - issued_before < want && waited < 40) begin
      step();
      waited++;
    end
  endtask

  // Two lookups wait for a busy filter when MDPF_EN is cleared, and a third
  // line is issued after the clear. The two are queried and sent, the third
  // gets no lookup.
  task automatic mdpf_clear_case();
    wry_pf_t lines[$];
    wry_pf_t later[$];
    int      errors_before;
    int      issued_before;
    int      sent_before;
    int      taken_before;
    int      drops_before;
    errors_before = errors;
    quiet();
    k_flt_ready_pct  = 0;
    k_mdpf_ready_pct = 0;
    cfg.probe_en  <= 1'b0;
    cfg.mdpf_wait <= 8'd200;
    repeat (2) step();

    issued_before = count_by_outcome[PF_ISSUED];
    sent_before   = pmu_count[6];
    drops_before  = pmu_count[7];
    taken_before  = lookups_taken;
    member_lines(0, 1, 3, lines);
    later.push_back(lines.pop_back());
    directed_q.push_back(make_batch(lines));
    wait_issued(2, issued_before);
    cfg.mdpf_en <= 1'b0;
    step();
    directed_q.push_back(make_batch(later));
    wait_issued(3, issued_before);
    repeat (4) step();
    expect_delta("mdpf clear: issued", count_by_outcome[PF_ISSUED] - issued_before, 3);

    k_flt_ready_pct = 100;
    repeat (12) step();
    expect_delta("mdpf clear: lookups", lookups_taken - taken_before, 2);
    expect_delta("mdpf clear: prefetches waiting", mdpf_exp_q.size(), 2);
    k_mdpf_ready_pct = 100;
    repeat (6) step();
    expect_delta("mdpf clear: sent", pmu_count[6] - sent_before, 2);
    expect_delta("mdpf clear: lookup drops", pmu_count[7] - drops_before, 0);
    cfg.mdpf_en   <= 1'b1;
    cfg.mdpf_wait <= 8'd16;
    drain("mdpf clear");
    k_batches_on = 1'b0;
    $display("tb_pfq: %-14s %0d lookups, %0d sent, %0d errors", "mdpf clear",
             lookups_taken - taken_before, pmu_count[6] - sent_before, errors - errors_before);
  endtask

  // A prefetch waits at the port while its partition is fenced and disabled
  // together, and is discarded without a count after both are lifted. A
  // second one whose partition is only fenced is sent under the fence.
  task automatic mdpf_fence_off_case();
    wry_pf_t lines[$];
    wry_pf_t second[$];
    int      errors_before;
    int      issued_before;
    int      sent_before;
    int      drops_before;
    int      withdrawn_before;
    int      sent_fenced;
    errors_before = errors;
    quiet();
    k_flt_ready_pct  = 100;
    k_mdpf_ready_pct = 0;
    cfg.probe_en <= 1'b0;
    repeat (2) step();

    issued_before    = count_by_outcome[PF_ISSUED];
    sent_before      = pmu_count[6];
    drops_before     = pmu_count[7];
    withdrawn_before = mdpf_withdrawn;
    member_lines(2, 2, 2, lines);
    second.push_back(lines.pop_back());
    directed_q.push_back(make_batch(lines));
    wait_issued(1, issued_before);
    repeat (6) step();
    expect_delta("mdpf fence off: prefetches waiting", mdpf_exp_q.size(), 1);

    fence <= 4'b0100;
    cfg.part_en[2] <= 1'b0;
    repeat (5) step();
    fence <= '0;
    cfg.part_en[2] <= 1'b1;
    repeat (2) step();
    k_mdpf_ready_pct = 100;
    repeat (6) step();
    expect_delta("mdpf fence off: sent", pmu_count[6] - sent_before, 0);
    expect_delta("mdpf fence off: discarded", mdpf_withdrawn - withdrawn_before, 1);
    expect_delta("mdpf fence off: lookup drops", pmu_count[7] - drops_before, 0);

    k_mdpf_ready_pct = 0;
    directed_q.push_back(make_batch(second));
    wait_issued(2, issued_before);
    repeat (6) step();
    expect_delta("mdpf fence off: second waiting", mdpf_exp_q.size(), 1);
    fence <= 4'b0100;
    step();
    k_mdpf_ready_pct = 100;
    sent_fenced = 0;
    repeat (4) begin
      step();
      sent_fenced += int'(mdpf_valid && mdpf_ready && fence[2]);
    end
    fence <= '0;
    expect_delta("mdpf fence off: sent under the fence", sent_fenced, 1);
    drain("mdpf fence off");
    k_batches_on = 1'b0;
    $display("tb_pfq: %-14s %0d discarded, %0d sent under the fence, %0d errors",
             "mdpf fence off", mdpf_withdrawn - withdrawn_before, sent_fenced,
             errors - errors_before);
  endtask

  // A translation prefetch waits at the port with the share full, and its
  // partition is disabled in the cycle the cache would take it. It is
  // discarded without a share drop.
  task automatic mdpf_share_off_case();
    wry_pf_t pages[$];
    int      errors_before;
    int      shed_before;
    int      off_before;
    int      waited;
    errors_before = errors;
    quiet();
    k_flt_ready_pct  = 100;
    k_mdpf_ready_pct = 0;
    k_room_pct       = 0;
    repeat (2) step();

    shed_before = xpmu_count[6];
    off_before  = mdpf_off_share;
    for (int n = 9000; n < 13096 && pages.size() == 0; n++) begin
      if (ref_member(ref_flt_hash(page(n, 1), 1'b1))) pages.push_back(page(n, 1));
    end
    directed_q.push_back(make_xbatch(pages, 16'h0A01));
    waited = 0;
    while (mdpf_exp_q.size() == 0 && waited < 40) begin
      step();
      waited++;
    end
    repeat (2) step();
    expect_delta("share off: prefetches waiting", mdpf_exp_q.size(), 1);

    cfg.part_en[1] <= 1'b0;
    mdpf_ready <= 1'b1;
    k_mdpf_ready_pct = 100;
    step();
    cfg.part_en[1] <= 1'b1;
    repeat (4) step();
    expect_delta("share off: share drops", xpmu_count[6] - shed_before, 0);
    expect_delta("share off: discarded with the share full", mdpf_off_share - off_before, 1);
    drain("share off");
    k_batches_on = 1'b0;
    $display("tb_pfq: %-14s %0d share drops, %0d discarded, %0d errors", "share off",
             xpmu_count[6] - shed_before, mdpf_off_share - off_before, errors - errors_before);
  endtask

  // A member line held at the port is issued in the first cycle of sampled
  // mode. Its lookup is made and its metadata prefetch sent in sampled mode.
  task automatic mdpf_sampled_case();
    wry_pf_t lines[$];
    int      errors_before;
    int      issued_before;
    int      sent_sampled;
    int      held;
    int      waited;
    errors_before = errors;
    quiet();
    k_ready_pct      = 0;
    k_flt_ready_pct  = 0;
    k_mdpf_ready_pct = 100;
    cfg.probe_en <= 1'b0;
    repeat (2) step();

    issued_before = count_by_outcome[PF_ISSUED];
    member_lines(3, 3, 1, lines);
    directed_q.push_back(make_batch(lines));
    held   = 0;
    waited = 0;
    while (held < 3 && waited < 40) begin
      step();
      held = (pf_valid && pf == lines[0]) ? held + 1 : 0;
      waited++;
    end
    k_ready_pct  = 100;
    sampled_next = 1'b1;
    step();
    k_ready_pct     = 0;
    k_flt_ready_pct = 100;
    sent_sampled    = 0;
    repeat (20) begin
      step();
      sent_sampled += int'(mdpf_valid && mdpf_ready && sampled);
    end
    sampled_next = 1'b0;
    expect_delta("mdpf sampled: issued", count_by_outcome[PF_ISSUED] - issued_before, 1);
    expect_delta("mdpf sampled: sent in sampled mode", sent_sampled, 1);
    drain("mdpf sampled");
    k_batches_on = 1'b0;
    $display("tb_pfq: %-14s %0d issued, %0d sent in sampled mode, %0d errors", "mdpf sampled",
             count_by_outcome[PF_ISSUED] - issued_before, sent_sampled, errors - errors_before);
  endtask

  // ===========================================================================
  // Directed batches
  // ===========================================================================
  function automatic wry_batch_t make_batch(wry_pf_t lines[$]);
    wry_batch_t b;
    b          = '0;
    b.hdr.seq  = seq_q;
    b.hdr.part = lines[0].part;
    b.hdr.ns   = lines[0].ns;
    b.count    = PICK_CNT_W'(lines.size());
    foreach (lines[i]) b.line[i] = lines[i].line;
    seq_q++;
    return b;
  endfunction

  // Line in a chosen recent-filter set, told apart by its upper bits
  function automatic wry_pf_t line_in_set(int set, int tag);
    wry_pf_t p;
    p.line = '0;
    p.line[SET_W-1:0] = SET_W'(set);
    p.line[37:16] = 22'(tag + 1);
    p.part = 2'd2;
    p.ns = 1'b1;
    return p;
  endfunction

  // Input buffer rule applied to equal batches, one every gap + 1 cycles
  function automatic int buffer_loss(int batches, int size, int gap);
    int waiting;
    int lost;
    waiting = 0;
    lost    = 0;
    for (int i = 0; i < batches * (gap + 1); i++) begin
      int n;
      n = (i % (gap + 1) == 0) ? size : 0;
      if (waiting + n > int'(LBUF_LINES + LANES)) lost += waiting + n - int'(LBUF_LINES + LANES);
      waiting = waiting + n - int'(LANES);
      if (waiting < 0) waiting = 0;
      if (waiting > int'(LBUF_LINES)) waiting = int'(LBUF_LINES);
    end
    return lost;
  endfunction

  // Batches of a fixed size in every cycle, or every other cycle
  task automatic back_to_back(string name, int batches, int size, int gap, int expect_lost);
    int lost_before;
    int offered_before;
    int errors_before;
    lost_before    = lines_lost;
    offered_before = lines_offered;
    errors_before  = errors;
    k_batches_on   = 1'b0;
    k_ready_pct    = 100;
    k_credit_pct   = 100;
    repeat (4) step();
    for (int i = 0; i < batches; i++) begin
      wry_pf_t lines[$];
      while (lines.size() < size) begin
        wry_pf_t p;
        p      = random_pf();
        p.part = 2'd0;
        p.line = LINE_W'(32'h100000 + 64 * (i * 16 + lines.size()));
        lines.push_back(p);
      end
      directed_q.push_back(make_batch(lines));
      step();
      repeat (gap) step();
    end
    drain(name);
    checks++;
    if (lines_lost - lost_before != expect_lost) begin
      fail($sformatf("%s: %0d lines lost, expected %0d", name, lines_lost - lost_before, expect_lost));
    end
    $display("tb_pfq: %-14s %0d batches of %0d, %0d of %0d lines lost, %0d errors", name, batches,
             size, lines_lost - lost_before, lines_offered - offered_before + lines_lost - lost_before,
             errors - errors_before);
  endtask

  // Hits in every set and way, then replacement of the oldest way of one set
  task automatic recent_case();
    wry_pf_t lines[$];
    int      recent_before;
    int      issued_before;
    int      errors_before;
    errors_before = errors;
    k_batches_on  = 1'b0;
    k_ready_pct   = 100;
    k_credit_pct  = 100;
    cfg.probe_en <= 1'b0;
    repeat (4) step();

    // Fill every way of every set, four lines per batch
    issued_before = count_by_outcome[PF_ISSUED];
    for (int way = 0; way < WAYS; way++) begin
      for (int set = 0; set < SETS; set += 4) begin
        lines.delete();
        for (int i = 0; i < 4 && set + i < SETS; i++) lines.push_back(line_in_set(set + i, way));
        directed_q.push_back(make_batch(lines));
        repeat (8) step();
      end
    end
    drain("recent fill");
    k_batches_on = 1'b0;
    checks++;
    if (count_by_outcome[PF_ISSUED] - issued_before != SETS * WAYS) begin
      fail($sformatf("recent fill: %0d issued", count_by_outcome[PF_ISSUED] - issued_before));
    end

    // Every one of them is now recent, other partitions are not
    recent_before = count_by_outcome[PF_RECENT];
    for (int set = 0; set < SETS; set++) begin
      lines.delete();
      for (int way = 0; way < WAYS; way++) lines.push_back(line_in_set(set, way));
      directed_q.push_back(make_batch(lines));
    end
    lines.delete();
    lines.push_back(line_in_set(0, 0));
    lines[0].part = 2'd1;
    directed_q.push_back(make_batch(lines));
    drain("recent hits");
    checks++;
    if (count_by_outcome[PF_RECENT] - recent_before != SETS * WAYS) begin
      fail($sformatf("recent hits: %0d of %0d", count_by_outcome[PF_RECENT] - recent_before,
                     SETS * WAYS));
    end

    // A fifth line of set 5 replaces the oldest way only
    k_batches_on = 1'b0;
    lines.delete();
    lines.push_back(line_in_set(5, 9));
    directed_q.push_back(make_batch(lines));
    drain("recent fifth");
    k_batches_on = 1'b0;
    recent_before = count_by_outcome[PF_RECENT];
    issued_before = count_by_outcome[PF_ISSUED];
    lines.delete();
    for (int way = 0; way < WAYS; way++) lines.push_back(line_in_set(5, way));
    directed_q.push_back(make_batch(lines));
    drain("recent replace");
    checks++;
    if (count_by_outcome[PF_RECENT] - recent_before != WAYS - 1 ||
        count_by_outcome[PF_ISSUED] - issued_before != 1) begin
      fail($sformatf("recent replace: %0d recent, %0d issued",
                     count_by_outcome[PF_RECENT] - recent_before,
                     count_by_outcome[PF_ISSUED] - issued_before));
    end
    cfg.probe_en <= 1'b1;
    $display("tb_pfq: %-14s %0d errors", "recent sets", errors - errors_before);
  endtask

  // ===========================================================================
  // Translation queue cases
  // ===========================================================================
  function automatic wry_batch_t make_xbatch(wry_pf_t lines[$], logic [15:0] ctx);
    wry_batch_t b;
    b          = make_batch(lines);
    b.hdr.xlat = 1'b1;
    b.hdr.ctx  = ctx;
    return b;
  endfunction

  function automatic wry_pf_t page(int n, int part);
    return '{line: LINE_W'(32'h0300_0000 + 32'h111 * n), part: PART_W'(part), ns: 1'b1};
  endfunction

  task automatic quiet();
    k_batches_on    = 1'b0;
    k_ready_pct     = 100;
    k_credit_pct    = 100;
    k_mmu_ready_pct = 100;
    k_room_pct      = 100;
    repeat (4) step();
  endtask

  task automatic step_until_x(int limit);
    int n;
    n = 0;
    while (!mmu_pf_valid && n < limit) begin
      step();
      n++;
    end
  endtask

  function automatic void expect_delta(string name, int got, int want);
    checks++;
    if (got != want) fail($sformatf("%s: %0d, expected %0d", name, got, want));
  endfunction

  // A page enqueued in cycle c is examined in c + 1 and presented from c + 2.
  // Later a held line keeps its payload while ready stays low.
  task automatic xlat_issue_case();
    wry_pf_t lines[$];
    int      start;
    int      rise;
    int      issued_before;
    int      errors_before;
    errors_before = errors;
    quiet();
    issued_before = xcount_by_outcome[PF_ISSUED];
    lines.push_back(page(1, 1));
    lines.push_back(page(2, 1));

    // Batch driven by hand over the idle one of the step
    step();
    batch_valid <= 1'b1;
    batch       <= make_xbatch(lines, 16'h0B01);
    start = cycle;
    rise  = -1;
    repeat (8) begin
      step();
      if (mmu_pf_valid && rise < 0) rise = cycle - 1 - start;
    end
    expect_delta("translation latency", rise, 2);
    expect_delta("translation issued", xcount_by_outcome[PF_ISSUED] - issued_before, 2);

    // Held for 20 cycles, then taken in order
    k_mmu_ready_pct = 0;
    lines.delete();
    for (int i = 3; i < 6; i++) lines.push_back(page(i, 0));
    directed_q.push_back(make_xbatch(lines, 16'h0B01));
    issued_before = xcount_by_outcome[PF_ISSUED];
    step_until_x(10);
    begin
      wry_xpf_t held;
      held = mmu_pf;
      repeat (20) begin
        step();
        checks++;
        if (!mmu_pf_valid || mmu_pf != held) fail("held translation prefetch changed");
      end
    end
    expect_delta("translation issued while held", xcount_by_outcome[PF_ISSUED] - issued_before, 0);
    drain("xlat held");
    expect_delta("translation issued after hold", xcount_by_outcome[PF_ISSUED] - issued_before, 3);
    $display("tb_pfq: %-14s presented after %0d cycles, %0d errors", "xlat issue", rise,
             errors - errors_before);
  endtask

  // A line address and a page number of equal value, and pages of two
  // contexts, never match each other
  task automatic xlat_recent_case();
    wry_pf_t lines[$];
    int      recent_before;
    int      xrecent_before;
    int      xissued_before;
    int      errors_before;
    errors_before = errors;
    cfg.probe_en <= 1'b0;
    quiet();
    recent_before  = count_by_outcome[PF_RECENT];
    xrecent_before = xcount_by_outcome[PF_RECENT];
    xissued_before = xcount_by_outcome[PF_ISSUED];

    lines.push_back(page(40, 2));
    directed_q.push_back(make_batch(lines));
    drain("xlat recent 1");
    directed_q.push_back(make_xbatch(lines, 16'h0C01));
    drain("xlat recent 2");
    directed_q.push_back(make_xbatch(lines, 16'h0C01));
    drain("xlat recent 3");
    directed_q.push_back(make_xbatch(lines, 16'h0C02));
    drain("xlat recent 4");
    directed_q.push_back(make_batch(lines));
    drain("xlat recent 5");

    // Against the presented line, which is also no match for a data line
    k_batches_on    = 1'b0;
    k_mmu_ready_pct = 0;
    lines.delete();
    lines.push_back(page(41, 2));
    directed_q.push_back(make_xbatch(lines, 16'h0C01));
    step_until_x(10);
    lines.push_back(page(42, 2));
    directed_q.push_back(make_xbatch(lines, 16'h0C01));
    lines.delete();
    lines.push_back(page(41, 2));
    directed_q.push_back(make_xbatch(lines, 16'h0C02));
    directed_q.push_back(make_batch(lines));
    repeat (6) step();
    drain("xlat recent 6");

    expect_delta("data recent", count_by_outcome[PF_RECENT] - recent_before, 1);
    expect_delta("translation recent", xcount_by_outcome[PF_RECENT] - xrecent_before, 2);
    expect_delta("translation issued", xcount_by_outcome[PF_ISSUED] - xissued_before, 5);
    cfg.probe_en <= 1'b1;
    $display("tb_pfq: %-14s %0d errors", "xlat recent", errors - errors_before);
  endtask

  // Twelve pages against a held port: the queue keeps as many as it holds,
  // the presented one among them
  task automatic xlat_full_case();
    wry_pf_t lines[$];
    int      full_before;
    int      issued_before;
    int      errors_before;
    errors_before = errors;
    quiet();
    k_mmu_ready_pct = 0;
    full_before   = xcount_by_outcome[PF_QUEUE_FULL];
    issued_before = xcount_by_outcome[PF_ISSUED];
    for (int b = 0; b < 3; b++) begin
      lines.delete();
      for (int i = 0; i < 4; i++) lines.push_back(page(100 + 4 * b + i, 1));
      directed_q.push_back(make_xbatch(lines, 16'h0D01));
    end
    repeat (12) step();
    checks++;
    if (xq_q.size() + int'(xpres_valid) != XLAT_LINES) fail("translation queue not full");
    drain("xlat full");
    expect_delta("translation queue full", xcount_by_outcome[PF_QUEUE_FULL] - full_before,
                 12 - XLAT_LINES);
    expect_delta("translation issued", xcount_by_outcome[PF_ISSUED] - issued_before, XLAT_LINES);
    $display("tb_pfq: %-14s %0d errors", "xlat full", errors - errors_before);
  endtask

  // A data and a translation line enter one full set at one edge. The data
  // line replaces the oldest way and the page the next one.
  task automatic xlat_same_set_case();
    wry_pf_t lines[$];
    wry_pf_t old[4];
    wry_pf_t data_line;
    wry_pf_t xlat_page;
    int      both_before;
    int      recent_before;
    int      xrecent_before;
    int      issued_before;
    int      errors_before;
    errors_before = errors;
    cfg.probe_en <= 1'b0;
    quiet();
    for (int way = 0; way < 4; way++) begin
      old[way] = line_in_set(6, 20 + way);
      lines.delete();
      lines.push_back(old[way]);
      directed_q.push_back(make_batch(lines));
      drain("xlat set fill");
    end
    data_line = line_in_set(6, 30);
    xlat_page = line_in_set(6, 31);

    k_batches_on    = 1'b0;
    k_ready_pct     = 0;
    k_mmu_ready_pct = 0;
    lines.delete();
    lines.push_back(data_line);
    directed_q.push_back(make_batch(lines));
    lines.delete();
    lines.push_back(xlat_page);
    directed_q.push_back(make_xbatch(lines, 16'h0E01));
    begin
      int n;
      n = 0;
      while (!(pf_valid && mmu_pf_valid) && n < 20) begin
        step();
        n++;
      end
    end
    both_before     = both_set_inserts;
    k_ready_pct     = 100;
    k_mmu_ready_pct = 100;
    repeat (3) step();
    expect_delta("inserts into one set at one edge", both_set_inserts - both_before, 1);
    drain("xlat set both");

    recent_before  = count_by_outcome[PF_RECENT];
    xrecent_before = xcount_by_outcome[PF_RECENT];
    issued_before  = count_by_outcome[PF_ISSUED];
    lines.delete();
    lines.push_back(old[2]);
    lines.push_back(old[3]);
    lines.push_back(data_line);
    directed_q.push_back(make_batch(lines));
    lines.delete();
    lines.push_back(xlat_page);
    directed_q.push_back(make_xbatch(lines, 16'h0E01));
    drain("xlat set kept");
    lines.delete();
    lines.push_back(old[0]);
    lines.push_back(old[1]);
    directed_q.push_back(make_batch(lines));
    drain("xlat set lost");
    expect_delta("data lines kept in the set", count_by_outcome[PF_RECENT] - recent_before, 3);
    expect_delta("page kept in the set", xcount_by_outcome[PF_RECENT] - xrecent_before, 1);
    expect_delta("data lines replaced", count_by_outcome[PF_ISSUED] - issued_before, 2);

    // The page is the newer of the two, so the next insertion replaces the
    // data line and keeps the page
    lines.delete();
    lines.push_back(line_in_set(6, 32));
    directed_q.push_back(make_batch(lines));
    drain("xlat set next");
    recent_before  = count_by_outcome[PF_RECENT];
    xrecent_before = xcount_by_outcome[PF_RECENT];
    issued_before  = count_by_outcome[PF_ISSUED];
    lines.delete();
    lines.push_back(xlat_page);
    directed_q.push_back(make_xbatch(lines, 16'h0E01));
    drain("xlat set page");
    lines.delete();
    lines.push_back(data_line);
    directed_q.push_back(make_batch(lines));
    drain("xlat set data");
    expect_delta("page kept after the next insertion", xcount_by_outcome[PF_RECENT] - xrecent_before,
                 1);
    expect_delta("data line replaced by the next insertion",
                 count_by_outcome[PF_ISSUED] - issued_before, 1);
    expect_delta("data line not recent", count_by_outcome[PF_RECENT] - recent_before, 0);
    cfg.probe_en <= 1'b1;
    $display("tb_pfq: %-14s %0d errors", "xlat same set", errors - errors_before);
  endtask

  // Sampled mode begins with a presented line held by the MMU. The lines
  // behind it are flushed, and the held line is taken in sampled mode
  // without entering the filter.
  task automatic xlat_sampled_case();
    wry_pf_t lines[$];
    int      flushed_before;
    int      sampled_before;
    int      issued_before;
    int      recent_before;
    int      errors_before;
    int      stopped;
    errors_before = errors;
    quiet();
    k_mmu_ready_pct = 0;
    flushed_before  = xcount_by_outcome[PF_FLUSHED];
    sampled_before  = xissued_sampled;
    for (int i = 0; i < 4; i++) lines.push_back(page(200 + i, 2));
    directed_q.push_back(make_xbatch(lines, 16'h0F01));
    step_until_x(10);
    sampled_next = 1'b1;
    stopped = 0;
    repeat (12) begin
      step();
      stopped += int'(!gate_latch);
    end
    checks++;
    if (stopped == 0) fail("issue clock not stopped with a line presented");
    expect_delta("lines flushed behind the held line",
                 xcount_by_outcome[PF_FLUSHED] - flushed_before, 3);
    k_mmu_ready_pct = 100;
    repeat (4) step();
    expect_delta("transfer in sampled mode", xissued_sampled - sampled_before, 1);
    sampled_next = 1'b0;
    repeat (4) step();
    drain("xlat sampled");

    recent_before = xcount_by_outcome[PF_RECENT];
    issued_before = xcount_by_outcome[PF_ISSUED];
    lines.delete();
    lines.push_back(page(200, 2));
    directed_q.push_back(make_xbatch(lines, 16'h0F01));
    drain("xlat after sampled");
    expect_delta("sampled transfer left out of the filter",
                 xcount_by_outcome[PF_RECENT] - recent_before, 0);
    expect_delta("page issued again", xcount_by_outcome[PF_ISSUED] - issued_before, 1);
    $display("tb_pfq: %-14s %0d clock-stopped cycles, %0d errors", "xlat sampled", stopped,
             errors - errors_before);
  endtask

  // Lines behind a held line go stale, and a fence flushes them
  task automatic xlat_stale_case();
    wry_pf_t lines[$];
    int      stale_before;
    int      flushed_before;
    int      issued_before;
    int      errors_before;
    errors_before = errors;
    quiet();
    cfg.stale_limit <= 8'd5;
    k_mmu_ready_pct = 0;
    stale_before   = xcount_by_outcome[PF_STALE];
    flushed_before = xcount_by_outcome[PF_FLUSHED];
    issued_before  = xcount_by_outcome[PF_ISSUED];
    for (int i = 0; i < 4; i++) lines.push_back(page(300 + i, 1));
    directed_q.push_back(make_xbatch(lines, 16'h0A02));
    repeat (20) step();
    expect_delta("stale behind the held line", xcount_by_outcome[PF_STALE] - stale_before, 3);

    cfg.stale_limit <= 8'd0;
    lines.delete();
    for (int i = 0; i < 3; i++) lines.push_back(page(310 + i, 3));
    directed_q.push_back(make_xbatch(lines, 16'h0A02));
    repeat (4) step();
    fence <= 4'b1000;
    step();
    fence <= '0;
    repeat (6) step();
    expect_delta("flushed by the fence", xcount_by_outcome[PF_FLUSHED] - flushed_before, 3);
    checks++;
    if (!mmu_pf_valid || mmu_pf.vpn != page(300, 1).line) fail("held line lost at the fence");
    drain("xlat stale");
    expect_delta("held line issued", xcount_by_outcome[PF_ISSUED] - issued_before, 1);
    $display("tb_pfq: %-14s %0d errors", "xlat stale", errors - errors_before);
  endtask

  // Reset withdraws a presented line at once. With ready held high through
  // reset, no transfer happens until a new line is presented, and a batch in
  // the first cycle after reset is issued as usual.
  task automatic reset_case();
    wry_pf_t lines[$];
    int      errors_before;
    int      rise;
    errors_before = errors;
    quiet();
    k_mmu_ready_pct = 0;
    lines.push_back(page(400, 0));
    directed_q.push_back(make_xbatch(lines, 16'h0A01));
    step_until_x(10);
    checks++;
    if (!mmu_pf_valid) fail("reset case: no line presented");

    // Edges from here on are driven by hand
    driver_on = 1'b0;
    #2;
    mmu_pf_ready     <= 1'b1;
    flt_member_valid <= 1'b0;
    rst_n = 1'b0;
    #1;
    checks++;
    if (mmu_pf_valid) fail("presented line not withdrawn at reset");
    repeat (3) begin
      @(posedge clk);
      checks++;
      if (mmu_pf_valid) fail("translation prefetch valid in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    // First cycle after reset: ready high, a one-page batch offered
    lines.delete();
    lines.push_back(page(401, 0));
    batch_valid <= 1'b1;
    batch       <= make_xbatch(lines, 16'h0A01);
    rise = -1;
    for (int c = 0; c < 8; c++) begin
      @(posedge clk);
      flt_member_valid <= flt_valid && flt_ready;
      flt_member       <= 1'b0;
      if (c == 0) begin
        checks++;
        if (mmu_pf_valid) fail("transfer in the first cycle after reset");
      end
      if (mmu_pf_valid && mmu_pf_ready && rise < 0) begin
        rise = c;
        checks++;
        if (mmu_pf.vpn != page(401, 0).line || mmu_pf.ctx != 16'h0A01) begin
          fail("wrong page after reset");
        end
      end
      @(negedge clk);
      batch_valid <= 1'b0;
    end
    expect_delta("first transfer after reset", rise, 2);
    $display("tb_pfq: %-14s transfer %0d cycles after reset, %0d errors", "xlat reset", rise,
             errors - errors_before);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    void'($urandom(SEED));
    set_defaults();
    cfg               = '0;
    cfg.credits       = 5'd16;
    cfg.stale_limit   = 8'd0;
    cfg.mdpf_wait     = 8'd16;
    cfg.mdpf_en       = 1'b1;
    cfg.probe_en      = 1'b1;
    cfg.part_size     = {5'd18, 5'd12, 5'd7, 5'd18};
    cfg.part_en       = '1;
    sampled           = 1'b0;
    sampled_next      = 1'b0;
    fence             = '0;
    batch_valid       = 1'b0;
    batch             = '0;
    pf_ready          = 1'b0;
    pf_credit         = 1'b0;
    probe_req_ready   = 1'b0;
    probe_rsp_valid   = 1'b0;
    probe_rsp_hit     = 1'b0;
    flt_ready         = 1'b0;
    flt_member_valid  = 1'b0;
    flt_member        = 1'b0;
    mdpf_ready        = 1'b0;
    seq_q             = '0;
    lines_lost        = 0;
    recent_behind_hit = 0;
    lost_expect       = 0;
    lost_pmu          = 0;
    cycle             = 0;
    errors            = 0;
    checks            = 0;
    next_id           = 0;
    model_outst       = 0;
    credits_last      = 16;
    withdrawals       = 0;
    idle_pulses       = 0;
    exact_offer       = 1'b0;
    limit_last        = 0;
    limit_before      = 0;
    probe_last        = 1'b1;
    expect_rec        = NO_REC;
    expect_xrec       = NO_REC;
    must_retire_id    = -1;
    buffer_peak       = 0;
    mdpf_withdrawn    = 0;
    mdpf_blocked      = 0;
    mdpf_off_share    = 0;
    bare_batch_valid  = 1'b0;
    bare_batch        = '0;
    bare_pf_ready     = 1'b0;
    bare_credit       = 1'b0;
    foreach (expect_lane[i]) expect_lane[i] = NO_REC;
    foreach (recent_valid[i, j]) recent_valid[i][j] = 1'b0;
    foreach (recent_xlat[i, j]) recent_xlat[i][j] = 1'b0;
    mmu_pf_ready      = 1'b0;
    xlat_room         = 1'b0;
    xpres_valid       = 1'b0;
    xlines_handled    = 0;
    xlines_lost       = 0;
    xlost_pmu         = 0;
    xissued_sampled   = 0;
    share_drops       = 0;
    xlookups_taken    = 0;
    both_set_inserts  = 0;
    foreach (recent_oldest[i]) recent_oldest[i] = 0;
    prev_pf_valid     = 1'b0;
    prev_pf_ready     = 1'b0;
    eligible_run      = 0;
    outstanding       = 0;
    req_seen          = 1'b0;
    req_id            = -1;
    rst_n             = 1'b0;
    repeat (3) @(posedge clk);

    // A nonblocking write keeps the driver off at this edge
    rst_n     <= 1'b1;
    driver_on <= 1'b1;

    latency_case();

    // Default batches of 4 in bursts and sustained lose nothing. At full size
    // batches of 16 lose 0, 0, 4, then 12 each back to back, and 0, 0, 0, 4,
    // then 8 each one cycle apart.
    back_to_back("burst 4", 32, 4, 0, 0);
    back_to_back("sustained 4", 2000, 4, 0, 0);
    back_to_back("overload 16", 100, 16, 0, buffer_loss(100, 16, 0));
    back_to_back("overload 16/2", 100, 16, 1, buffer_loss(100, 16, 1));
    recent_case();
    xlat_issue_case();
    xlat_recent_case();
    xlat_full_case();
    xlat_same_set_case();
    xlat_sampled_case();
    xlat_stale_case();

    run_phase("mixed", 3000);

    // Credits withheld, then returned
    cfg.credits <= 5'd3;
    k_credit_pct = 0;
    k_batch_pct  = 20;
    repeat (400) step();
    k_credit_pct = 60;
    run_phase("credits", 400);

    // New CREDITS values in cycles that also issue and return credits
    k_credit_pct = 50;
    for (int n = 0; n < 400; n++) begin
      cfg.credits <= (n % 2 == 0) ? 5'd1 : 5'd2;
      step();
    end
    cfg.credits <= 5'd16;

    // Slow probe answers with many hits
    k_probe_min       = 2;
    k_probe_max       = 40;
    k_hit_pct         = 40;
    k_probe_ready_pct = 50;
    run_phase("slow probes", 4000);

    // Staleness behind a stalled port
    cfg.stale_limit <= 8'd12;
    k_ready_pct     = 10;
    k_mmu_ready_pct = 10;
    k_batch_pct     = 40;
    run_phase("stale", 3000);
    cfg.stale_limit <= 8'd200;
    k_ready_pct     = 30;
    k_mmu_ready_pct = 5;
    run_phase("stale long", 3000);
    cfg.stale_limit <= 8'd0;

    // Recent filter: few distinct lines
    k_addr_range = 48;
    k_batch_pct  = 60;
    k_credit_pct = 60;
    run_phase("recent", 4000);

    // Repeats of lines whose probe hit while they wait behind the head. A
    // shorter queue holds fewer such lines, so the phase runs longer.
    k_addr_range = 48;
    k_batch_pct  = 60;
    k_credit_pct = 60;
    k_ready_pct  = 30;
    k_hit_pct    = 50;
    run_phase("recent hit", 3000 * 16 / QUEUE_LINES);

    // Full queue
    k_ready_pct  = 5;
    k_mmu_ready_pct = 5;
    k_batch_pct  = 70;
    k_batch_max  = 16;
    k_credit_pct = 90;
    run_phase("queue full", 3000);

    // Batches larger than the room left in the line buffer
    begin
      int lost_before;
      lost_before  = lines_lost;
      k_overflow   = 1'b1;
      k_ready_pct  = 10;
      k_batch_pct  = 80;
      k_batch_max  = 16;
      k_credit_pct = 90;
      run_phase("overflow", 3000);
      checks++;
      if (lines_lost == lost_before) fail("overflow: no batch lost lines");
      $display("tb_pfq: %-14s %0d lines lost", "overflow", lines_lost - lost_before);
    end

    // Sampled periods with lines queued
    for (int i = 0; i < 6; i++) begin
      k_ready_pct = 20;
      k_batch_max = 8;
      k_batch_pct = 70;
      repeat (150) step();
      sampled_next = 1'b1;
      repeat (20 + 30 * i) step();
      sampled_next = 1'b0;
    end
    run_phase("sampled", 200);

    // Fenced partitions
    for (int i = 0; i < 8; i++) begin
      k_ready_pct = 30;
      repeat (200) step();
      fence <= NUM_PART'(1 << (i % NUM_PART));
      repeat (40) step();
      fence <= '0;
    end
    run_phase("fence", 200);

    // Metadata prefetch lookups against a busy filter
    cfg.mdpf_wait <= 8'd3;
    k_flt_ready_pct  = 15;
    k_mdpf_ready_pct = 30;
    k_ready_pct      = 90;
    k_credit_pct     = 90;
    k_batch_pct      = 60;
    k_xlat_pct       = 50;
    k_room_pct       = 40;
    run_phase("mdpf", 4000);
    cfg.mdpf_wait <= 8'd16;

    // Partitions disabled or fenced while their prefetches wait. A disabled
    // partition is never fenced here, as after its invalidate has completed.
    // A reduced queue holds fewer waiting prefetches, so it gets more rounds.
    for (int i = 0; i < 96 * 16 / QUEUE_LINES; i++) begin
      k_flt_ready_pct  = 60;
      k_mdpf_ready_pct = 20;
      k_ready_pct      = 90;
      k_credit_pct     = 90;
      k_batch_pct      = 60;
      repeat (60) step();
      if (i % 3 == 2) fence <= NUM_PART'(1 << (i % NUM_PART));
      else cfg.part_en <= ~NUM_PART'(1 << (i % NUM_PART));
      repeat (30) step();
      fence       <= '0;
      cfg.part_en <= '1;
    end
    run_phase("mdpf off", 200);
    checks++;
    if (mdpf_withdrawn < 5 || mdpf_blocked < 2) begin
      fail($sformatf("too few prefetches of an off partition: %0d withdrawn, %0d blocked",
                     mdpf_withdrawn, mdpf_blocked));
    end

    // CREDITS lowered and raised under held requests
    begin
      int withdrawn_before;
      withdrawn_before = withdrawals;
      k_ready_pct  = 20;
      k_credit_pct = 25;
      for (int n = 0; n < 120; n++) begin
        cfg.credits <= (n % 2 == 0) ? 5'd2 : 5'd6;
        repeat (7) step();
      end
      cfg.credits <= 5'd16;
      run_phase("credit writes", 200);
      checks++;
      if (withdrawals - withdrawn_before < 3) fail("credit writes: too few requests withdrawn");
      $display("tb_pfq: %-14s %0d requests withdrawn", "credit writes",
               withdrawals - withdrawn_before);
    end

    // Probe off, switched while the queue is empty
    k_batches_on = 1'b0;
    repeat (4) step();
    cfg.probe_en <= 1'b0;
    k_batches_on = 1'b1;
    run_phase("probe off", 3000);

    // Held requests, with the probe still off
    held_case("held sampled", 1'b0, 1'b1);
    held_case("held sampled 0", 1'b0, 1'b0);
    held_case("held fence", 1'b1, 1'b1);
    held_case("held fence 0", 1'b1, 1'b0);

    // ISSUE writes under a held request, probe still off
    lowered_case("lowered 2", 2, 30, 1'b0, 1'b0);
    lowered_case("lowered 3", 3, 37, 1'b0, 1'b0);
    lowered_case("lowered 4", 4, 44, 1'b0, 1'b0);
    lowered_case("lowered 5", 5, 50, 1'b0, 1'b0);
    lowered_case("lowered 2 rdy", 2, 40, 1'b0, 1'b1);
    lowered_case("lowered 12", 12, 55, 1'b1, 1'b0);
    lowered_case("lowered 12 rdy", 12, 55, 1'b1, 1'b1);
    raised_case("raised 60", 60);
    raised_case("raised 0", 0);

    // Credits across ISSUE writes, probe still off
    credit_same_case();
    credit_lower_case();
    credit_stale_case();
    credit_raise_case();
    credit_idle_case();
    credit_same_cycle_case();
    credit_full_case();
    credit_probe_case("credit probe", 1'b0);
    credit_probe_case("credit pulse", 1'b1);
    withdrawn_unprobed_case();
    probe_on_case();
    mdpf_resize_case();
    withdrawn_drop_case("withdrawn stale", 1'b0);
    withdrawn_drop_case("withdrawn fence", 1'b1);
    probe_clear_case();
    bare_withdrawn_case();
    mdpf_clear_case();
    mdpf_fence_off_case();
    mdpf_sampled_case();
    mdpf_share_off_case();
    cfg.probe_en <= 1'b1;

    // Checks at the end
    checks++;
    if (xpmu_count[0] != xlines_handled) fail("translation candidate count differs");
    checks++;
    if (xpmu_count[1] != xcount_by_outcome[PF_RECENT]) fail("translation recent count differs");
    checks++;
    if (xpmu_count[2] != xcount_by_outcome[PF_QUEUE_FULL]) begin
      fail("translation queue-full count differs");
    end
    checks++;
    if (xpmu_count[4] != xcount_by_outcome[PF_STALE] + xcount_by_outcome[PF_FLUSHED]) begin
      fail("translation stale count differs");
    end
    checks++;
    if (xpmu_count[5] != xcount_by_outcome[PF_ISSUED]) fail("translation issued count differs");
    checks++;
    if (xpmu_count[6] != share_drops) begin
      fail($sformatf("share drops %0d, expected %0d", xpmu_count[6], share_drops));
    end
    checks++;
    if (xlost_pmu != xlines_lost) begin
      fail($sformatf("translation lost-line count %0d, expected %0d", xlost_pmu, xlines_lost));
    end
    checks++;
    if (xcount_by_outcome[PF_ISSUED] == 0 || xcount_by_outcome[PF_RECENT] == 0 ||
        xcount_by_outcome[PF_QUEUE_FULL] == 0 || xcount_by_outcome[PF_STALE] == 0 ||
        xcount_by_outcome[PF_FLUSHED] == 0 || xlines_lost == 0 || share_drops == 0 ||
        xlookups_taken == 0 || xissued_sampled == 0 || both_set_inserts == 0) begin
      fail("a translation outcome was never reached");
    end
    checks++;
    if (pmu_count[0] != lines_handled) fail("candidate count differs");
    checks++;
    if (pmu_count[1] != count_by_outcome[PF_RECENT]) fail("recent count differs");
    checks++;
    if (pmu_count[2] != count_by_outcome[PF_QUEUE_FULL]) fail("queue-full count differs");
    checks++;
    if (pmu_count[3] != count_by_outcome[PF_PROBE_HIT]) fail("probe-hit count differs");
    checks++;
    if (pmu_count[4] != count_by_outcome[PF_STALE] + count_by_outcome[PF_FLUSHED]) begin
      fail("stale count differs");
    end
    checks++;
    if (pmu_count[5] != count_by_outcome[PF_ISSUED]) fail("issued count differs");
    checks++;
    if (pmu_count[7] != mdpf_drops_seen + lookup_q.size()) begin
      fail($sformatf(
           "lookup drops %0d, expected %0d", pmu_count[7], mdpf_drops_seen + lookup_q.size()));
    end
    checks++;
    if (lines_handled + xlines_handled != lines_offered) fail("lines offered and handled differ");
    checks++;
    if (recent_behind_hit < 20) fail("too few lines recent behind a queued probe hit");
    checks++;
    if (lost_pmu != lines_lost) begin
      fail($sformatf("lost-line count %0d, expected %0d", lost_pmu, lines_lost));
    end
    $display("tb_pfq: outcomes issued %0d recent %0d full %0d probe %0d stale %0d flushed %0d",
             count_by_outcome[PF_ISSUED], count_by_outcome[PF_RECENT],
             count_by_outcome[PF_QUEUE_FULL], count_by_outcome[PF_PROBE_HIT],
             count_by_outcome[PF_STALE], count_by_outcome[PF_FLUSHED]);
    $display("tb_pfq: translation issued %0d recent %0d full %0d stale %0d flushed %0d lost %0d",
             xcount_by_outcome[PF_ISSUED], xcount_by_outcome[PF_RECENT],
             xcount_by_outcome[PF_QUEUE_FULL], xcount_by_outcome[PF_STALE],
             xcount_by_outcome[PF_FLUSHED], xlines_lost);
    $display("tb_pfq: translation lookups %0d, share drops %0d, sampled transfers %0d, %0d",
             xlookups_taken, share_drops, xissued_sampled, both_set_inserts);
    $display("tb_pfq: recent behind a queued probe hit %0d", recent_behind_hit);
    $display("tb_pfq: lookups %0d, metadata prefetches %0d, lookup drops %0d", lookups_taken,
             pmu_count[6], pmu_count[7]);
    $display("tb_pfq: prefetches of an off partition %0d withdrawn, %0d blocked", mdpf_withdrawn,
             mdpf_blocked);
    $display("tb_pfq: translation prefetches off with the share full %0d", mdpf_off_share);
    reset_case();
    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
