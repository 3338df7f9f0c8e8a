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
    output wry_pc_state_t   [PC_ENTRIES-1:0] pc_state_o,
    input  logic            [  PC_IDX_W-1:0] keys_rd_idx_i,
    output wry_key_slot_t   [ KEY_SLOTS-1:0] keys_rd_data_o,
    input  logic                             stream_wr_valid_i,
    input  wry_stream_wr_t                   stream_wr_i,
    output logic                             trig_valid_o,
    output wry_batch_trig_t                  trig_o,
    output logic            [  NUM_PART-1:0] part_busy_o,
    output logic                             obs_acc_valid_o,
    output wry_obs_acc_t                     obs_acc_o,
    output wry_pmu_pctab_t                   pmu_o
);

  `include "wry_assert.svh"

  // ===========================================================================
  // Sizes and local types
  // ===========================================================================
  localparam int unsigned REQ_DEPTH = 4;
  localparam int unsigned REQ_CNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned REQS_PER_EVENT = 2;
  localparam int unsigned BATCH_W = 3;
  localparam int unsigned PLRU_W = PC_WAYS - 1;
  localparam int unsigned STREAM_SPAN = MAX_HIST;

  typedef struct packed {
    logic [PC_HASH_W-PC_SET_W-1:0] pc_high;
    logic [PART_W-1:0]             part;
    logic                          ns;
  } pc_tag_t;

  typedef struct packed {
    logic              is_new;
    logic              key;
    logic [LINE_W-1:0] line;
  } hist_slot_t;

  typedef struct packed {
    logic [ACC_W-1:0]  acc;
    logic [LINE_W-1:0] line;
  } key_rec_t;

  localparam int unsigned HIST_SLOT_W = $bits(hist_slot_t);
  localparam int unsigned RING_W = RING_DEPTH * HIST_SLOT_W;
  localparam int unsigned KEY_REC_W = $bits(key_rec_t);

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
  logic    [     ACC_W-1:0] stream_base_q[PC_ENTRIES];
  logic                     stream_live_q[PC_ENTRIES];
  logic    [    PLRU_W-1:0] plru_q       [   PC_SETS];

  // ===========================================================================
  // Stage 1: set lookup, allocation, array reads and filter query
  // ===========================================================================
  logic                     s1_fire;
  logic    [  PC_SET_W-1:0] s1_set;
  pc_tag_t                  s1_tag;
  logic    [   PC_WAYS-1:0] s1_way_hit;
  logic    [   PC_WAYS-1:0] s1_way_free;
  logic                     s1_hit;
  logic    [  PC_WAY_W-1:0] s1_hit_way;
  logic    [  PC_WAY_W-1:0] s1_free_way;
  logic    [  PC_WAY_W-1:0] s1_victim;
  logic    [  PC_WAY_W-1:0] s1_way;
  logic    [  PC_IDX_W-1:0] s1_idx;
  logic                     s1_alloc;
  logic    [    PLRU_W-1:0] s1_plru;
  logic    [    PLRU_W-1:0] s1_plru_next;
  logic    [ REQ_CNT_W-1:0] req_count;
  logic                     s2_valid_q;
  logic                     req_leaving;

  // Every access of the pipeline can leave two requests, so an event enters
  // only when the buffer holds room for it and for the access ahead of it. A
  // request leaving the buffer in this cycle counts as room, which keeps a key
  // event with two requests from costing a bubble.
  assign req_leaving = md_req_ready_i && (req_count != '0);
  assign ev_ready_o = (32'(req_count) + (s2_valid_q ? REQS_PER_EVENT : 0) + REQS_PER_EVENT)
                      <= (REQ_DEPTH + 32'(req_leaving));
  assign s1_fire = ev_valid_i & ev_ready_o;

  assign s1_set = wry_pc_set(ev_i.ev.pc_hash);
  assign s1_tag = pc_tag_t'(wry_pc_tag(ev_i.ev.pc_hash, ev_i.ev.part, ev_i.ev.ns));

  always_comb begin
    s1_hit_way  = '0;
    s1_free_way = '0;
    for (int w = 0; w < PC_WAYS; w++) begin
      s1_way_hit[w]  = entry_valid_q[{s1_set, PC_WAY_W'(w)}] &
                       (tag_q[{s1_set, PC_WAY_W'(w)}] == s1_tag);
      s1_way_free[w] = ~entry_valid_q[{s1_set, PC_WAY_W'(w)}];
    end
    for (int w = PC_WAYS - 1; w >= 0; w--) begin
      if (s1_way_hit[w]) s1_hit_way = PC_WAY_W'(w);
      if (s1_way_free[w]) s1_free_way = PC_WAY_W'(w);
    end
  end

  // Tree pseudo-LRU: bit 0 is the root, bit 1 covers ways 0 and 1, bit 2
  // covers ways 2 and 3.
  assign s1_plru   = plru_q[s1_set];
  assign s1_victim = s1_plru[0] ? {1'b1, s1_plru[2]} : {1'b0, s1_plru[1]};
  assign s1_hit    = |s1_way_hit;
  assign s1_way    = s1_hit ? s1_hit_way : (|s1_way_free) ? s1_free_way : s1_victim;
  assign s1_idx    = {s1_set, s1_way};
  assign s1_alloc  = s1_fire & ~s1_hit;

  always_comb begin
    s1_plru_next = s1_plru;
    if (!s1_way[1]) begin
      s1_plru_next[0] = 1'b1;
      s1_plru_next[1] = ~s1_way[0];
    end else begin
      s1_plru_next[0] = 1'b0;
      s1_plru_next[2] = ~s1_way[0];
    end
  end

  assign flt_query_valid_o = s1_fire;
  assign flt_query_o       = wry_flt_hash(ev_i.ev.line, ev_i.ev.part, ev_i.ev.ns);

  // ===========================================================================
  // Stage 2 registers
  // ===========================================================================
  wry_event_t                    s2_ev_q;
  logic          [ PC_IDX_W-1:0] s2_idx_q;
  wry_flt_hash_t                 s2_flt_q;
  logic          [ROW_IDX_W-1:0] s2_row_q;
  logic          [KEY_TAG_W-1:0] s2_key_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_ev_q      <= '0;
      s2_idx_q     <= '0;
      s2_flt_q     <= '0;
      s2_row_q     <= '0;
      s2_key_tag_q <= '0;
    end else begin
      s2_valid_q <= s1_fire;
      if (s1_fire) begin
        s2_ev_q      <= ev_i;
        s2_idx_q     <= s1_idx;
        s2_flt_q     <= flt_query_o;
        s2_row_q     <= wry_row_index(ev_i.ev.line, ev_i.ev.ns, cfg_i.part_size[ev_i.ev.part]);
        s2_key_tag_q <= wry_key_tag(ev_i.ev.line, ev_i.ev.ns);
      end
    end
  end

  // ===========================================================================
  // History ring
  // ===========================================================================
  // The write of stage 2 meets the stage 1 read of the next access, so the
  // ring of an access that follows one of the same entry is taken whole from
  // the forward register instead of the array.
  hist_slot_t [RING_DEPTH-1:0] ring_rdata;
  hist_slot_t [RING_DEPTH-1:0] ring_fwd_q;
  logic                        ring_fwd_valid_q;
  logic       [  PC_IDX_W-1:0] ring_fwd_idx_q;
  hist_slot_t [RING_DEPTH-1:0] s2_ring;
  hist_slot_t [RING_DEPTH-1:0] ring_next;
  hist_slot_t                  new_slot;
  logic       [RING_IDX_W-1:0] new_slot_idx;
  logic       [    RING_W-1:0] ring_wmask;

  wry_ram_1r1w #(
      .DEPTH(PC_ENTRIES),
      .WIDTH(RING_W)
  ) u_hist (
      .clk_i  (clk_i),
      .re_i   (s1_fire),
      .raddr_i(s1_idx),
      .rdata_o(ring_rdata),
      .we_i   (s2_valid_q),
      .waddr_i(s2_idx_q),
      .wmask_i(ring_wmask),
      .wdata_i({RING_DEPTH{new_slot}})
  );

  assign s2_ring = (ring_fwd_valid_q && (ring_fwd_idx_q == s2_idx_q)) ? ring_fwd_q : ring_rdata;

  always_comb begin
    ring_next                                         = s2_ring;
    ring_next[new_slot_idx]                           = new_slot;
    ring_wmask                                        = '0;
    ring_wmask[new_slot_idx*HIST_SLOT_W+:HIST_SLOT_W] = '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_fwd_valid_q <= 1'b0;
      ring_fwd_idx_q   <= '0;
      ring_fwd_q       <= '0;
    end else begin
      ring_fwd_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        ring_fwd_idx_q <= s2_idx_q;
        ring_fwd_q     <= ring_next;
      end
    end
  end

  // ===========================================================================
  // Stage 2: key decision
  // ===========================================================================
  logic [     ACC_W-1:0] e_acc;
  logic                  e_warm;
  logic [  SPARSE_W-1:0] e_sparse;
  logic [   BATCH_W-1:0] e_batch;
  logic [     GEN_W-1:0] e_gen;
  logic [KEY_SLOT_W-1:0] e_key_ptr;
  logic [    SPARSE_W:0] sparse_step;
  logic                  sparse_reached;
  logic                  is_key;
  logic                  is_new;
  logic [     ACC_W-1:0] acc_next;

  assign e_acc              = acc_q[s2_idx_q];
  assign e_warm             = warm_q[s2_idx_q];
  assign e_sparse           = sparse_q[s2_idx_q];
  assign e_batch            = batch_q[s2_idx_q];
  assign e_gen              = gen_q[s2_idx_q];
  assign e_key_ptr          = key_ptr_q[s2_idx_q];

  assign sparse_step        = {1'b0, e_sparse} + 1'b1;
  assign sparse_reached     = sparse_step >= {1'b0, cfg_i.sparsity};
  assign is_key             = flt_member_i | sparse_reached;
  assign is_new             = ~flt_member_i & sparse_reached;
  assign acc_next           = e_acc + 1'b1;

  assign flt_insert_valid_o = s2_valid_q & is_new;
  assign flt_insert_o       = s2_flt_q;

  assign new_slot_idx       = e_acc[RING_IDX_W-1:0];
  assign new_slot.is_new    = is_new;
  assign new_slot.key       = is_key;
  assign new_slot.line      = s2_ev_q.ev.line;

  // ===========================================================================
  // Stage 2: predict and training
  // ===========================================================================
  logic        [      3:0] hist_len;
  logic                    hist_ok;
  logic        [ACC_W-1:0] train_acc;
  hist_slot_t              train_key;
  logic                    predict;
  logic                    train;
  wry_md_req_t             predict_req;
  wry_md_req_t             train_req;

  assign hist_len = cfg_i.hist;
  assign hist_ok   = (hist_len != '0) && (hist_len <= 4'(MAX_HIST)) &&
                     (e_warm || (e_acc >= ACC_W'(hist_len)));
  assign train_acc = e_acc - ACC_W'(hist_len);
  assign train_key = s2_ring[train_acc[RING_IDX_W-1:0]];

  assign predict = s2_valid_q & is_key & ~sampled_i;
  assign train = s2_valid_q & hist_ok & train_key.key;

  always_comb begin
    predict_req             = '0;
    predict_req.op          = MD_PREDICT;
    predict_req.part        = s2_ev_q.ev.part;
    predict_req.ns          = s2_ev_q.ev.ns;
    predict_req.row         = s2_row_q;
    predict_req.key_tag     = s2_key_tag_q;
    predict_req.new_key     = is_new;
    predict_req.epoch       = s2_ev_q.epoch;
    predict_req.seq         = s2_ev_q.seq;
    predict_req.pc.idx      = s2_idx_q;
    predict_req.pc.gen      = e_gen;
    predict_req.pc.key_line = s2_ev_q.ev.line;
    predict_req.pc.key_acc  = e_acc;
    predict_req.hist        = hist_len;
  end

  // Successor j sits at index i - H + 1 + j. The last one is the current line.
  always_comb begin
    train_req = '0;
    train_req.op = MD_TRAIN;
    train_req.part = s2_ev_q.ev.part;
    train_req.ns = s2_ev_q.ev.ns;
    train_req.row = wry_row_index(train_key.line, s2_ev_q.ev.ns, cfg_i.part_size[s2_ev_q.ev.part]);
    train_req.key_tag = wry_key_tag(train_key.line, s2_ev_q.ev.ns);
    train_req.new_key = train_key.is_new;
    train_req.epoch = s2_ev_q.epoch;
    train_req.seq = s2_ev_q.seq;
    train_req.pc.idx = s2_idx_q;
    train_req.pc.gen = e_gen;
    train_req.pc.key_line = train_key.line;
    train_req.pc.key_acc = train_acc;
    train_req.hist = hist_len;
    for (int j = 0; j < MAX_HIST; j++) begin
      logic [RING_IDX_W-1:0] succ_slot;
      succ_slot = train_acc[RING_IDX_W-1:0] + RING_IDX_W'(j + 1);
      if (4'(j + 1) == hist_len) begin
        train_req.succ[j] = s2_ev_q.ev.line;
      end else if (4'(j + 1) < hist_len) begin
        train_req.succ[j] = s2_ring[succ_slot].line;
      end
    end
  end

  // ===========================================================================
  // Request buffer
  // ===========================================================================
  logic        [         1:0] req_in_valid;
  wry_md_req_t [         1:0] req_in;
  logic        [NUM_PART-1:0] req_busy;

  assign req_in_valid[0] = predict | train;
  assign req_in_valid[1] = predict & train;
  assign req_in[0]       = predict ? predict_req : train_req;
  assign req_in[1]       = train_req;

  wry_pctab_reqbuf #(
      .DEPTH(REQ_DEPTH),
      .CNT_W(REQ_CNT_W)
  ) u_reqbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_in_valid),
      .in_req_i   (req_in),
      .out_valid_o(md_req_valid_o),
      .out_ready_i(md_req_ready_i),
      .out_o      (md_req_o),
      .count_o    (req_count),
      .part_busy_o(req_busy)
  );

  always_comb begin
    part_busy_o = req_busy;
    if (s2_valid_q) begin
      part_busy_o[s2_ev_q.ev.part] = 1'b1;
    end
  end

  // ===========================================================================
  // Batch trigger
  // ===========================================================================
  logic            [BATCH_W-1:0] batch_step;
  logic                          batch_reached;
  logic                          trig_valid_q;
  wry_batch_trig_t               trig_q;

  assign batch_step    = e_batch + 1'b1;
  assign batch_reached = batch_step >= cfg_i.batch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_valid_q <= 1'b0;
      trig_q       <= '0;
    end else begin
      trig_valid_q <= s2_valid_q & ~sampled_i & batch_reached;
      if (s2_valid_q) begin
        trig_q.idx <= s2_idx_q;
        trig_q.acc <= acc_next;
        trig_q.seq <= s2_ev_q.seq;
      end
    end
  end

  assign trig_valid_o = trig_valid_q;
  assign trig_o       = trig_q;

  // ===========================================================================
  // Entry update
  // ===========================================================================
  // Stage 2 writes its entry, a finished batch clears the counter after it,
  // and an allocation in stage 1 overrides both because it starts a new
  // owner.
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
    end else begin
      if (s2_valid_q) begin
        acc_q[s2_idx_q]    <= acc_next;
        warm_q[s2_idx_q]   <= e_warm | (e_acc >= ACC_W'(MAX_HIST - 1));
        sparse_q[s2_idx_q] <= is_key ? '0 : sparse_step[SPARSE_W-1:0];
        if (!sampled_i) begin
          batch_q[s2_idx_q] <= batch_reached ? '0 : batch_step;
        end
        if (is_key) begin
          key_ptr_q[s2_idx_q]              <= e_key_ptr + 1'b1;
          key_valid_q[s2_idx_q][e_key_ptr] <= 1'b1;
        end
      end

      if (s1_fire) begin
        plru_q[s1_set] <= s1_plru_next;
      end

      if (s1_alloc) begin
        entry_valid_q[s1_idx] <= 1'b1;
        tag_q[s1_idx]         <= s1_tag;
        gen_q[s1_idx]         <= gen_q[s1_idx] + 1'b1;
        acc_q[s1_idx]         <= '0;
        warm_q[s1_idx]        <= 1'b0;
        sparse_q[s1_idx]      <= '0;
        batch_q[s1_idx]       <= '0;
        key_ptr_q[s1_idx]     <= '0;
        key_valid_q[s1_idx]   <= '0;
      end
    end
  end

  // ===========================================================================
  // Stream liveness
  // ===========================================================================
  // A stream is dead once the entry has moved STREAM_SPAN accesses past its
  // base, since every candidate position has then fallen below 1. The check
  // runs on every access, so the base distance can never wrap.
  logic [ACC_W-1:0] stream_base_d[PC_ENTRIES];
  logic             stream_live_d[PC_ENTRIES];

  always_comb begin
    for (int e = 0; e < PC_ENTRIES; e++) begin
      logic [ACC_W-1:0] distance;
      stream_base_d[e] = stream_base_q[e];
      stream_live_d[e] = stream_live_q[e];
      if (stream_wr_valid_i && (stream_wr_i.idx == PC_IDX_W'(e))) begin
        stream_base_d[e] = stream_wr_i.base;
        stream_live_d[e] = 1'b1;
      end
      distance = acc_next - stream_base_d[e];
      if (s2_valid_q && (s2_idx_q == PC_IDX_W'(e)) && (distance >= ACC_W'(STREAM_SPAN))) begin
        stream_live_d[e] = 1'b0;
      end
      if (sampled_i || (s1_alloc && (s1_idx == PC_IDX_W'(e)))) begin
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
    end
  end

  // ===========================================================================
  // Key list
  // ===========================================================================
  // One array per slot, so a write meets a read of the same entry only in the
  // slot it writes, and that slot is forwarded.
  logic                      key_we;
  key_rec_t                  key_wr_rec;
  key_rec_t [ KEY_SLOTS-1:0] keys_rdata;
  logic     [  PC_IDX_W-1:0] keys_rd_idx_q;
  logic                      key_fwd_valid_q;
  logic     [  PC_IDX_W-1:0] key_fwd_idx_q;
  logic     [KEY_SLOT_W-1:0] key_fwd_slot_q;
  key_rec_t                  key_fwd_rec_q;

  assign key_we          = s2_valid_q & is_key;
  assign key_wr_rec.acc  = e_acc;
  assign key_wr_rec.line = s2_ev_q.ev.line;

  for (genvar s = 0; s < KEY_SLOTS; s++) begin : g_key_slot
    wry_ram_1r1w #(
        .DEPTH(PC_ENTRIES),
        .WIDTH(KEY_REC_W)
    ) u_keys (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(keys_rd_idx_i),
        .rdata_o(keys_rdata[s]),
        .we_i   (key_we && (e_key_ptr == KEY_SLOT_W'(s))),
        .waddr_i(s2_idx_q),
        .wmask_i({KEY_REC_W{1'b1}}),
        .wdata_i(key_wr_rec)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keys_rd_idx_q   <= '0;
      key_fwd_valid_q <= 1'b0;
      key_fwd_idx_q   <= '0;
      key_fwd_slot_q  <= '0;
      key_fwd_rec_q   <= '0;
    end else begin
      keys_rd_idx_q   <= keys_rd_idx_i;
      key_fwd_valid_q <= key_we;
      if (key_we) begin
        key_fwd_idx_q  <= s2_idx_q;
        key_fwd_slot_q <= e_key_ptr;
        key_fwd_rec_q  <= key_wr_rec;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < KEY_SLOTS; s++) begin
      key_rec_t rec;
      rec = keys_rdata[s];
      if (key_fwd_valid_q && (key_fwd_idx_q == keys_rd_idx_q) &&
          (key_fwd_slot_q == KEY_SLOT_W'(s))) begin
        rec = key_fwd_rec_q;
      end
      keys_rd_data_o[s].valid = key_valid_q[keys_rd_idx_q][s];
      keys_rd_data_o[s].line  = rec.line;
      keys_rd_data_o[s].acc   = rec.acc;
    end
  end

  // ===========================================================================
  // PMU pulses
  // ===========================================================================
  wry_pmu_pctab_t pmu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmu_q <= '0;
    end else begin
      pmu_q.access   <= s2_valid_q;
      pmu_q.key      <= s2_valid_q & is_key;
      pmu_q.key_new  <= s2_valid_q & is_new;
      pmu_q.predict  <= predict;
      pmu_q.train    <= train;
      pmu_q.pc_alloc <= s1_alloc;
    end
  end

  assign pmu_o = pmu_q;

  // Placeholder until shedding is built: no request is shed
  assign obs_acc_valid_o          = pmu_q.access;
  assign obs_acc_o                = '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_one_way_hit, s1_fire |-> $onehot0(s1_way_hit))
  `WRY_ASSERT(a_member_known, s2_valid_q |-> !$isunknown(flt_member_i))
  `WRY_ASSERT(
      a_ready_has_room,
      ev_ready_o |-> ((32'(req_count) + 32'(s2_valid_q) * REQS_PER_EVENT - 32'(req_leaving)) <= (REQ_DEPTH - REQS_PER_EVENT)))
  `WRY_ASSERT(a_trig_outside_sampled, trig_valid_o |-> !$past(sampled_i))
  `WRY_ASSERT(a_insert_after_query, flt_insert_valid_o |-> $past(flt_query_valid_o))
  `WRY_ASSERT_KNOWN(a_ready_known, ev_ready_o)

endmodule
