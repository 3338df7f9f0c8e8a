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
    int unsigned mmu_pct;
    int unsigned mmu_other_pct;
    int unsigned xlat_off_pct;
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

  typedef struct {
    wry_mmu_event_t  ev;
    longint unsigned cycle;
    bit              dropped;
  } x_pending_t;

  evin_model       model;
  pending_t        pending            [$];
  x_pending_t      x_pending          [$];
  longint unsigned numbers;
  longint unsigned x_entry_cycle      [$];
  logic [SEQ_W-1:0] x_entry_seq       [$];
  bit              plan_active;
  cycle_in_t       plan;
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
  int unsigned     x_class_count      [NUM_CLASSES];
  int unsigned     x_filtered;
  int unsigned     x_dropped;
  int unsigned     x_bypassed;
  int unsigned     x_full_queued;
  int unsigned     x_max_held;
  int unsigned     both_ports;
  int unsigned     x_entered;
  int unsigned     x_resets_busy;

  // Outcomes as the unit reports them
  int unsigned     dut_l2_drops;
  int unsigned     dut_x_drops;
  int unsigned     dut_x_off;
  int unsigned     dut_x_disabled;
  int unsigned     dut_x_entries;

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
    c.xlat_en      = !chance(knobs.xlat_off_pct);
    for (int p = 0; p < NUM_PART; p++) c.part_en[p] = !chance(knobs.disable_pct);
    return c;
  endfunction

  function automatic wry_mmu_event_t random_mmu(bit access_only);
    wry_mmu_event_t ev;
    ev.vpn  = LINE_W'({$urandom(), $urandom()});
    ev.ctx  = PC_HASH_W'($urandom());
    ev.part = PART_W'($urandom());
    ev.late = chance(50);
    ev.ns   = !chance(knobs.secure_pct);
    if (access_only || !chance(knobs.mmu_other_pct)) begin
      ev.ev_type = chance(60) ? EV_DEMAND_MISS : EV_PF_HIT;
    end else begin
      ev.ev_type = chance(60) ? EV_PF_UNUSED : EV_RESERVED;
    end
    return ev;
  endfunction

  task automatic drive_random(input bit force_valid, input bit access_only);
    ev_valid_i = force_valid || chance(knobs.valid_pct);
    ev_i       = random_event(access_only);
    mmu_ev_valid_i = chance(knobs.mmu_pct);
    mmu_ev_i       = random_mmu(access_only);
    if (chance(20)) cfg = random_cfg();
    if (access_only) begin
      cfg.enable       = 1'b1;
      cfg.part_en      = '1;
      cfg.secure_train = 1'b1;
      cfg.xlat_en      = 1'b1;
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

  // Inputs set by a directed test for the next cycle
  task automatic drive_plan();
    ev_valid_i     = plan.ev_valid;
    ev_i           = plan.ev;
    mmu_ev_valid_i = plan.mmu_valid;
    mmu_ev_i       = plan.mmu;
    cfg            = plan.cfg;
    part_fence     = plan.fence;
    decay_epoch    = plan.epoch;
    ev_ready_i     = plan.ev_ready;
  endtask

  function automatic cycle_in_t current_in();
    cycle_in_t i;
    i.ev_valid  = ev_valid_i;
    i.ev        = ev_i;
    i.mmu_valid = mmu_ev_valid_i;
    i.mmu       = mmu_ev_i;
    i.cfg       = cfg;
    i.fence     = part_fence;
    i.epoch     = decay_epoch;
    i.ev_ready  = ev_ready_i;
    return i;
  endfunction

  // ===========================================================================
  // Cycle step
  // ===========================================================================
  task automatic check_state();
    checks++;
    if (ev_ready_o !== model.ready || mmu_ev_ready_o !== model.ready) begin
      error($sformatf("ready %b mmu ready %b, expected %b", ev_ready_o, mmu_ev_ready_o,
                      model.ready));
    end
    if (part_busy !== model.part_busy()) begin
      error($sformatf("part_busy_o %b, expected %b", part_busy, model.part_busy()));
    end
    if (skid_count !== L2_SKID_CNT_W'(model.skid.size())) begin
      error($sformatf("skid_count_o %0d, expected %0d", skid_count, model.skid.size()));
    end
    if (pmu !== model.pmu) begin
      error($sformatf("pmu_o %b, expected %b", pmu, model.pmu));
    end
    dut_l2_drops   += int'(pmu.drop_full === 1'b1);
    dut_x_drops    += int'(pmu.x_drop_full === 1'b1);
    dut_x_off      += int'(pmu.x_filt_off === 1'b1);
    dut_x_disabled += int'(pmu.x_filt_disabled === 1'b1);
    if (obs_mmu.filtered !== model.obs.filtered || obs_mmu.dropped !== model.obs.dropped ||
        obs_mmu.entered !== model.obs.entered ||
        (model.obs.entered && obs_mmu.seq !== model.obs.seq)) begin
      error($sformatf("obs_mmu_o %b, expected %b", obs_mmu, model.obs));
    end
  endtask

  // Outputs that follow the inputs of the same cycle
  task automatic check_out();
    bit         valid;
    wry_event_t e;
    checks++;
    valid = model.out_valid();
    e     = model.out_event();
    if (ev_valid_o !== valid) begin
      error($sformatf("ev_valid_o %b, expected %b", ev_valid_o, valid));
    end else if (valid && ev_o !== e) begin
      error($sformatf("ev_o %s, expected %s", show(ev_o), show(e)));
    end
  endtask

  task automatic check_acc();
    checks++;
    if (acc_valid !== model.acc_valid() || acc_xlat !== (model.acc_valid() && model.x_enter)) begin
      error($sformatf("acc_valid_o %b acc_xlat_o %b, expected %b %b", acc_valid, acc_xlat,
                      model.acc_valid(), model.x_enter));
    end else if (acc_valid && (acc_type !== model.acc_type() || acc_late !== model.acc_late())) begin
      error($sformatf("acc type %0d late %b, expected %0d %b", acc_type, acc_late,
                      model.acc_type(), model.acc_late()));
    end
  endtask

  // An access offered and accepted now joins the scoreboard before the
  // output is scored, because it can leave in this cycle.
  task automatic record_access();
    if (ev_valid_i && model.ready &&
        evin_model::classify(ev_i, cfg, part_fence) == CLASS_ACCESS) begin
      pending_t p;
      p.ev       = '0;
      p.ev.ev    = ev_i;
      p.ev.seq   = SEQ_W'(numbers);
      p.ev.epoch = decay_epoch;
      p.cycle    = cycle;
      p.dropped  = 1'b0;
      pending.push_back(p);
    end
    if (mmu_ev_valid_i && model.ready &&
        evin_model::classify_handshake(mmu_ev_i, cfg) == XHS_QUEUED) begin
      x_pending_t x;
      x.ev      = mmu_ev_i;
      x.cycle   = cycle;
      x.dropped = 1'b0;
      x_pending.push_back(x);
    end
  endtask

  // Order, contents and loss are scored apart from the cycle model. Every
  // accepted access must be seen once at ev_o or be named by a drop pulse two
  // cycles after its handshake. Every queued MMU event must take a number, in
  // handshake order, or be named by obs_mmu_o two cycles after its handshake.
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
    if (obs_mmu.dropped === 1'b1) begin
      int found;
      found = -1;
      for (int i = x_pending.size() - 1; i >= 0; i--) begin
        if (x_pending[i].cycle == cycle - 2) found = i;
      end
      if (found < 0 || x_pending[found].dropped) error("MMU drop with no event two cycles back");
      else x_pending[found].dropped = 1'b1;
    end
    if (obs_mmu.entered === 1'b1) begin
      if (x_entry_cycle.size() == 0 || x_entry_cycle[0] != cycle - 2) begin
        error("obs_mmu_o entry with no entry two cycles back");
      end else if (obs_mmu.seq !== x_entry_seq[0]) begin
        error($sformatf("obs_mmu_o seq %0d, expected %0d", obs_mmu.seq, x_entry_seq[0]));
      end
      if (x_entry_cycle.size() != 0) begin
        void'(x_entry_cycle.pop_front());
        void'(x_entry_seq.pop_front());
      end
    end else if (x_entry_cycle.size() != 0 && x_entry_cycle[0] <= cycle - 2) begin
      error("MMU entry missing from obs_mmu_o");
      void'(x_entry_cycle.pop_front());
      void'(x_entry_seq.pop_front());
    end

    // A number taken by an MMU event belongs to the oldest one waiting
    if (acc_valid === 1'b1 && acc_xlat === 1'b1) begin
      while (x_pending.size() != 0 && x_pending[0].dropped) void'(x_pending.pop_front());
      if (x_pending.size() == 0) begin
        error("MMU entry with no event pending");
      end else begin
        wry_mmu_event_t m;
        m = x_pending[0].ev;
        if (acc_type !== m.ev_type || acc_late !== m.late) begin
          error($sformatf("MMU entry type %0d late %b, expected %0d %b in order", acc_type,
                          acc_late, m.ev_type, m.late));
        end
        if (evin_model::classify_entry(m, cfg, part_fence) == CLASS_ACCESS) begin
          wry_event_t e;
          e.xlat  = 1'b1;
          e.ev    = evin_model::as_l2(m);
          e.seq   = SEQ_W'(numbers);
          e.epoch = decay_epoch;
          if (ev_valid_o !== 1'b1 || ev_o !== e) begin
            error($sformatf("MMU output %s, expected %s", show(ev_o), show(e)));
          end
        end
        x_entry_cycle.push_back(cycle);
        x_entry_seq.push_back(SEQ_W'(numbers));
        void'(x_pending.pop_front());
      end
    end

    if (ev_valid_o === 1'b1 && ev_ready_i && ev_o.xlat === 1'b0) begin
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
    if (acc_valid === 1'b1) numbers++;
  endtask

  task automatic record_edge();
    if (model.last_accept) begin
      class_count[model.last_class]++;
      if (model.last_event.seq == '1) seq_wraps++;
    end
    if (model.last_drop) dropped++;
    if (model.last_x_accept && model.last_x_hs != XHS_QUEUED) x_filtered++;
    if (model.last_x_drop) x_dropped++;
    if (model.last_x_enter) begin
      x_class_count[model.last_x_class]++;
      x_entered++;
    end
    if (model.xskid.size() > x_max_held) x_max_held = model.xskid.size();
  endtask

  // One cycle out of reset, with random inputs or those of the plan
  task automatic step(input bit force_valid, input bit access_only);
    int unsigned skid_before;
    bit          full_before;

    @(negedge clk_i);
    check_state();
    if (plan_active) drive_plan();
    else drive_random(force_valid, access_only);
    #1;
    model.evaluate(current_in());
    check_acc();
    check_out();
    record_access();
    score_outputs();
    dut_x_entries += int'(acc_xlat === 1'b1);

    skid_before = model.skid.size();
    full_before = skid_before == SKID_DEPTH && model.l2_accept &&
        model.l2_class == CLASS_ACCESS;
    if (ev_valid_o && ev_ready_i && !ev_o.xlat) begin
      if (skid_before == 0) bypassed++;
      else buffered++;
    end
    if (full_before && ev_ready_i) full_pushes++;
    if (model.x_enter && model.x_from_port) x_bypassed++;
    if (model.xskid.size() == XSKID_SIZE && model.x_accept && model.x_hs == XHS_QUEUED &&
        model.x_enter) begin
      x_full_queued++;
    end
    if (model.l2_accept && model.x_accept) both_ports++;
    if (model.in_flight() > max_in_flight) max_in_flight = model.in_flight();
    if (part_busy != '0) busy_cycles++;

    model.clock();
    record_edge();
    cycle++;
  endtask

  task automatic plan_step();
    plan_active = 1'b1;
    step(1'b0, 1'b0);
    plan_active = 1'b0;
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic check_in_reset();
    checks++;
    if (ev_ready_o !== 1'b0 || mmu_ev_ready_o !== 1'b0 || ev_valid_o !== 1'b0 ||
        part_busy !== '0 || pmu !== '0 || acc_valid !== 1'b0 || obs_mmu !== '0 ||
        skid_count !== '0) begin
      error($sformatf(
            "in reset: ready %b %b valid %b busy %b pmu %b acc %b obs_mmu %b skid %0d",
            ev_ready_o,
            mmu_ev_ready_o,
            ev_valid_o,
            part_busy,
            pmu,
            acc_valid,
            obs_mmu,
            skid_count
            ));
    end
  endtask

  // Asserts the reset part way through a cycle, holds it with events offered
  // and releases it at a falling edge. ev_ready_o must stay low up to the next
  // rising edge, and an event is offered in the cycle that follows that edge.
  // With first_mmu set that event comes from the MMU port alone.
  task automatic reset_dut(input int unsigned hold_cycles, input bit first_mmu = 1'b0);
    @(negedge clk_i);
    if (!in_reset) begin
      check_state();
      drive_random(1'b0, 1'b0);
      #1;
      model.evaluate(current_in());
      check_acc();
      check_out();
      record_access();
      score_outputs();
    end
    if (model.in_flight() != 0) resets_busy++;
    if (model.xskid.size() != 0) x_resets_busy++;
    #2;
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    #1;
    check_in_reset();

    foreach (pending[i]) if (!pending[i].dropped) abandoned++;
    foreach (x_pending[i]) if (!x_pending[i].dropped) abandoned++;
    pending.delete();
    x_pending.delete();
    x_entry_cycle.delete();
    x_entry_seq.delete();
    numbers = 0;
    model.reset();
    stall_left = 0;
    cycle++;

    repeat (hold_cycles) begin
      @(negedge clk_i);
      check_in_reset();
      drive_random(1'b0, 1'b0);
      mmu_ev_valid_i = 1'b1;
      #1;
      check_in_reset();
      cycle++;
    end

    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 1'b0;
    #1;
    checks++;
    if (ev_ready_o !== 1'b0 || mmu_ev_ready_o !== 1'b0 || ev_valid_o !== 1'b0 ||
        acc_valid !== 1'b0) begin
      error("ready, valid or acc high before the first edge out of reset");
    end
    #3;
    begin
      cycle_in_t idle;
      idle          = current_in();
      idle.ev_valid = 1'b0;
      idle.mmu_valid = 1'b0;
      model.evaluate(idle);
      model.clock();
    end
    cycle++;

    // First cycle after the release
    if (first_mmu) begin
      plan           = current_in();
      plan.ev_valid  = 1'b0;
      plan.mmu_valid = 1'b1;
      plan.mmu       = random_mmu(1'b1);
      plan.cfg.xlat_en      = 1'b1;
      plan.cfg.enable       = 1'b1;
      plan.cfg.part_en      = '1;
      plan.cfg.secure_train = 1'b1;
      plan.fence    = '0;
      plan.ev_ready = 1'b1;
      plan_step();
      checks++;
      if (!model.last_x_enter || acc_xlat !== 1'b1 || ev_valid_o !== 1'b1 || ev_o.xlat !== 1'b1) begin
        error("MMU event in the first cycle after reset did not enter in that cycle");
      end else begin
        first_cycle_events++;
      end
    end else begin
      step(1'b1, 1'b1);
      if (model.last_accept) first_cycle_events++;
      else error("event in the first cycle after reset not accepted");
    end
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
    k.mmu_pct      = 0;
    k.mmu_other_pct = 20;
    k.xlat_off_pct = 0;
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
    k.mmu_pct      = chance(25) ? 0 : $urandom_range(60, 5);
    k.mmu_other_pct = $urandom_range(50);
    k.xlat_off_pct = chance(50) ? 0 : $urandom_range(30);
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
    checks++;
    while (x_pending.size() != 0 && x_pending[0].dropped) void'(x_pending.pop_front());
    if (x_pending.size() != 0 || model.xskid.size() != 0) error("MMU events left after draining");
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
  // Directed MMU scenarios
  // ===========================================================================
  // A cycle with every rule open, no event offered and the PC table ready
  function automatic cycle_in_t quiet();
    cycle_in_t p;
    p                  = current_in();
    p.ev_valid         = 1'b0;
    p.ev               = random_event(1'b1);
    p.mmu_valid        = 1'b0;
    p.mmu              = random_mmu(1'b1);
    p.cfg.enable       = 1'b1;
    p.cfg.part_en      = '1;
    p.cfg.secure_train = 1'b1;
    p.cfg.xlat_en      = 1'b1;
    p.fence            = '0;
    p.ev_ready         = 1'b1;
    return p;
  endfunction

  // Quiet cycles that empty both skid buffers
  task automatic settle();
    repeat (SKID_DEPTH + XSKID_SIZE + 2) begin
      plan = quiet();
      plan_step();
    end
  endtask

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) error(what);
  endtask

  // An L2 and an MMU event in one cycle, and random mixes of the two ports
  task automatic run_port_order();
    longint unsigned l2_number;
    knobs = default_knobs();
    reset_dut(2);
    settle();
    for (int round = 0; round < 50; round++) begin
      plan           = quiet();
      plan.ev_valid  = 1'b1;
      plan.mmu_valid = 1'b1;
      plan_step();
      l2_number = numbers - 1;
      expect_true(acc_xlat === 1'b0, "MMU event took a number beside an L2 handshake");
      plan = quiet();
      plan_step();
      expect_true(acc_xlat === 1'b1 && ev_o.xlat === 1'b1 &&
                  ev_o.seq === SEQ_W'(l2_number + 1),
                  "MMU event did not take the next number in the next free cycle");
      repeat ($urandom_range(3)) begin
        plan = quiet();
        plan_step();
      end
    end
    knobs.valid_pct = 50;
    knobs.ready_pct = 100;
    knobs.stall_pct = 0;
    knobs.mmu_pct   = 50;
    repeat (3000) step(1'b0, 1'b0);
  endtask

  // MMU events at a full buffer, with and without the oldest leaving
  task automatic run_xskid_full();
    int unsigned drops_before;
    int unsigned queued_before;
    knobs = default_knobs();
    reset_dut(2);
    settle();
    for (int round = 0; round < 20; round++) begin
      drops_before  = dut_x_drops;
      queued_before = x_full_queued;
      repeat (XSKID_SIZE) begin
        plan           = quiet();
        plan.ev_valid  = 1'b1;
        plan.mmu_valid = 1'b1;
        plan_step();
      end
      plan           = quiet();
      plan.ev_valid  = 1'b1;
      plan.mmu_valid = 1'b1;
      plan_step();
      plan           = quiet();
      plan.mmu_valid = 1'b1;
      plan_step();
      expect_true(acc_xlat === 1'b1, "oldest MMU event did not leave a full buffer");
      repeat (2 + round % 3) begin
        plan = quiet();
        plan_step();
      end
      expect_true(dut_x_drops == drops_before + 1,
                  $sformatf("%0d MMU drops at a full buffer, expected 1",
                            dut_x_drops - drops_before));
      expect_true(x_full_queued == queued_before + 1, "no event queued as the oldest left");
      repeat (12) begin
        plan = quiet();
        plan_step();
      end
    end
  endtask

  // 32 L2 events at one per cycle beside MMU events at one per 8 cycles
  task automatic run_burst();
    int unsigned drops_before;
    int unsigned entries_before;
    knobs = default_knobs();
    reset_dut(2);
    settle();
    for (int round = 0; round < 16; round++) begin
      drops_before   = dut_x_drops + dut_l2_drops;
      entries_before = dut_x_entries;
      for (int c = 0; c < 32; c++) begin
        plan           = quiet();
        plan.ev_valid  = 1'b1;
        plan.mmu_valid = (c % 8) == (round % 8);
        plan_step();
      end
      expect_true(dut_x_entries == entries_before, "MMU event entered during an L2 burst");
      for (int c = 0; c < 4; c++) begin
        plan = quiet();
        plan_step();
        expect_true(acc_xlat === 1'b1,
                    $sformatf("waiting MMU event %0d did not enter after the burst", c));
      end
      plan = quiet();
      plan_step();
      expect_true(acc_xlat === 1'b0, "fifth MMU event after a burst of four");
      expect_true(dut_x_drops + dut_l2_drops == drops_before, "event dropped in a burst");
      repeat (4) begin
        plan = quiet();
        plan_step();
      end
    end
  endtask

  // L2 events at one per two cycles, MMU events at one per 8 and one per 2
  task automatic run_sustained();
    int unsigned drops_before;
    int unsigned queued;
    int unsigned entries_before;
    knobs = default_knobs();
    reset_dut(2);
    settle();
    drops_before   = dut_x_drops + dut_l2_drops;
    entries_before = dut_x_entries;
    queued         = 0;
    for (int c = 0; c < 4000; c++) begin
      plan           = quiet();
      plan.ev_valid  = (c % 2) == 0;
      plan.mmu_valid = c < 2000 ? (c % 8) == 0 : (c % 2) == ((c / 500) % 2);
      if (plan.mmu_valid) queued++;
      plan_step();
      expect_true(model.xskid.size() <= 1, "translation skid buffer held more than one event");
    end
    repeat (2) begin
      plan = quiet();
      plan_step();
    end
    expect_true(dut_x_drops + dut_l2_drops == drops_before, "event dropped at one per two cycles");
    expect_true(dut_x_entries == entries_before + queued,
                $sformatf("%0d MMU events entered, expected %0d", dut_x_entries - entries_before,
                          queued));
  endtask

  // CTRL.XLAT_EN cleared and set again with events in the buffer
  task automatic run_xlat_en();
    int unsigned off_before;
    int unsigned entries_before;
    knobs = default_knobs();
    reset_dut(2);
    settle();
    for (int round = 0; round < 20; round++) begin
      off_before     = dut_x_off;
      entries_before = dut_x_entries;
      for (int c = 0; c < 5; c++) begin
        plan           = quiet();
        plan.ev_valid  = 1'b1;
        plan.mmu_valid = 1'b1;
        plan_step();
      end
      for (int c = 0; c < 3; c++) begin
        plan               = quiet();
        plan.ev_valid      = 1'b1;
        plan.mmu_valid     = 1'b1;
        plan.cfg.xlat_en   = 1'b0;
        plan_step();
      end
      for (int c = 0; c < 8; c++) begin
        plan               = quiet();
        plan.cfg.xlat_en   = 1'b0;
        plan.mmu_valid     = c == 7;
        plan_step();
      end
      plan           = quiet();
      plan.mmu_valid = 1'b1;
      plan_step();
      expect_true(acc_xlat === 1'b1, "MMU event not taken once XLAT_EN was set again");
      plan = quiet();
      plan_step();
      expect_true(dut_x_off == off_before + 4,
                  $sformatf("%0d events filtered as off, expected 4", dut_x_off - off_before));
      expect_true(dut_x_entries == entries_before + 6,
                  $sformatf("%0d MMU events entered, expected 6",
                            dut_x_entries - entries_before));
    end
  endtask

  // A fence of the partition of buffered MMU events
  task automatic run_fence();
    int unsigned disabled_before;
    int unsigned entries_before;
    knobs = default_knobs();
    reset_dut(2);
    settle();
    for (int round = 0; round < 20; round++) begin
      int unsigned part;
      part            = round % NUM_PART;
      disabled_before = dut_x_disabled;
      entries_before  = dut_x_entries;
      for (int c = 0; c < XSKID_SIZE; c++) begin
        plan           = quiet();
        plan.ev_valid  = 1'b1;
        plan.ev.part   = PART_W'(part + 1);
        plan.mmu_valid = 1'b1;
        plan.mmu.part  = PART_W'(part);
        plan.fence[part] = c >= 4;
        plan_step();
        expect_true(!part_busy[part], "MMU events in the skid buffer set part_busy_o");
      end
      for (int c = 0; c < XSKID_SIZE; c++) begin
        plan             = quiet();
        plan.fence[part] = c < 5;
        plan_step();
        expect_true(!part_busy[part], "MMU events in the skid buffer set part_busy_o");
        expect_true(acc_xlat === 1'b1 && (ev_valid_o === 1'b1) == (c >= 5),
                    $sformatf("MMU event %0d with the fence %s", c, c < 5 ? "held" : "released"));
      end
      plan = quiet();
      plan_step();
      expect_true(dut_x_disabled == disabled_before + 5,
                  $sformatf("%0d MMU events filtered by the fence, expected 5",
                            dut_x_disabled - disabled_before));
      expect_true(dut_x_entries == entries_before + XSKID_SIZE, "MMU event lost at a fence");
    end
  endtask

  // Resets with MMU events in the buffer, each followed by an MMU event
  // alone in the first cycle out of reset
  task automatic run_mmu_resets();
    knobs = default_knobs();
    reset_dut(2, 1'b1);
    for (int r = 0; r < RESET_COUNT; r++) begin
      knobs            = random_knobs();
      knobs.valid_pct  = $urandom_range(100, 70);
      knobs.mmu_pct    = $urandom_range(90, 30);
      knobs.xlat_off_pct = 0;
      repeat ($urandom_range(40, 1)) step(1'b0, 1'b0);
      reset_dut($urandom_range(3), 1'b1);
    end
    knobs = default_knobs();
    knobs.mmu_pct = 30;
    repeat (200) step(1'b0, 1'b0);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (acc_valid && !acc_xlat) == (ev_valid_i && ev_ready_o))
  else error("acc_valid_o differs from the handshake");

  tb_xlat_numbered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_xlat |-> acc_valid)
  else error("acc_xlat_o without acc_valid_o");

  tb_mmu_one_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      {pmu.x_filt_reserved, pmu.x_filt_off, pmu.x_drop_full}
  ) <= int'(pmu.x_accepted))
  else error("more than one handshake outcome for one MMU event");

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
    int unsigned both_start;
    int unsigned first_start;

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
    plan_active  = 1'b0;
    numbers      = 0;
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
                epoch_changes > 1000 && busy_cycles > 10000 &&
                x_class_count[CLASS_FEEDBACK] > 500 && x_class_count[CLASS_DISABLED] > 500 &&
                x_class_count[CLASS_SECURE] > 500 && x_class_count[CLASS_ACCESS] > 5000 &&
                x_filtered > 1000 && x_dropped > 100 && x_full_queued > 20 && x_bypassed > 1000,
                passed, failed);

    errors_start = errors;
    resets_start = resets_busy;
    run_resets();
    finish_test("resets in traffic", errors_start,
                resets_busy > resets_start + RESET_COUNT / 2 && abandoned > 100, passed, failed);

    errors_start = errors;
    both_start   = both_ports;
    run_port_order();
    finish_test("port order", errors_start, both_ports > both_start + 500, passed, failed);

    errors_start = errors;
    run_xskid_full();
    finish_test("translation skid full", errors_start, x_max_held == XSKID_SIZE, passed, failed);

    errors_start = errors;
    run_burst();
    finish_test("burst of 32", errors_start, 1'b1, passed, failed);

    errors_start = errors;
    run_sustained();
    finish_test("one per two cycles", errors_start, 1'b1, passed, failed);

    errors_start = errors;
    run_xlat_en();
    finish_test("XLAT_EN in flight", errors_start, 1'b1, passed, failed);

    errors_start = errors;
    run_fence();
    finish_test("fence with MMU events buffered", errors_start, 1'b1, passed, failed);

    errors_start = errors;
    resets_start = x_resets_busy;
    first_start  = first_cycle_events;
    run_mmu_resets();
    finish_test("MMU resets in traffic", errors_start,
                x_resets_busy > resets_start + RESET_COUNT / 2 &&
                first_cycle_events == first_start + RESET_COUNT + 1, passed, failed);

    $display("tb_evin: %0d cycles, %0d checks", cycle, checks);
    $display(
        "tb_evin: classes reserved %0d feedback %0d disabled %0d secure %0d access %0d",
        class_count[CLASS_RESERVED], class_count[CLASS_FEEDBACK], class_count[CLASS_DISABLED],
        class_count[CLASS_SECURE], class_count[CLASS_ACCESS]);
    $display("tb_evin: %0d bypassed, %0d buffered, %0d dropped, %0d pushed when full", bypassed,
             buffered, dropped, full_pushes);
    $display("tb_evin: %0d resets with accesses in flight, %0d abandoned, %0d seq wraps",
             resets_busy, abandoned, seq_wraps);
    $display(
        "tb_evin: MMU entries feedback %0d disabled %0d secure %0d access %0d",
        x_class_count[CLASS_FEEDBACK], x_class_count[CLASS_DISABLED],
        x_class_count[CLASS_SECURE], x_class_count[CLASS_ACCESS]);
    $display("tb_evin: MMU %0d filtered, %0d dropped, %0d bypassed, %0d queued when full",
             x_filtered, x_dropped, x_bypassed, x_full_queued);
    $display("tb_evin: %0d cycles with both handshakes, %0d resets with MMU events held",
             both_ports, x_resets_busy);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
