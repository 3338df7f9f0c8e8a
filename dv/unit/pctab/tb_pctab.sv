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
  logic                             pred_done;
  logic            [    PART_W-1:0] pred_done_part;
  logic            [   STAMP_W-1:0] pred_done_stamp;
  logic            [  NUM_PART-1:0] walk_done;
  logic                             flt_clear;
  logic            [   STAMP_W-1:0] stamp;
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
  logic                             req_wait;
  wry_pc_state_t   [PC_ENTRIES-1:0] pc_state;
  logic            [  PC_IDX_W-1:0] keys_idx;
  wry_key_slot_t   [ KEY_SLOTS-1:0] keys_data;
  logic                             swr_valid;
  wry_stream_wr_t                   swr;
  logic                             trig_valid;
  wry_batch_trig_t                  trig;
  logic            [TRIG_CNT_W-1:0] trig_count;
  logic                             take_valid;
  wry_key_take_t                    take;
  logic            [  NUM_PART-1:0] part_busy;
  logic                             obs_valid;
  wry_obs_acc_t                     obs;
  wry_pmu_pctab_t                   pmu;
  logic            [ REQ_CNT_W-1:0] req_count;
  logic                             xreq_valid;
  logic                             xreq_ready;
  wry_md_req_t                      xreq;
  logic                             xreq_first;
  logic          [XSHARE_CNT_W-1:0] xlat_done;
  logic                             xlat_mdpf_sent;
  logic                             xlat_room;
  logic          [XSHARE_CNT_W-1:0] xlat_inflight;
  logic                             pq_ready;
  logic                             pq_member_valid;
  logic                             pq_member;

  wry_pctab u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .sampled_i         (sampled),
      .pred_done_i       (pred_done),
      .pred_done_part_i  (pred_done_part),
      .pred_done_stamp_i (pred_done_stamp),
      .walk_done_i       (walk_done),
      .flt_clear_i       (flt_clear),
      .stamp_o           (stamp),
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
      .md_req_wait_o     (req_wait),
      .req_count_o       (req_count),
      .xreq_valid_o      (xreq_valid),
      .xreq_ready_i      (xreq_ready),
      .xreq_o            (xreq),
      .xreq_first_o      (xreq_first),
      .xlat_done_i       (xlat_done),
      .xlat_mdpf_sent_i  (xlat_mdpf_sent),
      .xlat_room_o       (xlat_room),
      .xlat_inflight_o   (xlat_inflight),
      .pc_state_o        (pc_state),
      .keys_rd_idx_i     (keys_idx),
      .keys_rd_data_o    (keys_data),
      .stream_wr_valid_i (swr_valid),
      .stream_wr_i       (swr),
      .trig_valid_o      (trig_valid),
      .trig_o            (trig),
      .trig_count_i      (trig_count),
      .key_take_valid_i  (take_valid),
      .key_take_i        (take),
      .part_busy_o       (part_busy),
      .obs_acc_valid_o   (obs_valid),
      .obs_acc_o         (obs),
      .pmu_o             (pmu)
  );

  wry_keyflt u_keyflt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .clear_i          (flt_clear),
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
  // Shedding rule of the request queue: with f entries free at the start of
  // a cycle, the predict of the access in the key stage enters when f >= 1
  // and its training, queued after it, when two entries are still free.
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned TRAIN_RESERVE = 2;

  // Translation share: a translation predict or training is queued when the
  // requests in flight at the start of the cycle, plus the translation
  // requests pushed ahead of it in the cycle, number fewer than 4.
  localparam int unsigned SHARE = 4;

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
  bit                             m_key_taken     [PC_ENTRIES] [ KEY_SLOTS];
  bit                             m_key_rewritten [PC_ENTRIES] [ KEY_SLOTS];
  bit              [  LINE_W-1:0] m_hist_line     [PC_ENTRIES] [RING_DEPTH];
  bit                             m_hist_key      [PC_ENTRIES] [RING_DEPTH];
  bit                             m_hist_new      [PC_ENTRIES] [RING_DEPTH];
  bit              [         2:0] m_plru          [   PC_SETS];
  logic                           exp_insert_valid;
  wry_flt_hash_t                  exp_insert;
  bit                             last_insert_valid;
  wry_flt_hash_t                  last_insert_hash;
  bit              [  LINE_W-1:0] pending_new_line[$];

  // Stamps: a predict issued after sampled mode takes the lowest value from
  // 1 to 3 that is not current and that no outstanding predict carries.
  typedef struct {
    bit [PART_W-1:0]  part;
    bit [STAMP_W-1:0] stamp;
    int               entry;
    bit               held;
  } issued_t;

  int                             m_stamp;
  bit                             m_due;
  int                             m_out           [NUM_PART] [4];
  int                             m_entries;
  int                             m_entry_of      [int];
  issued_t                        issued          [$];
  int                             n_shed_stamp;
  int                             n_returned;
  int                             n_old_checks;
  int                             n_old_four;
  bit                             m_due_seen;
  bit                             sampled_prev;

  // Trigger queue of the combiner: its count at the start of a cycle, the
  // trigger the PC table pushes at the end of it, and the pops
  int                             m_trig_count;
  bit                             m_trig_push;
  int                             trig_pop_pct;
  int                             trig_hold_permille;
  int                             trig_hold_left;
  bit                             exp_shed_batch;
  int                             n_shed_batch;
  int                             n_pmu_shed_batch;
  int                             n_trig_last_place;
  int                             n_shed_one_place;
  int                             n_shed_full;

  // Key-slot takes. A row takes its slots when it merges, in event order
  // ahead of the access in the key stage of that cycle. The combiner gives
  // the take one cycle later, and the slots read as taken from the cycle
  // after that.
  typedef struct {
    bit                 valid;
    int                 idx;
    bit [KEY_SLOTS-1:0] mask;
  } take_t;

  take_t                          take_merge;
  take_t                          take_given;
  int                             take_pct;
  int                             n_take;
  int                             n_take_multi;
  int                             n_take_read_invalid;
  int                             n_take_read_again;
  int                             n_take_write_same;
  int                             n_take_write_merge;
  int                             n_take_realloc;

  wry_md_req_t                    exp_req         [         $];
  wry_md_req_t                    exp_xreq        [         $];
  logic                           exp_trig_valid;
  wry_batch_trig_t                exp_trig;
  logic                           exp_obs_valid;
  wry_obs_acc_t                   exp_obs;
  bit                             b_valid;
  wry_event_t                     b_ev;

  // Translation traffic and the metadata cache's side of the share. Popped
  // translation requests and sent metadata prefetches wait in x_out and
  // x_mdpf_out until they are reported done, from the cycle after they
  // started at the earliest.
  int                             xlat_pct;
  int                             xready_pct;
  bit                             xready_wait_data;
  int                             row_size;
  int                             xdone_pct;
  int                             xhold_permille;
  int                             x_hold_left;
  int                             mdpf_pct;
  int                             x_out;
  int                             x_mdpf_out;
  int                             reset_permille;

  int                             m_free;
  int                             m_inflight;
  int                             m_xpush;
  int                             exp_share_shed;
  bit                             m_c_valid;
  bit              [  PART_W-1:0] m_c_part;
  bit                             m_clear_pending;
  int                             n_clear;
  int                             n_clear_flag;
  int                             n_clear_drop_insert;
  int                             clear_pct;

  int                             errors;
  int                             n_err_keys;
  int                             n_err_trig;
  int                             n_err_record;
  int                             n_err_record_shed_batch;
  int                             n_err_shed_pulse;
  int                             n_events;
  int                             n_events_xlat;
  int                             n_pmu_x_trained;
  int                             n_pmu_share_shed;
  int                             n_share_shed;
  int                             n_share_shed_predict;
  int                             n_share_shed_train;
  int                             n_share_shed_train_new;
  int                             n_share_shed_after_push;
  int                             n_share_shed_with_done;
  int                             n_push_with_done;
  int                             n_xlat_predict;
  int                             n_xlat_train;
  int                             n_xlat_shed_stamp;
  int                             n_xreq_taken;
  int                             n_share_full_data_queued;
  int                             n_data_full_xlat_queued;
  int                             n_both_classes_one_hash;
  int                             n_mdpf_sent;
  int                             n_mdpf_refused;
  int                             n_reset_in_flight;
  int                             n_err_xlat;
  int                             n_err_order;
  int                             n_data_held;
  int                             n_xlat_in_place;

  // Translation head age, as the metadata cache sees it. x_head_age counts
  // every cycle of the head, and x_head_free only those in which no older
  // data request of its row is queued.
  localparam int XLAT_AGE = 32;

  int                             x_head_age;
  int                             x_head_free;
  int                             x_head_free_max;
  int                             data_busy_run;
  int                             data_busy_run_max;
  int                             n_err_first;
  int                             n_xlat_aged;
  int                             n_xlat_aged_held;
  int                             n_keys;
  int                             n_new;
  int                             n_predict;
  int                             n_train;
  int                             n_alloc;
  int                             n_trig;
  int                             n_same_pc;
  int                             n_shed_predict;
  int                             n_shed_train;
  int                             n_shed_train_new;
  int                             n_insert;
  int                             n_insert_next;
  int                             n_new_not_member;
  int                             n_sampled_in_class;
  int                             n_sampled_out_class;
  int                             n_sampled_train_class;
  int                             n_sampled_train_new;
  int                             n_sampled_skip_member;
  int                             n_not_ready;
  int                             n_pmu_access;
  int                             n_pmu_predict;
  int                             n_pmu_train;
  int                             n_pmu_alloc;
  int                             n_pmu_shed_predict;
  int                             n_pmu_shed_train;
  int                             n_pmu_shed_train_new;
  int                             n_pmu_key;
  int                             n_pmu_new;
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
      for (int s = 0; s < KEY_SLOTS; s++) begin
        m_key_valid[e][s]     = 1'b0;
        m_key_taken[e][s]     = 1'b0;
        m_key_rewritten[e][s] = 1'b0;
      end
    end
    for (int s = 0; s < PC_SETS; s++) m_plru[s] = '0;
    m_trig_count     = 0;
    m_trig_push      = 1'b0;
    trig_hold_left   = 0;
    exp_shed_batch   = 1'b0;
    take_merge.valid = 1'b0;
    take_given.valid = 1'b0;

    exp_insert_valid  = 1'b0;
    last_insert_valid = 1'b0;
    pending_new_line.delete();
    m_stamp   = 1;
    m_due     = 1'b0;
    m_entries = 0;
    m_due_seen = 1'b0;
    sampled_prev = 1'b0;
    foreach (m_out[p, v]) m_out[p][v] = 0;
    m_entry_of.delete();
    issued.delete();
    exp_req.delete();
    exp_xreq.delete();
    m_inflight     = 0;
    m_xpush        = 0;
    exp_share_shed = 0;
    m_c_valid      = 1'b0;
    m_c_part       = '0;
    x_out          = 0;
    x_mdpf_out     = 0;
    x_hold_left    = 0;
    exp_trig_valid = 1'b0;
    exp_obs_valid  = 1'b0;
    b_valid        = 1'b0;
    m_free         = QUEUE_DEPTH;
    last_idx       = -1;
    m_clear_pending = 1'b0;
  endfunction

  // Totals that the PMU pulses are compared against. A reset right after the
  // key stage loses the pulses of that access, so the totals are taken back.
  int saved_totals[12];

  function automatic void save_totals();
    saved_totals = '{n_events, n_events_xlat, n_predict, n_train, n_alloc, n_shed_predict,
                     n_shed_train, n_shed_train_new, n_keys, n_new, n_shed_batch, n_share_shed};
  endfunction

  function automatic void restore_totals();
    n_events         = saved_totals[0];
    n_events_xlat    = saved_totals[1];
    n_predict        = saved_totals[2];
    n_train          = saved_totals[3];
    n_alloc          = saved_totals[4];
    n_shed_predict   = saved_totals[5];
    n_shed_train     = saved_totals[6];
    n_shed_train_new = saved_totals[7];
    n_keys           = saved_totals[8];
    n_new            = saved_totals[9];
    n_shed_batch     = saved_totals[10];
    n_share_shed     = saved_totals[11];
  endfunction

  function automatic bit in_class(bit [LINE_W-1:0] line);
    bit [2:0] f;
    f = line[2:0] ^ line[8:6] ^ line[14:12] ^ line[20:18] ^ line[26:24] ^ line[32:30];
    return f == 0;
  endfunction

  // Lookup and allocation
  function automatic int model_lookup(wry_event_t e);
    int                set;
    int                way;
    bit [PC_TAG_W-1:0] tag;
    int                idx;

    set = int'(e.ev.pc_hash[PC_SET_W-1:0]);
    tag = {e.xlat, e.ev.pc_hash[PC_HASH_W-1:PC_SET_W], e.ev.part, e.ev.ns};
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
      for (int s = 0; s < KEY_SLOTS; s++) begin
        if (m_key_taken[idx][s]) n_take_realloc++;
        m_key_valid[idx][s]     = 1'b0;
        m_key_taken[idx][s]     = 1'b0;
        m_key_rewritten[idx][s] = 1'b0;
      end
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

  // Training of the key H accesses back, queued after the predict of the
  // same access. A new key enters the filter when its training is queued.
  function automatic bit model_train(wry_event_t e, int idx, int i, bit predict_pushed);
    int          hist;
    int          k;
    bit          shed;
    wry_md_req_t r;

    hist = int'(cfg.hist);
    k    = (i - hist) % RING_DEPTH;
    shed = 1'b0;
    if (i >= hist && m_hist_key[idx][k] &&
        (!sampled || m_hist_new[idx][k] || in_class(m_hist_line[idx][k]))) begin
      bit [LINE_W-1:0] kline;
      kline = m_hist_line[idx][k];
      if (sampled && m_hist_new[idx][k]) n_sampled_train_new++;
      if (sampled && in_class(kline)) n_sampled_train_class++;
      if (e.xlat ? (m_inflight + m_xpush < int'(SHARE)) :
                   (m_free - int'(predict_pushed) >= int'(TRAIN_RESERVE))) begin
        r             = '0;
        r.xlat        = e.xlat;
        r.op          = MD_TRAIN;
        r.part        = e.ev.part;
        r.ns          = e.ev.ns;
        r.row         = wry_row_index(kline, e.ev.ns, e.xlat, cfg.part_size[e.ev.part]);
        r.key_tag     = wry_key_tag(kline, e.ev.ns, e.xlat);
        r.new_key     = m_hist_new[idx][k];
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
        if (e.xlat) begin
          exp_xreq.push_back(r);
          m_xpush++;
          n_xlat_train++;
          if (m_free < int'(TRAIN_RESERVE)) n_data_full_xlat_queued++;
        end else begin
          exp_req.push_back(r);
          if (m_inflight + m_xpush >= int'(SHARE)) n_share_full_data_queued++;
        end
        n_train++;
        if (m_hist_new[idx][k]) begin
          exp_insert_valid = 1'b1;
          exp_insert       = wry_flt_hash(kline, e.ev.part, e.ev.ns, e.xlat);
          m_flt.insert(exp_insert);
          n_insert++;
          last_insert_valid = 1'b1;
          last_insert_hash  = exp_insert;
          for (int q = pending_new_line.size() - 1; q >= 0; q--) begin
            if (pending_new_line[q] == kline) pending_new_line.delete(q);
          end
        end
      end else begin
        shed = 1'b1;
        if (m_hist_new[idx][k]) n_shed_train_new++;
        else n_shed_train++;
        if (e.xlat) begin
          exp_share_shed++;
          n_share_shed_train++;
          if (m_hist_new[idx][k]) n_share_shed_train_new++;
          if (predict_pushed) n_share_shed_after_push++;
        end
      end
    end else if (i >= hist && m_hist_key[idx][k] && sampled) begin
      n_sampled_skip_member++;
    end
    return shed;
  endfunction

  // Key stage: lookup, key decision, history, predict, training, batch
  // counter and the access record
  function automatic void model_key_stage(wry_event_t e);
    int            idx;
    int            i;
    bit            member;
    bit            key;
    bit            is_new;
    bit            predict_pushed;
    bit            room;
    bit            shed_predict;
    bit            shed_train;
    wry_flt_hash_t h;
    wry_md_req_t   r;

    idx    = model_lookup(e);
    i      = m_count[idx];
    h      = wry_flt_hash(e.ev.line, e.ev.part, e.ev.ns, e.xlat);
    member = m_flt.query(h);
    if (last_insert_valid && last_insert_hash == h) begin
      n_insert_next++;
      if (!member) begin
        errors++;
        $display("%0t: model: line inserted by the access before is no member", $time);
      end
    end
    last_insert_valid = 1'b0;
    foreach (pending_new_line[q]) begin
      if (pending_new_line[q] == e.ev.line && !member) n_new_not_member++;
    end
    key    = 1'b0;
    is_new = 1'b0;
    if (member) begin
      key = 1'b1;
      m_sparse[idx] = 0;
    end else begin
      m_sparse[idx]++;
      if (m_sparse[idx] >= int'(cfg.sparsity)) begin
        m_sparse[idx] = 0;
        if (!sampled || in_class(e.ev.line)) begin
          key    = 1'b1;
          is_new = 1'b1;
          pending_new_line.push_back(e.ev.line);
          if (pending_new_line.size() > 32) void'(pending_new_line.pop_front());
        end
        if (sampled && in_class(e.ev.line)) n_sampled_in_class++;
        if (sampled && !in_class(e.ev.line)) n_sampled_out_class++;
      end
    end

    m_hist_line[idx][i%RING_DEPTH] = e.ev.line;
    m_hist_key[idx][i%RING_DEPTH]  = key;
    m_hist_new[idx][i%RING_DEPTH]  = is_new;
    if (key) begin
      int slot;
      slot = m_key_count[idx] % KEY_SLOTS;
      if (take_given.valid && take_given.idx == idx && take_given.mask[slot]) n_take_write_same++;
      if (take_merge.valid && take_merge.idx == idx && take_merge.mask[slot]) n_take_write_merge++;
      if (m_key_taken[idx][slot]) m_key_rewritten[idx][slot] = 1'b1;
      m_key_taken[idx][slot] = 1'b0;
      m_key_valid[idx][slot] = 1'b1;
      m_key_line[idx][slot]  = e.ev.line;
      m_key_acc[idx][slot]   = ACC_W'(i);
      m_key_count[idx]++;
      n_keys++;
      if (is_new) n_new++;
    end

    predict_pushed = 1'b0;
    shed_predict   = 1'b0;
    if (key && !sampled) begin
      int  stamp_new;
      bit  stamp_ok;
      stamp_new = 0;
      for (int v = 3; v >= 1; v--) begin
        bit free;
        free = v != m_stamp;
        for (int p = 0; p < NUM_PART; p++) if (m_out[p][v] != 0) free = 1'b0;
        if (free) stamp_new = v;
      end
      stamp_ok = !m_due || stamp_new != 0;
      room     = e.xlat ? m_inflight < int'(SHARE) : m_free >= 1;
      if (room && !stamp_ok) begin
        n_shed_stamp++;
        if (e.xlat) n_xlat_shed_stamp++;
      end
      if (e.xlat && !room) begin
        exp_share_shed++;
        n_share_shed_predict++;
      end
      if (room && stamp_ok) begin
        if (m_due) begin
          m_stamp = stamp_new;
          m_due   = 1'b0;
        end
        m_out[e.ev.part][m_stamp]++;
        m_entry_of[int'(e.seq)] = m_entries;
        r             = '0;
        r.xlat        = e.xlat;
        r.op          = MD_PREDICT;
        r.part        = e.ev.part;
        r.ns          = e.ev.ns;
        r.row         = wry_row_index(e.ev.line, e.ev.ns, e.xlat, cfg.part_size[e.ev.part]);
        r.key_tag     = wry_key_tag(e.ev.line, e.ev.ns, e.xlat);
        r.new_key     = is_new;
        r.epoch       = e.epoch;
        r.seq         = e.seq;
        r.pc.idx      = PC_IDX_W'(idx);
        r.pc.gen      = m_gen[idx];
        r.pc.key_line = e.ev.line;
        r.pc.key_acc  = ACC_W'(i);
        r.hist        = cfg.hist;
        r.pc.stamp    = STAMP_W'(m_stamp);
        if (e.xlat) begin
          exp_xreq.push_back(r);
          m_xpush++;
          n_xlat_predict++;
          if (m_free < 1) n_data_full_xlat_queued++;
        end else begin
          exp_req.push_back(r);
          if (m_inflight >= int'(SHARE)) n_share_full_data_queued++;
        end
        n_predict++;
        predict_pushed = 1'b1;
      end else begin
        shed_predict = 1'b1;
        n_shed_predict++;
      end
    end

    shed_train     = model_train(e, idx, i, predict_pushed);

    exp_obs_valid        = 1'b1;
    exp_obs.xlat         = e.xlat;
    exp_obs.idx          = PC_IDX_W'(idx);
    exp_obs.seq          = e.seq;
    exp_obs.filter_clear = m_clear_pending;
    if (m_clear_pending) n_clear_flag++;
    m_clear_pending = 1'b0;
    exp_obs.sampled      = sampled;
    exp_obs.shed_predict = shed_predict;
    exp_obs.shed_train   = shed_train;
    exp_obs.shed_batch   = 1'b0;

    // A trigger enters the combiner's queue only while a place is left after
    // the trigger that enters at the end of this cycle. A shed trigger still
    // restarts the batch counter.
    m_count[idx]   = i + 1;
    exp_trig_valid = 1'b0;
    if (!sampled) begin
      m_batch[idx]++;
      if (m_batch[idx] >= int'(cfg.batch)) begin
        m_batch[idx] = 0;
        if (m_trig_count + int'(m_trig_push) < int'(TRIG_DEPTH)) begin
          if (m_trig_count + int'(m_trig_push) == int'(TRIG_DEPTH) - 1) n_trig_last_place++;
          exp_trig_valid = 1'b1;
          exp_trig.idx   = PC_IDX_W'(idx);
          exp_trig.gen   = m_gen[idx];
          exp_trig.acc   = ACC_W'(i + 1);
          exp_trig.seq   = e.seq;
          n_trig++;
        end else begin
          if (m_trig_count < int'(TRIG_DEPTH)) n_shed_one_place++;
          else n_shed_full++;
          exp_obs.shed_batch = 1'b1;
          exp_shed_batch     = 1'b1;
          n_shed_batch++;
        end
      end
    end
    last_access_idx = idx;
    n_events++;
    if (e.xlat) n_events_xlat++;
    if (find_other_class(e) >= 0) n_both_classes_one_hash++;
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
  int                   stall_left;
  int                   stall_permille;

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
    if (xlat_pct != 0) e.xlat = $urandom_range(99) < xlat_pct;
    e.ev.line = ($urandom_range(99) < fresh_pct) ? LINE_W'({$urandom(), $urandom()}) :
        lines[$urandom_range(LINE_POOL-1)];
    e.seq = next_seq;
    e.epoch = EPOCH_W'($urandom_range(15));
    next_seq++;
    return e;
  endfunction

  // Entry of a PC in the model, or -1
  function automatic int model_find(wry_event_t e);
    int                set;
    bit [PC_TAG_W-1:0] tag;
    set = int'(e.ev.pc_hash[PC_SET_W-1:0]);
    tag = {e.xlat, e.ev.pc_hash[PC_HASH_W-1:PC_SET_W], e.ev.part, e.ev.ns};
    for (int w = 0; w < PC_WAYS; w++) begin
      if (m_valid[set*PC_WAYS+w] && m_tag[set*PC_WAYS+w] == tag) return set * PC_WAYS + w;
    end
    return -1;
  endfunction

  // Entry of the other class with the same PC hash or context, or -1
  function automatic int find_other_class(wry_event_t e);
    wry_event_t other;
    other      = e;
    other.xlat = ~e.xlat;
    return model_find(other);
  endfunction

  // A merge takes listed slots that are not taken, now and then two. It is
  // steered to the slot that the access in the key stage writes now, or to
  // the one the access taken now writes next, so that writes meet takes in
  // both cycles.
  function automatic take_t pick_take(bit drain);
    take_t t;
    int    choice;
    int    idx;
    int    slot;
    t.valid = 1'b0;
    t.idx   = 0;
    t.mask  = '0;
    if (drain || $urandom_range(99) >= take_pct) return t;
    choice = $urandom_range(2);
    idx    = -1;
    if (choice == 0 && b_valid) idx = model_find(b_ev);
    if (choice == 1 && ev_valid) idx = model_find(ev);
    if (idx < 0) begin
      idx = (last_access_idx >= 0 && $urandom_range(1) == 0) ? last_access_idx :
          $urandom_range(PC_ENTRIES - 1);
      choice = 2;
    end
    slot = (choice == 2) ? $urandom_range(KEY_SLOTS - 1) : m_key_count[idx] % KEY_SLOTS;
    if (!m_key_valid[idx][slot] || m_key_taken[idx][slot]) begin
      slot = -1;
      for (int s = 0; s < KEY_SLOTS; s++) begin
        if (m_key_valid[idx][s] && !m_key_taken[idx][s] && (slot < 0 || $urandom_range(1) == 0))
          slot = s;
      end
    end
    if (slot < 0) return t;
    t.valid      = 1'b1;
    t.idx        = idx;
    t.mask[slot] = 1'b1;
    if ($urandom_range(3) == 0) begin
      for (int s = 0; s < KEY_SLOTS; s++) begin
        if (m_key_valid[idx][s] && !m_key_taken[idx][s] && $urandom_range(3) == 0) t.mask[s] = 1'b1;
      end
    end
    return t;
  endfunction

  task automatic reset_dut(input int hist, input int sparsity, input int batch, input int rotate);
    rst_ni           = 1'b0;
    ev_valid         = 1'b0;
    ev               = '0;
    req_ready        = 1'b0;
    xreq_ready       = 1'b0;
    xlat_done        = '0;
    xlat_mdpf_sent   = 1'b0;
    keys_idx         = '0;
    x_head_age       = 0;
    x_head_free      = 0;
    data_busy_run    = 0;
    swr_valid        = 1'b0;
    swr              = '0;
    sampled          = 1'b0;
    pred_done        = 1'b0;
    pred_done_part   = '0;
    pred_done_stamp  = '0;
    walk_done        = '0;
    flt_clear        = 1'b0;
    trig_count       = '0;
    take_valid       = 1'b0;
    take             = '0;
    cfg              = '0;
    cfg.hist         = 4'(hist);
    cfg.sparsity     = 4'(sparsity);
    cfg.batch        = 3'(batch);
    cfg.rotate_count = 16'(rotate);
    for (int p = 0; p < NUM_PART; p++) cfg.part_size[p] = 5'(10 + 2 * p + (p == 3 ? 2 : 0));
    if (row_size >= 0) for (int p = 0; p < NUM_PART; p++) cfg.part_size[p] = 5'(row_size);
    m_flt = new(rotate);
    model_reset();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // Seq a was taken before seq b, modulo the counter width
  function automatic bit older_seq(input bit [SEQ_W-1:0] a, input bit [SEQ_W-1:0] b);
    bit [SEQ_W-1:0] diff;
    diff = b - a;
    return diff != 0 && diff < (1 << (SEQ_W - 1));
  endfunction

  // One cycle of traffic and checking. With drain set no new event starts.
  task automatic cycle(input bit drain);
    logic                fire;
    logic [PC_IDX_W-1:0] keys_idx_prev;
    int                  pick;
    bit                  trig_pop;

    @(negedge clk_i);

    // State left by the previous cycle
    for (int e = 0; e < PC_ENTRIES; e++) begin
      if (pc_state[e].valid !== m_valid[e] ||
          (m_valid[e] && (pc_state[e].gen !== m_gen[e] ||
                          pc_state[e].acc !== ACC_W'(m_count[e]) ||
                          pc_state[e].stream_live !== m_live[e] ||
                          (m_live[e] && pc_state[e].stream_base !== m_base[e]) ||
                          pc_state[e].part !== m_tag[e][2:1] ||
                          pc_state[e].ns !== m_tag[e][0] ||
                          pc_state[e].xlat !== m_tag[e][PC_TAG_W-1] ||
                          pc_state[e].ctx_hi !== m_tag[e][PC_TAG_W-2:3]))) begin
        errors++;
        if (errors < 20)
          $display("%0t: pc_state[%0d] differs: %p, model gen %0d count %0d live %b base %0d",
                   $time, e, pc_state[e], m_gen[e], m_count[e], m_live[e], m_base[e]);
      end
    end
    // A slot taken by the merge of the cycle before still reads as listed
    keys_idx_prev = keys_idx;
    for (int s = 0; s < KEY_SLOTS; s++) begin
      bit hidden;
      bit listed;
      hidden = take_merge.valid && take_merge.idx == int'(keys_idx_prev) && take_merge.mask[s];
      listed = m_key_valid[keys_idx_prev][s] && (!m_key_taken[keys_idx_prev][s] || hidden);
      if (keys_data[s].valid !== listed ||
          (m_key_valid[keys_idx_prev][s] &&
           (keys_data[s].line !== m_key_line[keys_idx_prev][s] ||
            keys_data[s].acc !== m_key_acc[keys_idx_prev][s]))) begin
        errors++;
        n_err_keys++;
        if (errors < 20)
          $display("%0t: slot %0d.%0d valid %b", $time, keys_idx_prev, s, keys_data[s].valid);
      end
      if (m_key_valid[keys_idx_prev][s] && !listed) n_take_read_invalid++;
      if (listed && m_key_rewritten[keys_idx_prev][s]) begin
        n_take_read_again++;
        m_key_rewritten[keys_idx_prev][s] = 1'b0;
      end
    end
    if (trig_valid !== exp_trig_valid || (exp_trig_valid && trig !== exp_trig)) begin
      errors++;
      n_err_trig++;
      if (errors < 20)
        $display(
            "%0t: trigger %b %p, expected %b %p", $time, trig_valid, trig, exp_trig_valid, exp_trig
        );
    end
    if (fi_valid !== exp_insert_valid || (exp_insert_valid && fi_hash !== exp_insert)) begin
      errors++;
      if (errors < 20)
        $display("%0t: filter insertion %b %p, expected %b %p", $time, fi_valid, fi_hash,
                 exp_insert_valid, exp_insert);
    end
    exp_insert_valid = 1'b0;
    if (obs_valid !== exp_obs_valid || (exp_obs_valid && obs !== exp_obs)) begin
      errors++;
      n_err_record++;
      if (exp_obs_valid && obs.shed_batch !== exp_obs.shed_batch) n_err_record_shed_batch++;
      if (errors < 20)
        $display("%0t: access record %b %p, expected %b %p", $time, obs_valid, obs,
                 exp_obs_valid, exp_obs);
    end
    if (pmu.access !== (exp_obs_valid && !exp_obs.xlat) ||
        pmu.x_trained !== (exp_obs_valid && exp_obs.xlat) ||
        pmu.x_share_shed !== 2'(exp_share_shed)) begin
      errors++;
      n_err_xlat++;
      if (errors < 20)
        $display("%0t: pmu access %b x_trained %b x_share_shed %0d, expected record %b class %b shed %0d",
                 $time, pmu.access, pmu.x_trained, pmu.x_share_shed, exp_obs_valid, exp_obs.xlat,
                 exp_share_shed);
    end
    if (pmu.x_trained) n_pmu_x_trained++;
    n_pmu_share_shed += int'(pmu.x_share_shed);
    exp_share_shed = 0;
    m_trig_push    = exp_trig_valid;
    exp_trig_valid = 1'b0;
    exp_obs_valid  = 1'b0;
    if (pmu.shed_batch !== exp_shed_batch) begin
      errors++;
      n_err_shed_pulse++;
      if (errors < 20)
        $display("%0t: batch shed pulse %b, expected %b", $time, pmu.shed_batch, exp_shed_batch);
    end
    exp_shed_batch = 1'b0;
    if (pmu.shed_batch) n_pmu_shed_batch++;
    if (pmu.access) n_pmu_access++;
    if (pmu.predict) n_pmu_predict++;
    if (pmu.train) n_pmu_train++;
    if (pmu.pc_alloc) n_pmu_alloc++;
    if (pmu.shed_predict) n_pmu_shed_predict++;
    if (pmu.shed_train) n_pmu_shed_train++;
    if (pmu.key) n_pmu_key++;
    if (pmu.key_new) n_pmu_new++;
    if (pmu.shed_train_new) n_pmu_shed_train_new++;

    if (stamp !== (m_due ? '0 : STAMP_W'(m_stamp))) begin
      errors++;
      if (errors < 20) $display("%0t: stamp %0d, expected %0d due %b", $time, stamp, m_stamp, m_due);
    end
    if (!sampled && !sampled_prev) begin
      foreach (issued[q]) begin
        if (issued[q].entry < m_entries) begin
          n_old_checks++;
          if (issued[q].entry <= m_entries - 4) n_old_four++;
          if (issued[q].stamp == stamp) begin
            errors++;
            if (errors < 20) $display("%0t: row from before entry %0d would merge", $time,
                                      issued[q].entry);
          end
        end
      end
    end
    sampled_prev = sampled;

    m_free = int'(QUEUE_DEPTH) - exp_req.size();
    if (req_count !== REQ_CNT_W'(exp_req.size())) begin
      errors++;
      if (errors < 20) $display("%0t: queue count %0d, expected %0d", $time, req_count, exp_req.size());
    end
    if (ev_ready !== 1'b1) begin
      errors++;
      n_not_ready++;
      if (errors < 20) $display("%0t: ev_ready low", $time);
    end
    if (req_valid !== (exp_req.size() != 0)) begin
      errors++;
      if (errors < 20)
        $display("%0t: request valid %b with %0d expected", $time, req_valid, exp_req.size());
    end

    // Translation queue, count in flight and partitions busy
    if (xreq_valid !== (exp_xreq.size() != 0) || xlat_inflight !== XSHARE_CNT_W'(m_inflight)) begin
      errors++;
      n_err_xlat++;
      if (errors < 20)
        $display("%0t: translation valid %b in flight %0d, expected %0d queued %0d in flight",
                 $time, xreq_valid, xlat_inflight, exp_xreq.size(), m_inflight);
    end
    if (m_inflight != exp_xreq.size() + x_out + x_mdpf_out || m_inflight > int'(SHARE)) begin
      errors++;
      n_err_xlat++;
      if (errors < 20)
        $display("%0t: model in flight %0d, %0d queued %0d out %0d prefetches", $time, m_inflight,
                 exp_xreq.size(), x_out, x_mdpf_out);
    end
    begin
      logic [NUM_PART-1:0] busy;
      busy = '0;
      foreach (exp_req[q]) busy[exp_req[q].part] = 1'b1;
      foreach (exp_xreq[q]) busy[exp_xreq[q].part] = 1'b1;
      if (b_valid) busy[b_ev.ev.part] = 1'b1;
      if (m_c_valid) busy[m_c_part] = 1'b1;
      if (part_busy !== busy) begin
        errors++;
        n_err_xlat++;
        if (errors < 20) $display("%0t: partitions busy %b, expected %b", $time, part_busy, busy);
      end
    end

    // Inputs of this cycle
    if (ev_fired) ev_valid = 1'b0;
    ev_fired = 1'b0;
    if (!ev_valid && !drain && $urandom_range(99) < event_pct) begin
      ev_valid = 1'b1;
      ev       = random_event();
    end
    if (stall_left != 0) begin
      req_ready = 1'b0;
      stall_left--;
    end else begin
      req_ready = $urandom_range(99) < ready_pct;
      if (!drain && $urandom_range(999) < stall_permille) stall_left = $urandom_range(400, 20);
    end

    // The metadata cache holds a data head that waits for an older
    // translation request of its row, and may take the translation head then.
    // It also holds the data head behind an aged translation head.
    if (req_valid && req_wait) begin
      req_ready = 1'b0;
      n_data_held++;
    end
    if (xready_wait_data && xreq_first) req_ready = 1'b0;
    xreq_ready     = 1'b0;
    xlat_done      = '0;
    xlat_mdpf_sent = 1'b0;
    if (xlat_pct != 0) begin
      int done;
      xreq_ready = (!xready_wait_data || !req_valid || req_wait || xreq_first) &&
                   $urandom_range(99) < xready_pct;
      done       = 0;
      if (x_hold_left != 0) begin
        x_hold_left--;
      end else begin
        if (x_out + x_mdpf_out != 0 && $urandom_range(99) < xdone_pct)
          done = $urandom_range(x_out + x_mdpf_out > 3 ? 3 : x_out + x_mdpf_out, 1);
        if (x_out + x_mdpf_out == 4 && $urandom_range(3) == 0) done = 4;
        if (drain) done = x_out + x_mdpf_out;
        if (!drain && $urandom_range(999) < xhold_permille) x_hold_left = $urandom_range(60, 5);
      end
      for (int k = 0; k < done; k++) begin
        if (x_mdpf_out != 0 && (x_out == 0 || $urandom_range(1) == 0)) x_mdpf_out--;
        else x_out--;
      end
      xlat_done = XSHARE_CNT_W'(done);
    end
    keys_idx = PC_IDX_W'($urandom_range(PC_ENTRIES - 1));
    if (last_access_idx >= 0 && $urandom_range(3) == 0) keys_idx = PC_IDX_W'(last_access_idx);
    swr_valid = $urandom_range(99) < 10;
    swr.idx   = PC_IDX_W'($urandom_range(PC_ENTRIES - 1));
    if (last_access_idx >= 0 && $urandom_range(1) == 0) swr.idx = PC_IDX_W'(last_access_idx);
    swr.base = (last_access_idx >= 0) ? ACC_W'(m_count[last_access_idx] - $urandom_range(3)) :
        ACC_W'($urandom());
    if ($urandom_range(999) < 5) sampled = $urandom_range(99) < sampled_pct;
    pred_done = 1'b0;
    pick      = -1;
    // One predict in a hundred keeps its row for thousands of cycles, across
    // several entries into sampled mode
    if (issued.size() != 0 && (issued.size() > 40 || $urandom_range(99) < 25)) begin
      pick = $urandom_range(issued.size() - 1);
      if (issued[pick].held && $urandom_range(4999) != 0) begin
        pick = -1;
        if (issued.size() > 40) begin
          foreach (issued[q]) if (pick < 0 && !issued[q].held) pick = q;
        end
      end
      if (pick >= 0) begin
        pred_done       = 1'b1;
        pred_done_part  = issued[pick].part;
        pred_done_stamp = issued[pick].stamp;
      end
    end
    walk_done = '0;
    if ($urandom_range(2999) == 0) begin
      int  p;
      bit  busy;
      p    = $urandom_range(NUM_PART - 1);
      busy = b_valid && b_ev.ev.part == PART_W'(p);
      foreach (exp_req[q]) if (exp_req[q].part == PART_W'(p)) busy = 1'b1;
      if (pick >= 0 && issued[pick].part == PART_W'(p)) busy = 1'b1;
      foreach (exp_xreq[q]) if (exp_xreq[q].part == PART_W'(p)) busy = 1'b1;
      if (!busy) walk_done[p] = 1'b1;
    end
    flt_clear = !drain && $urandom_range(999) < clear_pct;

    // Trigger queue of the combiner, sometimes held so that it fills
    trig_count = TRIG_CNT_W'(m_trig_count);
    trig_pop   = 1'b0;
    if (trig_hold_left != 0) begin
      trig_hold_left--;
    end else begin
      trig_pop = m_trig_count != 0 && $urandom_range(99) < trig_pop_pct;
      if (!drain && $urandom_range(999) < trig_hold_permille)
        trig_hold_left = $urandom_range(200, 20);
    end

    // The take merged in the cycle before is given now, and a new one merges
    take_given = take_merge;
    take_valid = take_given.valid;
    take.idx   = PC_IDX_W'(take_given.idx);
    take.mask  = take_given.mask;
    take_merge = pick_take(drain);
    if (take_merge.valid) begin
      for (int s = 0; s < KEY_SLOTS; s++) begin
        if (take_merge.mask[s]) m_key_taken[take_merge.idx][s] = 1'b1;
      end
      n_take++;
      if ($countones(take_merge.mask) > 1) n_take_multi++;
    end
    if (take_given.valid && $urandom_range(3) == 0) keys_idx = PC_IDX_W'(take_given.idx);
    else if (take_merge.valid && $urandom_range(7) == 0) keys_idx = PC_IDX_W'(take_merge.idx);
    #1;

    // Row order across the two queues, from the queued requests of the model
    if (req_valid && req_ready) begin
      foreach (exp_xreq[q]) begin
        if (exp_xreq[q].part == req.part && exp_xreq[q].row == req.row &&
            older_seq(exp_xreq[q].seq, req.seq)) begin
          errors++;
          n_err_order++;
          if (errors < 20)
            $display("%0t: data request seq %0d passed translation request seq %0d of its row",
                     $time, req.seq, exp_xreq[q].seq);
          break;
        end
      end
    end
    // Aged translation head, from the model's queues
    if (xreq_valid) begin
      bit older_data;
      bit first_exp;
      older_data = 1'b0;
      foreach (exp_req[q]) begin
        if (exp_req[q].part == xreq.part && exp_req[q].row == xreq.row &&
            older_seq(exp_req[q].seq, xreq.seq)) begin
          older_data = 1'b1;
        end
      end
      first_exp = x_head_age >= XLAT_AGE && !older_data;
      if (xreq_first !== first_exp) begin
        errors++;
        n_err_first++;
        if (errors < 20)
          $display("%0t: translation head first %b, expected %b (age %0d, older data %b)", $time,
                   xreq_first, first_exp, x_head_age, older_data);
      end
      if (x_head_age >= XLAT_AGE && older_data) n_xlat_aged_held++;
      if (xreq_ready) begin
        if (xreq_first && req_valid && !req_wait) n_xlat_aged++;
        x_head_age  = 0;
        x_head_free = 0;
      end else begin
        x_head_age++;
        if (!older_data) x_head_free++;
        if (xready_pct == 100 && x_head_free > x_head_free_max) x_head_free_max = x_head_free;
      end
    end else if (xreq_first !== 1'b0) begin
      errors++;
      n_err_first++;
      if (errors < 20) $display("%0t: translation head first without a head", $time);
    end
    data_busy_run = req_valid ? data_busy_run + 1 : 0;
    if (data_busy_run > data_busy_run_max) data_busy_run_max = data_busy_run;

    if (xreq_valid && xreq_ready && xready_wait_data) begin
      if (req_valid) n_xlat_in_place++;
      foreach (exp_req[q]) begin
        if (exp_req[q].part == xreq.part && exp_req[q].row == xreq.row &&
            older_seq(exp_req[q].seq, xreq.seq)) begin
          errors++;
          n_err_order++;
          if (errors < 20)
            $display("%0t: translation request seq %0d passed data request seq %0d of its row",
                     $time, xreq.seq, exp_req[q].seq);
          break;
        end
      end
    end

    // Request leaving now, ahead of this cycle's pushes
    if (req_valid && req_ready) begin
      if (exp_req.size() == 0) begin
        errors++;
        if (errors < 20) $display("%0t: unexpected request %h", $time, req);
      end else begin
        wry_md_req_t r;
        r = exp_req.pop_front();
        if (r.op == MD_PREDICT) begin
          issued.push_back('{part: r.part, stamp: r.pc.stamp, entry: m_entry_of[int'(r.seq)],
                             held: $urandom_range(99) == 0});
        end
        if (req !== r || req.xlat) begin
          errors++;
          if (errors < 20) $display("%0t: request\n  got      %h\n  expected %h", $time, req, r);
        end
      end
    end
    if (xreq_valid && xreq_ready) begin
      if (exp_xreq.size() == 0) begin
        errors++;
        n_err_xlat++;
        if (errors < 20) $display("%0t: unexpected translation request %h", $time, xreq);
      end else begin
        wry_md_req_t r;
        r = exp_xreq.pop_front();
        if (r.op == MD_PREDICT) begin
          issued.push_back('{part: r.part, stamp: r.pc.stamp, entry: m_entry_of[int'(r.seq)],
                             held: $urandom_range(99) == 0});
        end
        if (xreq !== r || !xreq.xlat) begin
          errors++;
          n_err_xlat++;
          if (errors < 20)
            $display("%0t: translation request\n  got      %h\n  expected %h", $time, xreq, r);
        end
        x_out++;
        n_xreq_taken++;
      end
    end

    // Last stage, then the key stage, so the older training queues first
    // A stream write goes first, and an allocation in the key stage empties
    // the stream again.
    for (int e = 0; e < PC_ENTRIES; e++) begin
      if (swr_valid && swr.idx == PC_IDX_W'(e)) begin
        m_base[e] = swr.base;
        m_live[e] = 1'b1;
      end
    end
    last_access_idx = -1;
    if (flt_clear) begin
      if (last_insert_valid) n_clear_drop_insert++;
      m_flt.clear();
      last_insert_valid = 1'b0;
      m_clear_pending   = 1'b1;
      n_clear++;
    end
    save_totals();
    m_xpush   = 0;
    m_c_valid = b_valid;
    if (b_valid) m_c_part = b_ev.ev.part;
    if (b_valid) model_key_stage(b_ev);
    if (exp_share_shed != 0 && xlat_done != 0) n_share_shed_with_done++;
    if (m_xpush != 0 && xlat_done != 0) n_push_with_done++;
    n_share_shed += exp_share_shed;

    // Room for a translation metadata prefetch in this cycle, which the
    // sender uses at once
    if (xlat_room !== (m_inflight + m_xpush < int'(SHARE))) begin
      errors++;
      n_err_xlat++;
      if (errors < 20)
        $display("%0t: translation room %b, %0d in flight and %0d pushed", $time, xlat_room,
                 m_inflight, m_xpush);
    end
    if (xlat_pct != 0 && !drain && $urandom_range(99) < mdpf_pct) begin
      if (m_inflight + m_xpush < int'(SHARE)) begin
        xlat_mdpf_sent = 1'b1;
        n_mdpf_sent++;
      end else begin
        n_mdpf_refused++;
      end
    end
    m_inflight = m_inflight + m_xpush + int'(xlat_mdpf_sent) - int'(xlat_done);
    x_mdpf_out += int'(xlat_mdpf_sent);
    if (sampled) m_trig_count = 0;
    else m_trig_count = m_trig_count + int'(m_trig_push) - int'(trig_pop);
    if (pick >= 0) begin
      m_out[issued[pick].part][issued[pick].stamp]--;
      issued.delete(pick);
      n_returned++;
    end
    for (int p = 0; p < NUM_PART; p++) begin
      if (walk_done[p]) begin
        for (int v = 0; v < 4; v++) m_out[p][v] = 0;
        for (int q = issued.size() - 1; q >= 0; q--) begin
          if (issued[q].part == PART_W'(p)) issued.delete(q);
        end
      end
    end
    if (sampled) begin
      if (!m_due_seen) m_entries++;
      m_due = 1'b1;
    end
    m_due_seen = sampled;

    if (last_access_idx >= 0) begin
      if (ACC_W'(ACC_W'(m_count[last_access_idx]) - m_base[last_access_idx]) >= ACC_W'(MAX_HIST))
        m_live[last_access_idx] = 1'b0;
    end
    if (sampled) begin
      for (int e = 0; e < PC_ENTRIES; e++) m_live[e] = 1'b0;
    end

    // Access accepted now
    fire    = ev_valid && ev_ready;
    if (ev_valid && !ev_ready) stalls++;
    b_valid = fire;
    if (fire) begin
      int set;
      set = int'(ev.ev.pc_hash[PC_SET_W-1:0]);
      if (set == prev_fire_idx) n_same_pc++;
      prev_fire_idx = set;
      b_ev          = ev;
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
    for (int c = 0; c < cycles; c++) begin
      cycle(1'b0);
      // Reset with translation requests queued and in flight
      if (reset_permille != 0 && m_inflight >= 2 && exp_xreq.size() != 0 &&
          $urandom_range(999) < reset_permille) begin
        n_reset_in_flight++;
        restore_totals();
        reset_dut(hist, sparsity, batch, rotate);
      end
    end
    drain = 0;
    stall_left = 0;
    x_hold_left = 0;
    while ((ev_valid || b_valid || exp_req.size() != 0 || exp_xreq.size() != 0) &&
           drain < DRAIN_LIMIT) begin
      ready_pct  = 100;
      xready_pct = 100;
      cycle(1'b1);
      drain++;
    end
    cycle(1'b1);
    cycle(1'b1);
    if (exp_req.size() != 0 || exp_xreq.size() != 0 || b_valid) begin
      errors++;
      $display("%s: %0d requests and %0d translation requests never left", name, exp_req.size(),
               exp_xreq.size());
    end
    if (errors == errors_start) passed++;
    else begin
      failed++;
      $display("%s: %0d errors", name, errors - errors_start);
    end
  endtask

  task automatic check_count(input string what, input int seen, input int least, ref int passed,
                             ref int failed);
    if (seen >= least) begin
      passed++;
    end else begin
      failed++;
      $display("%s: %0d seen, at least %0d required", what, seen, least);
    end
  endtask

  initial begin
    int passed;
    int failed;
    int stalls_start;
    int shed_start;
    int insert_next_start;

    void'($urandom(SEED));
    passed          = 0;
    failed          = 0;
    errors          = 0;
    next_seq        = '0;
    stalls          = 0;
    stall_left      = 0;
    stall_permille  = 0;
    clear_pct       = 0;
    xlat_pct        = 0;
    xready_pct      = 0;
    xready_wait_data = 1'b0;
    row_size        = -1;
    xdone_pct       = 0;
    xhold_permille  = 0;
    mdpf_pct        = 0;
    reset_permille  = 0;
    last_access_idx = -1;
    prev_fire_idx   = -1;
    ev_fired        = 1'b0;
    for (int p = 0; p < NUM_PCS; p++) begin
      pcs[p]   = PC_HASH_W'($urandom());
      parts[p] = PART_W'($urandom_range(NUM_PART - 1));
    end
    // Six PCs share one set, so allocation and pseudo-LRU replacement run
    for (int p = 0; p < 6; p++) pcs[p][PC_SET_W-1:0] = PC_SET_W'(5);
    for (int i = 0; i < LINE_POOL; i++) lines[i] = LINE_W'({$urandom(), $urandom()});

    // Random traffic at several operating points, with the trigger queue
    // held full now and then and a take in every third cycle
    trig_pop_pct       = 70;
    trig_hold_permille = 4;
    take_pct           = 30;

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

    // Long stalls of the metadata cache: trainings of members and of new
    // keys are shed first, then predicts, and no access waits
    ready_pct      = 90;
    event_pct      = 60;
    fresh_pct      = 60;
    same_pc_pct    = 30;
    sampled_pct    = 0;
    stall_permille = 8;
    shed_start     = n_shed_predict + n_shed_train + n_shed_train_new;
    run("stalled queue H4 S2 k2", 30000, 4, 2, 2, 5000, passed, failed);
    fresh_pct = 5;
    run("stalled queue members H3 S1 k2", 30000, 3, 1, 2, 100000, passed, failed);
    stall_permille = 0;
    check_count("requests shed under stalls",
                n_shed_predict + n_shed_train + n_shed_train_new - shed_start, 1000, passed,
                failed);
    check_count("member trainings shed", n_shed_train, 200, passed, failed);
    check_count("new-key trainings shed", n_shed_train_new, 200, passed, failed);

    // A trigger on every access at full rate against a queue that drains at
    // half that rate or stops, so it stays at or near its 16 places
    ready_pct          = 100;
    event_pct          = 100;
    fresh_pct          = 30;
    same_pc_pct        = 50;
    trig_pop_pct       = 50;
    trig_hold_permille = 20;
    run("full trigger queue H4 S4 k1", 20000, 4, 4, 1, 300, passed, failed);
    trig_pop_pct       = 70;
    trig_hold_permille = 4;
    check_count("batch triggers shed", n_shed_batch, 1000, passed, failed);
    check_count("triggers queued into the last place", n_trig_last_place, 100, passed, failed);
    check_count("triggers shed at 15 with the trigger before in flight", n_shed_one_place, 100,
                passed, failed);
    check_count("triggers shed at 16", n_shed_full, 100, passed, failed);

    // Queue held for 300 cycles while fresh lines arrive at full rate
    ready_pct  = 100;
    event_pct  = 100;
    fresh_pct  = 100;
    same_pc_pct = 0;
    stall_left = 300;
    run("held queue H4 S1 k2", 600, 4, 1, 2, 5000, passed, failed);

    // Sampled mode throughout: key decision by class, sampled trainings
    ready_pct   = 80;
    event_pct   = 80;
    fresh_pct   = 40;
    same_pc_pct = 60;
    sampled_pct = 100;
    sampled     = 1'b1;
    run("sampled H4 S2 k2", 20000, 4, 2, 2, 300, passed, failed);
    sampled_pct = 50;
    run("mode changes H4 S3 k2", 20000, 4, 3, 2, 300, passed, failed);
    check_count("sampled S-th accesses in class", n_sampled_in_class, 100, passed, failed);
    check_count("sampled S-th accesses out of class", n_sampled_out_class, 500, passed, failed);
    check_count("sampled trainings of class keys", n_sampled_train_class, 100, passed, failed);
    check_count("sampled trainings of keys made new before", n_sampled_train_new, 20, passed,
                failed);
    check_count("sampled member keys left untrained", n_sampled_skip_member, 100, passed, failed);
    check_count("predicts shed for want of a stamp", n_shed_stamp, 10, passed, failed);
    check_count("rows outstanding across four entries checked", n_old_four, 100, passed, failed);

    // One PC over a small pool with H 1 and S 1, so an access often meets the
    // line its predecessor inserted a cycle before. Every access sends two
    // requests, so events come at half rate to keep the trainings from the
    // reserve.
    ready_pct         = 100;
    event_pct         = 50;
    fresh_pct         = 0;
    same_pc_pct       = 100;
    sampled_pct       = 0;
    sampled           = 1'b0;
    insert_next_start = n_insert_next;
    for (int i = 0; i < LINE_POOL; i++) begin
      if (i >= 3) lines[i] = lines[i%3];
    end
    run("insertion seen next cycle H1 S1 k4", 4000, 1, 1, 4, 1, passed, failed);
    check_count("queries that see the insertion of the cycle before",
                n_insert_next - insert_next_start, 200, passed, failed);

    // Filter clears among accesses at one per cycle and with gaps, so a clear
    // meets an insertion not yet written and several clears meet one access
    clear_pct = 20;
    run("filter clears H1 S1 k4", 6000, 1, 1, 4, 7, passed, failed);
    event_pct = 30;
    clear_pct = 150;
    run("filter clears with gaps H2 S1 k2", 6000, 2, 1, 2, 50, passed, failed);
    event_pct = 100;
    clear_pct = 0;
    check_count("accesses flagged after a clear", n_clear_flag, 100, passed, failed);
    check_count("clears that drop the insertion of the access before", n_clear_drop_insert, 20,
                passed, failed);
    check_count("clears folded into the flag of one access", n_clear - n_clear_flag, 5, passed,
                failed);
    for (int i = 0; i < LINE_POOL; i++) lines[i] = LINE_W'({$urandom(), $urandom()});
    check_count("new keys not yet inserted found no member", n_new_not_member, 100, passed,
                failed);

    // One PC back to back with the request port always ready: no stall
    fresh_pct    = 100;
    stalls_start = stalls;
    run("same PC back to back", 2000, 8, 15, 4, 1000, passed, failed);
    if (stalls != stalls_start || n_not_ready != 0) begin
      failed++;
      $display("ready: %0d stall cycles, %0d cycles with ev_ready low", stalls - stalls_start,
               n_not_ready);
    end else begin
      passed++;
    end

    // Translation accesses alone, at the same PCs as the data accesses before
    // them, with completions held now and then so that the share fills
    ready_pct      = 60;
    event_pct      = 80;
    fresh_pct      = 40;
    same_pc_pct    = 50;
    xlat_pct       = 100;
    xready_pct     = 70;
    xdone_pct      = 30;
    xhold_permille = 20;
    mdpf_pct       = 20;
    run("translation share H4 S2 k2", 20000, 4, 2, 2, 300, passed, failed);
    sampled_pct = 40;
    run("translation share with mode changes H3 S1 k2", 20000, 3, 1, 2, 100, passed, failed);
    sampled_pct = 0;
    sampled     = 1'b0;

    // Both classes from one set of PC hashes and contexts, with the data
    // queue stalled at times while translation requests still leave
    xlat_pct       = 50;
    ready_pct      = 50;
    stall_permille = 4;
    xdone_pct      = 40;
    mdpf_pct       = 15;
    clear_pct      = 10;
    run("mixed classes H4 S2 k2", 30000, 4, 2, 2, 200, passed, failed);
    stall_permille = 0;
    clear_pct      = 0;

    // Translation requests admitted only behind an empty data queue, and
    // resets while some of them are queued and in flight
    xlat_pct         = 70;
    ready_pct        = 80;
    xready_pct       = 80;
    xready_wait_data = 1'b1;
    xdone_pct        = 20;
    reset_permille   = 20;
    run("resets in flight H2 S1 k1", 20000, 2, 1, 1, 50, passed, failed);
    reset_permille   = 0;

    // Both classes on one row of each partition, as with PART_CFG.SIZE 0, so
    // a data head often waits for an older translation request and the
    // translation head is taken in its place
    xlat_pct   = 40;
    ready_pct  = 90;
    xready_pct = 50;
    xdone_pct  = 30;
    mdpf_pct   = 10;
    row_size   = 0;
    run("both classes on one row H2 S1 k2", 20000, 2, 1, 2, 100, passed, failed);
    row_size   = -1;
    check_count("data heads held for a translation request of their row", n_data_held, 500,
                passed, failed);
    check_count("translation heads taken ahead of a held data head", n_xlat_in_place, 200,
                passed, failed);

    // A data queue that stays busy for thousands of cycles, so translation
    // heads enter only by age, once with many rows and once with one row of
    // each partition, where an aged head often waits for an older data
    // request of its row
    xlat_pct          = 50;
    event_pct         = 100;
    ready_pct         = 20;
    xready_pct        = 100;
    xdone_pct         = 30;
    mdpf_pct          = 0;
    x_head_free_max   = 0;
    data_busy_run_max = 0;
    run("aged translation heads behind busy data H2 S1 k2", 20000, 2, 1, 2, 100, passed, failed);
    check_count("cycles of the longest busy data queue", data_busy_run_max, 2000, passed,
                failed);
    check_count("aged translation heads taken ahead of the data head", n_xlat_aged, 100, passed,
                failed);
    ready_pct  = 20;
    xready_pct = 100;
    row_size   = 0;
    run("aged translation heads on one row H2 S1 k2", 20000, 2, 1, 2, 100, passed, failed);
    row_size   = -1;
    check_count("cycles of aged translation heads held by older data of their row",
                n_xlat_aged_held, 100, passed, failed);
    if (x_head_free_max > XLAT_AGE) begin
      failed++;
      $display("translation head waited %0d cycles with no older data request of its row",
               x_head_free_max);
    end else begin
      passed++;
    end
    xready_wait_data = 1'b0;
    xlat_pct         = 0;

    check_count("translation requests taken from the translation queue", n_xreq_taken, 5000,
                passed, failed);
    check_count("translation predicts shed by the share", n_share_shed_predict, 200, passed,
                failed);
    check_count("translation trainings shed by the share", n_share_shed_train, 200, passed,
                failed);
    check_count("new-key trainings shed by the share", n_share_shed_train_new, 50, passed,
                failed);
    check_count("trainings shed behind their own predict", n_share_shed_after_push, 50, passed,
                failed);
    check_count("sheds in a cycle with completions", n_share_shed_with_done, 50, passed, failed);
    check_count("pushes in a cycle with completions", n_push_with_done, 200, passed, failed);
    check_count("metadata prefetches sent", n_mdpf_sent, 500, passed, failed);
    check_count("metadata prefetches refused for room", n_mdpf_refused, 200, passed, failed);
    check_count("translation predicts shed for want of a stamp", n_xlat_shed_stamp, 10, passed,
                failed);
    check_count("data requests queued with the share full", n_share_full_data_queued, 100,
                passed, failed);
    check_count("translation requests queued where the data queue would shed",
                n_data_full_xlat_queued, 100, passed, failed);
    check_count("accesses beside an entry of the other class", n_both_classes_one_hash, 1000,
                passed, failed);
    check_count("resets with translation requests in flight", n_reset_in_flight, 10, passed,
                failed);
    if (n_pmu_x_trained != n_events_xlat || n_pmu_share_shed != n_share_shed) begin
      failed++;
      $display("translation pmu counts %0d %0d, expected %0d %0d", n_pmu_x_trained,
               n_pmu_share_shed, n_events_xlat, n_share_shed);
    end else begin
      passed++;
    end

    // Taken slots: read back as not listed, listed again once rewritten, and
    // takes that meet a key write in the merge cycle or in their own cycle
    check_count("key-slot takes", n_take, 10000, passed, failed);
    check_count("takes of two or more slots", n_take_multi, 1000, passed, failed);
    check_count("taken slots read as not listed", n_take_read_invalid, 1000, passed, failed);
    check_count("rewritten taken slots read as listed", n_take_read_again, 200, passed, failed);
    check_count("takes given in the cycle their slot is written", n_take_write_same, 50, passed,
                failed);
    check_count("takes of a slot written in their merge cycle", n_take_write_merge, 50, passed,
                failed);

    if (n_pmu_access != n_events - n_events_xlat || n_pmu_predict != n_predict || n_pmu_train != n_train ||
        n_pmu_alloc != n_alloc || n_pmu_shed_predict != n_shed_predict ||
        n_pmu_shed_train != n_shed_train || n_pmu_shed_train_new != n_shed_train_new ||
        n_pmu_key != n_keys || n_pmu_new != n_new || n_pmu_shed_batch != n_shed_batch) begin
      failed++;
      $display("pmu counts %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
               n_pmu_access, n_pmu_predict, n_pmu_train, n_pmu_alloc, n_pmu_shed_predict,
               n_pmu_shed_train, n_pmu_shed_train_new, n_pmu_key, n_pmu_new, n_pmu_shed_batch,
               n_events - n_events_xlat, n_predict, n_train, n_alloc, n_shed_predict, n_shed_train,
               n_shed_train_new, n_keys, n_new, n_shed_batch);
    end else begin
      passed++;
    end

    $display("tb_pctab: %0d accesses, %0d keys (%0d new), %0d predicts, %0d trainings", n_events,
             n_keys, n_new, n_predict, n_train);
    $display("tb_pctab: %0d predicts, %0d member trainings and %0d new-key trainings shed",
             n_shed_predict, n_shed_train, n_shed_train_new);
    $display("tb_pctab: %0d insertions, %0d seen by the next cycle's query, %0d uninserted new keys met",
             n_insert, n_insert_next, n_new_not_member);
    $display("tb_pctab: sampled S-th accesses %0d in class, %0d out; sampled trainings %0d class, %0d new, %0d members skipped",
             n_sampled_in_class, n_sampled_out_class, n_sampled_train_class, n_sampled_train_new,
             n_sampled_skip_member);
    $display("tb_pctab: %0d rows returned, %0d predicts shed for want of a stamp, %0d old-row checks (%0d across four entries)",
             n_returned, n_shed_stamp, n_old_checks, n_old_four);
    $display("tb_pctab: %0d allocations, %0d triggers, %0d same-set back to back, %0d stalls",
             n_alloc, n_trig, n_same_pc, stalls);
    $display("tb_pctab: %0d filter clears, %0d flagged accesses, %0d dropped an insertion",
             n_clear, n_clear_flag, n_clear_drop_insert);
    $display("tb_pctab: %0d batch triggers shed, %0d at 15 with one in flight, %0d at 16",
             n_shed_batch, n_shed_one_place, n_shed_full);
    $display("tb_pctab: %0d triggers queued into the last place", n_trig_last_place);
    $display("tb_pctab: %0d takes (%0d of several slots), %0d taken reads, %0d rewritten reads",
             n_take, n_take_multi, n_take_read_invalid, n_take_read_again);
    $display("tb_pctab: takes met by a write %0d in their cycle, %0d in their merge cycle",
             n_take_write_same, n_take_write_merge);
    $display("tb_pctab: %0d taken slots cleared by reallocation", n_take_realloc);
    $display("tb_pctab: %0d translation accesses, %0d predicts and %0d trainings queued, %0d taken",
             n_events_xlat, n_xlat_predict, n_xlat_train, n_xreq_taken);
    $display("tb_pctab: shed by the share %0d predicts, %0d trainings (%0d new keys, %0d behind their predict)",
             n_share_shed_predict, n_share_shed_train, n_share_shed_train_new,
             n_share_shed_after_push);
    $display("tb_pctab: completions met %0d sheds and %0d pushes; %0d prefetches sent, %0d refused",
             n_share_shed_with_done, n_push_with_done, n_mdpf_sent, n_mdpf_refused);
    $display("tb_pctab: %0d translation predicts shed for a stamp, %0d resets in flight",
             n_xlat_shed_stamp, n_reset_in_flight);
    $display("tb_pctab: %0d data requests queued at a full share, %0d translation requests where the data queue would shed",
             n_share_full_data_queued, n_data_full_xlat_queued);
    $display("tb_pctab: %0d accesses beside an entry of the other class", n_both_classes_one_hash);
    $display("tb_pctab: mismatches: key slots %0d, triggers %0d, access records %0d, translation %0d",
             n_err_keys, n_err_trig, n_err_record, n_err_xlat);
    $display("tb_pctab: %0d data heads held, %0d translation heads taken in their place, %0d order errors",
             n_data_held, n_xlat_in_place, n_err_order);
    $display("tb_pctab: %0d aged translation heads taken ahead, %0d cycles held, %0d most free cycles",
             n_xlat_aged, n_xlat_aged_held, x_head_free_max);
    $display("tb_pctab: longest busy data queue %0d cycles, first errors %0d", data_busy_run_max,
             n_err_first);
    $display("tb_pctab: mismatches: record shed_batch %0d, batch shed pulses %0d",
             n_err_record_shed_batch, n_err_shed_pulse);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
