// =============================================================================
// tb_pctab.sv : PC table testbench against the reference model
// =============================================================================

module tb_pctab;
  import wry_pkg::*;

  `include "flt_model.svh"

  localparam int unsigned SEED = 5;
  localparam int unsigned NUM_PCS = 12;
  localparam int unsigned LINE_POOL = 160;
  localparam int unsigned TIMEOUT_NS = 5000000;
  localparam int unsigned DRAIN_LIMIT = 200;

  // ===========================================================================
  // DUT and key filter
  // ===========================================================================
  logic                             clk_i;
  logic                             rst_ni;
  wry_cfg_t                         cfg;
  logic                             sampled;
  logic                             ev_valid;
  logic                             ev_ready;
  wry_event_t                       ev;
  logic                             fq_valid;
  wry_flt_hash_t                    fq_hash;
  logic                             fq_member;
  logic                             fi_valid;
  wry_flt_hash_t                    fi_hash;
  logic                             req_valid;
  logic                             req_ready;
  wry_md_req_t                      req;
  wry_pc_state_t   [PC_ENTRIES-1:0] pc_state;
  logic            [  PC_IDX_W-1:0] keys_idx;
  wry_key_slot_t   [ KEY_SLOTS-1:0] keys_data;
  logic                             swr_valid;
  wry_stream_wr_t                   swr;
  logic                             trig_valid;
  wry_batch_trig_t                  trig;
  logic            [  NUM_PART-1:0] part_busy;
  wry_pmu_pctab_t                   pmu;
  logic                             pq_ready;
  logic                             pq_member_valid;
  logic                             pq_member;

  wry_pctab u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .sampled_i         (sampled),
      .ev_valid_i        (ev_valid),
      .ev_ready_o        (ev_ready),
      .ev_i              (ev),
      .flt_query_valid_o (fq_valid),
      .flt_query_o       (fq_hash),
      .flt_member_i      (fq_member),
      .flt_insert_valid_o(fi_valid),
      .flt_insert_o      (fi_hash),
      .md_req_valid_o    (req_valid),
      .md_req_ready_i    (req_ready),
      .md_req_o          (req),
      .pc_state_o        (pc_state),
      .keys_rd_idx_i     (keys_idx),
      .keys_rd_data_o    (keys_data),
      .stream_wr_valid_i (swr_valid),
      .stream_wr_i       (swr),
      .trig_valid_o      (trig_valid),
      .trig_o            (trig),
      .part_busy_o       (part_busy),
      .pmu_o             (pmu)
  );

  wry_keyflt u_keyflt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .clear_i          (1'b0),
      .query_valid_i    (fq_valid),
      .query_i          (fq_hash),
      .member_o         (fq_member),
      .insert_valid_i   (fi_valid),
      .insert_i         (fi_hash),
      .pf_query_valid_i (1'b0),
      .pf_query_ready_o (pq_ready),
      .pf_query_i       ('0),
      .pf_member_valid_o(pq_member_valid),
      .pf_member_o      (pq_member)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    #(TIMEOUT_NS);
    $display("tb_pctab: time-out");
    $display("0 passed, 1 failed");
    $fatal(1);
  end

  // ===========================================================================
  // Reference model of the PC table
  // ===========================================================================
  flt_model                       m_flt;
  bit                             m_valid         [PC_ENTRIES];
  bit              [PC_TAG_W-1:0] m_tag           [PC_ENTRIES];
  bit              [   GEN_W-1:0] m_gen           [PC_ENTRIES];
  int                             m_count         [PC_ENTRIES];
  int                             m_sparse        [PC_ENTRIES];
  int                             m_batch         [PC_ENTRIES];
  bit              [   ACC_W-1:0] m_base          [PC_ENTRIES];
  bit                             m_live          [PC_ENTRIES];
  bit                             m_key_valid     [PC_ENTRIES] [ KEY_SLOTS];
  bit              [  LINE_W-1:0] m_key_line      [PC_ENTRIES] [ KEY_SLOTS];
  bit              [   ACC_W-1:0] m_key_acc       [PC_ENTRIES] [ KEY_SLOTS];
  int                             m_key_count     [PC_ENTRIES];
  bit              [  LINE_W-1:0] m_hist_line     [PC_ENTRIES] [RING_DEPTH];
  bit                             m_hist_key      [PC_ENTRIES] [RING_DEPTH];
  bit                             m_hist_new      [PC_ENTRIES] [RING_DEPTH];
  bit              [         2:0] m_plru          [   PC_SETS];

  wry_md_req_t                    exp_req         [         $];
  logic                           exp_trig_valid;
  wry_batch_trig_t                exp_trig;
  logic                           pending_valid;
  wry_event_t                     pending_ev;
  int                             pending_idx;

  int                             errors;
  int                             n_events;
  int                             n_keys;
  int                             n_new;
  int                             n_predict;
  int                             n_train;
  int                             n_alloc;
  int                             n_trig;
  int                             n_same_pc;
  int                             n_pmu_access;
  int                             n_pmu_predict;
  int                             n_pmu_train;
  int                             n_pmu_alloc;
  int                             last_idx;
  int                             last_access_idx;
  int                             prev_fire_idx;
  logic                           ev_fired;

  function automatic void model_reset();
    for (int e = 0; e < PC_ENTRIES; e++) begin
      m_valid[e]     = 1'b0;
      m_tag[e]       = '0;
      m_gen[e]       = '0;
      m_count[e]     = 0;
      m_sparse[e]    = 0;
      m_batch[e]     = 0;
      m_base[e]      = '0;
      m_live[e]      = 1'b0;
      m_key_count[e] = 0;
      for (int s = 0; s < KEY_SLOTS; s++) m_key_valid[e][s] = 1'b0;
    end
    for (int s = 0; s < PC_SETS; s++) m_plru[s] = '0;
    exp_req.delete();
    exp_trig_valid = 1'b0;
    pending_valid  = 1'b0;
    last_idx       = -1;
  endfunction

  // Lookup and allocation, in the cycle of the handshake
  function automatic int model_lookup(wry_event_t e);
    int                set;
    int                way;
    bit [PC_TAG_W-1:0] tag;
    int                idx;

    set = int'(e.ev.pc_hash[3:0]);
    tag = {e.ev.pc_hash[15:4], e.ev.part, e.ev.ns};
    way = -1;
    for (int w = 0; w < PC_WAYS; w++) begin
      if (m_valid[set*PC_WAYS+w] && m_tag[set*PC_WAYS+w] == tag) way = w;
    end
    if (way < 0) begin
      for (int w = PC_WAYS - 1; w >= 0; w--) begin
        if (!m_valid[set*PC_WAYS+w]) way = w;
      end
      if (way < 0) way = m_plru[set][0] ? 2 + int'(m_plru[set][2]) : int'(m_plru[set][1]);
      idx              = set * PC_WAYS + way;
      m_valid[idx]     = 1'b1;
      m_tag[idx]       = tag;
      m_gen[idx]       = m_gen[idx] + 1'b1;
      m_count[idx]     = 0;
      m_sparse[idx]    = 0;
      m_batch[idx]     = 0;
      m_live[idx]      = 1'b0;
      m_key_count[idx] = 0;
      for (int s = 0; s < KEY_SLOTS; s++) m_key_valid[idx][s] = 1'b0;
      n_alloc++;
    end
    if (way < 2) begin
      m_plru[set][0] = 1'b1;
      m_plru[set][1] = (way == 0);
    end else begin
      m_plru[set][0] = 1'b0;
      m_plru[set][2] = (way == 2);
    end
    return set * PC_WAYS + way;
  endfunction

  // Processing of one access: key decision, history, predict, training and
  // batch counter.
  function automatic void model_access(wry_event_t e, int idx);
    int            i;
    int            hist;
    bit            member;
    bit            key;
    bit            is_new;
    wry_flt_hash_t h;
    wry_md_req_t   r;

    i    = m_count[idx];
    hist = int'(cfg.hist);
    h    = wry_flt_hash(e.ev.line, e.ev.part, e.ev.ns);
    member = m_flt.query(h);
    key    = 1'b0;
    is_new = 1'b0;
    if (member) begin
      key = 1'b1;
      m_sparse[idx] = 0;
    end else begin
      m_sparse[idx]++;
      if (m_sparse[idx] >= int'(cfg.sparsity)) begin
        key    = 1'b1;
        is_new = 1'b1;
        m_flt.insert(h);
        m_sparse[idx] = 0;
      end
    end

    m_hist_line[idx][i%RING_DEPTH] = e.ev.line;
    m_hist_key[idx][i%RING_DEPTH]  = key;
    m_hist_new[idx][i%RING_DEPTH]  = is_new;
    if (key) begin
      m_key_valid[idx][m_key_count[idx]%KEY_SLOTS] = 1'b1;
      m_key_line[idx][m_key_count[idx]%KEY_SLOTS]  = e.ev.line;
      m_key_acc[idx][m_key_count[idx]%KEY_SLOTS]   = ACC_W'(i);
      m_key_count[idx]++;
      n_keys++;
      if (is_new) n_new++;
    end

    if (key && !sampled) begin
      r             = '0;
      r.op          = MD_PREDICT;
      r.part        = e.ev.part;
      r.ns          = e.ev.ns;
      r.row         = wry_row_index(e.ev.line, e.ev.ns, cfg.part_size[e.ev.part]);
      r.key_tag     = wry_key_tag(e.ev.line, e.ev.ns);
      r.new_key     = is_new;
      r.epoch       = e.epoch;
      r.seq         = e.seq;
      r.pc.idx      = PC_IDX_W'(idx);
      r.pc.gen      = m_gen[idx];
      r.pc.key_line = e.ev.line;
      r.pc.key_acc  = ACC_W'(i);
      r.hist        = cfg.hist;
      exp_req.push_back(r);
      n_predict++;
    end

    if (i >= hist && m_hist_key[idx][(i-hist)%RING_DEPTH]) begin
      bit [LINE_W-1:0] kline;
      kline         = m_hist_line[idx][(i-hist)%RING_DEPTH];
      r             = '0;
      r.op          = MD_TRAIN;
      r.part        = e.ev.part;
      r.ns          = e.ev.ns;
      r.row         = wry_row_index(kline, e.ev.ns, cfg.part_size[e.ev.part]);
      r.key_tag     = wry_key_tag(kline, e.ev.ns);
      r.new_key     = m_hist_new[idx][(i-hist)%RING_DEPTH];
      r.epoch       = e.epoch;
      r.seq         = e.seq;
      r.pc.idx      = PC_IDX_W'(idx);
      r.pc.gen      = m_gen[idx];
      r.pc.key_line = kline;
      r.pc.key_acc  = ACC_W'(i - hist);
      r.hist        = cfg.hist;
      for (int j = 0; j < hist; j++) begin
        r.succ[j] = m_hist_line[idx][(i-hist+1+j)%RING_DEPTH];
      end
      exp_req.push_back(r);
      n_train++;
    end

    m_count[idx]   = i + 1;
    exp_trig_valid = 1'b0;
    if (!sampled) begin
      m_batch[idx]++;
      if (m_batch[idx] >= int'(cfg.batch)) begin
        m_batch[idx]   = 0;
        exp_trig_valid = 1'b1;
        exp_trig.idx   = PC_IDX_W'(idx);
        exp_trig.acc   = ACC_W'(i + 1);
        exp_trig.seq   = e.seq;
        n_trig++;
      end
    end
    n_events++;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  logic [PC_HASH_W-1:0] pcs         [  NUM_PCS];
  logic [   PART_W-1:0] parts       [  NUM_PCS];
  logic [   LINE_W-1:0] lines       [LINE_POOL];
  logic [    SEQ_W-1:0] next_seq;
  int                   ready_pct;
  int                   event_pct;
  int                   fresh_pct;
  int                   same_pc_pct;
  int                   sampled_pct;
  int                   stalls;

  function automatic wry_event_t random_event();
    wry_event_t e;
    int         p;
    e = '0;
    p = (last_idx >= 0 && $urandom_range(99) < same_pc_pct) ? last_idx :
        $urandom_range(NUM_PCS - 1);
    last_idx = p;
    e.ev.ev_type = ($urandom_range(3) == 0) ? EV_PF_HIT : EV_DEMAND_MISS;
    e.ev.pc_hash = pcs[p];
    e.ev.part = parts[p];
    e.ev.ns = 1'b1;
    e.ev.line = ($urandom_range(99) < fresh_pct) ? LINE_W'({$urandom(), $urandom()}) :
        lines[$urandom_range(LINE_POOL-1)];
    e.seq = next_seq;
    e.epoch = EPOCH_W'($urandom_range(15));
    next_seq++;
    return e;
  endfunction

  task automatic reset_dut(input int hist, input int sparsity, input int batch, input int rotate);
    rst_ni           = 1'b0;
    ev_valid         = 1'b0;
    ev               = '0;
    req_ready        = 1'b0;
    keys_idx         = '0;
    swr_valid        = 1'b0;
    swr              = '0;
    sampled          = 1'b0;
    cfg              = '0;
    cfg.hist         = 4'(hist);
    cfg.sparsity     = 4'(sparsity);
    cfg.batch        = 3'(batch);
    cfg.rotate_count = 16'(rotate);
    for (int p = 0; p < NUM_PART; p++) cfg.part_size[p] = 5'(10 + 2 * p + (p == 3 ? 2 : 0));
    m_flt = new(rotate);
    model_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // One cycle of traffic and checking. With drain set no new event starts.
  task automatic cycle(input bit drain);
    logic                fire;
    logic [PC_IDX_W-1:0] keys_idx_prev;

    @(negedge clk_i);

    // State of the previous cycle
    for (int e = 0; e < PC_ENTRIES; e++) begin
      if (pc_state[e].valid !== m_valid[e] ||
          (m_valid[e] && (pc_state[e].gen !== m_gen[e] ||
                          pc_state[e].acc !== ACC_W'(m_count[e]) ||
                          pc_state[e].stream_live !== m_live[e] ||
                          (m_live[e] && pc_state[e].stream_base !== m_base[e]) ||
                          pc_state[e].part !== m_tag[e][2:1] ||
                          pc_state[e].ns !== m_tag[e][0]))) begin
        errors++;
        if (errors < 20) $display("%0t: pc_state[%0d] differs: %p", $time, e, pc_state[e]);
      end
    end
    keys_idx_prev = keys_idx;
    for (int s = 0; s < KEY_SLOTS; s++) begin
      if (keys_data[s].valid !== m_key_valid[keys_idx_prev][s] ||
          (m_key_valid[keys_idx_prev][s] &&
           (keys_data[s].line !== m_key_line[keys_idx_prev][s] ||
            keys_data[s].acc !== m_key_acc[keys_idx_prev][s]))) begin
        errors++;
        if (errors < 20)
          $display("%0t: key slot %0d of entry %0d differs", $time, s, keys_idx_prev);
      end
    end
    if (trig_valid !== exp_trig_valid || (exp_trig_valid && trig !== exp_trig)) begin
      errors++;
      if (errors < 20)
        $display(
            "%0t: trigger %b %p, expected %b %p", $time, trig_valid, trig, exp_trig_valid, exp_trig
        );
    end
    exp_trig_valid = 1'b0;
    if (pmu.access) n_pmu_access++;
    if (pmu.predict) n_pmu_predict++;
    if (pmu.train) n_pmu_train++;
    if (pmu.pc_alloc) n_pmu_alloc++;

    // Inputs of this cycle
    if (ev_fired) ev_valid = 1'b0;
    ev_fired = 1'b0;
    if (!ev_valid && !drain && $urandom_range(99) < event_pct) begin
      ev_valid = 1'b1;
      ev       = random_event();
    end
    req_ready = $urandom_range(99) < ready_pct;
    keys_idx  = PC_IDX_W'($urandom_range(PC_ENTRIES - 1));
    if (pending_valid && $urandom_range(3) == 0) keys_idx = PC_IDX_W'(pending_idx);
    swr_valid = $urandom_range(99) < 10;
    swr.idx   = PC_IDX_W'($urandom_range(PC_ENTRIES - 1));
    if (pending_valid && $urandom_range(1) == 0) swr.idx = PC_IDX_W'(pending_idx);
    swr.base = pending_valid ? ACC_W'(m_count[pending_idx] - $urandom_range(3)) :
        ACC_W'($urandom());
    if ($urandom_range(999) < 5) sampled = $urandom_range(99) < sampled_pct;
    #1;

    // Stage 2 of the access accepted in the previous cycle
    if (pending_valid) begin
      model_access(pending_ev, pending_idx);
      last_access_idx = pending_idx;
      pending_valid   = 1'b0;
    end

    if (req_valid && req_ready) begin
      if (exp_req.size() == 0) begin
        errors++;
        if (errors < 20) $display("%0t: unexpected request %h", $time, req);
      end else begin
        wry_md_req_t r;
        r = exp_req.pop_front();
        if (req !== r) begin
          errors++;
          if (errors < 20) $display("%0t: request\n  got      %h\n  expected %h", $time, req, r);
        end
      end
    end

    for (int e = 0; e < PC_ENTRIES; e++) begin
      if (swr_valid && swr.idx == PC_IDX_W'(e)) begin
        m_base[e] = swr.base;
        m_live[e] = 1'b1;
      end
    end
    if (last_access_idx >= 0) begin
      if (ACC_W'(ACC_W'(m_count[last_access_idx]) - m_base[last_access_idx]) >= ACC_W'(MAX_HIST))
        m_live[last_access_idx] = 1'b0;
    end
    last_access_idx = -1;
    if (sampled) begin
      for (int e = 0; e < PC_ENTRIES; e++) m_live[e] = 1'b0;
    end

    // Stage 1 of an access accepted now
    fire = ev_valid && ev_ready;
    if (ev_valid && !ev_ready) stalls++;
    if (fire) begin
      int idx;
      idx = model_lookup(ev);
      if (idx == prev_fire_idx) n_same_pc++;
      prev_fire_idx = idx;
      pending_valid = 1'b1;
      pending_ev    = ev;
      pending_idx   = idx;
      ev_fired      = 1'b1;
    end else begin
      prev_fire_idx = -1;
    end
  endtask

  // ===========================================================================
  // Runs
  // ===========================================================================
  task automatic run(input string name, input int cycles, input int hist, input int sparsity,
                     input int batch, input int rotate, ref int passed, ref int failed);
    int errors_start;
    int drain;

    errors_start = errors;
    reset_dut(hist, sparsity, batch, rotate);
    for (int c = 0; c < cycles; c++) cycle(1'b0);
    drain = 0;
    while ((ev_valid || pending_valid || exp_req.size() != 0) && drain < DRAIN_LIMIT) begin
      ready_pct = 100;
      cycle(1'b1);
      drain++;
    end
    cycle(1'b1);
    cycle(1'b1);
    if (exp_req.size() != 0 || pending_valid) begin
      errors++;
      $display("%s: %0d requests never left", name, exp_req.size());
    end
    if (errors == errors_start) passed++;
    else begin
      failed++;
      $display("%s: %0d errors", name, errors - errors_start);
    end
  endtask

  initial begin
    int passed;
    int failed;
    int stalls_start;

    void'($urandom(SEED));
    passed          = 0;
    failed          = 0;
    errors          = 0;
    next_seq        = '0;
    stalls          = 0;
    last_access_idx = -1;
    prev_fire_idx   = -1;
    ev_fired        = 1'b0;
    for (int p = 0; p < NUM_PCS; p++) begin
      pcs[p]   = PC_HASH_W'($urandom());
      parts[p] = PART_W'($urandom_range(NUM_PART - 1));
    end
    // Six PCs share one set, so allocation and pseudo-LRU replacement run
    for (int p = 0; p < 6; p++) pcs[p][3:0] = 4'h5;
    for (int i = 0; i < LINE_POOL; i++) lines[i] = LINE_W'({$urandom(), $urandom()});

    // Random traffic at several operating points
    ready_pct   = 60;
    event_pct   = 80;
    fresh_pct   = 30;
    same_pc_pct = 50;
    sampled_pct = 30;
    run("random H4 S4 k2", 30000, 4, 4, 2, 23, passed, failed);
    run("random H8 S1 k1", 15000, 8, 1, 1, 64, passed, failed);
    run("random H1 S3 k4", 15000, 1, 3, 4, 7, passed, failed);
    ready_pct = 20;
    run("backpressure H2 S2 k3", 15000, 2, 2, 3, 40, passed, failed);

    // One PC back to back with the request port always ready: no stall
    ready_pct    = 100;
    event_pct    = 100;
    fresh_pct    = 100;
    same_pc_pct  = 100;
    sampled_pct  = 0;
    sampled      = 1'b0;
    stalls_start = stalls;
    run("same PC back to back", 2000, 8, 15, 4, 1000, passed, failed);
    if (stalls != stalls_start) begin
      failed++;
      $display("same PC back to back: %0d stall cycles", stalls - stalls_start);
    end else begin
      passed++;
    end

    if (n_pmu_access != n_events || n_pmu_predict != n_predict || n_pmu_train != n_train ||
        n_pmu_alloc != n_alloc) begin
      failed++;
      $display("pmu counts %0d %0d %0d %0d, expected %0d %0d %0d %0d", n_pmu_access, n_pmu_predict,
               n_pmu_train, n_pmu_alloc, n_events, n_predict, n_train, n_alloc);
    end else begin
      passed++;
    end

    $display("tb_pctab: %0d accesses, %0d keys (%0d new), %0d predicts, %0d trainings", n_events,
             n_keys, n_new, n_predict, n_train);
    $display("tb_pctab: %0d allocations, %0d triggers, %0d same-entry back to back, %0d stalls",
             n_alloc, n_trig, n_same_pc, stalls);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
