// =============================================================================
// tb_thr.sv : throttle testbench against the epoch rule table
// =============================================================================

module tb_thr;
  import wry_pkg::*;

  localparam int unsigned SEED = 9;
  localparam int unsigned EPOCHS = 400;
  localparam int unsigned EPOCH_LEN = 48;
  localparam int unsigned SETTLE = 8;
  localparam int unsigned TIMEOUT_NS = 20000000;
  localparam int unsigned RESET_DEGREE = 2;

  // Edges from the event that ends an epoch to the sample that may first
  // show its degree, and no later
  localparam int unsigned DECISION_WINDOW = 7;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                       clk;
  logic                       rst_n;
  wry_cfg_t                   cfg;
  logic                       acc_valid;
  wry_ev_type_e               acc_type;
  logic                       acc_late;
  logic                       acc_xlat;
  logic                       method_load;
  logic                       upd_valid;
  wry_upd_res_t               upd_res;
  logic                       combine_idle;
  logic                       rank_idle;
  logic                       pfq_idle;
  logic                       probe_idle;
  logic         [EPOCH_W-1:0] decay_epoch;
  logic                       sampled;
  logic         [        2:0] degree;
  logic         [        2:0] xdegree;
  logic                       cg_pred_en;
  logic                       cg_pfq_en;
  logic                       ls_allow;
  wry_pmu_thr_t               pmu;

  wry_thr u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .acc_valid_i   (acc_valid),
      .acc_type_i    (acc_type),
      .acc_late_i    (acc_late),
      .acc_xlat_i    (acc_xlat),
      .method_load_i (method_load),
      .upd_valid_i   (upd_valid),
      .upd_res_i     (upd_res),
      .combine_idle_i(combine_idle),
      .rank_idle_i   (rank_idle),
      .pfq_idle_i    (pfq_idle),
      .probe_idle_i  (probe_idle),
      .decay_epoch_o (decay_epoch),
      .sampled_o     (sampled),
      .degree_o      (degree),
      .xdegree_o     (xdegree),
      .cg_pred_en_o  (cg_pred_en),
      .cg_pfq_en_o   (cg_pfq_en),
      .ls_allow_o    (ls_allow),
      .pmu_o         (pmu)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(TIMEOUT_NS);
    $display("tb_thr: time-out");
    $display("0 passed, 1 failed");
    $fatal(1);
  end

  // ===========================================================================
  // Model
  // ===========================================================================
  typedef struct {
    int data_useful;
    int data_unused;
    int data_train;
    int data_match;
    int x_useful;
    int x_unused;
    int x_train;
    int x_match;
  } counts_t;

  int passed;
  int failed;
  bit m_sampled;
  int m_degree;
  int m_xdegree;
  int m_epochs;
  int m_total_epochs;
  int m_useful;
  int m_late;
  int m_unused;
  int m_x_useful;
  int m_x_late;
  int m_modes;
  bit m_low;
  bit m_after_exit;
  int m_entries;
  int m_exits;
  int m_single_low;
  int m_very_low;
  int n_useful;
  int n_late;
  int n_unused;
  int n_x_useful;
  int n_x_late;
  int n_modes;
  int n_events;

  // Cases the random and directed epochs must reach
  int cov_kept_no_data_train;
  int cov_x_halved;
  int cov_x_doubled;
  int cov_x_capped;
  int cov_x_held_entry;
  int cov_x_held_sampled;
  int cov_x_exit;
  int cov_x_apart;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_thr: FAIL %s", what);
    end
  endfunction

  function automatic bit ratio_low(int good, int total, int eighths);
    return total > 0 && 8 * good < eighths * total;
  endfunction

  // The first rule of the epoch table that holds. Only data-class counts
  // decide the mode and the data degree, and an epoch without a data
  // training is never low. The translation degree follows the mode before
  // and after the epoch end.
  function automatic void apply_rules(counts_t c);
    bit mode_before;
    int xdegree_before;
    bit acc_low;
    bit x_acc_low;
    bit old_low;
    bit low;
    bit very_low;
    mode_before    = m_sampled;
    xdegree_before = m_xdegree;
    acc_low        = ratio_low(c.data_useful, c.data_useful + c.data_unused, int'(cfg.acc_low));
    x_acc_low      = ratio_low(c.x_useful, c.x_useful + c.x_unused, int'(cfg.acc_low));
    old_low = !m_sampled && !m_after_exit &&
              (ratio_low(c.data_match, c.data_train, int'(cfg.match_low)) ||
               (acc_low && m_degree == 1));
    low = old_low && c.data_train > 0;
    very_low = !m_sampled && !m_after_exit &&
               c.data_train > 0 && 32 * c.data_match < int'(cfg.match_low) * c.data_train;
    if (old_low && !low && cfg.throttle_en) cov_kept_no_data_train++;
    if (cfg.throttle_en) begin
      if (!m_sampled) begin
        if (very_low) m_very_low++;
        if (very_low || (low && m_low)) begin
          m_sampled = 1;
        end else begin
          if (acc_low) begin
            m_degree = (m_degree > 1) ? m_degree / 2 : 1;
          end else begin
            m_degree = (2 * m_degree > int'(cfg.degree)) ? int'(cfg.degree) : 2 * m_degree;
          end
          if (x_acc_low) begin
            m_xdegree = (m_xdegree > 1) ? m_xdegree / 2 : 1;
            if (xdegree_before > 1) cov_x_halved++;
          end else begin
            m_xdegree = (2 * m_xdegree > int'(cfg.degree)) ? int'(cfg.degree) : 2 * m_xdegree;
            if (m_xdegree > xdegree_before) cov_x_doubled++;
            if (2 * xdegree_before > int'(cfg.degree) && xdegree_before < int'(cfg.degree))
              cov_x_capped++;
          end
        end
      end else if (c.data_train > 0 &&
                   8 * c.data_match >= int'(cfg.match_high) * c.data_train) begin
        m_sampled = 0;
        m_degree  = 1;
        m_xdegree = 1;
        if (xdegree_before > 1) cov_x_exit++;
      end
    end
    if (m_sampled && !mode_before && (x_acc_low ? xdegree_before > 1 :
                                      xdegree_before < int'(cfg.degree)))
      cov_x_held_entry++;
    if (m_sampled && mode_before && c.x_useful + c.x_unused > 0) cov_x_held_sampled++;
    if (m_degree != m_xdegree) cov_x_apart++;
    if (low && !very_low && !m_low && !m_sampled) m_single_low++;
    m_after_exit = mode_before && !m_sampled;
    m_low        = low;
    if (m_sampled != mode_before) m_modes++;
    if (m_sampled && !mode_before) m_entries++;
    if (!m_sampled && mode_before) m_exits++;
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================
  int   edge_count;
  int   last_end_edge;
  int   last_load_edge;
  logic [2:0] degree_seen;
  logic [2:0] xdegree_seen;

  // Stamp of every numbered event, including the one right after an epoch
  // end. A degree of either class changes only after an epoch end, within
  // the cycles in which its mode change would take effect, or after a
  // METHOD write.
  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      n_events       <= 0;
      last_end_edge  = -100;
      last_load_edge = -100;
    end else begin
      if (degree != degree_seen || xdegree != xdegree_seen) begin
        check(edge_count - last_load_edge == 1 ||
              (edge_count - last_end_edge >= 1 && edge_count - last_end_edge <= DECISION_WINDOW),
              $sformatf("degree change to %0d/%0d at edge %0d, epoch end at %0d, load at %0d",
                        degree, xdegree, edge_count, last_end_edge, last_load_edge));
      end
      if (acc_valid) begin
        check(int'(decay_epoch) == (((n_events / int'(EPOCH_LEN)) >> cfg.decay_shift) & 15),
              $sformatf("stamp of event %0d: %0d, expected %0d", n_events, decay_epoch,
                        ((n_events / int'(EPOCH_LEN)) >> cfg.decay_shift) & 15));
        if ((n_events % int'(EPOCH_LEN)) == int'(EPOCH_LEN) - 1) last_end_edge = edge_count;
        n_events <= n_events + 1;
      end
      if (method_load) last_load_edge = edge_count;
    end
    degree_seen  <= degree;
    xdegree_seen <= xdegree;
  end

  always @(posedge clk) begin
    n_useful   <= n_useful + int'(pmu.useful);
    n_late     <= n_late + int'(pmu.late);
    n_unused   <= n_unused + int'(pmu.unused);
    n_x_useful <= n_x_useful + int'(pmu.x_useful);
    n_x_late   <= n_x_late + int'(pmu.x_late);
    n_modes    <= n_modes + int'(pmu.mode_change);
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // A negative value is drawn at random. With match_exact set, a data
  // training comes every third event and exactly the first match_exact of
  // them match, so directed epochs do not depend on the random counts.
  // Translation trainings take the cycles that data trainings leave free.
  typedef struct {
    int useful_pct;
    int match_pct;
    int match_exact;
    bit data_train;
    int x_pct;
    int x_useful_pct;
    int x_train_pct;
    int x_match_pct;
    int gap_pct;
  } epoch_t;

  function automatic epoch_t data_epoch(int useful_pct = -1, int match_pct = -1,
                                        int match_exact = -1);
    epoch_t p;
    p.useful_pct   = useful_pct;
    p.match_pct    = match_pct;
    p.match_exact  = match_exact;
    p.data_train   = 1;
    p.x_pct        = 0;
    p.x_useful_pct = 0;
    p.x_train_pct  = 0;
    p.x_match_pct  = 0;
    p.gap_pct      = 0;
    return p;
  endfunction

  function automatic int pick(int value, int range);
    return (value < 0) ? int'($urandom % range) : value;
  endfunction

  task automatic idle_cycle();
    @(posedge clk);
    acc_valid <= 1'b0;
    upd_valid <= 1'b0;
  endtask

  task automatic drive_training(bit xlat, bit matched, ref counts_t c);
    int o;
    o = $urandom % 4;
    upd_valid           <= 1'b1;
    upd_res             <= '0;
    upd_res.xlat        <= xlat;
    upd_res.outcome     <= wry_upd_outcome_e'(o);
    upd_res.all_present <= matched;
    if (o == int'(UPD_CHANGED) || o == int'(UPD_UNCHANGED)) begin
      if (xlat) begin
        c.x_train++;
        if (matched) c.x_match++;
      end else begin
        c.data_train++;
        if (matched) c.data_match++;
      end
    end
  endtask

  task automatic run_epoch_with(input epoch_t p);
    int      useful_pct;
    int      match_pct;
    int      x_pct;
    int      x_useful_pct;
    int      x_train_pct;
    int      x_match_pct;
    int      events;
    int      slot;
    int      exact_trainings;
    counts_t c;

    useful_pct      = pick(p.useful_pct, 101);
    match_pct       = pick(p.match_pct, 101);
    x_pct           = pick(p.x_pct, 61);
    x_useful_pct    = pick(p.x_useful_pct, 101);
    x_train_pct     = pick(p.x_train_pct, 61);
    x_match_pct     = pick(p.x_match_pct, 101);
    c               = '{default: 0};
    events          = 0;
    slot            = 0;
    exact_trainings = 0;

    while (events < int'(EPOCH_LEN)) begin
      bit event_now;
      bit last;
      @(posedge clk);
      event_now = ($urandom % 100) >= p.gap_pct;
      last      = event_now && events + 1 == int'(EPOCH_LEN);
      acc_valid <= event_now;
      acc_late  <= ($urandom % 4) == 0;
      acc_xlat  <= 1'b0;
      acc_type  <= EV_DEMAND_MISS;
      if (event_now) begin
        int r = $urandom % 100;
        if (($urandom % 100) < x_pct) begin
          // An MMU event takes a number with type 0, 1 or 2 only
          acc_xlat <= 1'b1;
          if (r < 30) begin
            acc_type <= EV_DEMAND_MISS;
          end else if (($urandom % 100) < x_useful_pct) begin
            acc_type <= EV_PF_HIT;
            c.x_useful++;
          end else begin
            acc_type <= EV_PF_UNUSED;
            c.x_unused++;
          end
        end else if (r < 20) begin
          acc_type <= EV_DEMAND_MISS;
        end else if (r < 90) begin
          if (($urandom % 100) < useful_pct) begin
            acc_type <= EV_PF_HIT;
            c.data_useful++;
          end else begin
            acc_type <= EV_PF_UNUSED;
            c.data_unused++;
          end
        end else begin
          acc_type <= EV_RESERVED;
        end
        events++;
      end

      upd_valid <= 1'b0;
      if (!last) begin
        if (p.match_exact >= 0) begin
          if (p.data_train && (slot % 3) == 0) begin
            upd_valid           <= 1'b1;
            upd_res             <= '0;
            upd_res.outcome     <= UPD_CHANGED;
            upd_res.all_present <= exact_trainings < p.match_exact;
            c.data_train++;
            if (exact_trainings < p.match_exact) c.data_match++;
            exact_trainings++;
          end else if (($urandom % 100) < x_train_pct) begin
            drive_training(1'b1, ($urandom % 100) < x_match_pct, c);
          end
        end else if (($urandom % 3) == 0) begin
          if (!p.data_train || ($urandom % 100) < x_train_pct) begin
            drive_training(1'b1, ($urandom % 100) < x_match_pct, c);
          end else begin
            drive_training(1'b0, ($urandom % 100) < match_pct, c);
          end
        end
      end
      slot++;

      @(negedge clk);
      if (acc_valid && acc_type == EV_PF_HIT && acc_late) begin
        if (acc_xlat) m_x_late++;
        else m_late++;
      end
    end
    @(posedge clk);
    acc_valid <= 1'b0;
    acc_xlat  <= 1'b0;
    upd_valid <= 1'b0;
    m_epochs++;
    m_total_epochs++;
    m_useful   += c.data_useful;
    m_unused   += c.data_unused;
    m_x_useful += c.x_useful;
    apply_rules(c);
    repeat (SETTLE) idle_cycle();
    check(sampled == 1'(m_sampled), $sformatf(
          "mode after epoch %0d: %0d, expected %0d", m_epochs, sampled, m_sampled));
    check(int'(degree) == m_degree, $sformatf(
          "degree after epoch %0d: %0d, expected %0d", m_epochs, degree, m_degree));
    check(int'(xdegree) == m_xdegree, $sformatf(
          "translation degree after epoch %0d: %0d, expected %0d", m_epochs, xdegree, m_xdegree));
    check(int'(decay_epoch) == ((m_epochs >> cfg.decay_shift) & 15), "decay epoch");
    check(ls_allow == sampled, "light sleep follows sampled mode");
  endtask

  task automatic run_epoch(input int useful_pct = -1, input int match_pct = -1,
                           input int match_exact = -1);
    run_epoch_with(data_epoch(useful_pct, match_pct, match_exact));
  endtask

  // Data counts as given, with translation events and trainings beside them
  task automatic run_mixed(input int useful_pct, input int match_pct, input int match_exact,
                           input bit data_train, input int x_useful_pct, input int x_match_pct);
    epoch_t p;
    p              = data_epoch(useful_pct, match_pct, match_exact);
    p.data_train   = data_train;
    p.x_pct        = 40;
    p.x_useful_pct = x_useful_pct;
    p.x_train_pct  = 60;
    p.x_match_pct  = x_match_pct;
    run_epoch_with(p);
  endtask

  task automatic write_method(input logic [2:0] value);
    cfg.degree  <= value;
    method_load <= 1'b0;
    @(posedge clk);
    method_load <= 1'b1;
    @(posedge clk);
    method_load <= 1'b0;
    @(posedge clk);
    m_degree  = int'(value);
    m_xdegree = int'(value);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    void'($urandom(SEED));
    passed                 = 0;
    failed                 = 0;
    m_sampled              = 0;
    m_degree               = RESET_DEGREE;
    m_xdegree              = RESET_DEGREE;
    m_epochs               = 0;
    m_total_epochs         = 0;
    m_useful               = 0;
    m_late                 = 0;
    m_unused               = 0;
    m_x_useful             = 0;
    m_x_late               = 0;
    m_modes                = 0;
    m_low                  = 0;
    m_after_exit           = 0;
    m_entries              = 0;
    m_exits                = 0;
    m_single_low           = 0;
    m_very_low             = 0;
    n_useful               = 0;
    n_late                 = 0;
    n_unused               = 0;
    n_x_useful             = 0;
    n_x_late               = 0;
    n_modes                = 0;
    n_events               = 0;
    edge_count             = 0;
    cov_kept_no_data_train = 0;
    cov_x_halved           = 0;
    cov_x_doubled          = 0;
    cov_x_capped           = 0;
    cov_x_held_entry       = 0;
    cov_x_held_sampled     = 0;
    cov_x_exit             = 0;
    cov_x_apart            = 0;
    method_load            = 1'b0;
    cfg                    = '0;
    cfg.degree             = 3'(RESET_DEGREE);
    cfg.epoch_len          = 24'(EPOCH_LEN);
    cfg.throttle_en        = 1'b1;
    cfg.acc_low            = 4'd3;
    cfg.match_low          = 4'd2;
    cfg.match_high         = 4'd5;
    cfg.decay_shift        = 5'd1;
    acc_valid              = 1'b0;
    acc_type               = EV_DEMAND_MISS;
    acc_late               = 1'b0;
    acc_xlat               = 1'b0;
    upd_valid              = 1'b0;
    upd_res                = '0;
    combine_idle           = 1'b1;
    rank_idle              = 1'b1;
    pfq_idle               = 1'b1;
    probe_idle             = 1'b1;
    rst_n                  = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check(int'(degree) == RESET_DEGREE && int'(xdegree) == RESET_DEGREE, "degrees at reset");
    write_method(3'd4);
    check(int'(degree) == 4 && int'(xdegree) == 4, "degrees loaded from the programmed value");

    // Random epochs of both classes. One in ten has no data training.
    for (int i = 0; i < int'(EPOCHS); i++) begin
      epoch_t p;
      if (i == EPOCHS / 2) begin
        write_method(3'd3);
        check(int'(degree) == 3 && int'(xdegree) == 3,
              "degrees reloaded on a new programmed value");
      end
      p              = data_epoch();
      p.data_train   = ($urandom % 10) != 0;
      p.x_pct        = ($urandom % 4 == 0) ? 0 : -1;
      p.x_train_pct  = -1;
      p.x_useful_pct = ($urandom % 2 == 0) ? -1 : 50 + $urandom % 51;
      p.gap_pct      = ($urandom % 4 == 0) ? 30 : 0;
      run_epoch_with(p);

      // Clock enables: stopped only while sampled with idle units
      if (sampled) begin
        check(!cg_pred_en && !cg_pfq_en, "clocks stopped in sampled mode while idle");
        @(posedge clk);
        pfq_idle <= 1'b0;
        repeat (2) @(posedge clk);
        check(!cg_pred_en && cg_pfq_en, "issue-queue clock runs while it is busy");
        pfq_idle <= 1'b1;
        repeat (2) @(posedge clk);
      end else begin
        check(cg_pred_en && cg_pfq_en, "clocks run in full mode");
      end
    end

    // Entry needs two low epochs running or one very low epoch, exit on a
    // high match rate. Sixteen trainings with two matches are low but not
    // very low at MATCH_LOW 2.
    for (int i = 0; i < 6 && (m_sampled || m_low); i++) run_epoch(100, 100);
    check(!sampled && !m_low, "full mode before the directed epochs");
    run_epoch(100, 0, 2);
    check(!sampled, "one low epoch keeps full mode");
    run_epoch(100, 100);
    run_epoch(100, 0, 2);
    check(!sampled, "low epochs apart keep full mode");
    run_epoch(100, 0, 2);
    check(sampled, "two low epochs running enter sampled mode");
    run_epoch(100, 0);
    run_epoch(0, 0);
    check(sampled, "low match rate keeps sampled mode");
    run_epoch(50, 100);
    check(!sampled && degree == 3'd1, "high match rate returns to full mode at degree 1");
    run_epoch(100, 0, 0);
    check(!sampled, "epoch after an exit is not very low");
    run_epoch(100, 0, 2);
    check(!sampled, "one low epoch after an exit keeps full mode");
    run_epoch(100, 0, 2);
    check(sampled, "entry after an exit needs two further low epochs");
    run_epoch(100, 100);
    check(!sampled, "exit again");
    run_epoch(100, 100);
    run_epoch(100, 100);
    run_epoch(100, 0, 0);
    check(sampled, "one very low epoch enters sampled mode");
    run_epoch(100, 100);
    check(!sampled, "exit after the very low entry");

    // Both match thresholds met exactly, at the reset THROTTLE value
    cfg.acc_low    <= 4'd2;
    cfg.match_low  <= 4'd1;
    cfg.match_high <= 4'd3;
    run_epoch(100, 100);
    run_epoch(100, 0, 2);
    run_epoch(100, 0, 2);
    check(!sampled, "match rate of exactly MATCH_LOW keeps full mode");
    run_epoch(100, 0, 1);
    check(!sampled, "one epoch under MATCH_LOW keeps full mode");
    run_epoch(100, 0, 1);
    check(sampled, "two epochs under MATCH_LOW enter sampled mode");
    run_epoch(100, 0, 5);
    check(sampled, "match rate under MATCH_HIGH keeps sampled mode");
    run_epoch(100, 0, 6);
    check(!sampled && degree == 3'd1, "match rate of exactly MATCH_HIGH returns to full mode");
    cfg.acc_low    <= 4'd3;
    cfg.match_low  <= 4'd2;
    cfg.match_high <= 4'd5;
    run_epoch(100, 100);

    // Accuracy alone at degree 1 is low, given a data training
    run_epoch(100, 100);
    run_epoch(100, 100);
    run_epoch(0, 100);
    run_epoch(0, 100);
    check(!sampled && degree == 3'd1, "low accuracy halves the degree to 1");
    run_epoch(0, 100);
    check(sampled, "two low-accuracy epochs at degree 1 enter sampled mode");

    // A METHOD write that keeps DEGREE still reloads both degrees
    run_epoch(50, 100);
    check(!sampled && degree == 3'd1 && xdegree == 3'd1, "exit at degree 1 before the rewrite");
    write_method(cfg.degree);
    check(int'(degree) == m_degree && int'(xdegree) == m_xdegree, $sformatf(
          "degrees after a METHOD write with the same DEGREE: %0d/%0d, expected %0d",
          degree, xdegree, m_degree));
    run_epoch(100, 100);

    // Without a data training an epoch keeps the mode, even at data degree 1
    // with low data accuracy and translation trainings that never match
    run_epoch(0, 100);
    run_epoch(0, 100);
    check(!sampled && degree == 3'd1, "data degree 1 before the epochs without data training");
    for (int i = 0; i < 3; i++) begin
      run_mixed(0, 0, -1, 0, 100, 0);
      check(!sampled, "epoch without a data training keeps full mode");
    end
    run_mixed(100, 0, 0, 1, 100, 100);
    check(sampled, "very low data epoch enters sampled mode beside matching translations");

    // Translation trainings and useful translations leave sampled mode alone
    for (int i = 0; i < 3; i++) begin
      run_mixed(100, 100, -1, 0, 100, 100);
      check(sampled, "translation trainings that match do not leave sampled mode");
    end
    run_mixed(100, 100, -1, 1, 0, 0);
    check(!sampled && degree == 3'd1 && xdegree == 3'd1,
          "data trainings that match leave sampled mode at both degrees 1");

    // Translation degree, row by row, at METHOD.DEGREE 3
    write_method(3'd3);
    run_epoch(100, 100);
    check(int'(xdegree) == m_xdegree, "xdegree after the METHOD write");
    run_mixed(100, 100, -1, 1, 0, 100);
    run_mixed(100, 100, -1, 1, 0, 100);
    check(!sampled && xdegree == 3'd1, "low translation accuracy halves down to 1");
    run_mixed(100, 100, -1, 1, 100, 100);
    check(!sampled && xdegree == 3'd2, "high translation accuracy doubles");
    run_mixed(100, 100, -1, 1, 100, 100);
    check(!sampled && xdegree == 3'd3, "doubling stops at METHOD.DEGREE");
    run_mixed(0, 100, -1, 1, 100, 100);
    run_mixed(0, 100, -1, 1, 100, 100);
    check(!sampled && degree == 3'd1 && xdegree == 3'd3,
          "the data degree falls while the translation degree holds");
    run_mixed(100, 100, -1, 1, 0, 100);
    check(!sampled && xdegree == 3'd1, "translation halving from 3");
    run_epoch(100, 100);
    check(!sampled && xdegree == 3'd2, "an epoch without translation feedback doubles");
    run_mixed(100, 0, 0, 1, 0, 100);
    check(sampled && xdegree == 3'd2, "entry keeps the translation degree despite low accuracy");
    run_mixed(100, 0, 0, 1, 0, 100);
    run_mixed(100, 0, 0, 1, 100, 100);
    check(sampled && xdegree == 3'd2, "sampled mode keeps the translation degree");
    run_mixed(100, 100, -1, 1, 100, 100);
    check(!sampled && xdegree == 3'd1, "exit sets the translation degree to 1");
    run_mixed(100, 100, -1, 1, 100, 100);
    run_mixed(100, 100, -1, 1, 100, 100);
    check(xdegree == 3'd3, "translation degree back at METHOD.DEGREE");
    run_mixed(100, 100, 0, 1, 0, 100);
    check(sampled && xdegree == 3'd3, "entry keeps the full translation degree");
    run_mixed(100, 100, -1, 1, 0, 100);
    check(!sampled && xdegree == 3'd1, "exit with low translation accuracy gives 1");

    // Without CTRL.THROTTLE_EN neither degree moves
    cfg.throttle_en <= 1'b0;
    write_method(3'd4);
    run_mixed(0, 0, 0, 1, 0, 0);
    run_mixed(0, 0, 0, 1, 0, 0);
    check(!sampled && degree == 3'd4 && xdegree == 3'd4, "throttle off keeps mode and degrees");
    cfg.throttle_en <= 1'b1;
    run_mixed(100, 100, -1, 1, 100, 100);

    // Reset in the middle of an epoch clears the translation counts and
    // loads the reset METHOD.DEGREE. Forty unused translations would make the
    // next epoch low in translation accuracy.
    write_method(3'd2);
    for (int e = 0; e < 40; e++) begin
      @(posedge clk);
      acc_valid <= 1'b1;
      acc_xlat  <= 1'b1;
      acc_type  <= EV_PF_UNUSED;
      acc_late  <= 1'b0;
      upd_valid <= 1'b0;
    end
    @(posedge clk);
    acc_valid <= 1'b0;
    acc_xlat  <= 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    cfg.degree = 3'(RESET_DEGREE);
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n        = 1'b1;
    m_sampled    = 0;
    m_degree     = RESET_DEGREE;
    m_xdegree    = RESET_DEGREE;
    m_low        = 0;
    m_after_exit = 0;
    m_epochs     = 0;
    check(int'(degree) == RESET_DEGREE && int'(xdegree) == RESET_DEGREE, "degrees after reset");
    begin
      epoch_t p;
      p              = data_epoch(100, 100);
      p.x_pct        = 20;
      p.x_useful_pct = 100;
      run_epoch_with(p);
    end
    check(int'(xdegree) == RESET_DEGREE, "translation counts cleared by the reset");

    // Back-to-back events across epoch ends, so an event follows every epoch
    // end in the next cycle
    cfg.throttle_en <= 1'b0;
    cfg.decay_shift <= 5'd0;
    repeat (2) @(posedge clk);
    for (int e = 0; e < 3 * int'(EPOCH_LEN); e++) begin
      @(posedge clk);
      acc_valid <= 1'b1;
      acc_xlat  <= e[0];
      acc_type  <= EV_DEMAND_MISS;
      acc_late  <= 1'b0;
      upd_valid <= 1'b0;
    end
    @(posedge clk);
    acc_valid <= 1'b0;

    repeat (4) @(posedge clk);
    check(n_useful == m_useful, $sformatf("useful count %0d, expected %0d", n_useful, m_useful));
    check(n_late == m_late, $sformatf("late count %0d, expected %0d", n_late, m_late));
    check(n_unused == m_unused, $sformatf("unused count %0d, expected %0d", n_unused, m_unused));
    check(n_x_useful == m_x_useful, $sformatf(
          "translation useful count %0d, expected %0d", n_x_useful, m_x_useful));
    check(n_x_late == m_x_late, $sformatf(
          "translation late count %0d, expected %0d", n_x_late, m_x_late));
    check(n_modes == m_modes, $sformatf("mode changes %0d, expected %0d", n_modes, m_modes));
    check(m_modes >= 4, $sformatf("only %0d mode changes exercised", m_modes));
    check(m_single_low >= 4, $sformatf("only %0d single low epochs exercised", m_single_low));
    check(m_very_low >= 2, $sformatf("only %0d very low epochs exercised", m_very_low));
    check(cov_kept_no_data_train >= 3 && cov_x_halved >= 3 && cov_x_doubled >= 3 &&
          cov_x_capped >= 1 && cov_x_held_entry >= 2 && cov_x_held_sampled >= 2 &&
          cov_x_exit >= 2 && cov_x_apart >= 10,
          "a required translation case was not reached");
    $display("tb_thr: %0d epochs, %0d mode changes (%0d entries, %0d exits), %0d single low",
             m_total_epochs, m_modes, m_entries, m_exits, m_single_low);
    $display("  kept for want of a data training %0d, translation degree halved %0d,",
             cov_kept_no_data_train, cov_x_halved);
    $display("  doubled %0d, capped %0d, held at entry %0d, held in sampled mode %0d,",
             cov_x_doubled, cov_x_capped, cov_x_held_entry, cov_x_held_sampled);
    $display("  set to 1 at exit %0d, epochs with the two degrees apart %0d", cov_x_exit,
             cov_x_apart);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
