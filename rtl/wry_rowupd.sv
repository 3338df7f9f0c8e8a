// =============================================================================
// wry_rowupd.sv : pipelined row read-modify-write engine
// =============================================================================

module wry_rowupd
  import wry_pkg::*;
#(
  parameter bit THIN_EN  = 1'b1,
  parameter bit DECAY_EN = 1'b1
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // Only the method fields of the configuration are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input  wry_cfg_t     cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         in_valid_i,
  output logic         in_ready_o,
  input  wry_upd_cmd_t in_cmd_i,
  input  wry_row_t     in_row_i,
  output logic         out_valid_o,
  output wry_upd_res_t out_o,
  output wry_pmu_upd_t pmu_o
);

  `include "wry_assert.svh"

  // ===========================================================================
  // Pipeline shape
  // ===========================================================================
  // Stage 0 prepares the row and counts its entries, and stages 1 to 4 run
  // two steps each. The last stage also judges the result.
  // verilog_format: off
  localparam int unsigned STEPS_PER_STAGE = 2;
  localparam int unsigned NUM_STAGES      = 1 + MAX_HIST / STEPS_PER_STAGE;
  localparam int unsigned LAST_STAGE      = NUM_STAGES - 1;
  localparam int unsigned HIST_W          = 4;
  localparam int unsigned LIMIT_W         = 4;
  localparam int unsigned FRAC_W          = 3;
  localparam int unsigned DROP_W          = 4;
  localparam int unsigned RSVD_W          = 4;
  localparam int unsigned EIGHTHS_SHIFT   = 3;
  localparam int unsigned NUM_CONF        = 1 << CONF_W;
  localparam int unsigned NUM_POS         = 1 << POS_W;
  // verilog_format: on

  typedef logic [ROW_ENTRIES-1:0] entry_mask_t;
  typedef logic [NUM_CONF-1:0] level_mask_t;

  // Step inputs
  typedef struct packed {
    logic [HIST_W-1:0]                 hist;
    logic                              discard;
    logic [MAX_HIST-1:0][LINE_W-1:0]   succ;
    entry_mask_t [MAX_HIST-1:0]        line_eq;
    logic [ROW_ENTRIES-1:0][POS_W-1:0] stored_pos;
    logic [NUM_CONF-1:0][CONF_W-1:0]   keep_level;
    level_mask_t [NUM_POS-1:0]         over_at_level;
  } upd_ctx_t;

  // Identity and stored confidences, carried to the outcome
  typedef struct packed {
    logic                               xlat;
    logic [MDC_SLOT_W-1:0]              slot;
    logic [PART_W-1:0]                  part;
    logic [SEQ_W-1:0]                   seq;
    logic [ROW_ENTRIES-1:0][CONF_W-1:0] stored_conf;
  } upd_tag_t;

  // Working row and what the steps so far did to it
  typedef struct packed {
    wry_row_t          row;
    entry_mask_t       line_pos_diff;
    logic              header_diff;
    logic              all_found;
    logic              thinned;
    logic              pruned;
    logic [DROP_W-1:0] dropped;
    logic [CONF_W-1:0] peak;
    logic [CONF_W-1:0] floor;
  } upd_state_t;

  // ===========================================================================
  // Update steps
  // ===========================================================================
  // Largest confidence among the masked entries
  function automatic logic [CONF_W-1:0] peak_of;
    input wry_row_entry_t [ROW_ENTRIES-1:0] entry;
    input entry_mask_t mask;
    level_mask_t present;
    present = '0;
    for (int v = 1; v < NUM_CONF; v++) begin
      for (int j = 0; j < ROW_ENTRIES; j++) begin
        if (mask[j] && (entry[j].conf >= CONF_W'(v))) present[v] = 1'b1;
      end
    end
    peak_of = '0;
    for (int v = 1; v < NUM_CONF; v++) begin
      if (present[v]) peak_of = CONF_W'(v);
    end
  endfunction

  // Lowest set bit
  function automatic entry_mask_t first_of;
    input entry_mask_t mask;
    entry_mask_t lower;
    lower = '0;
    for (int j = 1; j < ROW_ENTRIES; j++) begin
      lower[j] = lower[j-1] || mask[j-1];
    end
    first_of = mask & ~lower;
  endfunction

  function automatic upd_state_t prepare;
    input wry_row_t stored;
    input logic [KEY_TAG_W-1:0] key_tag;
    input logic new_key;
    input logic [EPOCH_W-1:0] epoch;
    input logic discard;
    logic                   tag_differs;
    logic                   clear;
    logic     [EPOCH_W-1:0] epoch_written;
    wry_row_t               decayed;

    tag_differs         = stored.key_tag != key_tag;
    clear               = new_key && tag_differs;
    epoch_written       = DECAY_EN ? epoch : '0;
    decayed             = DECAY_EN ? wry_decay(stored, epoch) : stored;

    prepare.row         = decayed;
    prepare.row.rsvd    = '0;
    prepare.row.epoch   = epoch_written;
    prepare.row.key_tag = key_tag;
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      if (clear) begin
        prepare.row.entry[j] = '0;
      end
      prepare.line_pos_diff[j] = clear && ({stored.entry[j].pos, stored.entry[j].line} != '0);
    end
    // Reserved bits read as zero, so they alone never make a row differ
    prepare.header_diff = tag_differs || (stored.epoch != epoch_written);
    prepare.all_found   = !discard;
    prepare.thinned     = 1'b0;
    prepare.pruned      = 1'b0;
    prepare.dropped     = '0;
    prepare.peak        = peak_of(prepare.row.entry, '1);
    prepare.floor       = CONF_W'(1);

    // A discarded training carries the stored row through untouched
    if (discard) begin
      prepare.row = stored;
    end
  endfunction

  // One insertion or increment. Line compares and position counts are made
  // once in stage 0 to keep them out of the step chain. They stay exact
  // because a refilled entry only moves to an earlier position, and thinning
  // empties every entry below the floor level.
  function automatic upd_state_t apply_step;
    input upd_state_t state;
    input upd_ctx_t ctx;
    input int unsigned step;
    logic        [ POS_W-1:0] pos;
    logic        [CONF_W-1:0] level;
    logic        [CONF_W-1:0] raised_floor;
    logic        [CONF_W-1:0] others_peak;
    entry_mask_t              alive;
    entry_mask_t              kept;
    entry_mask_t              at_pos;
    entry_mask_t              at_peak;
    entry_mask_t              found;
    entry_mask_t              hit;
    entry_mask_t              room;
    entry_mask_t              target;
    logic                     over_plain;
    logic                     over_thin;
    logic                     thin;
    logic                     over;
    logic                     full;

    apply_step   = state;
    pos          = POS_W'(step);

    // Entry classes
    level        = ctx.keep_level[state.peak];
    raised_floor = (level > state.floor) ? level : state.floor;
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      alive[j]   = state.row.entry[j].conf != '0;
      kept[j]    = alive[j] && (state.row.entry[j].conf >= level);
      at_pos[j]  = alive[j] && (state.row.entry[j].pos == pos);
      at_peak[j] = state.row.entry[j].conf == state.peak;
    end
    found       = at_pos & ctx.line_eq[step];
    hit         = first_of(found);
    others_peak = peak_of(state.row.entry, alive & ~at_pos);

    // Limit and room, with and without thinning
    over_plain  = ctx.over_at_level[step][state.floor];
    over_thin   = ctx.over_at_level[step][raised_floor];
    thin        = THIN_EN && (over_plain || (&alive));
    over        = thin ? over_thin : over_plain;
    full        = thin ? (&kept) : (&alive);
    room        = thin ? ~kept : ~alive;
    target      = first_of(room);

    if (!ctx.discard && (step < int'(ctx.hist))) begin
      if (found != '0) begin
        // Increment the lowest matching entry
        for (int j = 0; j < ROW_ENTRIES; j++) begin
          if (hit[j] && (state.row.entry[j].conf != CONF_W'(CONF_MAX))) begin
            apply_step.row.entry[j].conf = state.row.entry[j].conf + 1'b1;
          end
        end
        if (((hit & at_peak) != '0) && (state.peak != CONF_W'(CONF_MAX))) begin
          apply_step.peak = state.peak + 1'b1;
        end
      end else begin
        apply_step.all_found = 1'b0;

        // Thin
        if (thin) begin
          for (int j = 0; j < ROW_ENTRIES; j++) begin
            if (!kept[j]) apply_step.row.entry[j].conf = '0;
          end
          apply_step.thinned = 1'b1;
          apply_step.floor   = raised_floor;
        end

        // Prune, drop or insert
        if (over) begin
          apply_step.pruned = 1'b1;
          apply_step.peak   = (thin && (others_peak < level)) ? '0 : others_peak;
          for (int j = 0; j < ROW_ENTRIES; j++) begin
            if (at_pos[j]) apply_step.row.entry[j].conf = '0;
          end
        end else if (full) begin
          apply_step.dropped = state.dropped + 1'b1;
        end else begin
          for (int j = 0; j < ROW_ENTRIES; j++) begin
            if (target[j]) begin
              apply_step.row.entry[j].line = ctx.succ[step];
              apply_step.row.entry[j].pos  = pos;
              apply_step.row.entry[j].conf = CONF_W'(1);
              apply_step.line_pos_diff[j]  = !(ctx.line_eq[step][j] && (ctx.stored_pos[j] == pos));
            end
          end
          if (state.peak == '0) apply_step.peak = CONF_W'(1);
        end
      end
    end
  endfunction

  function automatic logic row_differs;
    input wry_row_entry_t [ROW_ENTRIES-1:0] entry;
    input entry_mask_t line_pos_diff;
    input logic header_diff;
    input logic [ROW_ENTRIES-1:0][CONF_W-1:0] stored_conf;
    row_differs = header_diff || (line_pos_diff != '0);
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      if (entry[j].conf != stored_conf[j]) row_differs = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Stage 0 input register
  // ===========================================================================
  logic                          s0_valid_q;
  wry_upd_cmd_t                  s0_cmd_q;
  wry_row_t                      s0_row_q;
  logic         [   LIMIT_W-1:0] s0_limit_q;
  logic         [    FRAC_W-1:0] s0_frac_q;
  wry_row_t                      s0_row_d;
  wry_row_t                      s0_stored;
  logic                          s0_hazard;
  logic                          s0_advance;
  logic                          in_take;

  logic         [  LAST_STAGE:1] pipe_valid_q;
  upd_tag_t     [  LAST_STAGE:1] pipe_tag_q;
  upd_ctx_t     [  LAST_STAGE:1] pipe_ctx_q;
  upd_state_t   [  LAST_STAGE:1] pipe_state_q;
  upd_tag_t     [  LAST_STAGE:1] pipe_tag_d;
  upd_ctx_t     [  LAST_STAGE:1] pipe_ctx_d;
  upd_state_t   [  LAST_STAGE:1] pipe_state_d;
  upd_state_t   [  LAST_STAGE:1] stage_state;

  /* verilator lint_off UNUSEDSIGNAL */
  upd_state_t                    last_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          out_valid_q;
  wry_upd_res_t                  out_q;
  wry_pmu_upd_t                  out_pmu_q;
  wry_upd_res_t                  out_d;
  wry_pmu_upd_t                  out_pmu_d;

  logic                          prev_valid_q;
  logic         [MDC_SLOT_W-1:0] prev_slot_q;
  wry_row_t                      prev_row_q;

  // An update waits in stage 0 while an older update of its slot is still in
  // stages 1 to 4, and takes that update's result once it reaches the output.
  always_comb begin
    s0_hazard = 1'b0;
    for (int k = 1; k <= LAST_STAGE; k++) begin
      if (pipe_valid_q[k] && (pipe_tag_q[k].slot == s0_cmd_q.slot)) s0_hazard = 1'b1;
    end
  end

  assign s0_advance = s0_valid_q && !s0_hazard;
  assign in_ready_o = !s0_valid_q || !s0_hazard;
  assign in_take    = in_valid_i && in_ready_o;

  // Results on the output this cycle or the last one are not yet in the
  // stored row that comes with the command, so they are taken instead.
  always_comb begin
    if (out_valid_q && (out_q.slot == in_cmd_i.slot)) begin
      s0_row_d = out_q.row;
    end else if (prev_valid_q && (prev_slot_q == in_cmd_i.slot)) begin
      s0_row_d = prev_row_q;
    end else begin
      s0_row_d = in_row_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else if (in_take) begin
      s0_valid_q <= 1'b1;
    end else if (s0_advance) begin
      s0_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      s0_cmd_q   <= in_cmd_i;
      s0_row_q   <= s0_row_d;
      s0_limit_q <= cfg_i.prune_limit;
      s0_frac_q  <= THIN_EN ? cfg_i.thin_frac : '0;
    end
  end

  // ===========================================================================
  // Stage 0: forward, decay, tag check, compares, counts
  // ===========================================================================
  assign s0_stored = (out_valid_q && (out_q.slot == s0_cmd_q.slot)) ? out_q.row : s0_row_q;

  always_comb begin
    upd_ctx_t    ctx;
    upd_tag_t    tag;
    upd_state_t  state;
    logic        discard;
    entry_mask_t counted;

    discard = !s0_cmd_q.new_key &&
        ((s0_stored.key_tag != s0_cmd_q.key_tag) || !wry_row_has_entries(s0_stored));
    state = prepare(s0_stored, s0_cmd_q.key_tag, s0_cmd_q.new_key, s0_cmd_q.epoch, discard);

    ctx.hist = s0_cmd_q.hist;
    ctx.discard = discard;
    ctx.succ = s0_cmd_q.succ;
    for (int q = 0; q < MAX_HIST; q++) begin
      for (int j = 0; j < ROW_ENTRIES; j++) begin
        ctx.line_eq[q][j] = s0_stored.entry[j].line == s0_cmd_q.succ[q];
      end
    end
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      ctx.stored_pos[j]  = s0_stored.entry[j].pos;
      tag.stored_conf[j] = s0_stored.entry[j].conf;
    end

    // Lowest confidence kept by thinning, per peak
    for (int p = 0; p < NUM_CONF; p++) begin
      ctx.keep_level[p] = CONF_W'(CONF_MAX);
      for (int c = CONF_MAX; c >= 0; c--) begin
        if ((c << EIGHTHS_SHIFT) >= (int'(s0_frac_q) * p)) ctx.keep_level[p] = CONF_W'(c);
      end
    end

    // Limit reached per position and level
    for (int q = 0; q < NUM_POS; q++) begin
      for (int v = 0; v < NUM_CONF; v++) begin
        for (int j = 0; j < ROW_ENTRIES; j++) begin
          counted[j] = (state.row.entry[j].pos == POS_W'(q)) && (state.row.entry[j].conf != '0) &&
              (state.row.entry[j].conf >= CONF_W'(v));
        end
        ctx.over_at_level[q][v] = $countones(counted) >= int'(s0_limit_q);
      end
    end

    tag.xlat = s0_cmd_q.xlat;
    tag.slot = s0_cmd_q.slot;
    tag.part = s0_cmd_q.part;
    tag.seq = s0_cmd_q.seq;

    pipe_tag_d[1] = tag;
    pipe_ctx_d[1] = ctx;
    pipe_state_d[1] = state;
  end

  // ===========================================================================
  // Stages 1 to 4: two steps each
  // ===========================================================================
  for (genvar k = 1; k <= LAST_STAGE; k++) begin : g_stage
    always_comb begin
      upd_state_t state;
      state = pipe_state_q[k];
      for (int s = 0; s < STEPS_PER_STAGE; s++) begin
        state = apply_step(state, pipe_ctx_q[k], STEPS_PER_STAGE * (k - 1) + s);
      end
      stage_state[k] = state;
    end

    if (k < LAST_STAGE) begin : g_next
      assign pipe_tag_d[k+1]   = pipe_tag_q[k];
      assign pipe_ctx_d[k+1]   = pipe_ctx_q[k];
      assign pipe_state_d[k+1] = stage_state[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[LAST_STAGE-1:1], s0_advance};
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_advance) begin
      pipe_tag_q[1]   <= pipe_tag_d[1];
      pipe_ctx_q[1]   <= pipe_ctx_d[1];
      pipe_state_q[1] <= pipe_state_d[1];
    end
    for (int k = 2; k <= LAST_STAGE; k++) begin
      if (pipe_valid_q[k-1]) begin
        pipe_tag_q[k]   <= pipe_tag_d[k];
        pipe_ctx_q[k]   <= pipe_ctx_d[k];
        pipe_state_q[k] <= pipe_state_d[k];
      end
    end
  end

  // ===========================================================================
  // Last stage: outcome
  // ===========================================================================
  assign last_state = stage_state[LAST_STAGE];

  always_comb begin
    upd_tag_t tag;
    logic     differs;

    tag = pipe_tag_q[LAST_STAGE];
    differs = row_differs(last_state.row.entry, last_state.line_pos_diff, last_state.header_diff,
                          tag.stored_conf);

    out_d.xlat = tag.xlat;
    out_d.slot = tag.slot;
    out_d.part = tag.part;
    out_d.seq = tag.seq;
    out_d.all_present = last_state.all_found;
    out_d.ins_dropped = last_state.dropped;
    out_d.row = last_state.row;
    if (pipe_ctx_q[LAST_STAGE].discard) begin
      out_d.outcome = UPD_DISCARDED;
    end else if (differs) begin
      out_d.outcome = UPD_CHANGED;
    end else begin
      out_d.outcome = UPD_UNCHANGED;
    end

    out_pmu_d.changed     = out_d.outcome == UPD_CHANGED;
    out_pmu_d.unchanged   = out_d.outcome == UPD_UNCHANGED;
    out_pmu_d.discarded   = out_d.outcome == UPD_DISCARDED;
    out_pmu_d.ins_dropped = last_state.dropped != '0;
    out_pmu_d.thinned     = last_state.thinned;
    out_pmu_d.pruned      = last_state.pruned;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      prev_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= pipe_valid_q[LAST_STAGE];
      prev_valid_q <= out_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q[LAST_STAGE]) begin
      out_q     <= out_d;
      out_pmu_q <= out_pmu_d;
    end
    if (out_valid_q) begin
      prev_slot_q <= out_q.slot;
      prev_row_q  <= out_q.row;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;
  assign pmu_o       = out_valid_q ? out_pmu_q : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT_KNOWN(a_ready_known, in_ready_o)
  `WRY_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `WRY_ASSERT(a_advance_no_hazard,
              (s0_valid_q && pipe_valid_q[1] && (pipe_tag_q[1].slot == s0_cmd_q.slot)) |=>
              s0_valid_q)
  `WRY_ASSERT(
      a_peak_carried,
      (pipe_valid_q[LAST_STAGE] && !pipe_ctx_q[LAST_STAGE].discard) |-> (last_state.peak == peak_of(
      out_d.row.entry, '1)))

`ifndef SYNTHESIS
  // Command checks
  typedef struct packed {
    wry_upd_cmd_t       cmd;
    wry_row_t           stored;
    logic [LIMIT_W-1:0] limit;
  } upd_check_t;

  upd_check_t [LAST_STAGE:1] check_q;
  upd_check_t                out_check_q;

  always_ff @(posedge clk_i) begin
    if (s0_advance) begin
      check_q[1] <= '{cmd: s0_cmd_q, stored: s0_stored, limit: s0_limit_q};
    end
    for (int k = 2; k <= LAST_STAGE; k++) begin
      if (pipe_valid_q[k-1]) check_q[k] <= check_q[k-1];
    end
    if (pipe_valid_q[LAST_STAGE]) out_check_q <= check_q[LAST_STAGE];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_row(input wry_row_t a, input wry_row_t b);
    same_row = {a.epoch, a.key_tag, a.entry} == {b.epoch, b.key_tag, b.entry};
  endfunction

  function automatic int unsigned live_at(input wry_row_t row, input int unsigned pos);
    live_at = 0;
    for (int j = 0; j < ROW_ENTRIES; j++) begin
      if ((row.entry[j].conf != '0) && (row.entry[j].pos == POS_W'(pos))) live_at = live_at + 1;
    end
  endfunction

  // Successors absent from their position
  function automatic int unsigned missing(input wry_upd_cmd_t cmd, input wry_row_t row);
    logic present;
    missing = 0;
    for (int q = 0; q < MAX_HIST; q++) begin
      present = 1'b0;
      for (int j = 0; j < ROW_ENTRIES; j++) begin
        if ((row.entry[j].conf != '0) && (row.entry[j].pos == POS_W'(q)) &&
            (row.entry[j].line == cmd.succ[q])) begin
          present = 1'b1;
        end
      end
      if ((q < int'(cmd.hist)) && !present) missing = missing + 1;
    end
  endfunction

  // Positions within the limit or their stored count
  function automatic logic within_limit(input upd_check_t check, input wry_row_t row);
    int unsigned bound;
    within_limit = 1'b1;
    for (int q = 0; q < NUM_POS; q++) begin
      bound = live_at(check.stored, q);
      if ((q < int'(check.cmd.hist)) && (bound < int'(check.limit))) bound = int'(check.limit);
      within_limit = within_limit && (live_at(row, q) <= bound);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  `WRY_ASSERT(a_discard_keeps_row,
              (out_valid_o && (out_o.outcome == UPD_DISCARDED)) |->
              (out_o.row == out_check_q.stored))
  `WRY_ASSERT(a_outcome_from_row,
              (out_valid_o && (out_o.outcome != UPD_DISCARDED)) |->
              ((same_row(out_o.row, out_check_q.stored) && (out_o.outcome == UPD_UNCHANGED)) ||
               (!same_row(out_o.row, out_check_q.stored) && (out_o.outcome == UPD_CHANGED))))
  `WRY_ASSERT(a_header_written,
              (out_valid_o && (out_o.outcome != UPD_DISCARDED)) |->
              ((out_o.row.key_tag == out_check_q.cmd.key_tag) &&
               (out_o.row.epoch == (out_check_q.cmd.epoch & {EPOCH_W{DECAY_EN}})) &&
               (out_o.row.rsvd == RSVD_W'(0))))
  `WRY_ASSERT(a_matched_present,
              (out_valid_o && out_o.all_present) |-> (missing(out_check_q.cmd, out_o.row) == 0))

  // Without thinning or pruning every successor that is missing was dropped,
  // because an inserted entry can only leave the row by one of those two.
  `WRY_ASSERT(a_drop_count,
              (out_valid_o && (out_o.outcome != UPD_DISCARDED)) |->
              ((int'(out_o.ins_dropped) <= missing(out_check_q.cmd, out_o.row)) &&
               (pmu_o.thinned || pmu_o.pruned ||
                (int'(out_o.ins_dropped) == missing(out_check_q.cmd, out_o.row)))))
  `WRY_ASSERT(a_position_limit,
              (out_valid_o && (out_o.outcome != UPD_DISCARDED)) |->
              within_limit(out_check_q, out_o.row))
`endif

  // At most one update of a slot between stage 1 and the output
  for (genvar k = 1; k <= LAST_STAGE; k++) begin : g_assert_order
    for (genvar m = k + 1; m <= LAST_STAGE; m++) begin : g_pair
      `WRY_ASSERT(
          a_one_per_slot,
          (pipe_valid_q[k] && pipe_valid_q[m]) |-> (pipe_tag_q[k].slot != pipe_tag_q[m].slot))
    end
    `WRY_ASSERT(a_one_per_slot_out,
                (pipe_valid_q[k] && out_valid_q) |-> (pipe_tag_q[k].slot != out_q.slot))
  end

endmodule
