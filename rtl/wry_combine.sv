// =============================================================================
// wry_combine.sv : merges key rows into the running prediction streams
// =============================================================================

module wry_combine
  import wry_pkg::*;
#(
    parameter bit VOTE_EN = 1'b1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Only the history length and the ordering are taken from the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wry_cfg_t                         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             sampled_i,
    input  logic            [   STAMP_W-1:0] stamp_i,
    input  logic                             pred_next_valid_i,
    input  logic            [  PC_IDX_W-1:0] pred_next_idx_i,
    input  logic                             pred_valid_i,
    output logic                             pred_ready_o,
    input  wry_pred_rsp_t                    pred_i,
    input  logic                             trig_valid_i,
    input  wry_batch_trig_t                  trig_i,
    output logic            [TRIG_CNT_W-1:0] trig_count_o,
    output logic                             key_take_valid_o,
    output wry_key_take_t                    key_take_o,
    input  wry_pc_state_t   [PC_ENTRIES-1:0] pc_state_i,
    output logic            [  PC_IDX_W-1:0] keys_rd_idx_o,
    input  wry_key_slot_t   [ KEY_SLOTS-1:0] keys_rd_data_i,
    output logic                             stream_wr_valid_o,
    output wry_stream_wr_t                   stream_wr_o,
    output logic                             pool_valid_o,
    output wry_pool_in_t                     pool_o,
    output logic                             idle_o,
    output logic                             obs_valid_o,
    output wry_obs_merge_t                   obs_o,
    output wry_pmu_pred_t                    pmu_o
);

  `include "wry_assert.svh"

  localparam int unsigned STREAM_W = STREAM_CANDS * $bits(wry_stream_cand_t);
  localparam int unsigned TRIG_PTR_W = $clog2(TRIG_DEPTH);
  localparam int unsigned TRIG_URGENT = 12;
  localparam int unsigned TRIG_WAIT_MAX = 32;
  localparam int unsigned TRIG_WAIT_W = $clog2(TRIG_WAIT_MAX + 1);
  localparam int unsigned ROW_WAIT_W = $clog2(ROW_TURN + 1);

  typedef enum logic [1:0] {
    READ_IDLE = 2'd0,
    READ_ROW  = 2'd1,
    READ_HOLD = 2'd2,
    READ_TRIG = 2'd3
  } read_kind_e;

  // ===========================================================================
  // State
  // ===========================================================================
  read_kind_e                          read_kind_q;
  logic             [    PC_IDX_W-1:0] read_idx_q;
  logic             [    PC_IDX_W-1:0] state_idx_q;
  logic                                hold_valid_q;
  wry_pred_rsp_t                       hold_q;
  wry_batch_trig_t  [  TRIG_DEPTH-1:0] trig_mem_q;
  logic             [  TRIG_PTR_W-1:0] trig_rd_ptr_q;
  logic             [  TRIG_PTR_W-1:0] trig_wr_ptr_q;
  logic             [  TRIG_CNT_W-1:0] trig_count_q;
  logic             [ TRIG_WAIT_W-1:0] trig_age_q    [TRIG_DEPTH];
  logic             [  TRIG_DEPTH-1:0] trig_old_q;
  logic             [  ROW_WAIT_W-1:0] row_wait_q;
  logic                                pool_valid_q;
  logic                                pool_write_q;
  logic             [       GEN_W-1:0] pool_gen_q;
  wry_pool_in_t                        pool_q;
  logic                                obs_valid_q;
  wry_obs_merge_t                      obs_q;
  logic             [   KEY_SLOTS-1:0] key_match_q;
  logic                                last_write_valid_q;
  logic             [    PC_IDX_W-1:0] last_write_idx_q;
  logic             [    PC_IDX_W-1:0] wr_state_idx_q;
  logic                                stream_we_nq;

  // Trigger streams live
  logic             [  TRIG_DEPTH-1:0] trig_live_q;

  // Cut pipeline
  logic                                order_valid;
  logic             [    PC_IDX_W-1:0] order_idx;
  logic                                wr_valid;
  logic             [    PC_IDX_W-1:0] wr_idx;
  logic             [       ACC_W-1:0] wr_base;
  logic             [       GEN_W-1:0] wr_gen;
  wry_stream_cand_t [STREAM_CANDS-1:0] wr_stream;
  logic                                wr_en;
  logic                                stream_re;

  // ===========================================================================
  // Stream as seen by this cycle's consumer
  // ===========================================================================
  wry_pc_state_t                       state;
  logic             [    STREAM_W-1:0] ram_rdata;
  wry_stream_cand_t [STREAM_CANDS-1:0] ram_stream;
  logic                                forward;
  logic                                hazard;
  wry_stream_cand_t [STREAM_CANDS-1:0] stream;
  logic                                stream_live;
  logic             [       ACC_W-1:0] stream_base;

  // The PC-state select has its own copy of the read index, so the wide mux
  // tree does not load the index that the next-read compares start from.
  assign state = pc_state_i[state_idx_q];

  // The newest write is forwarded whole. The write before it met this read in
  // the array, so a read of that entry is retried instead. Writes of one
  // entry are at least three cycles apart, so the two cases never meet, and
  // the hazard and pred_ready_o stay clear of the pc_state_i mux.
  assign forward = wr_valid && wr_idx == read_idx_q && wr_gen == state.gen && state.valid;
  assign hazard  = (pool_valid_q && pool_write_q && pool_q.hdr.idx == read_idx_q) ||
                   (order_valid && order_idx == read_idx_q) ||
                   (last_write_valid_q && last_write_idx_q == read_idx_q);

  assign ram_stream = ram_rdata;
  assign stream = forward ? wr_stream : ram_stream;
  assign stream_live = forward || state.stream_live;
  assign stream_base = forward ? wr_base : state.stream_base;

  // ===========================================================================
  // Consumers
  // ===========================================================================
  logic            trig_urgent;
  logic            row_turn;
  logic            row_in;
  logic            take_row;
  logic            take_hold;
  logic            take_trig;
  logic            trig_owned;
  logic            to_hold;
  logic            row_old;
  logic            merge_go;
  wry_pred_rsp_t   rsp;
  wry_batch_trig_t trig_head;

  assign trig_urgent  = trig_count_q >= TRIG_CNT_W'(TRIG_URGENT) ||
                        (trig_count_q != '0 && trig_old_q[trig_rd_ptr_q]);
  // A row on its turn is taken past urgent triggers, into the hold register
  // unless its own read is back, and the hold read then goes first. No merge
  // can start while the row waits, so by its turn the hold is empty and every
  // hazard has cleared, and the row is taken in its first turn cycle.
  assign row_turn = row_wait_q == ROW_WAIT_W'(ROW_TURN);
  assign pred_ready_o = !hold_valid_q && (!trig_urgent || row_turn) &&
                        !(read_kind_q == READ_ROW && hazard);

  assign row_in = pred_valid_i && pred_ready_o;
  assign take_row = row_in && read_kind_q == READ_ROW && pred_i.pc.idx == read_idx_q;
  assign take_hold = read_kind_q == READ_HOLD && hold_valid_q && !hazard;
  assign take_trig = read_kind_q == READ_TRIG && trig_count_q != '0 && !hazard;
  assign to_hold = row_in && !take_row;
  assign rsp = take_hold ? hold_q : pred_i;
  assign trig_head = trig_mem_q[trig_rd_ptr_q];
  assign trig_owned = state.valid && state.gen == trig_head.gen;

  // A row whose predict was issued before the latest entry into sampled mode
  // is consumed without a merge or a record. The PC table never reuses a
  // stamp while a row carrying it is outstanding.
  assign row_old = rsp.pc.stamp != stamp_i;
  assign merge_go = (take_row || take_hold) && !row_old;

  // ===========================================================================
  // Merge checks and shifts
  // ===========================================================================
  logic               [KEY_SLOTS-1:0] key_match;
  logic                               key_listed;
  logic                               stale;
  logic                               tag_miss;
  logic                               merge_ok;
  logic               [    ACC_W-1:0] age;
  logic               [    ACC_W-1:0] since_base;
  logic               [    ACC_W-1:0] since_trig;
  logic                               base_later;
  logic               [    ACC_W-1:0] trig_acc;
  logic                               pool_live;
  logic               [    ACC_W-1:0] shift;
  wry_merge_outcome_e                 outcome;

  always_comb begin
    for (int s = 0; s < KEY_SLOTS; s++) begin
      key_match[s] = keys_rd_data_i[s].valid && keys_rd_data_i[s].line == rsp.pc.key_line &&
                     keys_rd_data_i[s].acc == rsp.pc.key_acc;
    end
  end

  assign key_listed = |key_match;

  assign stale      = !state.valid || state.gen != rsp.pc.gen || !key_listed;
  assign tag_miss   = !rsp.tag_ok;
  assign merge_ok   = merge_go && !stale && !tag_miss;
  assign age        = state.acc - ACC_W'(1) - rsp.pc.key_acc;
  assign outcome    = stale ? MERGE_STALE : (tag_miss ? MERGE_TAG_MISS : MERGE_DONE);

  // A trigger that finds the stream written after its own count pools at the
  // stream's base, because positions before the base are no longer known.
  assign since_base = state.acc - stream_base;
  assign since_trig = state.acc - trig_head.acc;
  assign base_later = pool_live && since_base < since_trig;

  // A stream can die of age while a trigger waits, yet still hold the
  // candidates due at the trigger's count. The trigger therefore keeps its own
  // live flag, set when the stream was live at the push or written since.
  assign pool_live  = stream_live || (!merge_go && trig_live_q[trig_rd_ptr_q]);
  assign trig_acc   = base_later ? stream_base : trig_head.acc;
  assign shift      = merge_go ? since_base : trig_acc - stream_base;

  wry_cand_t [MERGE_CANDS-1:0] merged;

  wry_combine_merge #(
      .VOTE_EN(VOTE_EN)
  ) u_merge (
      .stream_i     (stream),
      .stream_live_i(pool_live),
      .shift_i      (shift),
      .row_en_i     (merge_go),
      .entry_i      (rsp.row.entry),
      .age_i        (age),
      .hist_i       (cfg_i.hist),
      .cand_o       (merged)
  );

  // ===========================================================================
  // Pool and observation registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_valid_q <= 1'b0;
      pool_write_q <= 1'b0;
      obs_valid_q  <= 1'b0;
    end else begin
      pool_valid_q <= (merge_ok || (take_trig && trig_owned)) && !sampled_i;
      pool_write_q <= merge_ok;
      obs_valid_q  <= merge_go && !sampled_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_go || take_trig) begin
      pool_q.hdr.idx         <= read_idx_q;
      pool_q.hdr.acc         <= merge_go ? state.acc : trig_acc;
      pool_q.hdr.seq         <= merge_go ? rsp.seq : trig_head.seq;
      pool_q.hdr.part        <= merge_go ? rsp.part : state.part;
      pool_q.hdr.ns          <= merge_go ? rsp.ns : state.ns;
      pool_q.hdr.xlat        <= state.xlat;
      pool_q.hdr.ctx         <= {state.ctx_hi, read_idx_q[PC_IDX_W-1:PC_WAY_W]};
      pool_q.hdr.after_merge <= merge_go;
      pool_q.cand            <= merged;
      pool_gen_q             <= state.gen;
    end
    if (merge_go) begin
      obs_q.xlat    <= rsp.xlat;
      obs_q.idx     <= read_idx_q;
      obs_q.seq     <= rsp.seq;
      obs_q.age     <= age;
      obs_q.hit     <= rsp.hit;
      obs_q.outcome <= outcome;
      key_match_q   <= key_match;
    end
  end

  // ===========================================================================
  // Merge record delay
  // ===========================================================================
  // A merge record leaves together with its merge batch, so the records seen
  // before a batch record are exactly the merges that batch pooled after.
  logic           [RANK_DEPTH-1:0] record_valid_q;
  wry_obs_merge_t [RANK_DEPTH-1:0] record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
    end else begin
      record_valid_q <= {record_valid_q[RANK_DEPTH-2:0], obs_valid_q} & {RANK_DEPTH{!sampled_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    record_q <= {record_q[RANK_DEPTH-2:0], obs_q};
  end

  // ===========================================================================
  // Hold register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (sampled_i) begin
      hold_valid_q <= 1'b0;
    end else if (to_hold) begin
      hold_valid_q <= 1'b1;
    end else if (take_hold) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (to_hold) hold_q <= pred_i;
  end

  // ===========================================================================
  // Row turn
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wait_q <= '0;
    end else if (sampled_i || !pred_valid_i || pred_ready_o) begin
      row_wait_q <= '0;
    end else if (!row_turn) begin
      row_wait_q <= row_wait_q + ROW_WAIT_W'(1);
    end
  end

  // ===========================================================================
  // Trigger queue
  // ===========================================================================
  logic trig_push;

  assign trig_push = trig_valid_i && !sampled_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_rd_ptr_q <= '0;
      trig_wr_ptr_q <= '0;
      trig_count_q  <= '0;
    end else if (sampled_i) begin
      trig_rd_ptr_q <= '0;
      trig_wr_ptr_q <= '0;
      trig_count_q  <= '0;
    end else begin
      if (trig_push) trig_wr_ptr_q <= trig_wr_ptr_q + TRIG_PTR_W'(1);
      if (take_trig) trig_rd_ptr_q <= trig_rd_ptr_q + TRIG_PTR_W'(1);
      trig_count_q <= trig_count_q + TRIG_CNT_W'(trig_push) - TRIG_CNT_W'(take_trig);
    end
  end

  // Each entry counts its own wait from its push, so the head is urgent once
  // the oldest trigger has waited TRIG_WAIT_MAX cycles, however long it stood
  // behind others. The old flag is registered to keep pred_ready_o short.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < TRIG_DEPTH; q++) trig_age_q[q] <= '0;
      trig_old_q <= '0;
    end else begin
      for (int q = 0; q < TRIG_DEPTH; q++) begin
        if (trig_push && trig_wr_ptr_q == TRIG_PTR_W'(q)) begin
          trig_age_q[q] <= '0;
          trig_old_q[q] <= 1'b0;
        end else if (trig_age_q[q] != TRIG_WAIT_W'(TRIG_WAIT_MAX)) begin
          trig_age_q[q] <= trig_age_q[q] + TRIG_WAIT_W'(1);
          trig_old_q[q] <= trig_age_q[q] == TRIG_WAIT_W'(TRIG_WAIT_MAX - 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (trig_push) begin
      trig_mem_q[trig_wr_ptr_q] <= trig_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_live_q <= '0;
    end else begin
      for (int q = 0; q < TRIG_DEPTH; q++) begin
        if (wr_en && trig_mem_q[q].idx == wr_idx) trig_live_q[q] <= 1'b1;
      end
      if (trig_push) begin
        trig_live_q[trig_wr_ptr_q] <= pc_state_i[trig_i.idx].stream_live ||
                                      (wr_en && wr_idx == trig_i.idx);
      end
    end
  end

  // ===========================================================================
  // Next stream read
  // ===========================================================================
  read_kind_e                read_kind_d;
  logic       [PC_IDX_W-1:0] read_idx_d;
  logic                      hold_next;
  logic                      trig_next;
  logic       [PC_IDX_W-1:0] trig_next_idx;

  assign hold_next     = (hold_valid_q && !take_hold) || to_hold;
  assign trig_next     = take_trig ? trig_count_q > TRIG_CNT_W'(1) : trig_count_q != '0;
  assign trig_next_idx = take_trig ? trig_mem_q[trig_rd_ptr_q+TRIG_PTR_W'(1)].idx : trig_head.idx;

  // Read select
  logic sel_hold;
  logic sel_urgent;
  logic sel_row;
  logic sel_next;
  logic sel_trig;

  assign sel_hold   = hold_next;
  assign sel_urgent = !sel_hold && trig_urgent && trig_next;
  assign sel_row    = !sel_hold && !sel_urgent && pred_valid_i && !pred_ready_o;
  assign sel_next   = !sel_hold && !sel_urgent && !sel_row && pred_next_valid_i;
  assign sel_trig   = !sel_hold && !sel_urgent && !sel_row && !sel_next && trig_next;

  // The stream macros take the priority mux below, and the index registers
  // and the PC-table key read take the AND-OR copy after it, because each
  // macro address bit drives 22 pins that the mapper does not size for. The
  // copies differ in idle cycles, so synthesis cannot merge them.
  always_comb begin
    read_kind_d = READ_IDLE;
    read_idx_d  = pred_next_idx_i;
    if (hold_next) begin
      read_kind_d = READ_HOLD;
      read_idx_d  = to_hold ? pred_i.pc.idx : hold_q.pc.idx;
    end else if (trig_urgent && trig_next) begin
      read_kind_d = READ_TRIG;
      read_idx_d  = trig_next_idx;
    end else if (pred_valid_i && !pred_ready_o) begin
      read_kind_d = READ_ROW;
      read_idx_d  = pred_i.pc.idx;
    end else if (pred_next_valid_i) begin
      read_kind_d = READ_ROW;
      read_idx_d  = pred_next_idx_i;
    end else if (trig_next) begin
      read_kind_d = READ_TRIG;
      read_idx_d  = trig_next_idx;
    end
  end

  logic [PC_IDX_W-1:0] hold_idx;
  logic [PC_IDX_W-1:0] reg_idx_d;
  logic                reg_read_d;

  assign hold_idx   = to_hold ? pred_i.pc.idx : hold_q.pc.idx;
  assign reg_read_d = sel_hold || sel_urgent || sel_row || sel_next || sel_trig;
  assign reg_idx_d  = ({PC_IDX_W{sel_hold}} & hold_idx) |
                      ({PC_IDX_W{sel_urgent || sel_trig}} & trig_next_idx) |
                      ({PC_IDX_W{sel_row}} & pred_i.pc.idx) |
                      ({PC_IDX_W{sel_next}} & pred_next_idx_i) |
                      ({PC_IDX_W{!reg_read_d}} & read_idx_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_kind_q <= READ_IDLE;
      read_idx_q  <= '0;
    end else if (sampled_i) begin
      read_kind_q <= READ_IDLE;
    end else begin
      read_kind_q <= read_kind_d;
      read_idx_q  <= reg_idx_d;
    end
  end

  // Loaded only when a read starts, so synthesis cannot merge it with
  // read_idx_q. An idle cycle keeps read_idx_q, so both always agree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_idx_q <= '0;
    end else if (!sampled_i && reg_read_d) begin
      state_idx_q <= reg_idx_d;
    end
  end

  assign keys_rd_idx_o = reg_idx_d;

  // ===========================================================================
  // Cut and stream array
  // ===========================================================================
  wry_combine_cut u_cut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (sampled_i),
      .start_i      (pool_valid_q && pool_write_q && !sampled_i),
      .idx_i        (pool_q.hdr.idx),
      .base_i       (pool_q.hdr.acc),
      .gen_i        (pool_gen_q),
      .order_ctx_i  (cfg_i.order_ctx),
      .cand_i       (pool_q.cand),
      .order_valid_o(order_valid),
      .order_idx_o  (order_idx),
      .wr_valid_o   (wr_valid),
      .wr_idx_o     (wr_idx),
      .wr_base_o    (wr_base),
      .wr_gen_o     (wr_gen),
      .wr_stream_o  (wr_stream)
  );

  // A write whose entry was reallocated since its merge is dropped, so the
  // old stream never reaches the new owner. The entry select takes its own
  // copy of the write index, so the macro address pins do not load it. The
  // copy is reset, so synthesis cannot merge it with the cut's index.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_state_idx_q <= '0;
    end else if (order_valid) begin
      wr_state_idx_q <= order_idx;
    end
  end

  assign wr_en = wr_valid && pc_state_i[wr_state_idx_q].valid &&
                 pc_state_i[wr_state_idx_q].gen == wr_gen && !sampled_i;

  // The macros are written on a copy of wr_valid without the owner check,
  // which is too late for 22 write enables. A stream that the check drops
  // belongs to no live entry and is never read. The copy is held inverted to
  // keep synthesis from merging it with the cut's write valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_we_nq <= 1'b1;
    end else begin
      stream_we_nq <= !(order_valid && !sampled_i);
    end
  end

  // The read enable is a superset of the read selects, two gate levels deep,
  // because it carries 22 macro pins. A read that no consumer takes is
  // harmless, since the data are used only in a read cycle.
  assign stream_re = hold_valid_q || pred_valid_i || pred_next_valid_i || trig_count_q != '0;

  wry_ram_1r1w #(
      .DEPTH(PC_ENTRIES),
      .WIDTH(STREAM_W)
  ) u_stream (
      .clk_i  (clk_i),
      .re_i   (stream_re),
      .raddr_i(read_idx_d),
      .rdata_o(ram_rdata),
      .we_i   (!stream_we_nq),
      .waddr_i(wr_idx),
      .wmask_i({STREAM_W{1'b1}}),
      .wdata_i(wr_stream)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_valid_q <= 1'b0;
      last_write_idx_q   <= '0;
    end else begin
      last_write_valid_q <= wr_valid;
      last_write_idx_q   <= wr_idx;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign stream_wr_valid_o = wr_en;
  assign stream_wr_o.idx = wr_idx;
  assign stream_wr_o.base = wr_base;
  assign trig_count_o = trig_count_q;
  assign pool_valid_o = pool_valid_q && !sampled_i;
  assign pool_o = pool_q;
  assign obs_valid_o = record_valid_q[RANK_DEPTH-1] && !sampled_i;
  assign obs_o = record_q[RANK_DEPTH-1];
  assign pmu_o.merge_done = obs_valid_o && obs_o.outcome == MERGE_DONE;
  assign pmu_o.merge_stale = obs_valid_o && obs_o.outcome != MERGE_DONE;
  assign pmu_o.batch = pool_valid_o;
  assign key_take_valid_o = pool_valid_q && pool_write_q && !sampled_i;
  assign key_take_o.idx = pool_q.hdr.idx;
  assign key_take_o.mask = key_match_q;
  assign idle_o = !(hold_valid_q || trig_count_q != '0 || pool_valid_q || obs_valid_q ||
                    record_valid_q != '0 ||
                    order_valid || wr_valid);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  function automatic logic row_unique(input wry_row_entry_t [ROW_ENTRIES-1:0] entry);
    row_unique = 1'b1;
    for (int i = 0; i < ROW_ENTRIES; i++) begin
      for (int j = i + 1; j < ROW_ENTRIES; j++) begin
        if (entry[i].conf != '0 && entry[j].conf != '0 && entry[i].line == entry[j].line &&
            entry[i].pos == entry[j].pos) begin
          row_unique = 1'b0;
        end
      end
    end
  endfunction

  function automatic logic stream_sane(input wry_stream_cand_t [STREAM_CANDS-1:0] cands);
    stream_sane = 1'b1;
    for (int i = 0; i < STREAM_CANDS; i++) begin
      if (cands[i].valid && (cands[i].pos == '0 || cands[i].pos > CPOS_W'(MAX_HIST))) begin
        stream_sane = 1'b0;
      end
      for (int j = i + 1; j < STREAM_CANDS; j++) begin
        if (cands[i].valid && cands[j].valid && cands[i].line == cands[j].line &&
            cands[i].pos == cands[j].pos) begin
          stream_sane = 1'b0;
        end
      end
    end
  endfunction

`ifndef SYNTHESIS
  // Checker state
  logic [      1:0] rows_pending_q;
  logic             sampled_last_q;
  logic [GEN_W-1:0] trig_gen_lag;

  // Offered row age
  localparam int unsigned ROW_AGE_W = $clog2(ROW_WAIT_MAX + 1);
  logic [ROW_AGE_W-1:0] row_age_q;

  // Old rows taken
  logic [RANK_DEPTH:0] old_taken_q;

  assign trig_gen_lag = pc_state_i[trig_i.idx].gen - trig_i.gen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_pending_q <= '0;
      sampled_last_q <= 1'b0;
      row_age_q      <= '0;
      old_taken_q    <= '0;
    end else begin
      rows_pending_q <= sampled_i ? '0 : rows_pending_q + 2'(row_in) - 2'(take_row) - 2'(take_hold);
      sampled_last_q <= sampled_i;
      old_taken_q    <= {old_taken_q[RANK_DEPTH-1:0], (take_row || take_hold) && row_old};
      if (sampled_i || !pred_valid_i || pred_ready_o) begin
        row_age_q <= '0;
      end else if (row_age_q != ROW_AGE_W'(ROW_WAIT_MAX)) begin
        row_age_q <= row_age_q + ROW_AGE_W'(1);
      end
    end
  end
`endif

  // A row that waits is held stable, except that sampled mode withdraws it.
  `WRY_ASSERT(a_pred_stable,
              (pred_valid_i && !pred_ready_o) |=> (sampled_i || (pred_valid_i && $stable(pred_i))))
  `WRY_ASSERT(a_pred_row_unique, (pred_valid_i && pred_i.tag_ok) |-> row_unique(pred_i.row.entry))
  `WRY_ASSERT(a_row_turn_taken, (pred_valid_i && row_turn) |-> pred_ready_o)
  `WRY_ASSERT(a_row_wait_bound, pred_valid_i |-> row_age_q < ROW_AGE_W'(ROW_WAIT_MAX))
  `WRY_ASSERT(a_trig_no_overflow,
              trig_push |-> (trig_count_q < TRIG_CNT_W'(TRIG_DEPTH) || take_trig))
  `WRY_ASSERT(a_trig_count, trig_count_q <= TRIG_CNT_W'(TRIG_DEPTH))
  `WRY_ASSERT(a_state_idx_copy, state_idx_q == read_idx_q)
  `WRY_ASSERT(a_wr_state_idx_copy, wr_valid |-> wr_state_idx_q == wr_idx)
  `WRY_ASSERT(a_stream_we_copy, wr_valid == !stream_we_nq)
  `WRY_ASSERT(a_read_idx_copy, reg_read_d |-> reg_idx_d == read_idx_d)
  `WRY_ASSERT(a_read_kind_copy, reg_read_d == (read_kind_d != READ_IDLE))
  `WRY_ASSERT(a_read_enabled, reg_read_d |-> stream_re)
  `WRY_ASSERT(a_hold_read,
              hold_valid_q |-> (read_kind_q == READ_HOLD && read_idx_q == hold_q.pc.idx))
  `WRY_ASSERT(a_rows_balanced, rows_pending_q == 2'(hold_valid_q))
  `WRY_ASSERT(a_trig_owner_recent, trig_push |-> (trig_gen_lag inside {GEN_W'(0), GEN_W'(1)}))
  `WRY_ASSERT(a_write_spacing, !(wr_valid && last_write_valid_q && wr_idx == last_write_idx_q))

  // The PC table marks a taken slot at the edge after the take. A merged
  // row's pool-stage hazard keeps every read of its entry from being judged
  // before that edge.
  `WRY_ASSERT(a_take_before_judge,
              (pool_valid_q && pool_write_q) |-> !(merge_go && read_idx_q == key_take_o.idx))
  `WRY_ASSERT(a_stream_write_sane, wr_en |-> stream_sane(wr_stream))
  `WRY_ASSERT(a_no_output_after_sampled,
              sampled_last_q |-> !(pool_valid_o || obs_valid_o || stream_wr_valid_o))
  `WRY_ASSERT(a_old_row_no_batch, old_taken_q[0] |-> !(pool_valid_o || key_take_valid_o))
  `WRY_ASSERT(a_old_row_no_record, old_taken_q[RANK_DEPTH] |-> !obs_valid_o)
  `WRY_ASSERT_KNOWN(a_ready_known, pred_ready_o)
  `WRY_ASSERT_KNOWN(a_pool_valid_known, pool_valid_o)

endmodule
