// =============================================================================
// tb_evin.sv : event intake testbench against the reference model
// =============================================================================

module tb_evin;
  import wry_pkg::*;

  `include "evin_model.svh"

  localparam int unsigned SEED = 23;
  localparam int unsigned RANDOM_CYCLES = 150000;
  localparam int unsigned PHASE_CYCLES = 1000;
  localparam int unsigned RESET_COUNT = 60;
  localparam int unsigned TIMEOUT_NS = 50000000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                         clk_i;
  logic                         rst_ni;
  wry_cfg_t                     cfg;
  logic          [NUM_PART-1:0] part_fence;
  logic          [ EPOCH_W-1:0] decay_epoch;
  logic                         ev_valid_i;
  logic                         ev_ready_o;
  wry_l2_event_t                ev_i;
  logic                         mmu_ev_valid_i;
  logic                         mmu_ev_ready_o;
  wry_mmu_event_t               mmu_ev_i;
  logic                         ev_valid_o;
  logic                         ev_ready_i;
  wry_event_t                   ev_o;
  logic                         acc_valid;
  wry_ev_type_e                 acc_type;
  logic                         acc_late;
  logic                         acc_xlat;
  logic     [L2_SKID_CNT_W-1:0] skid_count;
  logic          [NUM_PART-1:0] part_busy;
  wry_obs_mmu_t                 obs_mmu;
  wry_pmu_evin_t                pmu;

  wry_evin u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .part_fence_i (part_fence),
      .decay_epoch_i(decay_epoch),
      .ev_valid_i   (ev_valid_i),
      .ev_ready_o   (ev_ready_o),
      .ev_i         (ev_i),
      .mmu_ev_valid_i(mmu_ev_valid_i),
      .mmu_ev_ready_o(mmu_ev_ready_o),
      .mmu_ev_i     (mmu_ev_i),
      .ev_valid_o   (ev_valid_o),
      .ev_ready_i   (ev_ready_i),
      .ev_o         (ev_o),
      .acc_valid_o  (acc_valid),
      .acc_type_o   (acc_type),
      .acc_late_o   (acc_late),
      .acc_xlat_o   (acc_xlat),
      .skid_count_o (skid_count),
      .part_busy_o  (part_busy),
      .obs_mmu_o    (obs_mmu),
      .pmu_o        (pmu)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial begin
    #(TIMEOUT_NS);
    $display("tb_evin: time-out");
    $display("0 passed, 1 failed");
    $fatal(1);
  end

  // ===========================================================================
  // Stimulus knobs
  // ===========================================================================
  typedef struct {
    int unsigned valid_pct;
    int unsigned ready_pct;
    int unsigned stall_pct;
    int unsigned access_pct;
    int unsigned disable_pct;
    int unsigned fence_pct;
    int unsigned secure_pct;
    int unsigned epoch_pct;
  } knobs_t;

  knobs_t knobs;

  // ===========================================================================
  // Checking state
  // ===========================================================================
  typedef struct {
    wry_event_t      ev;
    longint unsigned cycle;
    bit              dropped;
  } pending_t;

  evin_model       model;
  pending_t        pending            [$];
  longint unsigned cycle;
  int              errors;
  int              checks;
  bit              in_reset;
  int              stall_left;

  // Coverage
  int unsigned     class_count        [NUM_CLASSES];
  int unsigned     bypassed;
  int unsigned     buffered;
  int unsigned     dropped;
  int unsigned     full_pushes;
  int unsigned     max_in_flight;
  int unsigned     busy_cycles;
  int unsigned     seq_wraps;
  int unsigned     resets_busy;
  int unsigned     first_cycle_events;
  int unsigned     abandoned;
  int unsigned     epoch_changes;

  function automatic string show(wry_event_t e);
    return $sformatf(
        "{type %0d late %b line %h pc %h part %0d ns %b seq %0d epoch %0d}",
        e.ev.ev_type,
        e.ev.late,
        e.ev.line,
        e.ev.pc_hash,
        e.ev.part,
        e.ev.ns,
        e.seq,
        e.epoch
    );
  endfunction

  task automatic error(input string what);
    errors++;
    if (errors <= 20) $display("%0t: cycle %0d: %s", $time, cycle, what);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic wry_l2_event_t random_event(bit access_only);
    wry_l2_event_t ev;
    int unsigned   pick;
    ev.line    = LINE_W'({$urandom(), $urandom()});
    ev.pc_hash = PC_HASH_W'($urandom());
    ev.part    = PART_W'($urandom());
    ev.late    = chance(50);
    ev.ns      = !chance(knobs.secure_pct);
    pick       = $urandom_range(99);
    if (access_only || pick < knobs.access_pct) begin
      ev.ev_type = chance(70) ? EV_DEMAND_MISS : EV_PF_HIT;
    end else begin
      ev.ev_type = chance(60) ? EV_PF_UNUSED : EV_RESERVED;
    end
    return ev;
  endfunction

  // Fields the unit does not read are left random to show they are ignored
  function automatic wry_cfg_t random_cfg();
    wry_cfg_t c;
    logic [319:0] raw;
    for (int i = 0; i < 10; i++) raw[i*32+:32] = $urandom();
    c              = raw[$bits(wry_cfg_t)-1:0];
    c.enable       = !chance(knobs.disable_pct / 4);
    c.secure_train = chance(50);
    for (int p = 0; p < NUM_PART; p++) c.part_en[p] = !chance(knobs.disable_pct);
    return c;
  endfunction

  task automatic drive_random(input bit force_valid, input bit access_only);
    ev_valid_i = force_valid || chance(knobs.valid_pct);
    ev_i       = random_event(access_only);
    if (chance(20)) cfg = random_cfg();
    if (access_only) begin
      cfg.enable       = 1'b1;
      cfg.part_en      = '1;
      cfg.secure_train = 1'b1;
    end
    for (int p = 0; p < NUM_PART; p++) part_fence[p] = !access_only && chance(knobs.fence_pct);
    if (chance(knobs.epoch_pct)) begin
      decay_epoch = EPOCH_W'($urandom());
      epoch_changes++;
    end

    // Bursts of backpressure as well as random single stalls
    if (stall_left == 0 && chance(knobs.stall_pct)) stall_left = $urandom_range(40, 1);
    if (stall_left != 0) begin
      ev_ready_i = 1'b0;
      stall_left--;
    end else begin
      ev_ready_i = chance(knobs.ready_pct);
    end
  endtask

  // ===========================================================================
  // Cycle step
  // ===========================================================================
  task automatic check_state();
    checks++;
    if (ev_ready_o !== model.ready) begin
      error($sformatf("ev_ready_o %b, expected %b", ev_ready_o, model.ready));
    end
    if (part_busy !== model.part_busy()) begin
      error($sformatf("part_busy_o %b, expected %b", part_busy, model.part_busy()));
    end
    if (pmu !== model.pmu) begin
      error($sformatf("pmu_o %b, expected %b", pmu, model.pmu));
    end
  endtask

  // Outputs that follow the inputs of the same cycle
  task automatic check_out();
    bit         valid;
    wry_event_t e;
    checks++;
    valid = model.out_valid(ev_valid_i, ev_i, cfg, part_fence);
    e     = model.out_event(ev_i, decay_epoch);
    if (ev_valid_o !== valid) begin
      error($sformatf("ev_valid_o %b, expected %b", ev_valid_o, valid));
    end else if (valid && ev_o !== e) begin
      error($sformatf("ev_o %s, expected %s", show(ev_o), show(e)));
    end
  endtask

  // An access offered and accepted now joins the scoreboard before the
  // output is scored, because it can leave in this cycle.
  task automatic record_access();
    if (model.new_access(ev_valid_i, ev_i, cfg, part_fence)) begin
      pending_t p;
      p.ev      = model.stamp(ev_i, decay_epoch);
      p.cycle   = cycle;
      p.dropped = 1'b0;
      pending.push_back(p);
    end
  endtask

  task automatic check_acc();
    logic expected;
    checks++;
    expected = ev_valid_i && model.ready;
    if (acc_valid !== expected) begin
      error($sformatf("acc_valid_o %b, expected %b", acc_valid, expected));
    end else if (expected && (acc_type !== ev_i.ev_type || acc_late !== ev_i.late)) begin
      error($sformatf(
            "acc type %0d late %b, expected %0d %b", acc_type, acc_late, ev_i.ev_type, ev_i.late));
    end
  endtask

  // Order, contents and loss are scored apart from the cycle model. Every
  // accepted access must be seen once at ev_o or be named by a drop pulse two
  // cycles after its handshake.
  task automatic score_outputs();
    if (pmu.drop_full === 1'b1) begin
      int found;
      found = -1;
      for (int i = pending.size() - 1; i >= 0; i--) begin
        if (pending[i].cycle == cycle - 2) found = i;
      end
      if (found < 0 || pending[found].dropped) error("drop pulse with no access two cycles back");
      else pending[found].dropped = 1'b1;
    end

    if (ev_valid_o === 1'b1 && ev_ready_i) begin
      while (pending.size() != 0 && pending[0].dropped) void'(pending.pop_front());
      if (pending.size() == 0) begin
        error("output with no access pending");
      end else begin
        if (ev_o !== pending[0].ev) begin
          error($sformatf("output %s, expected %s in order", show(ev_o), show(pending[0].ev)));
        end
        void'(pending.pop_front());
      end
    end
  endtask

  task automatic record_edge();
    if (model.last_accept) begin
      class_count[model.last_class]++;
      if (model.last_event.seq == '1) seq_wraps++;
    end
    if (model.last_drop) dropped++;
  endtask

  // One cycle out of reset
  task automatic step(input bit force_valid, input bit access_only);
    int unsigned skid_before;
    bit          full_before;

    @(negedge clk_i);
    check_state();
    drive_random(force_valid, access_only);
    #1;
    check_acc();
    check_out();
    record_access();
    score_outputs();

    skid_before = model.skid.size();
    full_before = skid_before == SKID_DEPTH && model.new_access(ev_valid_i, ev_i, cfg, part_fence);
    if (ev_valid_o && ev_ready_i) begin
      if (skid_before == 0) bypassed++;
      else buffered++;
    end
    if (full_before && ev_ready_i) full_pushes++;
    if (model.in_flight() > max_in_flight) max_in_flight = model.in_flight();
    if (part_busy != '0) busy_cycles++;

    model.clock(ev_valid_i, ev_i, cfg, part_fence, decay_epoch, ev_ready_i);
    record_edge();
    cycle++;
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic check_in_reset();
    checks++;
    if (ev_ready_o !== 1'b0 || ev_valid_o !== 1'b0 || part_busy !== '0 || pmu !== '0 ||
        acc_valid !== 1'b0) begin
      error($sformatf(
            "in reset: ready %b valid %b busy %b pmu %b acc %b",
            ev_ready_o,
            ev_valid_o,
            part_busy,
            pmu,
            acc_valid
            ));
    end
  endtask

  // Asserts the reset part way through a cycle, holds it with events offered
  // and releases it at a falling edge. ev_ready_o must stay low up to the next
  // rising edge, and an event is offered in the cycle that follows that edge.
  task automatic reset_dut(input int unsigned hold_cycles);
    @(negedge clk_i);
    if (!in_reset) begin
      check_state();
      drive_random(1'b0, 1'b0);
      #1;
      check_acc();
      check_out();
      record_access();
      score_outputs();
    end
    if (model.in_flight() != 0) resets_busy++;
    #2;
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    #1;
    check_in_reset();

    foreach (pending[i]) if (!pending[i].dropped) abandoned++;
    pending.delete();
    model.reset();
    stall_left = 0;
    cycle++;

    repeat (hold_cycles) begin
      @(negedge clk_i);
      check_in_reset();
      drive_random(1'b0, 1'b0);
      #1;
      check_in_reset();
      cycle++;
    end

    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 1'b0;
    #1;
    checks++;
    if (ev_ready_o !== 1'b0 || ev_valid_o !== 1'b0 || acc_valid !== 1'b0) begin
      error("ready, valid or acc high before the first edge out of reset");
    end
    #3;
    model.clock(1'b0, '0, cfg, '0, '0, 1'b0);
    cycle++;

    // First cycle after the release
    step(1'b1, 1'b1);
    if (model.last_accept) first_cycle_events++;
    else error("event in the first cycle after reset not accepted");
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  function automatic knobs_t default_knobs();
    knobs_t k;
    k.valid_pct    = 80;
    k.ready_pct    = 70;
    k.stall_pct    = 2;
    k.access_pct   = 70;
    k.disable_pct  = 8;
    k.fence_pct    = 4;
    k.secure_pct   = 25;
    k.epoch_pct    = 1;
    return k;
  endfunction

  function automatic knobs_t random_knobs();
    knobs_t k;
    k = default_knobs();
    case ($urandom_range(
        5
    ))
      0: begin
        k.valid_pct = 100;
        k.ready_pct = 100;
        k.stall_pct = 0;
      end
      1: begin
        k.valid_pct = 100;
        k.ready_pct = 50;
        k.stall_pct = 0;
      end
      2: begin
        k.valid_pct = 60;
        k.ready_pct = 30;
        k.stall_pct = 5;
      end
      3: begin
        k.valid_pct = 50;
        k.ready_pct = 95;
        k.stall_pct = 1;
      end
      default: begin
        k.valid_pct = $urandom_range(100, 20);
        k.ready_pct = $urandom_range(100, 10);
        k.stall_pct = $urandom_range(6);
      end
    endcase
    k.access_pct   = $urandom_range(100, 40);
    k.disable_pct  = $urandom_range(20);
    k.fence_pct    = $urandom_range(10);
    k.secure_pct   = $urandom_range(50);
    k.epoch_pct    = chance(20) ? 100 : $urandom_range(5);
    return k;
  endfunction

  // Values in reset, then one event at the first opportunity
  task automatic run_reset_values();
    knobs = default_knobs();
    reset_dut(4);
    checks++;
    if (model.last_event.seq !== '0) error("first event after reset not numbered 0");
    repeat (10) step(1'b0, 1'b0);
  endtask

  // With ev_ready_i held high every access leaves in its handshake cycle
  task automatic run_bypass();
    int unsigned buffered_before;
    int unsigned bypassed_before;
    knobs           = default_knobs();
    knobs.valid_pct = 100;
    knobs.ready_pct = 100;
    knobs.stall_pct = 0;
    reset_dut(2);
    buffered_before = buffered;
    bypassed_before = bypassed;
    repeat (2000) step(1'b0, 1'b0);
    checks++;
    if (buffered != buffered_before) error("access buffered with ev_ready_i held high");
    checks++;
    if (bypassed < bypassed_before + 500) error("too few accesses in the bypass run");
  endtask

  // Fill the buffer, drop at 17, push into a full buffer as the head leaves
  task automatic run_fill();
    knobs = default_knobs();
    reset_dut(2);
    for (int round = 0; round < 20; round++) begin
      knobs.valid_pct = 100;
      knobs.ready_pct = 0;
      knobs.stall_pct = 0;
      repeat (16 + round) step(1'b1, 1'b1);
      knobs.ready_pct = 100 - round * 4;
      repeat (30) step(1'b1, 1'b1);
      knobs.valid_pct = 0;
      knobs.ready_pct = 100;
      repeat (20) step(1'b0, 1'b0);
    end
  endtask

  // Random traffic with the knobs redrawn every phase
  task automatic run_random(input int unsigned cycles);
    knobs = default_knobs();
    reset_dut(3);
    for (int unsigned c = 0; c < cycles; c++) begin
      if (c % PHASE_CYCLES == 0) knobs = random_knobs();
      step(1'b0, 1'b0);
    end
    knobs = default_knobs();
    knobs.valid_pct = 0;
    knobs.ready_pct = 100;
    knobs.stall_pct = 0;
    repeat (40) step(1'b0, 1'b0);
    checks++;
    if (pending.size() != 0 || model.in_flight() != 0) error("accesses left after draining");
  endtask

  // Resets at random points of heavy traffic
  task automatic run_resets();
    knobs = default_knobs();
    reset_dut(2);
    for (int r = 0; r < RESET_COUNT; r++) begin
      knobs             = random_knobs();
      knobs.ready_pct   = $urandom_range(60, 5);
      knobs.valid_pct   = $urandom_range(100, 60);
      knobs.access_pct  = 90;
      knobs.disable_pct = 2;
      repeat ($urandom_range(60, 1)) step(1'b0, 1'b0);
      reset_dut($urandom_range(3));
    end
    repeat (100) step(1'b0, 1'b0);
  endtask

  // ===========================================================================
  // Testbench assertions
  // ===========================================================================
  tb_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (ev_valid_o && !ev_ready_i) |=> (ev_valid_o && $stable(
      ev_o
  )))
  else error("ev_o changed before its handshake");

  tb_acc_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_valid == (ev_valid_i && ev_ready_o))
  else error("acc_valid_o differs from the handshake");

  tb_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      {pmu.filt_disabled, pmu.filt_secure, pmu.filt_reserved, pmu.feedback}
  ) <= int'(pmu.accepted))
  else error("more than one class pulse for one event");

  // ===========================================================================
  // Main
  // ===========================================================================
  task automatic finish_test(input string name, input int errors_start, input bit covered,
                             inout int passed, inout int failed);
    if (errors == errors_start && covered) begin
      passed++;
    end else begin
      failed++;
      $display("%s: %0d errors%s", name, errors - errors_start, covered ? "" : ", not covered");
    end
  endtask

  initial begin
    int passed;
    int failed;
    int errors_start;
    int unsigned drops_start;
    int unsigned resets_start;

    void'($urandom(SEED));
    model        = new();
    errors       = 0;
    checks       = 0;
    cycle        = 0;
    stall_left   = 0;
    passed       = 0;
    failed       = 0;
    in_reset     = 1'b1;
    rst_ni       = 1'b0;
    ev_valid_i   = 1'b0;
    ev_ready_i   = 1'b0;
    ev_i         = '0;
    mmu_ev_valid_i = 1'b0;
    mmu_ev_i     = '0;
    part_fence   = '0;
    decay_epoch  = '0;
    knobs        = default_knobs();
    cfg          = random_cfg();

    errors_start = errors;
    run_reset_values();
    finish_test("reset values", errors_start, first_cycle_events == 1, passed, failed);

    errors_start = errors;
    run_bypass();
    finish_test("bypass", errors_start, 1'b1, passed, failed);

    errors_start = errors;
    drops_start  = dropped;
    run_fill();
    finish_test("fill and drop", errors_start,
                dropped > drops_start + 100 && full_pushes > 50 && max_in_flight == SKID_DEPTH,
                passed, failed);

    errors_start = errors;
    run_random(RANDOM_CYCLES);
    finish_test("random", errors_start,
                seq_wraps > 0 && buffered > 10000 &&
                class_count[CLASS_SECURE] > 1000 && class_count[CLASS_DISABLED] > 1000 &&
                class_count[CLASS_RESERVED] > 1000 && class_count[CLASS_FEEDBACK] > 1000 &&
                epoch_changes > 1000 && busy_cycles > 10000,
                passed, failed);

    errors_start = errors;
    resets_start = resets_busy;
    run_resets();
    finish_test("resets in traffic", errors_start,
                resets_busy > resets_start + RESET_COUNT / 2 && abandoned > 100, passed, failed);

    $display("tb_evin: %0d cycles, %0d checks", cycle, checks);
    $display(
        "tb_evin: classes reserved %0d feedback %0d disabled %0d secure %0d access %0d",
        class_count[CLASS_RESERVED], class_count[CLASS_FEEDBACK], class_count[CLASS_DISABLED],
        class_count[CLASS_SECURE], class_count[CLASS_ACCESS]);
    $display("tb_evin: %0d bypassed, %0d buffered, %0d dropped, %0d pushed when full", bypassed,
             buffered, dropped, full_pushes);
    $display("tb_evin: %0d resets with accesses in flight, %0d abandoned, %0d seq wraps",
             resets_busy, abandoned, seq_wraps);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
