// =============================================================================
// wry_mdc.sv : metadata cache
// =============================================================================

module wry_mdc
  import wry_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  wry_cfg_t                     cfg_i,
  input  logic          [NUM_PART-1:0] part_fence_i,
  input  logic          [NUM_PART-1:0] part_drop_i,
  input  logic                         ls_allow_i,
  input  logic                         req_valid_i,
  output logic                         req_ready_o,
  input  wry_md_req_t                  req_i,
  input  logic                         mdpf_valid_i,
  output logic                         mdpf_ready_o,
  input  wry_md_req_t                  mdpf_i,
  output logic                         pred_next_valid_o,
  output logic          [PC_IDX_W-1:0] pred_next_idx_o,
  output logic                         pred_valid_o,
  input  logic                         pred_ready_i,
  output wry_pred_rsp_t                pred_o,
  output logic                         upd_valid_o,
  input  logic                         upd_ready_i,
  output wry_upd_cmd_t                 upd_cmd_o,
  output wry_row_t                     upd_row_o,
  input  logic                         upd_res_valid_i,
  input  wry_upd_res_t                 upd_res_i,
  output logic                         fill_req_valid_o,
  input  logic                         fill_req_ready_i,
  output wry_fill_req_t                fill_req_o,
  input  logic                         fill_rsp_valid_i,
  output logic                         fill_rsp_ready_o,
  input  wry_fill_rsp_t                fill_rsp_i,
  output logic                         wb_req_valid_o,
  input  logic                         wb_req_ready_i,
  output wry_wb_req_t                  wb_req_o,
  input  logic                         wb_rsp_valid_i,
  input  wry_wb_rsp_t                  wb_rsp_i,
  input  logic                         walk_valid_i,
  input  wry_walk_cmd_t                walk_cmd_i,
  output logic                         walk_done_o,
  output logic          [NUM_PART-1:0] part_busy_o,
  output wry_pmu_mdc_t                 pmu_o
);

  `include "wry_assert.svh"

  localparam int unsigned KEY_W = PART_W + ROW_IDX_W;
  localparam int unsigned ROW_HI_W = ROW_IDX_W - MDC_SET_W;
  localparam int unsigned TAG_WORD_W = MDC_WAYS * MDC_TAG_W;
  localparam int unsigned PLRU_W = MDC_WAYS - 1;
  localparam int unsigned WAIT_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned CNT_W = MSHR_W + 1;
  localparam int unsigned WCNT_W = WAIT_W + 1;
  localparam int unsigned PRED_DEPTH = 2;
  localparam int unsigned UPD_DEPTH = 2;
  localparam int unsigned IFQ_DEPTH = 8;
  localparam int unsigned IFQ_W = $clog2(IFQ_DEPTH);
  localparam int unsigned DISC_W = 6;
  localparam int unsigned HOLD_BOUND = 1024;
  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_BOUND) + 1;

  typedef enum logic [1:0] {
    OP_REQ    = 2'd0,
    OP_REPLAY = 2'd1,
    OP_FILL   = 2'd2,
    OP_WALK   = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e              kind;
    wry_md_req_t           req;
    logic [KEY_W-1:0]      key;
    logic [MDC_SET_W-1:0]  set;
    logic [MDC_SLOT_W-1:0] slot;
    logic                  bypass;
  } lk_op_t;

  typedef enum logic [1:0] {
    S2_PRED  = 2'd0,
    S2_TRAIN = 2'd1,
    S2_EVICT = 2'd2
  } s2_kind_e;

  // ===========================================================================
  // Pseudo-LRU tree: node 0 is the root, 1 and 2 the halves, 3 to 6 the pairs.
  // A node bit points to the half that holds the next victim.
  // ===========================================================================
  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] tree,
                                                   input logic [MDC_WAY_W-1:0] way);
    plru_touch                   = tree;
    plru_touch[0]                = !way[2];
    plru_touch[1+int'(way[2])]   = !way[1];
    plru_touch[3+int'(way[2:1])] = !way[0];
  endfunction

  function automatic logic [MDC_WAY_W-1:0] plru_pick(input logic [PLRU_W-1:0] tree,
                                                     input logic [MDC_WAYS-1:0] allowed);
    logic [1:0] half_ok;
    logic [3:0] pair_ok;
    logic       upper;
    logic       odd;
    logic [1:0] pair;
    for (int p = 0; p < 4; p++) begin
      pair_ok[p] = allowed[2*p] || allowed[2*p+1];
    end
    half_ok[0] = pair_ok[0] || pair_ok[1];
    half_ok[1] = pair_ok[2] || pair_ok[3];
    upper      = half_ok[1] && (tree[0] || !half_ok[0]);
    pair[1]    = upper;
    pair[0]    = pair_ok[{upper, 1'b1}] && (tree[1+int'(upper)] || !pair_ok[{upper, 1'b0}]);
    odd        = allowed[{pair, 1'b1}] && (tree[3+int'(pair)] || !allowed[{pair, 1'b0}]);
    plru_pick  = {pair, odd};
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic          [  MDC_SETS-1:0][  MDC_WAYS-1:0] valid_q;
  logic          [  MDC_SETS-1:0][  MDC_WAYS-1:0] dirty_q;
  logic          [  MDC_SETS-1:0][    PLRU_W-1:0] plru_q;

  logic                                           hold_valid_q;
  wry_md_req_t                                    hold_q;
  logic          [HOLD_CNT_W-1:0]                 hold_age_q;

  logic                                           s1_valid_q;
  lk_op_t                                         s1_q;
  logic                                           s1_first_q;
  logic                                           s1_evicted_q;
  logic          [ MDC_WAY_W-1:0]                 s1_vway_q;
  logic          [TAG_WORD_W-1:0]                 s1_tags_q;

  logic                                           s2_valid_q;
  s2_kind_e                                       s2_kind_q;
  wry_md_req_t                                    s2_req_q;
  logic                                           s2_hit_q;
  logic          [MDC_SLOT_W-1:0]                 s2_slot_q;
  logic                                           s2_from_fr_q;
  wry_row_t                                       s2_row_q;
  logic          [      WB_W-1:0]                 s2_wb_idx_q;

  logic                                           tw_valid_q;
  logic          [ MDC_SET_W-1:0]                 tw_set_q;
  logic          [TAG_WORD_W-1:0]                 tw_word_q;

  logic          [    DISC_W-1:0]                 disc_q;

  // Miss handling
  logic                                           mh_lk_hit;
  logic          [    MSHR_W-1:0]                 mh_lk_idx;
  logic          [    MSHR_W-1:0]                 mh_free_idx;
  logic          [     CNT_W-1:0]                 mh_free_cnt;
  logic          [    WCNT_W-1:0]                 mh_wait_free_cnt;
  logic                                           mh_alloc;
  logic                                           mh_alloc_from_wb;
  logic                                           mh_wait;
  logic          [    MSHR_W-1:0]                 mh_wait_mshr;
  logic                                           fop_valid;
  logic          [     KEY_W-1:0]                 fop_key;
  logic                                           fop_take;
  logic                                           fill_done;
  logic          [ MDC_WAY_W-1:0]                 fill_way;
  wry_row_t                                       fr_row;
  logic                                           rp_valid;
  wry_md_req_t                                    rp_req;
  logic          [MDC_SLOT_W-1:0]                 rp_slot;
  logic                                           rp_bypass;
  logic                                           rp_take;
  logic          [      WB_W-1:0]                 wbf_idx;
  wry_row_t                                       wbf_data;
  logic                                           wb_unpin_valid;
  logic          [      WB_W-1:0]                 wb_unpin_idx;
  logic          [  NUM_PART-1:0]                 mh_busy;
  logic          [  NUM_PART-1:0]                 mh_fr_busy;
  logic                                           mh_fill;
  logic                                           mh_discard;

  // Writeback buffer
  logic                                           wb_miss_hit;
  logic          [      WB_W-1:0]                 wb_miss_idx;
  logic          [     KEY_W-1:0]                 vic_key;
  logic                                           wb_vic_hit;
  logic          [      WB_W-1:0]                 wb_vic_idx;
  logic                                           wb_vic_open;
  logic                                           wb_free_valid;
  logic          [      WB_W-1:0]                 wb_free_idx;
  logic                                           wb_alloc;
  logic                                           wb_replace;
  logic          [      WB_W-1:0]                 wb_evict_idx;
  logic          [  NUM_PART-1:0]                 wb_busy;
  logic                                           wb_written;

  // Walker
  logic                                           walk_step_valid;
  logic          [ MDC_SET_W-1:0]                 walk_step_set;
  logic                                           walk_take;
  wry_walk_cmd_t                                  walk_cmd;
  logic          [  NUM_PART-1:0]                 drain_busy;

  // Data array
  logic                                           arr_ce;
  logic                                           arr_we;
  logic          [MDC_SLOT_W-1:0]                 arr_slot;
  wry_row_t                                       arr_wdata;
  wry_row_t                                       arr_rdata;
  logic                                           res_write;

  // Tag array
  logic                                           tag_re;
  logic          [ MDC_SET_W-1:0]                 tag_raddr;
  logic          [TAG_WORD_W-1:0]                 tag_rdata;
  logic                                           tag_we;
  logic          [TAG_WORD_W-1:0]                 tag_wmask;
  logic          [TAG_WORD_W-1:0]                 tag_wdata;
  logic          [TAG_WORD_W-1:0]                 tag_word_new;

  // Output queues
  logic          [           1:0]                 pred_cnt_q;
  logic                                           pred_pop;
  logic                                           pred_push;
  logic          [           1:0]                 upd_cnt_q;
  logic                                           upd_pop;
  logic                                           upd_push;
  logic          [ IFQ_DEPTH-1:0]                 ifq_valid_q;
  logic          [ IFQ_DEPTH-1:0][MDC_SLOT_W-1:0] ifq_slot_q;
  logic          [ IFQ_DEPTH-1:0][    PART_W-1:0] ifq_part_q;
  logic          [     IFQ_W-1:0]                 ifq_wptr_q;
  logic          [     IFQ_W-1:0]                 ifq_rptr_q;
  logic                                           ifq_push;
  logic                                           ifq_full;

  // ===========================================================================
  // Admission
  // ===========================================================================
  // Every request in the hold register or the lookup stage has an MSHR and a
  // waiter slot reserved, so a new request is taken only with one more free.
  logic          [     CNT_W-1:0]                 unresolved;
  logic                                           new_valid;
  wry_md_req_t                                    new_req;

  assign unresolved = CNT_W'(hold_valid_q) + CNT_W'(s1_valid_q && s1_q.kind == OP_REQ);
  assign req_ready_o  = !hold_valid_q
                      && (mh_free_cnt > unresolved)
                      && (WCNT_W'(mh_wait_free_cnt) > WCNT_W'(unresolved));
  assign mdpf_ready_o = req_ready_o && !req_valid_i;
  assign new_valid = (req_valid_i && req_ready_o) || (mdpf_valid_i && mdpf_ready_o);
  assign new_req = req_valid_i ? req_i : mdpf_i;

  // ===========================================================================
  // Stage 0: source select and tag read
  // ===========================================================================
  // Replays, fills and walker steps go ahead of requests, so they never wait
  // behind a request held at admission.
  logic   s0_valid;
  lk_op_t s0_op;
  logic   s0_take;
  logic   s1_adv;
  logic   sel_rp;
  logic   sel_fop;
  logic   sel_walk;
  logic   sel_hold;
  logic   sel_new;

  assign sel_rp   = rp_valid;
  assign sel_fop  = !sel_rp && fop_valid;
  assign sel_walk = !sel_rp && !sel_fop && walk_step_valid;
  assign sel_hold = !sel_rp && !sel_fop && !sel_walk && hold_valid_q;
  assign sel_new  = !sel_rp && !sel_fop && !sel_walk && !hold_valid_q && new_valid;
  assign s0_valid = sel_rp || sel_fop || sel_walk || sel_hold || sel_new;
  assign s0_take  = s0_valid && (!s1_valid_q || s1_adv);

  always_comb begin
    s0_op = '0;
    if (sel_rp) begin
      s0_op.kind   = OP_REPLAY;
      s0_op.req    = rp_req;
      s0_op.key    = {rp_req.part, rp_req.row};
      s0_op.set    = rp_slot[MDC_SLOT_W-1:MDC_WAY_W];
      s0_op.slot   = rp_slot;
      s0_op.bypass = rp_bypass;
    end else if (sel_fop) begin
      s0_op.kind = OP_FILL;
      s0_op.key  = fop_key;
      s0_op.set  = fop_key[MDC_SET_W-1:0];
    end else if (sel_walk) begin
      s0_op.kind = OP_WALK;
      s0_op.set  = walk_step_set;
    end else begin
      s0_op.kind = OP_REQ;
      s0_op.req  = sel_hold ? hold_q : new_req;
      s0_op.key  = {s0_op.req.part, s0_op.req.row};
      s0_op.set  = s0_op.req.row[MDC_SET_W-1:0];
    end
  end

  assign rp_take   = s0_take && sel_rp;
  assign fop_take  = s0_take && sel_fop;
  assign walk_take = s0_take && sel_walk;
  assign tag_re    = s0_valid;
  assign tag_raddr = s0_op.set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_q       <= '0;
      hold_age_q   <= '0;
    end else begin
      if (new_valid && !(sel_new && s0_take)) begin
        hold_valid_q <= 1'b1;
        hold_q       <= new_req;
      end else if (sel_hold && s0_take) begin
        hold_valid_q <= 1'b0;
      end
      hold_age_q <= hold_valid_q ? hold_age_q + HOLD_CNT_W'(1) : '0;
    end
  end

  wry_ram_1r1w #(
      .DEPTH(MDC_SETS),
      .WIDTH(TAG_WORD_W)
  ) u_tags (
      .clk_i  (clk_i),
      .re_i   (tag_re),
      .raddr_i(tag_raddr),
      .rdata_o(tag_rdata),
      .we_i   (tag_we),
      .waddr_i(s1_q.set),
      .wmask_i(tag_wmask),
      .wdata_i(tag_wdata)
  );

  // ===========================================================================
  // Stage 1: tag compare, miss handling and data-array access
  // ===========================================================================
  logic [TAG_WORD_W-1:0]                tags_now;
  logic [  MDC_WAYS-1:0][MDC_TAG_W-1:0] way_tag;
  logic [ MDC_TAG_W-1:0]                op_tag;
  logic [  MDC_WAYS-1:0]                set_valid;
  logic [  MDC_WAYS-1:0]                set_dirty;
  logic [    PLRU_W-1:0]                set_plru;
  logic [  MDC_WAYS-1:0]                way_hit;
  logic                                 hit;
  logic [ MDC_WAY_W-1:0]                hit_way;
  logic [  MDC_WAYS-1:0]                ifq_ways;
  logic                                 ifq_slot_busy;
  logic                                 fenced;
  logic                                 pred_space;
  logic                                 upd_space;

  // A tag write meets a read of the same set in the previous cycle, whose
  // data is undefined, so the written word is forwarded.
  assign tags_now = !s1_first_q ? s1_tags_q
                  : (tw_valid_q && tw_set_q == s1_q.set) ? tw_word_q
                  : tag_rdata;
  assign way_tag = tags_now;
  assign op_tag = {s1_q.key[KEY_W-1:ROW_IDX_W], s1_q.key[ROW_IDX_W-1:MDC_SET_W]};
  assign set_valid = valid_q[s1_q.set];
  assign set_dirty = dirty_q[s1_q.set];
  assign set_plru = plru_q[s1_q.set];

  always_comb begin
    hit     = 1'b0;
    hit_way = '0;
    for (int w = MDC_WAYS - 1; w >= 0; w--) begin
      way_hit[w] = set_valid[w] && (way_tag[w] == op_tag);
      if (way_hit[w]) begin
        hit     = 1'b1;
        hit_way = MDC_WAY_W'(w);
      end
    end
  end

  // Ways of this set with an update in flight
  always_comb begin
    ifq_ways      = '0;
    ifq_slot_busy = 1'b0;
    for (int i = 0; i < IFQ_DEPTH; i++) begin
      if (ifq_valid_q[i] && ifq_slot_q[i][MDC_SLOT_W-1:MDC_WAY_W] == s1_q.set) begin
        ifq_ways[ifq_slot_q[i][MDC_WAY_W-1:0]] = 1'b1;
      end
      if (ifq_valid_q[i] && ifq_slot_q[i] == s1_q.slot) begin
        ifq_slot_busy = 1'b1;
      end
    end
  end

  assign res_write = upd_res_valid_i && (upd_res_i.outcome == UPD_CHANGED);
  assign fenced = part_fence_i[s1_q.key[KEY_W-1:ROW_IDX_W]];
  assign pred_space = (3'(pred_cnt_q) + 3'(s2_valid_q && s2_kind_q == S2_PRED)
                       - 3'(pred_pop)) < 3'(PRED_DEPTH);
  assign upd_space  = (3'(upd_cnt_q) + 3'(s2_valid_q && s2_kind_q == S2_TRAIN)
                       - 3'(upd_pop)) < 3'(UPD_DEPTH);
  assign ifq_full = &ifq_valid_q;

  // Victim choice for fills: an invalid way first, else pseudo-LRU, never a
  // way with an update in flight
  logic [ MDC_WAYS-1:0] vic_allowed;
  logic                 vic_found;
  logic                 vic_invalid_found;
  logic [MDC_WAY_W-1:0] vic_invalid_way;
  logic [MDC_WAY_W-1:0] vic_way;
  logic                 vic_dirty;
  logic [ MDC_WAYS-1:0] walk_match;
  logic [ MDC_WAYS-1:0] walk_dirty;
  logic [MDC_WAY_W-1:0] walk_way;

  always_comb begin
    vic_allowed       = ~ifq_ways;
    vic_found         = |vic_allowed;
    vic_invalid_found = 1'b0;
    vic_invalid_way   = '0;
    walk_match        = '0;
    walk_way          = '0;
    for (int w = MDC_WAYS - 1; w >= 0; w--) begin
      if (vic_allowed[w] && !set_valid[w]) begin
        vic_invalid_found = 1'b1;
        vic_invalid_way   = MDC_WAY_W'(w);
      end
      walk_match[w] = set_valid[w] && (way_tag[w][MDC_TAG_W-1:ROW_HI_W] == walk_cmd.part);
    end
    walk_dirty = walk_match & set_dirty;
    for (int w = MDC_WAYS - 1; w >= 0; w--) begin
      if (walk_dirty[w]) begin
        walk_way = MDC_WAY_W'(w);
      end
    end
    if (s1_q.kind == OP_WALK) begin
      vic_way = walk_way;
    end else if (s1_evicted_q) begin
      vic_way = s1_vway_q;
    end else if (vic_invalid_found) begin
      vic_way = vic_invalid_way;
    end else begin
      vic_way = plru_pick(set_plru, vic_allowed);
    end
    vic_dirty = set_valid[vic_way] && set_dirty[vic_way];
  end

  assign vic_key = {way_tag[vic_way], s1_q.set};

  // An eviction needs a buffer entry: a free one, or the row's own entry
  // while its write has not been issued. Otherwise it waits.
  logic wb_ok;

  assign wb_ok        = wb_vic_hit ? wb_vic_open : wb_free_valid;
  assign wb_evict_idx = wb_vic_hit ? wb_vic_idx : wb_free_idx;

  // ---------------------------------------------------------------------------
  // Stage 1 actions
  // ---------------------------------------------------------------------------
  logic                          s1_rd;
  logic                          s1_wr;
  logic         [MDC_SLOT_W-1:0] s1_slot;
  logic                          s1_evict;
  logic                          s1_fill_write;
  logic                          s1_walk_clear;
  logic                          walk_retry;
  logic                          s1_touch;
  logic         [ MDC_WAY_W-1:0] s1_touch_way;
  logic                          s1_discard;
  logic                          s2_load;
  s2_kind_e                      s2_kind_d;
  logic                          s2_hit_d;
  logic                          s2_from_fr_d;
  wry_pmu_mdc_t                  pmu_s1;

  always_comb begin
    s1_adv           = 1'b0;
    s1_rd            = 1'b0;
    s1_wr            = 1'b0;
    s1_slot          = {s1_q.set, hit_way};
    s1_evict         = 1'b0;
    s1_fill_write    = 1'b0;
    s1_walk_clear    = 1'b0;
    walk_retry       = 1'b0;
    s1_touch         = 1'b0;
    s1_touch_way     = hit_way;
    s1_discard       = 1'b0;
    s2_load          = 1'b0;
    s2_kind_d        = S2_PRED;
    s2_hit_d         = 1'b0;
    s2_from_fr_d     = 1'b0;
    ifq_push         = 1'b0;
    mh_alloc         = 1'b0;
    mh_alloc_from_wb = 1'b0;
    mh_wait          = 1'b0;
    mh_wait_mshr     = mh_lk_hit ? mh_lk_idx : mh_free_idx;
    fill_done        = 1'b0;
    fill_way         = vic_way;
    pmu_s1           = '0;

    if (s1_valid_q) begin
      unique case (s1_q.kind)
        // New requests
        OP_REQ: begin
          if (fenced) begin
            s1_adv     = 1'b1;
            s1_discard = 1'b1;
          end else if (mh_lk_hit) begin
            s1_adv = 1'b1;
            if (s1_q.req.op == MD_MDPF) begin
              pmu_s1.mdpf_hit = 1'b1;
            end else begin
              mh_wait             = 1'b1;
              pmu_s1.predict_miss = (s1_q.req.op == MD_PREDICT);
              pmu_s1.train_miss   = (s1_q.req.op == MD_TRAIN);
            end
          end else if (hit) begin
            unique case (s1_q.req.op)
              MD_PREDICT: begin
                if (!res_write && !ifq_ways[hit_way] && pred_space) begin
                  s1_adv             = 1'b1;
                  s1_rd              = 1'b1;
                  s1_touch           = 1'b1;
                  s2_load            = 1'b1;
                  s2_kind_d          = S2_PRED;
                  s2_hit_d           = 1'b1;
                  pmu_s1.predict_hit = 1'b1;
                end
              end
              MD_TRAIN: begin
                if (!res_write && !ifq_full && upd_space) begin
                  s1_adv           = 1'b1;
                  s1_rd            = 1'b1;
                  s1_touch         = 1'b1;
                  s2_load          = 1'b1;
                  s2_kind_d        = S2_TRAIN;
                  s2_hit_d         = 1'b1;
                  ifq_push         = 1'b1;
                  pmu_s1.train_hit = 1'b1;
                end
              end
              default: begin
                s1_adv          = 1'b1;
                s1_touch        = 1'b1;
                pmu_s1.mdpf_hit = 1'b1;
              end
            endcase
          end else begin
            s1_adv = 1'b1;
            if (s1_q.req.op == MD_MDPF) begin
              if (mh_free_cnt < CNT_W'(MDPF_MIN_FREE_MSHR)) begin
                pmu_s1.mdpf_drop = 1'b1;
              end else begin
                mh_alloc         = 1'b1;
                mh_alloc_from_wb = wb_miss_hit;
                pmu_s1.mdpf_miss = !wb_miss_hit;
                pmu_s1.mdpf_hit  = wb_miss_hit;
              end
            end else begin
              mh_alloc            = 1'b1;
              mh_alloc_from_wb    = wb_miss_hit;
              mh_wait             = 1'b1;
              pmu_s1.predict_miss = (s1_q.req.op == MD_PREDICT);
              pmu_s1.train_miss   = (s1_q.req.op == MD_TRAIN);
            end
          end
        end

        // Waiters after their fill; the row is in the array and locked
        OP_REPLAY: begin
          s1_slot = s1_q.slot;
          if (fenced) begin
            s1_adv     = 1'b1;
            s1_discard = 1'b1;
          end else if (s1_q.req.op == MD_TRAIN) begin
            if ((s1_q.bypass || !res_write) && !ifq_full && upd_space) begin
              s1_adv       = 1'b1;
              s1_rd        = !s1_q.bypass;
              s2_load      = 1'b1;
              s2_kind_d    = S2_TRAIN;
              s2_from_fr_d = s1_q.bypass;
              ifq_push     = 1'b1;
            end
          end else begin
            if ((s1_q.bypass || (!res_write && !ifq_slot_busy)) && pred_space) begin
              s1_adv       = 1'b1;
              s1_rd        = !s1_q.bypass;
              s2_load      = 1'b1;
              s2_kind_d    = S2_PRED;
              s2_from_fr_d = s1_q.bypass;
            end
          end
        end

        // Fill: evict a dirty victim, then write the row
        OP_FILL: begin
          s1_slot = {s1_q.set, vic_way};
          if (vic_found && !res_write) begin
            if (!s1_evicted_q && vic_dirty) begin
              if (wb_ok) begin
                s1_rd     = 1'b1;
                s1_evict  = 1'b1;
                s2_load   = 1'b1;
                s2_kind_d = S2_EVICT;
              end
            end else begin
              s1_adv        = 1'b1;
              s1_wr         = 1'b1;
              s1_fill_write = 1'b1;
              s1_touch      = 1'b1;
              s1_touch_way  = vic_way;
              fill_done     = 1'b1;
            end
          end
        end

        // Walker: one dirty row per cycle, then clear the partition's ways.
        // A step with no writeback entry leaves the stage and is issued again,
        // because the writes that free entries can take hundreds of cycles.
        default: begin
          s1_slot = {s1_q.set, walk_way};
          if (walk_cmd.kind == WALK_FLUSH && |walk_dirty) begin
            if (!wb_ok) begin
              s1_adv     = 1'b1;
              walk_retry = 1'b1;
            end else if (!res_write) begin
              s1_rd     = 1'b1;
              s1_evict  = 1'b1;
              s2_load   = 1'b1;
              s2_kind_d = S2_EVICT;
            end
          end else begin
            s1_adv        = 1'b1;
            s1_walk_clear = 1'b1;
          end
        end
      endcase
    end
  end

  assign wb_alloc   = s1_evict && !wb_vic_hit;
  assign wb_replace = s1_evict && wb_vic_hit;

  // Tag write of a fill
  always_comb begin
    tag_wmask    = '0;
    tag_wdata    = '0;
    tag_word_new = tags_now;
    for (int w = 0; w < MDC_WAYS; w++) begin
      tag_wdata[w*MDC_TAG_W+:MDC_TAG_W] = op_tag;
      if (MDC_WAY_W'(w) == vic_way) begin
        tag_wmask[w*MDC_TAG_W +: MDC_TAG_W]    = '1;
        tag_word_new[w*MDC_TAG_W +: MDC_TAG_W] = op_tag;
      end
    end
  end

  assign tag_we = s1_fill_write;

  // ===========================================================================
  // Stage 1 registers and cache state
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_q         <= '0;
      s1_first_q   <= 1'b0;
      s1_evicted_q <= 1'b0;
      s1_vway_q    <= '0;
      s1_tags_q    <= '0;
      tw_valid_q   <= 1'b0;
      tw_set_q     <= '0;
      tw_word_q    <= '0;
    end else begin
      if (s0_take) begin
        s1_valid_q   <= 1'b1;
        s1_q         <= s0_op;
        s1_first_q   <= 1'b1;
        s1_evicted_q <= 1'b0;
      end else begin
        if (s1_adv) begin
          s1_valid_q <= 1'b0;
        end
        s1_first_q <= 1'b0;
        if (s1_evict && s1_q.kind == OP_FILL) begin
          s1_evicted_q <= 1'b1;
          s1_vway_q    <= vic_way;
        end
      end
      s1_tags_q  <= tags_now;
      tw_valid_q <= tag_we;
      tw_set_q   <= s1_q.set;
      tw_word_q  <= tag_word_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
      plru_q  <= '0;
    end else begin
      if (s1_evict) begin
        valid_q[s1_q.set][vic_way] <= 1'b0;
        dirty_q[s1_q.set][vic_way] <= 1'b0;
      end
      if (s1_fill_write) begin
        valid_q[s1_q.set][vic_way] <= 1'b1;
        dirty_q[s1_q.set][vic_way] <= 1'b0;
      end
      if (s1_walk_clear) begin
        valid_q[s1_q.set] <= set_valid & ~walk_match;
        dirty_q[s1_q.set] <= set_dirty & ~walk_match;
      end
      if (s1_touch) begin
        plru_q[s1_q.set] <= plru_touch(set_plru, s1_touch_way);
      end
      if (res_write) begin
        dirty_q[upd_res_i.slot[MDC_SLOT_W-1:MDC_WAY_W]][upd_res_i.slot[MDC_WAY_W-1:0]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Data array: a changed row from the update engine always takes the port
  // ===========================================================================
  assign arr_ce    = res_write || s1_rd || s1_wr;
  assign arr_we    = res_write || s1_wr;
  assign arr_slot  = res_write ? upd_res_i.slot : s1_slot;
  assign arr_wdata = res_write ? upd_res_i.row : fr_row;

  wry_mdc_data u_data (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ls_allow_i(ls_allow_i),
      .ce_i      (arr_ce),
      .we_i      (arr_we),
      .slot_i    (arr_slot),
      .wdata_i   (arr_wdata),
      .rdata_o   (arr_rdata)
  );

  // ===========================================================================
  // Stage 2: row out, decay, key-tag check
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_kind_q    <= S2_PRED;
      s2_req_q     <= '0;
      s2_hit_q     <= 1'b0;
      s2_slot_q    <= '0;
      s2_from_fr_q <= 1'b0;
      s2_wb_idx_q  <= '0;
    end else begin
      s2_valid_q <= s2_load;
      if (s2_load) begin
        s2_kind_q    <= s2_kind_d;
        s2_req_q     <= s1_q.req;
        s2_hit_q     <= s2_hit_d;
        s2_slot_q    <= s1_slot;
        s2_from_fr_q <= s2_from_fr_d;
        s2_wb_idx_q  <= wb_evict_idx;
      end
    end
  end

  // Bypassed fill data is copied, because the fill register moves on
  always_ff @(posedge clk_i) begin
    if (s2_load && s2_from_fr_d) begin
      s2_row_q <= fr_row;
    end
  end

  wry_row_t s2_row;
  wry_row_t s2_train_row;

  assign s2_row            = s2_from_fr_q ? s2_row_q : arr_rdata;
  assign s2_train_row      = (res_write && upd_res_i.slot == s2_slot_q) ? upd_res_i.row : s2_row;
  assign pred_push         = s2_valid_q && s2_kind_q == S2_PRED;
  assign upd_push          = s2_valid_q && s2_kind_q == S2_TRAIN;

  assign pred_next_valid_o = pred_push && (pred_cnt_q < 2'(PRED_DEPTH));
  assign pred_next_idx_o   = s2_req_q.pc.idx;

  // ===========================================================================
  // Response queue
  // ===========================================================================
  wry_pred_rsp_t [PRED_DEPTH-1:0] pred_q;
  logic                           pred_rptr_q;
  logic                           pred_wptr_q;
  wry_pred_rsp_t                  pred_new;

  always_comb begin
    pred_new.pc     = s2_req_q.pc;
    pred_new.seq    = s2_req_q.seq;
    pred_new.part   = s2_req_q.part;
    pred_new.ns     = s2_req_q.ns;
    pred_new.hit    = s2_hit_q;
    pred_new.tag_ok = (s2_row.key_tag == s2_req_q.key_tag);
    pred_new.row    = wry_decay(s2_row, s2_req_q.epoch);
  end

  assign pred_valid_o = (pred_cnt_q != '0);
  assign pred_o       = pred_q[pred_rptr_q];
  assign pred_pop     = pred_valid_o && pred_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_cnt_q  <= '0;
      pred_rptr_q <= 1'b0;
      pred_wptr_q <= 1'b0;
    end else begin
      pred_cnt_q <= pred_cnt_q + 2'(pred_push) - 2'(pred_pop);
      if (pred_push) begin
        pred_wptr_q <= !pred_wptr_q;
      end
      if (pred_pop) begin
        pred_rptr_q <= !pred_rptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_push) begin
      pred_q[pred_wptr_q] <= pred_new;
    end
  end

  // ===========================================================================
  // Update queue
  // ===========================================================================
  // A row waiting here takes every changed result of its slot, because the
  // update engine forwards only between updates it holds itself.
  wry_upd_cmd_t [UPD_DEPTH-1:0] upd_cmd_q;
  wry_row_t     [UPD_DEPTH-1:0] upd_row_q;
  logic         [UPD_DEPTH-1:0] upd_full_q;
  logic                         upd_rptr_q;
  logic                         upd_wptr_q;
  wry_upd_cmd_t                 upd_new;

  always_comb begin
    upd_new.slot    = s2_slot_q;
    upd_new.part    = s2_req_q.part;
    upd_new.key_tag = s2_req_q.key_tag;
    upd_new.new_key = s2_req_q.new_key;
    upd_new.epoch   = s2_req_q.epoch;
    upd_new.seq     = s2_req_q.seq;
    upd_new.hist    = s2_req_q.hist;
    upd_new.succ    = s2_req_q.succ;
  end

  assign upd_valid_o = (upd_cnt_q != '0);
  assign upd_cmd_o   = upd_cmd_q[upd_rptr_q];
  assign upd_row_o   = upd_row_q[upd_rptr_q];
  assign upd_pop     = upd_valid_o && upd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_cnt_q  <= '0;
      upd_rptr_q <= 1'b0;
      upd_wptr_q <= 1'b0;
      upd_full_q <= '0;
      upd_cmd_q  <= '0;
    end else begin
      upd_cnt_q <= upd_cnt_q + 2'(upd_push) - 2'(upd_pop);
      if (upd_pop) begin
        upd_rptr_q             <= !upd_rptr_q;
        upd_full_q[upd_rptr_q] <= 1'b0;
      end
      if (upd_push) begin
        upd_wptr_q             <= !upd_wptr_q;
        upd_full_q[upd_wptr_q] <= 1'b1;
        upd_cmd_q[upd_wptr_q]  <= upd_new;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < UPD_DEPTH; i++) begin
      if (upd_full_q[i] && res_write && upd_res_i.slot == upd_cmd_q[i].slot) begin
        upd_row_q[i] <= upd_res_i.row;
      end
    end
    if (upd_push) begin
      upd_row_q[upd_wptr_q] <= s2_train_row;
    end
  end

  // ===========================================================================
  // Updates in flight, from the lookup stage to the result
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ifq_valid_q <= '0;
      ifq_slot_q  <= '0;
      ifq_part_q  <= '0;
      ifq_wptr_q  <= '0;
      ifq_rptr_q  <= '0;
    end else begin
      if (upd_res_valid_i) begin
        ifq_valid_q[ifq_rptr_q] <= 1'b0;
        ifq_rptr_q              <= ifq_rptr_q + IFQ_W'(1);
      end
      if (ifq_push) begin
        ifq_valid_q[ifq_wptr_q] <= 1'b1;
        ifq_slot_q[ifq_wptr_q]  <= s1_slot;
        ifq_part_q[ifq_wptr_q]  <= s1_q.req.part;
        ifq_wptr_q              <= ifq_wptr_q + IFQ_W'(1);
      end
    end
  end

  // ===========================================================================
  // Miss handling, writeback buffer and walker
  // ===========================================================================
  wry_mdc_miss u_miss (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .part_fence_i    (part_fence_i),
      .lk_key_i        (s1_q.key),
      .lk_hit_o        (mh_lk_hit),
      .lk_idx_o        (mh_lk_idx),
      .free_idx_o      (mh_free_idx),
      .free_cnt_o      (mh_free_cnt),
      .wait_free_cnt_o (mh_wait_free_cnt),
      .alloc_valid_i   (mh_alloc),
      .alloc_key_i     (s1_q.key),
      .alloc_from_wb_i (mh_alloc_from_wb),
      .alloc_wb_idx_i  (wb_miss_idx),
      .wait_valid_i    (mh_wait),
      .wait_mshr_i     (mh_wait_mshr),
      .wait_req_i      (s1_q.req),
      .fop_valid_o     (fop_valid),
      .fop_key_o       (fop_key),
      .fop_take_i      (fop_take),
      .fill_done_i     (fill_done),
      .fill_way_i      (fill_way),
      .fr_row_o        (fr_row),
      .fr_in_use_i     (s1_valid_q && s1_q.kind == OP_REPLAY && s1_q.bypass),
      .rp_valid_o      (rp_valid),
      .rp_req_o        (rp_req),
      .rp_slot_o       (rp_slot),
      .rp_bypass_o     (rp_bypass),
      .rp_take_i       (rp_take),
      .wbf_idx_o       (wbf_idx),
      .wbf_data_i      (wbf_data),
      .wb_unpin_valid_o(wb_unpin_valid),
      .wb_unpin_idx_o  (wb_unpin_idx),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_req_o      (fill_req_o),
      .fill_rsp_valid_i(fill_rsp_valid_i),
      .fill_rsp_ready_o(fill_rsp_ready_o),
      .fill_rsp_i      (fill_rsp_i),
      .part_busy_o     (mh_busy),
      .fr_busy_o       (mh_fr_busy),
      .fill_o          (mh_fill),
      .discard_o       (mh_discard)
  );

  wry_mdc_wb u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .miss_key_i     (s1_q.key),
      .miss_hit_o     (wb_miss_hit),
      .miss_idx_o     (wb_miss_idx),
      .vic_key_i      (vic_key),
      .vic_hit_o      (wb_vic_hit),
      .vic_idx_o      (wb_vic_idx),
      .vic_open_o     (wb_vic_open),
      .free_valid_o   (wb_free_valid),
      .free_idx_o     (wb_free_idx),
      .alloc_valid_i  (wb_alloc),
      .alloc_idx_i    (wb_free_idx),
      .alloc_key_i    (vic_key),
      .replace_valid_i(wb_replace),
      .replace_idx_i  (wb_vic_idx),
      .cap_valid_i    (s2_valid_q && s2_kind_q == S2_EVICT),
      .cap_idx_i      (s2_wb_idx_q),
      .cap_data_i     (arr_rdata),
      .pin_valid_i    (mh_alloc && mh_alloc_from_wb),
      .pin_idx_i      (wb_miss_idx),
      .unpin_valid_i  (wb_unpin_valid),
      .unpin_idx_i    (wb_unpin_idx),
      .rd_idx_i       (wbf_idx),
      .rd_data_o      (wbf_data),
      .wb_req_valid_o (wb_req_valid_o),
      .wb_req_ready_i (wb_req_ready_i),
      .wb_req_o       (wb_req_o),
      .wb_rsp_valid_i (wb_rsp_valid_i),
      .wb_rsp_i       (wb_rsp_i),
      .part_busy_o    (wb_busy),
      .writeback_o    (wb_written)
  );

  // Work that can still change a partition's rows
  always_comb begin
    drain_busy = mh_fr_busy;
    if (s1_valid_q && s1_q.kind == OP_FILL) begin
      drain_busy[s1_q.key[KEY_W-1:ROW_IDX_W]] = 1'b1;
    end
    if (s2_valid_q && s2_kind_q == S2_TRAIN) begin
      drain_busy[s2_req_q.part] = 1'b1;
    end
    for (int i = 0; i < UPD_DEPTH; i++) begin
      if (upd_full_q[i]) begin
        drain_busy[upd_cmd_q[i].part] = 1'b1;
      end
    end
    for (int i = 0; i < IFQ_DEPTH; i++) begin
      if (ifq_valid_q[i]) begin
        drain_busy[ifq_part_q[i]] = 1'b1;
      end
    end
  end

  always_comb begin
    part_busy_o = drain_busy | mh_busy | wb_busy;
    if (hold_valid_q) begin
      part_busy_o[hold_q.part] = 1'b1;
    end
    if (s1_valid_q && (s1_q.kind == OP_REQ || s1_q.kind == OP_REPLAY)) begin
      part_busy_o[s1_q.req.part] = 1'b1;
    end
    if (s2_valid_q && s2_kind_q == S2_PRED) begin
      part_busy_o[s2_req_q.part] = 1'b1;
    end
    if (rp_valid) begin
      part_busy_o[rp_req.part] = 1'b1;
    end
  end

  wry_mdc_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .walk_valid_i  (walk_valid_i),
      .walk_cmd_i    (walk_cmd_i),
      .drain_busy_i  (drain_busy),
      .part_busy_i   (part_busy_o),
      .step_in_pipe_i(s1_valid_q && s1_q.kind == OP_WALK),
      .step_valid_o  (walk_step_valid),
      .step_set_o    (walk_step_set),
      .step_take_i   (walk_take),
      .step_done_i   (s1_walk_clear),
      .step_retry_i  (walk_retry),
      .wb_free_i     (wb_free_valid),
      .cmd_o         (walk_cmd),
      .walk_done_o   (walk_done_o)
  );

  // ===========================================================================
  // Performance counters
  // ===========================================================================
  // Fenced discards of the lookup stage and of the replay engine can meet in
  // one cycle, so they are counted out one per cycle from a small backlog.
  logic [DISC_W-1:0] disc_sum;

  assign disc_sum = disc_q + DISC_W'(s1_discard) + DISC_W'(mh_discard);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_q <= '0;
    end else begin
      disc_q <= (disc_sum != '0) ? disc_sum - DISC_W'(1) : '0;
    end
  end

  always_comb begin
    pmu_o                = pmu_s1;
    pmu_o.fill           = mh_fill;
    pmu_o.writeback      = wb_written;
    pmu_o.data_access    = arr_ce;
    pmu_o.fenced_discard = (disc_sum != '0);
  end

  // Inputs and fields the cache does not use
  logic unused;

  assign unused = ^{cfg_i, upd_res_i.part, upd_res_i.seq, upd_res_i.all_present,
                    upd_res_i.ins_dropped, s2_req_q.op, s2_req_q.row};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_pred_stable, (pred_valid_o && !pred_ready_i) |=> (pred_valid_o && $stable(pred_o)))
  `WRY_ASSERT(a_upd_stable, (upd_valid_o && !upd_ready_i) |=> (upd_valid_o && $stable(upd_cmd_o)))
  `WRY_ASSERT(a_upd_row_stable, (upd_valid_o && !upd_ready_i) |=> ($stable(upd_row_o) || $past
                                (res_write)))
  `WRY_ASSERT(a_pred_no_overflow, pred_push |-> (pred_cnt_q < 2'(PRED_DEPTH) || pred_pop))
  `WRY_ASSERT(a_upd_no_overflow, upd_push |-> (upd_cnt_q < 2'(UPD_DEPTH) || upd_pop))
  `WRY_ASSERT(a_ifq_no_overflow, ifq_push |-> !ifq_valid_q[ifq_wptr_q] || upd_res_valid_i)
  `WRY_ASSERT(a_ifq_no_underflow, upd_res_valid_i |-> ifq_valid_q[ifq_rptr_q])
  `WRY_ASSERT(a_ifq_in_order, upd_res_valid_i |-> upd_res_i.slot == ifq_slot_q[ifq_rptr_q])
  `WRY_ASSERT(a_disc_no_overflow, disc_sum != '1)
  `WRY_ASSERT(a_hold_progress, hold_age_q < HOLD_CNT_W'(HOLD_BOUND))
  `WRY_ASSERT(a_array_one_access, !(res_write && (s1_rd || s1_wr)))

  // A fill is never requested while a write of its row is buffered or
  // outstanding; such a miss is served from the buffer.
  `WRY_ASSERT(a_fill_not_behind_write, (mh_alloc && !mh_alloc_from_wb) |-> !wb_miss_hit)

`ifdef FORMAL
  f_fill_not_behind_write :
  assert property (@(posedge clk_i) !rst_ni || !(mh_alloc && !mh_alloc_from_wb && wb_miss_hit));
`endif

endmodule
