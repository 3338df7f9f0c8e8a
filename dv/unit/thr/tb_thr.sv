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

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                       clk;
  logic                       rst_n;
  wry_cfg_t                   cfg;
  logic                       acc_valid;
  wry_ev_type_e               acc_type;
  logic                       acc_late;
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
  int passed;
  int failed;
  int m_sampled;
  int m_degree;
  int m_events;
  int m_epochs;
  int m_useful;
  int m_late;
  int m_unused;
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
  int n_modes;
  int n_events;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_thr: FAIL %s", what);
    end
  endfunction

  // The first rule of the epoch table that holds. An epoch is low or very
  // low only in full mode, and the epoch in which an exit takes effect is
  // neither.
  function automatic void apply_rules(int useful, int unused, int trainings, int match_count);
    int mode_before;
    bit acc_low;
    bit low;
    bit very_low;
    mode_before = m_sampled;
    acc_low = useful + unused > 0 && 8 * useful < int'(cfg.acc_low) * (useful + unused);
    low = !m_sampled && !m_after_exit &&
          ((trainings > 0 && 8 * match_count < int'(cfg.match_low) * trainings) ||
           (acc_low && m_degree == 1));
    very_low = !m_sampled && !m_after_exit &&
               trainings > 0 && 32 * match_count < int'(cfg.match_low) * trainings;
    if (cfg.throttle_en) begin
      if (!m_sampled) begin
        if (very_low) m_very_low++;
        if (very_low || (low && m_low)) begin
          m_sampled = 1;
        end else if (acc_low) begin
          m_degree = (m_degree > 1) ? m_degree / 2 : 1;
        end else begin
          m_degree = (2 * m_degree > int'(cfg.degree)) ? int'(cfg.degree) : 2 * m_degree;
        end
      end else if (trainings > 0 && 8 * match_count >= int'(cfg.match_high) * trainings) begin
        m_sampled = 0;
        m_degree  = 1;
      end
    end
    if (low && !very_low && !m_low && !m_sampled) m_single_low++;
    m_after_exit = mode_before && !m_sampled;
    m_low        = low;
    if (m_sampled != mode_before) m_modes++;
    if (m_sampled && !mode_before) m_entries++;
    if (!m_sampled && mode_before) m_exits++;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Stamp of every accepted event, including the one right after an epoch end
  always @(posedge clk) begin
    if (rst_n && acc_valid) begin
      check(int'(decay_epoch) == (((n_events / int'(EPOCH_LEN)) >> cfg.decay_shift) & 15),
            $sformatf("stamp of event %0d: %0d, expected %0d", n_events, decay_epoch,
                      ((n_events / int'(EPOCH_LEN)) >> cfg.decay_shift) & 15));
      n_events <= n_events + 1;
    end
  end


  always @(posedge clk) begin
    n_useful <= n_useful + int'(pmu.useful);
    n_late   <= n_late + int'(pmu.late);
    n_unused <= n_unused + int'(pmu.unused);
    n_modes  <= n_modes + int'(pmu.mode_change);
  end

  task automatic idle_cycle();
    @(posedge clk);
    acc_valid <= 1'b0;
    upd_valid <= 1'b0;
  endtask

  // A negative percentage is drawn at random
  // With match_exact set, a training comes every third event and exactly the
  // first match_exact of them match, so directed epochs do not depend on the
  // random counts.
  task automatic run_epoch(input int useful_pct_in = -1, input int match_pct_in = -1,
                           input int match_exact = -1);
    int useful_pct;
    int match_pct;
    int useful;
    int unused;
    int trainings;
    int match_count;

    useful_pct  = (useful_pct_in < 0) ? $urandom % 101 : useful_pct_in;
    match_pct   = (match_pct_in < 0) ? $urandom % 101 : match_pct_in;
    useful      = 0;
    unused      = 0;
    trainings   = 0;
    match_count = 0;

    for (int e = 0; e < int'(EPOCH_LEN); e++) begin
      int r;
      @(posedge clk);
      r = $urandom % 100;
      acc_valid <= 1'b1;
      acc_late  <= ($urandom % 4) == 0;
      if (r < 20) begin
        acc_type <= EV_DEMAND_MISS;
      end else if (r < 90) begin
        if (($urandom % 100) < useful_pct) begin
          acc_type <= EV_PF_HIT;
          useful++;
        end else begin
          acc_type <= EV_PF_UNUSED;
          unused++;
        end
      end else begin
        acc_type <= EV_RESERVED;
      end
      m_events++;

      upd_valid <= 1'b0;
      if (match_exact >= 0) begin
        if (e + 1 < int'(EPOCH_LEN) && (e % 3) == 0) begin
          upd_valid           <= 1'b1;
          upd_res             <= '0;
          upd_res.outcome     <= UPD_CHANGED;
          upd_res.all_present <= trainings < match_exact;
          trainings++;
        end
      end else if (e + 1 < int'(EPOCH_LEN) && ($urandom % 3) == 0) begin
        int o;
        o = $urandom % 4;
        upd_valid           <= 1'b1;
        upd_res             <= '0;
        upd_res.outcome     <= wry_upd_outcome_e'(o);
        upd_res.all_present <= ($urandom % 100) < match_pct;
        if (o == UPD_CHANGED || o == UPD_UNCHANGED) trainings++;
      end
      @(negedge clk);
      if (upd_valid && (upd_res.outcome == UPD_CHANGED || upd_res.outcome == UPD_UNCHANGED) &&
          upd_res.all_present) begin
        match_count++;
      end
      if (acc_valid && acc_type == EV_PF_HIT && acc_late) m_late++;
    end
    @(posedge clk);
    acc_valid <= 1'b0;
    upd_valid <= 1'b0;
    m_epochs++;
    m_useful += useful;
    m_unused += unused;
    apply_rules(useful, unused, trainings, match_count);
    repeat (SETTLE) idle_cycle();
    check(sampled == 1'(m_sampled), $sformatf(
          "mode after epoch %0d: %0d, expected %0d", m_epochs, sampled, m_sampled));
    check(int'(degree) == m_degree, $sformatf(
          "degree after epoch %0d: %0d, expected %0d", m_epochs, degree, m_degree));
    check(int'(decay_epoch) == ((m_epochs >> cfg.decay_shift) & 15), "decay epoch");
    check(ls_allow == sampled, "light sleep follows sampled mode");
  endtask

  task automatic write_method(input logic [2:0] value);
    cfg.degree  <= value;
    method_load <= 1'b0;
    @(posedge clk);
    method_load <= 1'b1;
    @(posedge clk);
    method_load <= 1'b0;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    void'($urandom(SEED));
    passed          = 0;
    failed          = 0;
    m_sampled       = 0;
    m_degree        = 4;
    m_events        = 0;
    m_epochs        = 0;
    m_useful        = 0;
    m_late          = 0;
    m_unused        = 0;
    m_modes         = 0;
    m_low           = 0;
    m_after_exit    = 0;
    m_entries       = 0;
    m_exits         = 0;
    m_single_low    = 0;
    m_very_low      = 0;
    n_useful        = 0;
    n_late          = 0;
    n_unused        = 0;
    n_modes         = 0;
    n_events        = 0;
    method_load     = 1'b0;
    cfg             = '0;
    cfg.degree      = 3'd4;
    cfg.epoch_len   = 24'(EPOCH_LEN);
    cfg.throttle_en = 1'b1;
    cfg.acc_low     = 4'd3;
    cfg.match_low   = 4'd2;
    cfg.match_high  = 4'd5;
    cfg.decay_shift = 5'd1;
    acc_valid       = 1'b0;
    acc_type        = EV_DEMAND_MISS;
    acc_late        = 1'b0;
    upd_valid       = 1'b0;
    upd_res         = '0;
    combine_idle    = 1'b1;
    rank_idle       = 1'b1;
    pfq_idle        = 1'b1;
    probe_idle      = 1'b1;
    rst_n           = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check(int'(degree) == 2, "degree at reset");
    write_method(3'd4);
    check(int'(degree) == 4, "degree loaded from the programmed value");

    for (int i = 0; i < int'(EPOCHS); i++) begin
      if (i == EPOCHS / 2) begin
        write_method(3'd3);
        m_degree = 3;
        check(int'(degree) == 3, "degree reloaded on a new programmed value");
      end
      run_epoch();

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

    // Accuracy alone at degree 1 is low too
    run_epoch(100, 100);
    run_epoch(100, 100);
    run_epoch(0, 100);
    run_epoch(0, 100);
    check(!sampled && degree == 3'd1, "low accuracy halves the degree to 1");
    run_epoch(0, 100);
    check(sampled, "two low-accuracy epochs at degree 1 enter sampled mode");

    // A METHOD write that keeps DEGREE still reloads the degree in force
    run_epoch(50, 100);
    check(!sampled && degree == 3'd1, "exit at degree 1 before the rewrite");
    write_method(cfg.degree);
    m_degree = int'(cfg.degree);
    check(int'(degree) == m_degree, $sformatf(
          "degree after a METHOD write with the same DEGREE: %0d, expected %0d", degree, m_degree));
    run_epoch(100, 100);

    // Back-to-back events across epoch ends, so an event follows every epoch
    // end in the next cycle
    cfg.throttle_en <= 1'b0;
    cfg.decay_shift <= 5'd0;
    repeat (2) @(posedge clk);
    for (int e = 0; e < 3 * int'(EPOCH_LEN); e++) begin
      @(posedge clk);
      acc_valid <= 1'b1;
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
    check(n_modes == m_modes, $sformatf("mode changes %0d, expected %0d", n_modes, m_modes));
    check(m_modes >= 4, $sformatf("only %0d mode changes exercised", m_modes));
    check(m_single_low >= 4, $sformatf("only %0d single low epochs exercised", m_single_low));
    check(m_very_low >= 2, $sformatf("only %0d very low epochs exercised", m_very_low));
    $display("tb_thr: %0d epochs, %0d mode changes (%0d entries, %0d exits), %0d single low",
             m_epochs, m_modes, m_entries, m_exits, m_single_low);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
