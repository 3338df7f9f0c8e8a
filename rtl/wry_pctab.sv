// =============================================================================
// wry_pctab.sv : PC table, history and key decision
// =============================================================================

module wry_pctab
  import wry_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // The unit reads only its own configuration fields.
    // verilator lint_off UNUSEDSIGNAL
    input  wry_cfg_t                         cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             sampled_i,
    input  logic                             pred_done_i,
    input  logic            [    PART_W-1:0] pred_done_part_i,
    input  logic            [   STAMP_W-1:0] pred_done_stamp_i,
    input  logic            [  NUM_PART-1:0] walk_done_i,
    input  logic                             flt_clear_i,
    output logic            [   STAMP_W-1:0] stamp_o,
    input  logic                             ev_valid_i,
    output logic                             ev_ready_o,
    input  wry_event_t                       ev_i,
    output logic                             flt_query_valid_o,
    output wry_flt_hash_t                    flt_query_o,
    input  logic                             flt_member_i,
    output logic                             flt_insert_valid_o,
    output wry_flt_hash_t                    flt_insert_o,
    output logic                             md_req_valid_o,
    input  logic                             md_req_ready_i,
    output wry_md_req_t                      md_req_o,
    output logic                             md_req_wait_o,
    output logic            [ REQ_CNT_W-1:0] req_count_o,
    output logic                             xreq_valid_o,
    input  logic                             xreq_ready_i,
    output wry_md_req_t                      xreq_o,
    output logic                             xreq_first_o,
    input  logic          [XSHARE_CNT_W-1:0] xlat_done_i,
    input  logic                             xlat_mdpf_sent_i,
    output logic                             xlat_room_o,
    output logic          [XSHARE_CNT_W-1:0] xlat_inflight_o,
    output wry_pc_state_t   [PC_ENTRIES-1:0] pc_state_o,
    input  logic            [  PC_IDX_W-1:0] keys_rd_idx_i,
    output wry_key_slot_t   [ KEY_SLOTS-1:0] keys_rd_data_o,
    input  logic                             stream_wr_valid_i,
    input  wry_stream_wr_t                   stream_wr_i,
    output logic                             trig_valid_o,
    output wry_batch_trig_t                  trig_o,
    input  logic            [TRIG_CNT_W-1:0] trig_count_i,
    input  logic                             key_take_valid_i,
    input  wry_key_take_t                    key_take_i,
    output logic            [  NUM_PART-1:0] part_busy_o,
    output logic                             obs_acc_valid_o,
    output wry_obs_acc_t                     obs_acc_o,
    output wry_pmu_pctab_t                   pmu_o
);

  `include "wry_assert.svh"

  // ===========================================================================
  // Sizes and local types
  // ===========================================================================
  localparam int unsigned BATCH_W = 3;
  localparam int unsigned PLRU_W = PC_WAYS - 1;
  localparam int unsigned STREAM_SPAN = MAX_HIST;

  typedef struct packed {
    logic                          xlat;
    logic [PC_HASH_W-PC_SET_W-1:0] pc_high;
    logic [PART_W-1:0]             part;
    logic                          ns;
  } pc_tag_t;

  typedef struct packed {
    logic              in_class;
    logic              is_new;
    logic              key;
    logic [LINE_W-1:0] line;
  } hist_slot_t;

  localparam int unsigned HIST_SLOT_W = $bits(hist_slot_t);
  localparam int unsigned RING_W = RING_DEPTH * HIST_SLOT_W;

  // ===========================================================================
  // Entry state
  // ===========================================================================
  logic                     entry_valid_q[PC_ENTRIES];
  pc_tag_t                  tag_q        [PC_ENTRIES];
  logic    [     GEN_W-1:0] gen_q        [PC_ENTRIES];
  logic    [     ACC_W-1:0] acc_q        [PC_ENTRIES];
  logic                     warm_q       [PC_ENTRIES];
  logic    [  SPARSE_W-1:0] sparse_q     [PC_ENTRIES];
  logic    [   BATCH_W-1:0] batch_q      [PC_ENTRIES];
  logic    [KEY_SLOT_W-1:0] key_ptr_q    [PC_ENTRIES];
  logic    [ KEY_SLOTS-1:0] key_valid_q  [PC_ENTRIES];
  logic    [ KEY_SLOTS-1:0] key_taken_q  [PC_ENTRIES];
  logic    [     ACC_W-1:0] stream_base_q[PC_ENTRIES];
  logic                     stream_live_q[PC_ENTRIES];
  logic    [    PLRU_W-1:0] plru_q       [   PC_SETS];

  // ===========================================================================
  // Stage A: filter query, set lookup and history read
  // ===========================================================================
  logic ready_q;
  logic a_fire;
  logic b_valid_q;
  logic c_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign ev_ready_o        = ready_q;
  assign a_fire            = ev_valid_i & ready_q;

  assign flt_query_valid_o = a_fire;
  assign flt_query_o       = wry_flt_hash(ev_i.ev.line, ev_i.ev.part, ev_i.ev.ns, ev_i.xlat);

  // The lookup runs here so that the history ring is read a stage early and
  // the key trained by an access is known before its filter insertion is
  // due. The access in stage B writes its set at the same edge, so its way
  // and pseudo-LRU bits are taken from stage B.
  logic [PC_SET_W-1:0] a_set;
  pc_tag_t             a_tag;
  logic                a_same_set;
  logic [ PC_WAYS-1:0] a_way_hit;
  logic [ PC_WAYS-1:0] a_way_free;
  logic                a_hit;
  logic [PC_WAY_W-1:0] a_hit_way;
  logic [PC_WAY_W-1:0] a_free_way;
  logic [PC_WAY_W-1:0] a_victim;
  logic [PC_WAY_W-1:0] a_way;
  logic [  PLRU_W-1:0] a_plru;
  logic [PC_SET_W-1:0] b_set;
  logic [PC_WAY_W-1:0] b_way_q;
  pc_tag_t             b_tag;
  logic [  PLRU_W-1:0] b_plru_next;

  assign a_set      = wry_pc_set(ev_i.ev.pc_hash);
  assign a_tag      = pc_tag_t'(wry_pc_tag(ev_i.ev.pc_hash, ev_i.ev.part, ev_i.ev.ns, ev_i.xlat));
  assign a_same_set = b_valid_q & (b_set == a_set);

  always_comb begin
    a_hit_way  = '0;
    a_free_way = '0;
    for (int w = 0; w < PC_WAYS; w++) begin
      logic    valid;
      pc_tag_t tag;
      valid = entry_valid_q[{a_set, PC_WAY_W'(w)}];
      tag   = tag_q[{a_set, PC_WAY_W'(w)}];
      if (a_same_set && (b_way_q == PC_WAY_W'(w))) begin
        valid = 1'b1;
        tag   = b_tag;
      end
      a_way_hit[w]  = valid & (tag == a_tag);
      a_way_free[w] = ~valid;
    end
    for (int w = PC_WAYS - 1; w >= 0; w--) begin
      if (a_way_hit[w]) a_hit_way = PC_WAY_W'(w);
      if (a_way_free[w]) a_free_way = PC_WAY_W'(w);
    end
  end

  // Tree pseudo-LRU: bit 0 is the root, bit 1 covers ways 0 and 1, bit 2
  // covers ways 2 and 3.
  assign a_plru   = a_same_set ? b_plru_next : plru_q[a_set];
  assign a_victim = a_plru[0] ? {1'b1, a_plru[2]} : {1'b0, a_plru[1]};
  assign a_hit    = |a_way_hit;
  assign a_way    = a_hit ? a_hit_way : (|a_way_free) ? a_free_way : a_victim;

  wry_event_t    b_ev_q;
  logic          b_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_ev_q    <= '0;
      b_hit_q   <= 1'b0;
      b_way_q   <= '0;
    end else begin
      b_valid_q <= a_fire;
      if (a_fire) begin
        b_ev_q  <= ev_i;
        b_hit_q <= a_hit;
        b_way_q   <= a_way;
      end
    end
  end

  // ===========================================================================
  // Stage B: entry state
  // ===========================================================================
  logic [PC_IDX_W-1:0] b_idx;
  logic                b_alloc;
  logic [  PLRU_W-1:0] b_plru;

  assign b_set   = wry_pc_set(b_ev_q.ev.pc_hash);
  assign b_tag   = pc_tag_t'(wry_pc_tag(b_ev_q.ev.pc_hash, b_ev_q.ev.part, b_ev_q.ev.ns,
                                        b_ev_q.xlat));
  assign b_idx   = {b_set, b_way_q};
  assign b_alloc = b_valid_q & ~b_hit_q;
  assign b_plru  = plru_q[b_set];

  always_comb begin
    b_plru_next = b_plru;
    if (!b_way_q[1]) begin
      b_plru_next[0] = 1'b1;
      b_plru_next[1] = ~b_way_q[0];
    end else begin
      b_plru_next[0] = 1'b0;
      b_plru_next[2] = ~b_way_q[0];
    end
  end

  // An allocated entry starts from zero, and its generation moves on.
  logic [     ACC_W-1:0] e_acc;
  logic                  e_warm;
  logic [  SPARSE_W-1:0] e_sparse;
  logic [   BATCH_W-1:0] e_batch;
  logic [     GEN_W-1:0] e_gen;
  logic [KEY_SLOT_W-1:0] e_key_ptr;
  logic [ KEY_SLOTS-1:0] e_key_valid;

  assign e_acc       = b_hit_q ? acc_q[b_idx] : '0;
  assign e_warm      = b_hit_q & warm_q[b_idx];
  assign e_sparse    = b_hit_q ? sparse_q[b_idx] : '0;
  assign e_batch     = b_hit_q ? batch_q[b_idx] : '0;
  assign e_key_ptr   = b_hit_q ? key_ptr_q[b_idx] : '0;
  assign e_key_valid = b_hit_q ? key_valid_q[b_idx] : '0;
  assign e_gen       = b_hit_q ? gen_q[b_idx] : gen_q[b_idx] + 1'b1;

  // ===========================================================================
  // Stage B: key decision and predict
  // ===========================================================================
  logic                 sparse_reached;
  logic [SPARSE_W:0]    sparse_step;
  logic                 in_class;
  logic                 make_new;
  logic                 is_key;
  logic [ ACC_W-1:0]    acc_next;
  logic [       3:0]    hist_len;
  logic                 hist_ok;
  logic                 predict;
  logic                 predict_push;
  logic                 predict_shed;
  logic [ STAMP_W-1:0]  stamp_next;
  wry_md_req_t          predict_req;
  hist_slot_t           new_slot;

  assign sparse_step    = {1'b0, e_sparse} + 1'b1;
  assign sparse_reached = sparse_step >= {1'b0, cfg_i.sparsity};
  assign in_class       = wry_sample_class(b_ev_q.ev.line) == '0;

  // The counter resets at every S-th non-member access in either mode, but
  // in sampled mode only a line of the sampled class becomes a key.
  assign make_new       = ~flt_member_i & sparse_reached & (~sampled_i | in_class);
  assign is_key         = flt_member_i | make_new;
  assign acc_next       = e_acc + 1'b1;

  assign hist_len       = cfg_i.hist;
  assign hist_ok        = (hist_len != '0) && (hist_len <= 4'(MAX_HIST)) &&
                          (e_warm || (e_acc >= ACC_W'(hist_len)));

  assign new_slot.in_class = in_class;
  assign new_slot.is_new   = make_new;
  assign new_slot.key      = is_key;
  assign new_slot.line     = b_ev_q.ev.line;

  assign predict = b_valid_q & is_key & ~sampled_i;

  always_comb begin
    predict_req             = '0;
    predict_req.xlat        = b_ev_q.xlat;
    predict_req.op          = MD_PREDICT;
    predict_req.part        = b_ev_q.ev.part;
    predict_req.ns          = b_ev_q.ev.ns;
    predict_req.row         = wry_row_index(b_ev_q.ev.line, b_ev_q.ev.ns, b_ev_q.xlat,
                                            cfg_i.part_size[b_ev_q.ev.part]);
    predict_req.key_tag     = wry_key_tag(b_ev_q.ev.line, b_ev_q.ev.ns, b_ev_q.xlat);
    predict_req.new_key     = make_new;
    predict_req.epoch       = b_ev_q.epoch;
    predict_req.seq         = b_ev_q.seq;
    predict_req.pc.idx      = b_idx;
    predict_req.pc.gen      = e_gen;
    predict_req.pc.stamp    = stamp_next;
    predict_req.pc.key_line = b_ev_q.ev.line;
    predict_req.pc.key_acc  = e_acc;
    predict_req.hist        = hist_len;
  end

  // ===========================================================================
  // Batch trigger
  // ===========================================================================
  logic            [BATCH_W-1:0] batch_step;
  logic                          batch_reached;
  logic                          batch_trig;
  logic                          batch_room_alone;
  logic                          batch_room_after;
  logic                          batch_room;
  logic                          batch_push;
  logic                          batch_shed;
  logic                          trig_valid_q;
  wry_batch_trig_t               trig_q;

  assign batch_step       = e_batch + 1'b1;
  assign batch_reached    = batch_step >= cfg_i.batch;
  assign batch_trig       = b_valid_q & ~sampled_i & batch_reached;

  // The trigger held in trig_valid_q enters the combiner's queue at the next
  // edge, after trig_count_i was counted, so it takes one place. Both
  // compares start from flops, and trig_valid_q only selects.
  assign batch_room_alone = trig_count_i < TRIG_CNT_W'(TRIG_DEPTH);
  assign batch_room_after = trig_count_i < TRIG_CNT_W'(TRIG_DEPTH - 1);
  assign batch_room       = trig_valid_q ? batch_room_after : batch_room_alone;
  assign batch_push       = batch_trig & batch_room;
  assign batch_shed       = batch_trig & ~batch_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_valid_q <= 1'b0;
      trig_q       <= '0;
    end else begin
      trig_valid_q <= batch_push;
      if (b_valid_q) begin
        trig_q.idx <= b_idx;
        trig_q.gen <= e_gen;
        trig_q.acc <= acc_next;
        trig_q.seq <= b_ev_q.seq;
      end
    end
  end

  assign trig_valid_o = trig_valid_q;
  assign trig_o       = trig_q;

  // ===========================================================================
  // Entry update
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < PC_ENTRIES; e++) begin
        entry_valid_q[e] <= 1'b0;
        tag_q[e]         <= '0;
        gen_q[e]         <= '0;
        acc_q[e]         <= '0;
        warm_q[e]        <= 1'b0;
        sparse_q[e]      <= '0;
        batch_q[e]       <= '0;
        key_ptr_q[e]     <= '0;
        key_valid_q[e]   <= '0;
      end
      for (int s = 0; s < PC_SETS; s++) begin
        plru_q[s] <= '0;
      end
    end else if (b_valid_q) begin
      entry_valid_q[b_idx] <= 1'b1;
      tag_q[b_idx]         <= b_tag;
      gen_q[b_idx]         <= e_gen;
      acc_q[b_idx]         <= acc_next;
      warm_q[b_idx]        <= e_warm | (e_acc >= ACC_W'(MAX_HIST - 1));
      sparse_q[b_idx]      <= (flt_member_i | sparse_reached) ? '0 : sparse_step[SPARSE_W-1:0];
      batch_q[b_idx]       <= sampled_i ? e_batch : batch_reached ? '0 : batch_step;
      key_ptr_q[b_idx]     <= e_key_ptr + KEY_SLOT_W'(is_key);
      key_valid_q[b_idx]   <= e_key_valid | (KEY_SLOTS'(is_key) << e_key_ptr);
      plru_q[b_set]        <= b_plru_next;
    end
  end

  // ===========================================================================
  // Stream liveness
  // ===========================================================================
  // A stream is dead once the entry has moved STREAM_SPAN accesses past its
  // base, since every candidate position has then fallen below 1. The check
  // runs on every access, so the base distance can never wrap. Only the entry
  // in stage B is checked, so one subtractor takes the new access count, and
  // a stream written in the same cycle is checked against its new base.
  logic [ACC_W-1:0] stream_base_d[PC_ENTRIES];
  logic             stream_live_d[PC_ENTRIES];
  logic [ACC_W-1:0] b_stream_base;
  logic [ACC_W-1:0] b_stream_distance;
  logic             b_stream_end;

  assign b_stream_base     = (stream_wr_valid_i && (stream_wr_i.idx == b_idx)) ? stream_wr_i.base :
                                                                                 stream_base_q[b_idx];
  assign b_stream_distance = acc_next - b_stream_base;
  assign b_stream_end      = b_valid_q & (b_stream_distance >= ACC_W'(STREAM_SPAN));

  always_comb begin
    for (int e = 0; e < PC_ENTRIES; e++) begin
      stream_base_d[e] = stream_base_q[e];
      stream_live_d[e] = stream_live_q[e];
      if (stream_wr_valid_i && (stream_wr_i.idx == PC_IDX_W'(e))) begin
        stream_base_d[e] = stream_wr_i.base;
        stream_live_d[e] = 1'b1;
      end
      if (b_stream_end && (b_idx == PC_IDX_W'(e))) begin
        stream_live_d[e] = 1'b0;
      end
      if (sampled_i || (b_alloc && (b_idx == PC_IDX_W'(e)))) begin
        stream_live_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < PC_ENTRIES; e++) begin
        stream_base_q[e] <= '0;
        stream_live_q[e] <= 1'b0;
      end
    end else begin
      for (int e = 0; e < PC_ENTRIES; e++) begin
        stream_base_q[e] <= stream_base_d[e];
        stream_live_q[e] <= stream_live_d[e];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < PC_ENTRIES; e++) begin
      pc_state_o[e].valid       = entry_valid_q[e];
      pc_state_o[e].gen         = gen_q[e];
      pc_state_o[e].acc         = acc_q[e];
      pc_state_o[e].stream_base = stream_base_q[e];
      pc_state_o[e].stream_live = stream_live_q[e];
      pc_state_o[e].part        = tag_q[e].part;
      pc_state_o[e].ns          = tag_q[e].ns;
      pc_state_o[e].xlat        = tag_q[e].xlat;
      pc_state_o[e].ctx_hi      = tag_q[e].pc_high;
    end
  end

  // ===========================================================================
  // Key list
  // ===========================================================================
  logic                          key_write;
  logic          [ PC_IDX_W-1:0] keys_idx_q;
  wry_key_slot_t [KEY_SLOTS-1:0] keys_data;

  assign key_write = b_valid_q & is_key;

  wry_pctab_keys u_keys (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .we_i     (key_write),
      .widx_i   (b_idx),
      .wslot_i  (e_key_ptr),
      .wline_i  (b_ev_q.ev.line),
      .wacc_i   (e_acc),
      .rd_idx_i (keys_rd_idx_i),
      .rd_idx_o (keys_idx_q),
      .rd_data_o(keys_data)
  );

  // Taken slots
  // A take arrives one cycle after its merge, which read the slots before the
  // access of that cycle wrote one of them. A slot written in the cycle
  // before therefore holds a key that the row never matched, and it is
  // dropped from the take. A write in the take cycle wins over the take.
  logic                  key_write_last_q;
  logic [  PC_IDX_W-1:0] key_write_idx_q;
  logic [KEY_SLOT_W-1:0] key_write_slot_q;
  logic [ KEY_SLOTS-1:0] take_replaced;
  logic [ KEY_SLOTS-1:0] take_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_write_last_q <= 1'b0;
      key_write_idx_q  <= '0;
      key_write_slot_q <= '0;
    end else begin
      key_write_last_q <= key_write;
      if (key_write) begin
        key_write_idx_q  <= b_idx;
        key_write_slot_q <= e_key_ptr;
      end
    end
  end

  assign take_replaced = (key_write_last_q && (key_write_idx_q == key_take_i.idx)) ?
                         KEY_SLOTS'(1) << key_write_slot_q : '0;
  assign take_mask = key_take_valid_i ? key_take_i.mask & ~take_replaced : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < PC_ENTRIES; e++) begin
        key_taken_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < PC_ENTRIES; e++) begin
        logic [KEY_SLOTS-1:0] set;
        logic [KEY_SLOTS-1:0] clear;
        set   = (key_take_i.idx == PC_IDX_W'(e)) ? take_mask : '0;
        clear = (key_write && (b_idx == PC_IDX_W'(e))) ? KEY_SLOTS'(1) << e_key_ptr : '0;
        key_taken_q[e] <= (key_taken_q[e] | set) & ~clear;
      end
    end
  end

  always_comb begin
    keys_rd_data_o = keys_data;
    for (int s = 0; s < KEY_SLOTS; s++) begin
      keys_rd_data_o[s].valid = key_valid_q[keys_idx_q][s] & ~key_taken_q[keys_idx_q][s];
    end
  end

  // ===========================================================================
  // Stage B: history ring
  // ===========================================================================
  // The ring of an access that follows one of the same entry is taken whole
  // from the forward register, because its read met the write of the access
  // before it.
  hist_slot_t [RING_DEPTH-1:0] ring_rdata;
  hist_slot_t [RING_DEPTH-1:0] ring_fwd_q;
  logic                        ring_fwd_valid_q;
  logic       [  PC_IDX_W-1:0] ring_fwd_idx_q;
  hist_slot_t [RING_DEPTH-1:0] b_ring;
  hist_slot_t [RING_DEPTH-1:0] ring_next;
  logic       [RING_IDX_W-1:0] a_slot;
  logic       [RING_IDX_W-1:0] b_slot_q;
  logic       [RING_IDX_W-1:0] b_slot_idx;
  logic       [    RING_W-1:0] ring_wmask;

  // Ring slot of the access, taken in stage A so that the write mask of the
  // history macros comes from a flop. The access in stage B moves the count
  // of its own entry at the same edge, so its new count is used there.
  always_comb begin
    a_slot = '0;
    for (int w = 0; w < PC_WAYS; w++) begin
      if (a_hit && (a_hit_way == PC_WAY_W'(w))) begin
        a_slot = acc_q[{a_set, PC_WAY_W'(w)}][RING_IDX_W-1:0];
        if (a_same_set && (b_way_q == PC_WAY_W'(w))) begin
          a_slot = acc_next[RING_IDX_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_slot_q <= '0;
    end else if (a_fire) begin
      b_slot_q <= a_slot;
    end
  end

  assign b_slot_idx = b_slot_q;

  // The read address is gated by ready_q so that the macro address pins load
  // a net of their own, because the mapper does not see that load and would
  // leave the set bits of ev_i and a_way on unsized drivers. The macros are
  // read only while ready_q is high.
  logic [PC_IDX_W-1:0] hist_raddr;

  assign hist_raddr = {a_set, a_way} & {PC_IDX_W{ready_q}};

  wry_ram_1r1w #(
      .DEPTH(PC_ENTRIES),
      .WIDTH(RING_W)
  ) u_hist (
      .clk_i  (clk_i),
      .re_i   (a_fire),
      .raddr_i(hist_raddr),
      .rdata_o(ring_rdata),
      .we_i   (b_valid_q),
      .waddr_i(b_idx),
      .wmask_i(ring_wmask),
      .wdata_i({RING_DEPTH{new_slot}})
  );

  assign b_ring = (ring_fwd_valid_q && (ring_fwd_idx_q == b_idx)) ? ring_fwd_q : ring_rdata;

  always_comb begin
    ring_next                                       = b_ring;
    ring_next[b_slot_idx]                           = new_slot;
    ring_wmask                                      = '0;
    ring_wmask[b_slot_idx*HIST_SLOT_W+:HIST_SLOT_W] = '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_fwd_valid_q <= 1'b0;
      ring_fwd_idx_q   <= '0;
      ring_fwd_q       <= '0;
    end else begin
      ring_fwd_valid_q <= b_valid_q;
      if (b_valid_q) begin
        ring_fwd_idx_q <= b_idx;
        ring_fwd_q     <= ring_next;
      end
    end
  end

  // ===========================================================================
  // Stage B: training
  // ===========================================================================
  logic        [ACC_W-1:0] train_acc;
  hist_slot_t              train_key;
  logic                    train;
  logic                    train_push;
  logic                    train_shed;
  wry_md_req_t             train_req;

  assign train_acc  = e_acc - ACC_W'(hist_len);
  assign train_key  = b_ring[train_acc[RING_IDX_W-1:0]];

  // A sampled-mode access trains only keys of the sampled class and keys made
  // new before, whose rows must still be written.
  assign train      = b_valid_q & hist_ok & train_key.key &
                      (~sampled_i | train_key.is_new | train_key.in_class);

  // Successor j sits at index i - H + 1 + j. The last one is the current line.
  always_comb begin
    train_req             = '0;
    train_req.xlat        = b_ev_q.xlat;
    train_req.op          = MD_TRAIN;
    train_req.part        = b_ev_q.ev.part;
    train_req.ns          = b_ev_q.ev.ns;
    train_req.row         = wry_row_index(train_key.line, b_ev_q.ev.ns, b_ev_q.xlat,
                                          cfg_i.part_size[b_ev_q.ev.part]);
    train_req.key_tag     = wry_key_tag(train_key.line, b_ev_q.ev.ns, b_ev_q.xlat);
    train_req.new_key     = train_key.is_new;
    train_req.epoch       = b_ev_q.epoch;
    train_req.seq         = b_ev_q.seq;
    train_req.pc.idx      = b_idx;
    train_req.pc.gen      = e_gen;
    train_req.pc.key_line = train_key.line;
    train_req.pc.key_acc  = train_acc;
    train_req.hist        = hist_len;
    for (int j = 0; j < MAX_HIST; j++) begin
      logic [RING_IDX_W-1:0] succ_slot;
      succ_slot = train_acc[RING_IDX_W-1:0] + RING_IDX_W'(j + 1);
      if (4'(j + 1) == hist_len) begin
        train_req.succ[j] = b_ev_q.ev.line;
      end else if (4'(j + 1) < hist_len) begin
        train_req.succ[j] = b_ring[succ_slot].line;
      end
    end
  end

  // ===========================================================================
  // Filter insertion
  // ===========================================================================
  // A new key enters the filter with its training. The insertion is applied
  // from a register in the next cycle, which is the answer cycle of the next
  // access, and the filter folds it into that answer.
  logic          insert_valid_q;
  wry_flt_hash_t insert_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_valid_q <= 1'b0;
      insert_q       <= '0;
    end else begin
      insert_valid_q <= train_push & train_key.is_new;
      if (train_push) begin
        insert_q <= wry_flt_hash(train_key.line, b_ev_q.ev.part, b_ev_q.ev.ns, b_ev_q.xlat);
      end
    end
  end

  assign flt_insert_valid_o = insert_valid_q;
  assign flt_insert_o       = insert_q;

  // ===========================================================================
  // Request queues
  // ===========================================================================
  logic [NUM_PART-1:0] req_busy;
  logic [         1:0] share_shed;

  wry_pctab_req u_req (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sampled_i        (sampled_i),
      .pred_done_i      (pred_done_i),
      .pred_done_part_i (pred_done_part_i),
      .pred_done_stamp_i(pred_done_stamp_i),
      .walk_done_i      (walk_done_i),
      .stamp_o          (stamp_o),
      .stamp_next_o     (stamp_next),
      .xlat_i           (b_ev_q.xlat),
      .predict_i        (predict),
      .train_i          (train),
      .predict_req_i    (predict_req),
      .train_req_i      (train_req),
      .predict_push_o   (predict_push),
      .predict_shed_o   (predict_shed),
      .train_push_o     (train_push),
      .train_shed_o     (train_shed),
      .share_shed_o     (share_shed),
      .md_req_valid_o   (md_req_valid_o),
      .md_req_ready_i   (md_req_ready_i),
      .md_req_o         (md_req_o),
      .md_req_wait_o    (md_req_wait_o),
      .req_count_o      (req_count_o),
      .xreq_valid_o     (xreq_valid_o),
      .xreq_ready_i     (xreq_ready_i),
      .xreq_o           (xreq_o),
      .xreq_first_o     (xreq_first_o),
      .xlat_done_i      (xlat_done_i),
      .xlat_mdpf_sent_i (xlat_mdpf_sent_i),
      .xlat_room_o      (xlat_room_o),
      .xlat_inflight_o  (xlat_inflight_o),
      .part_busy_o      (req_busy)
  );

  // The stage after B issues nothing, but stays busy so that a command sees
  // the same window as before the queue.
  logic [PART_W-1:0] c_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_part_q  <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_part_q <= b_ev_q.ev.part;
      end
    end
  end

  always_comb begin
    part_busy_o = req_busy;
    if (b_valid_q) begin
      part_busy_o[b_ev_q.ev.part] = 1'b1;
    end
    if (c_valid_q) begin
      part_busy_o[c_part_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Filter clear flag
  // ===========================================================================
  // The filter applies a clear to the answer of the access in stage B in the
  // same cycle and drops the insertion of the access before it, so the flag
  // goes to that access, or waits for the next one.
  logic clear_pending_q;
  logic clear_seen;

  assign clear_seen = flt_clear_i | clear_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pending_q <= 1'b0;
    end else begin
      clear_pending_q <= clear_seen & ~b_valid_q;
    end
  end

  // ===========================================================================
  // Access record and PMU pulses
  // ===========================================================================
  logic           obs_valid_q;
  wry_obs_acc_t   obs_q;
  wry_pmu_pctab_t pmu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_valid_q <= 1'b0;
      obs_q       <= '0;
      pmu_q       <= '0;
    end else begin
      obs_valid_q <= b_valid_q;
      if (b_valid_q) begin
        obs_q.xlat         <= b_ev_q.xlat;
        obs_q.idx          <= b_idx;
        obs_q.seq          <= b_ev_q.seq;
        obs_q.filter_clear <= clear_seen;
        obs_q.sampled      <= sampled_i;
        obs_q.shed_batch   <= batch_shed;
        obs_q.shed_predict <= predict_shed;
        obs_q.shed_train   <= train_shed;
      end
      pmu_q.access         <= b_valid_q & ~b_ev_q.xlat;
      pmu_q.key            <= b_valid_q & is_key;
      pmu_q.key_new        <= b_valid_q & make_new;
      pmu_q.predict        <= predict_push;
      pmu_q.shed_predict   <= predict_shed;
      pmu_q.train          <= train_push;
      pmu_q.shed_train     <= train_shed & ~train_key.is_new;
      pmu_q.shed_train_new <= train_shed & train_key.is_new;
      pmu_q.shed_batch     <= batch_shed;
      pmu_q.pc_alloc       <= b_alloc;
      pmu_q.x_trained      <= b_valid_q & b_ev_q.xlat;
      pmu_q.x_share_shed   <= share_shed;
    end
  end

  assign obs_acc_valid_o = obs_valid_q;
  assign obs_acc_o       = obs_q;
  assign pmu_o           = pmu_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_one_way_hit, a_fire |-> $onehot0(a_way_hit))
  `WRY_ASSERT(a_member_known, b_valid_q |-> !$isunknown(flt_member_i))
  `WRY_ASSERT(a_ready_out_of_reset, ready_q |=> ev_ready_o)
  `WRY_ASSERT(a_trig_outside_sampled, trig_valid_o |-> !$past(sampled_i))
  `WRY_ASSERT(a_insert_with_training, flt_insert_valid_o |-> $past(train_push && train_key.is_new))
  `WRY_ASSERT(a_shed_has_request, obs_acc_valid_o |-> !(obs_acc_o.sampled && obs_acc_o.shed_predict))
  `WRY_ASSERT(a_slot_of_count, b_valid_q |-> (b_slot_q == e_acc[RING_IDX_W-1:0]))
  `WRY_ASSERT(a_trig_room, trig_valid_o |-> (trig_count_i < TRIG_CNT_W'(TRIG_DEPTH)))
  `WRY_ASSERT(a_shed_batch_full,
              batch_trig |-> (batch_shed == (int'(trig_count_i) + int'(trig_valid_q) >= TRIG_DEPTH)))
  `WRY_ASSERT_KNOWN(a_take_known, key_take_valid_i)
  `WRY_ASSERT_KNOWN(a_ready_known, ev_ready_o)

`ifndef SYNTHESIS
  // Slots as the combiner saw them in the cycle before, when the row of a
  // take merged
  logic [KEY_SLOTS-1:0] key_listed_q[PC_ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < PC_ENTRIES; e++) key_listed_q[e] <= '0;
    end else begin
      for (int e = 0; e < PC_ENTRIES; e++) key_listed_q[e] <= key_valid_q[e] & ~key_taken_q[e];
    end
  end

  `WRY_ASSERT(a_take_listed,
              key_take_valid_i |-> ((key_take_i.mask & ~key_listed_q[key_take_i.idx]) == '0))
  `WRY_ASSERT(a_take_slot, key_take_valid_i |-> (key_take_i.mask != '0))
`endif

endmodule
