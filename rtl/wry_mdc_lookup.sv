// =============================================================================
// wry_mdc_lookup.sv : metadata cache tags and lookup stage
// =============================================================================

module wry_mdc_lookup
  import wry_pkg::*;
#(
  localparam int unsigned KEY_W = PART_W + ROW_IDX_W,
  localparam int unsigned CNT_W = MSHR_W + 1
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NUM_PART-1:0] part_fence_i,

  // Stage 0 into stage 1
  input  logic        s0_valid_i,
  input  logic        s0_take_i,
  input  wry_mdc_op_t s0_op_i,
  output logic        s0_stall_o,
  output logic        valid_o,
  output wry_mdc_op_t op_o,
  output logic        adv_o,

  // Data array and update results
  output logic                      rd_o,
  output logic                      wr_o,
  output logic     [MDC_SLOT_W-1:0] slot_o,
  input  logic                      res_write_i,
  input  logic                      res_changed_i,
  input  logic     [MDC_SLOT_W-1:0] res_slot_i,
  input  wry_row_t                  res_row_i,
  input  wry_row_t                  fr_row_i,

  // Row out stage
  input  logic                         pred_space_i,
  input  logic                         upd_space_i,
  output logic                         out_load_o,
  output wry_mdc_out_e                 out_kind_o,
  output logic                         out_hit_o,
  output logic                         out_from_fr_o,
  output logic                         out_settled_o,
  output logic         [KEY_TAG_W-1:0] out_key_tag_o,
  output logic         [     WB_W-1:0] out_wb_idx_o,

  // Miss handling
  input  logic                 mh_lk_hit_i,
  input  logic [   MSHR_W-1:0] mh_lk_idx_i,
  input  logic [   MSHR_W-1:0] mh_free_idx_i,
  input  logic [    CNT_W-1:0] mh_free_cnt_i,
  output logic                 mh_alloc_o,
  output logic                 mh_alloc_from_wb_o,
  output logic                 mh_wait_o,
  output logic [   MSHR_W-1:0] mh_wait_mshr_o,
  output logic                 fill_done_o,
  output logic [MDC_WAY_W-1:0] fill_way_o,
  input  logic                 fill_defer_i,
  input  logic                 fill_dirty_i,
  input  logic                 fr_defer_i,

  // Write-around
  input  logic around_ok_i,
  input  logic around_busy_i,
  output logic fill_around_o,
  output logic around_drop_o,

  // Writeback buffer
  input  logic             wb_miss_hit_i,
  input  logic             wb_vic_hit_i,
  input  logic [ WB_W-1:0] wb_vic_idx_i,
  input  logic             wb_vic_open_i,
  input  logic             wb_free_valid_i,
  input  logic [ WB_W-1:0] wb_free_idx_i,
  output logic [KEY_W-1:0] vic_key_o,
  output logic             wb_alloc_o,
  output logic             wb_replace_o,

  // Walker
  input  wry_walk_cmd_t walk_cmd_i,
  output logic          walk_clear_o,
  output logic          walk_retry_o,

  // Updates in flight
  output logic                ifq_push_o,
  output logic                ifq_install_o,
  output logic                ifq_around_o,
  input  logic [MDC_WAYS-1:0] ifq_ways_i,
  input  logic [MDC_WAYS-1:0] settled_ways_i,
  input  logic [MDC_WAYS-1:0] install_ways_i,
  input  logic                ifq_slot_busy_i,
  input  logic                settled_slot_busy_i,
  input  logic                ifq_full_i,
  output logic                data_lookup_o,

  output logic                        discard_o,
  output wry_pmu_mdc_t                pmu_o,
  output logic         [         3:0] obs_hold_o
);

  `include "wry_assert.svh"

  localparam int unsigned ROW_HI_W = ROW_IDX_W - MDC_SET_W;
  localparam int unsigned PLRU_W = MDC_WAYS - 1;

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
  logic         [ MDC_SETS-1:0][  MDC_WAYS-1:0] valid_q;
  logic         [ MDC_SETS-1:0][  MDC_WAYS-1:0] dirty_q;
  logic         [ MDC_SETS-1:0][    PLRU_W-1:0] plru_q;

  logic                                         s1_valid_q;
  wry_mdc_op_t                                  s1_q;
  logic                                         s1_first_q;
  logic                                         s1_evicted_q;
  logic         [MDC_WAY_W-1:0]                 s1_vway_q;
  wry_mdc_tag_t [ MDC_WAYS-1:0]                 s1_tags_q;

  logic                                         tw_valid_q;
  logic         [MDC_SET_W-1:0]                 tw_set_q;
  wry_mdc_tag_t [ MDC_WAYS-1:0]                 tw_word_q;

  logic                                         ifq_push;

  logic                                         s1_fill_write;
  logic                                         tag_we;
  logic         [MDC_SET_W-1:0]                 tag_waddr;
  wry_mdc_tag_t [ MDC_WAYS-1:0]                 tag_rdata;
  wry_mdc_tag_t [ MDC_WAYS-1:0]                 tag_wmask;
  wry_mdc_tag_t [ MDC_WAYS-1:0]                 tag_wdata;
  wry_mdc_tag_t [ MDC_WAYS-1:0]                 tag_word_new;

  logic         [ MDC_WAYS-1:0][ MDC_TAG_W-1:0] addr_rdata;
  logic         [ MDC_WAYS-1:0][ MDC_TAG_W-1:0] addr_wmask;
  logic         [ MDC_WAYS-1:0][ MDC_TAG_W-1:0] addr_wdata;
  logic         [ MDC_WAYS-1:0][   KEY_TAG_W:0] key_rdata;
  logic         [ MDC_WAYS-1:0][   KEY_TAG_W:0] key_wmask;
  logic         [ MDC_WAYS-1:0][   KEY_TAG_W:0] key_wdata;

  // ===========================================================================
  // Tag arrays
  // ===========================================================================
  // Address tags and key tags are kept in two arrays, because only the key
  // tags are written by changed rows. Together they fill five 128 x 64
  // macros, as one array of 34-bit ways would.
  always_comb begin
    for (int w = 0; w < MDC_WAYS; w++) begin
      addr_wmask[w]        = tag_wmask[w].tag;
      addr_wdata[w]        = tag_wdata[w].tag;
      key_wmask[w]         = {tag_wmask[w].live, tag_wmask[w].key_tag};
      key_wdata[w]         = {tag_wdata[w].live, tag_wdata[w].key_tag};
      tag_rdata[w].tag     = addr_rdata[w];
      tag_rdata[w].live    = key_rdata[w][KEY_TAG_W];
      tag_rdata[w].key_tag = key_rdata[w][KEY_TAG_W-1:0];
    end
  end

  wry_ram_1r1w #(
      .DEPTH(MDC_SETS),
      .WIDTH($bits(addr_rdata))
  ) u_tags (
      .clk_i  (clk_i),
      .re_i   (s0_valid_i),
      .raddr_i(s0_op_i.set),
      .rdata_o(addr_rdata),
      .we_i   (s1_fill_write),
      .waddr_i(tag_waddr),
      .wmask_i(addr_wmask),
      .wdata_i(addr_wdata)
  );

  wry_ram_1r1w #(
      .DEPTH(MDC_SETS),
      .WIDTH($bits(key_rdata))
  ) u_keys (
      .clk_i  (clk_i),
      .re_i   (s0_valid_i),
      .raddr_i(s0_op_i.set),
      .rdata_o(key_rdata),
      .we_i   (tag_we),
      .waddr_i(tag_waddr),
      .wmask_i(key_wmask),
      .wdata_i(key_wdata)
  );

  // ===========================================================================
  // Tag compare
  // ===========================================================================
  wry_mdc_tag_t [ MDC_WAYS-1:0] tags_now;
  logic         [KEY_TAG_W-1:0] hit_key_tag;
  logic                         key_owned;
  logic         [MDC_TAG_W-1:0] op_tag;
  logic         [ MDC_WAYS-1:0] set_valid;
  logic         [ MDC_WAYS-1:0] set_dirty;
  logic         [   PLRU_W-1:0] set_plru;
  logic         [ MDC_WAYS-1:0] way_hit;
  logic                         hit;
  logic         [MDC_WAY_W-1:0] hit_way;
  logic                         fenced;

  // A tag write meets a read of the same set in the previous cycle, whose
  // data is undefined, so the written word is forwarded.
  assign tags_now = !s1_first_q ? s1_tags_q
                  : (tw_valid_q && tw_set_q == s1_q.set) ? tw_word_q
                  : tag_rdata;
  assign op_tag = {s1_q.key[KEY_W-1:ROW_IDX_W], s1_q.key[ROW_IDX_W-1:MDC_SET_W]};
  assign set_valid = valid_q[s1_q.set];
  assign set_dirty = dirty_q[s1_q.set];
  assign set_plru = plru_q[s1_q.set];

  always_comb begin
    hit     = 1'b0;
    hit_way = '0;
    for (int w = MDC_WAYS - 1; w >= 0; w--) begin
      way_hit[w] = set_valid[w] && (tags_now[w].tag == op_tag);
      if (way_hit[w]) begin
        hit     = 1'b1;
        hit_way = MDC_WAY_W'(w);
      end
    end
  end

  // The key tag decides only once no update of the row is in flight, so the
  // tag array holds every earlier training's result.
  assign hit_key_tag = tags_now[hit_way].key_tag;
  assign key_owned   = tags_now[hit_way].live && (hit_key_tag == s1_q.req.key_tag);

  assign fenced = part_fence_i[s1_q.key[KEY_W-1:ROW_IDX_W]];

  // The first training replayed after a deferred fill writes the row
  logic s1_install;

  assign s1_install = s1_q.kind == MDC_OP_REPLAY && s1_q.bypass && s1_q.req.op == MD_TRAIN && fr_defer_i;

  // ===========================================================================
  // Victim choice
  // ===========================================================================
  // An invalid way goes first, then pseudo-LRU, and a way with an update in
  // flight is never chosen. While the writeback buffer has no free entry, the
  // choice is narrowed to clean ways, because a dirty victim would hold the
  // stage until a write response frees an entry.
  //
  // A write-around takes its entry only when its result leaves, so the buffer
  // is shown full to every other user until then.
  logic                 wb_free;
  logic [ MDC_WAYS-1:0] vic_allowed;
  logic                 vic_found;
  logic                 vic_invalid_found;
  logic [MDC_WAY_W-1:0] vic_invalid_way;
  logic [MDC_WAY_W-1:0] vic_way;
  logic                 vic_dirty;
  logic [ MDC_WAYS-1:0] walk_match;
  logic [ MDC_WAYS-1:0] walk_dirty;
  logic [MDC_WAY_W-1:0] walk_way;

  logic [ MDC_WAYS-1:0] vic_clean;

  assign wb_free = wb_free_valid_i && !around_busy_i;

  always_comb begin
    vic_allowed = ~ifq_ways_i;
    vic_clean   = vic_allowed & ~(set_valid & set_dirty);
    if (!wb_free && vic_clean != '0) begin
      vic_allowed = vic_clean;
    end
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
      walk_match[w] = set_valid[w] && (tags_now[w].tag[MDC_TAG_W-1:ROW_HI_W] == walk_cmd_i.part);
    end
    walk_dirty = walk_match & set_dirty;
    for (int w = MDC_WAYS - 1; w >= 0; w--) begin
      if (walk_dirty[w]) begin
        walk_way = MDC_WAY_W'(w);
      end
    end
    if (s1_q.kind == MDC_OP_WALK) begin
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

  assign vic_key_o = {tags_now[vic_way].tag, s1_q.set};

  // An eviction needs a buffer entry: a free one, or the row's own entry
  // while its write has not been issued. Otherwise it waits.
  logic wb_ok;

  assign wb_ok         = !around_busy_i && (wb_vic_hit_i ? wb_vic_open_i : wb_free_valid_i);
  assign out_wb_idx_o  = wb_vic_hit_i ? wb_vic_idx_i : wb_free_idx_i;
  assign out_key_tag_o = hit_key_tag;

  // Write-around way
  // The fill is given a clean or invalid way whose valid bit is cleared, so
  // that no update of another row uses the slot while the training is in the
  // row update, where results are forwarded by slot. An invalid way is taken
  // first, so a set gives up at most one cached row to write-arounds.
  logic [ MDC_WAYS-1:0] around_allowed;
  logic                 around_invalid_found;
  logic [MDC_WAY_W-1:0] around_invalid_way;
  logic [MDC_WAY_W-1:0] around_way;
  logic                 around_go;

  always_comb begin
    around_allowed       = ~ifq_ways_i & ~(set_valid & set_dirty);
    around_invalid_found = 1'b0;
    around_invalid_way   = '0;
    for (int w = MDC_WAYS - 1; w >= 0; w--) begin
      if (around_allowed[w] && !set_valid[w]) begin
        around_invalid_found = 1'b1;
        around_invalid_way   = MDC_WAY_W'(w);
      end
    end
    around_way = around_invalid_found ? around_invalid_way : plru_pick(set_plru, around_allowed);
  end

  // The write-around is decided in the fill's first cycle in S1 only. A fill
  // that waits there is installed, even if an entry or a clean way frees later.
  assign around_go = s1_first_q && around_ok_i && wb_free_valid_i && (around_allowed != '0);

  // ===========================================================================
  // Stage 1 actions
  // ===========================================================================
  logic                  s1_adv;
  logic                  s1_rd;
  logic                  s1_wr;
  logic [MDC_SLOT_W-1:0] s1_slot;
  logic                  s1_evict;
  logic                  s1_walk_clear;
  logic                  s1_unfill;
  logic                  s1_around;
  logic                  s1_touch;
  logic [ MDC_WAY_W-1:0] s1_touch_way;

  always_comb begin
    s1_adv             = 1'b0;
    s1_rd              = 1'b0;
    s1_wr              = 1'b0;
    s1_slot            = {s1_q.set, hit_way};
    s1_evict           = 1'b0;
    s1_fill_write      = 1'b0;
    s1_walk_clear      = 1'b0;
    s1_unfill          = 1'b0;
    s1_around          = 1'b0;
    walk_retry_o       = 1'b0;
    s1_touch           = 1'b0;
    s1_touch_way       = hit_way;
    discard_o          = 1'b0;
    out_load_o         = 1'b0;
    out_kind_o         = MDC_OUT_PRED;
    out_hit_o          = 1'b0;
    out_from_fr_o      = 1'b0;
    out_settled_o      = 1'b0;
    ifq_push           = 1'b0;
    mh_alloc_o         = 1'b0;
    mh_alloc_from_wb_o = 1'b0;
    mh_wait_o          = 1'b0;
    mh_wait_mshr_o     = mh_lk_hit_i ? mh_lk_idx_i : mh_free_idx_i;
    fill_done_o        = 1'b0;
    fill_way_o         = vic_way;
    pmu_o              = '0;

    if (s1_valid_q) begin
      unique case (s1_q.kind)
        // New requests
        MDC_OP_REQ: begin
          if (fenced) begin
            s1_adv    = 1'b1;
            discard_o = 1'b1;
          end else if (mh_lk_hit_i) begin
            s1_adv = 1'b1;
            if (s1_q.req.op == MD_MDPF) begin
              pmu_o.mdpf_hit = 1'b1;
            end else begin
              mh_wait_o          = 1'b1;
              pmu_o.predict_miss = (s1_q.req.op == MD_PREDICT);
              pmu_o.train_miss   = (s1_q.req.op == MD_TRAIN);
            end
          end else if (hit) begin
            unique case (s1_q.req.op)
              // A key that does not own the row is answered from the tags
              MD_PREDICT: begin
                if ((!key_owned || !res_write_i) && !ifq_ways_i[hit_way] && pred_space_i) begin
                  s1_adv            = 1'b1;
                  s1_rd             = key_owned;
                  s1_touch          = 1'b1;
                  out_load_o        = 1'b1;
                  out_kind_o        = MDC_OUT_PRED;
                  out_hit_o         = 1'b1;
                  out_settled_o     = !key_owned;
                  pmu_o.predict_hit = 1'b1;
                end
              end

              // A member key that does not own the row is sent on with an
              // empty row, which the update engine discards. A later training
              // of the slot waits for that result, because the engine would
              // forward the empty row to it.
              MD_TRAIN: begin
                if (!s1_q.req.new_key && !key_owned && !ifq_ways_i[hit_way]) begin
                  if (!ifq_full_i && upd_space_i) begin
                    s1_adv          = 1'b1;
                    s1_touch        = 1'b1;
                    out_load_o      = 1'b1;
                    out_kind_o      = MDC_OUT_TRAIN;
                    out_hit_o       = 1'b1;
                    out_settled_o   = 1'b1;
                    ifq_push        = 1'b1;
                    pmu_o.train_hit = 1'b1;
                  end
                end else if (!res_write_i && !settled_ways_i[hit_way] && !ifq_full_i && upd_space_i) begin
                  s1_adv          = 1'b1;
                  s1_rd           = 1'b1;
                  s1_touch        = 1'b1;
                  out_load_o      = 1'b1;
                  out_kind_o      = MDC_OUT_TRAIN;
                  out_hit_o       = 1'b1;
                  ifq_push        = 1'b1;
                  pmu_o.train_hit = 1'b1;
                end
              end
              default: begin
                s1_adv         = 1'b1;
                s1_touch       = 1'b1;
                pmu_o.mdpf_hit = 1'b1;
              end
            endcase
          end else begin
            s1_adv = 1'b1;
            if (s1_q.req.op == MD_MDPF) begin
              if (mh_free_cnt_i < CNT_W'(MDPF_MIN_FREE_MSHR)) begin
                pmu_o.mdpf_drop = 1'b1;
              end else begin
                mh_alloc_o         = 1'b1;
                mh_alloc_from_wb_o = wb_miss_hit_i;
                pmu_o.mdpf_miss    = !wb_miss_hit_i;
                pmu_o.mdpf_hit     = wb_miss_hit_i;
              end
            end else begin
              mh_alloc_o         = 1'b1;
              mh_alloc_from_wb_o = wb_miss_hit_i;
              mh_wait_o          = 1'b1;
              pmu_o.predict_miss = (s1_q.req.op == MD_PREDICT);
              pmu_o.train_miss   = (s1_q.req.op == MD_TRAIN);
            end
          end
        end

        // Waiters after their fill. A fenced installing training leaves a
        // way that was never written, so the way is made invalid again.
        MDC_OP_REPLAY: begin
          s1_slot = s1_q.slot;
          if (fenced) begin
            s1_adv    = 1'b1;
            s1_unfill = s1_install;
            discard_o = 1'b1;
          end else if (s1_q.req.op == MD_TRAIN) begin
            if ((s1_q.bypass || !res_write_i) && !ifq_full_i && upd_space_i) begin
              s1_adv        = 1'b1;
              s1_rd         = !s1_q.bypass;
              out_load_o    = 1'b1;
              out_kind_o    = MDC_OUT_TRAIN;
              out_from_fr_o = s1_q.bypass;
              ifq_push      = 1'b1;
            end
          end else begin
            if ((s1_q.bypass || (!res_write_i && !ifq_slot_busy_i)) && pred_space_i) begin
              s1_adv        = 1'b1;
              s1_rd         = !s1_q.bypass;
              out_load_o    = 1'b1;
              out_kind_o    = MDC_OUT_PRED;
              out_from_fr_o = s1_q.bypass;
            end
          end
        end

        // Fill: evict a dirty victim, then write the tags, and the row unless
        // a training will install it. A write-around writes neither.
        MDC_OP_FILL: begin
          s1_slot = {s1_q.set, vic_way};
          if (around_go) begin
            s1_slot     = {s1_q.set, around_way};
            s1_adv      = 1'b1;
            s1_around   = 1'b1;
            fill_done_o = 1'b1;
            fill_way_o  = around_way;
          end else if (vic_found && !res_write_i) begin
            if (!s1_evicted_q && vic_dirty) begin
              if (wb_ok) begin
                s1_rd      = 1'b1;
                s1_evict   = 1'b1;
                out_load_o = 1'b1;
                out_kind_o = MDC_OUT_EVICT;
              end
            end else begin
              s1_adv        = 1'b1;
              s1_wr         = !fill_defer_i;
              s1_fill_write = 1'b1;
              s1_touch      = 1'b1;
              s1_touch_way  = vic_way;
              fill_done_o   = 1'b1;
            end
          end
        end

        // Walker: one dirty row per cycle, then clear the partition's ways.
        // A step with no writeback entry leaves the stage and is issued again,
        // because the writes that free entries can take hundreds of cycles.
        default: begin
          s1_slot = {s1_q.set, walk_way};
          if (walk_cmd_i.kind == WALK_FLUSH && |walk_dirty) begin
            if (!wb_ok) begin
              s1_adv       = 1'b1;
              walk_retry_o = 1'b1;
            end else if (!res_write_i) begin
              s1_rd      = 1'b1;
              s1_evict   = 1'b1;
              out_load_o = 1'b1;
              out_kind_o = MDC_OUT_EVICT;
            end
          end else begin
            s1_adv        = 1'b1;
            s1_walk_clear = 1'b1;
          end
        end
      endcase
    end
  end

  assign fill_around_o = s1_around;
  assign around_drop_o = s1_valid_q && s1_q.kind == MDC_OP_REPLAY && s1_q.bypass && s1_q.req.op == MD_TRAIN
                       && fenced && around_busy_i;

  assign wb_alloc_o   = s1_evict && !wb_vic_hit_i;
  assign wb_replace_o = s1_evict && wb_vic_hit_i;
  assign walk_clear_o = s1_walk_clear;
  assign rd_o         = s1_rd;
  assign wr_o         = s1_wr;
  assign slot_o       = s1_slot;
  assign adv_o        = s1_adv;
  assign valid_o      = s1_valid_q;
  assign op_o         = s1_q;

  // ===========================================================================
  // Tag writes
  // ===========================================================================
  // A fill writes its whole way, and a changed row its key tag and live flag.
  // The two never meet, because a fill waits while a changed row is written.
  wry_mdc_tag_t                 tag_entry;
  wry_mdc_tag_t                 tag_mask;
  logic         [MDC_WAY_W-1:0] tag_way;

  always_comb begin
    if (res_write_i) begin
      tag_waddr         = res_slot_i[MDC_SLOT_W-1:MDC_WAY_W];
      tag_way           = res_slot_i[MDC_WAY_W-1:0];
      tag_entry.live    = wry_row_has_entries(res_row_i);
      tag_entry.key_tag = res_row_i.key_tag;
      tag_entry.tag     = '0;
      tag_mask.live     = 1'b1;
      tag_mask.key_tag  = '1;
      tag_mask.tag      = '0;
    end else begin
      tag_waddr         = s1_q.set;
      tag_way           = vic_way;
      tag_entry.live    = wry_row_has_entries(fr_row_i);
      tag_entry.key_tag = fr_row_i.key_tag;
      tag_entry.tag     = op_tag;
      tag_mask          = '1;
    end
    tag_wmask    = '0;
    tag_wdata    = '0;
    tag_word_new = tags_now;
    for (int w = 0; w < MDC_WAYS; w++) begin
      tag_wdata[w] = tag_entry;
      if (tag_we && MDC_WAY_W'(w) == tag_way) begin
        tag_wmask[w] = tag_mask;
        if (tag_waddr == s1_q.set) begin
          tag_word_new[w] = (tags_now[w] & ~tag_mask) | (tag_entry & tag_mask);
        end
      end
    end
  end

  assign tag_we = s1_fill_write || res_write_i;

  // A read that meets a write of its set returns undefined data. The word a
  // fill writes in stage 1 is forwarded, and a read of the set a changed row
  // writes is held back for a cycle.
  assign s0_stall_o = res_write_i && (res_slot_i[MDC_SLOT_W-1:MDC_WAY_W] == s0_op_i.set);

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
      if (s0_take_i) begin
        s1_valid_q   <= 1'b1;
        s1_q         <= s0_op_i;
        s1_first_q   <= 1'b1;
        s1_evicted_q <= 1'b0;
      end else begin
        if (s1_adv) begin
          s1_valid_q <= 1'b0;
        end
        s1_first_q <= 1'b0;
        if (s1_evict && s1_q.kind == MDC_OP_FILL) begin
          s1_evicted_q <= 1'b1;
          s1_vway_q    <= vic_way;
        end
      end
      s1_tags_q  <= tag_word_new;
      tw_valid_q <= s1_fill_write;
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
        dirty_q[s1_q.set][vic_way] <= fill_dirty_i;
      end
      if (s1_around) begin
        valid_q[s1_q.set][around_way] <= 1'b0;
      end
      if (s1_unfill) begin
        valid_q[s1_q.set][s1_q.slot[MDC_WAY_W-1:0]] <= 1'b0;
      end
      if (s1_walk_clear) begin
        valid_q[s1_q.set] <= set_valid & ~walk_match;
        dirty_q[s1_q.set] <= set_dirty & ~walk_match;
      end
      if (s1_touch) begin
        plru_q[s1_q.set] <= plru_touch(set_plru, s1_touch_way);
      end
      if (res_changed_i) begin
        dirty_q[res_slot_i[MDC_SLOT_W-1:MDC_WAY_W]][res_slot_i[MDC_WAY_W-1:0]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Updates in flight
  // ===========================================================================
  // A data predict or training here may read the array, so a translation
  // result yields the port to it.
  assign ifq_push_o    = ifq_push;
  assign ifq_install_o = s1_install;
  assign ifq_around_o  = s1_q.kind == MDC_OP_REPLAY && s1_q.bypass && around_busy_i;
  assign data_lookup_o = s1_valid_q && !s1_q.req.xlat && s1_q.req.op != MD_MDPF
                       && (s1_q.kind == MDC_OP_REQ || (s1_q.kind == MDC_OP_REPLAY && !s1_q.bypass));

  // ===========================================================================
  // Observation
  // ===========================================================================
  // A request or replay held in stage 1, by the first cause found: the data
  // array port, the row-update slots, the row-out space, or ordering.
  logic s1_held;

  assign s1_held = s1_valid_q && !s1_adv &&
                   (s1_q.kind == MDC_OP_REQ || s1_q.kind == MDC_OP_REPLAY);

  always_comb begin
    obs_hold_o = '0;
    if (s1_held) begin
      if (res_write_i) begin
        obs_hold_o[0] = 1'b1;
      end else if (ifq_full_i || !upd_space_i) begin
        obs_hold_o[1] = 1'b1;
      end else if (!pred_space_i) begin
        obs_hold_o[2] = 1'b1;
      end else begin
        obs_hold_o[3] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_array_one_access, !(res_write_i && (s1_rd || s1_wr)))
  `WRY_ASSERT(a_tag_read_clear, s0_take_i |-> !s0_stall_o)
  `WRY_ASSERT(a_replay_not_settled,
              (s1_valid_q && s1_q.kind == MDC_OP_REPLAY && !s1_q.bypass) |-> !settled_slot_busy_i)

  // Fill installs
  logic s1_train;

  assign s1_train = s1_q.req.op == MD_TRAIN && s1_q.kind inside {MDC_OP_REQ, MDC_OP_REPLAY};

  `WRY_ASSERT(a_install_only_train, (rd_o && install_ways_i[s1_slot[MDC_WAY_W-1:0]]) |-> s1_train)
  `WRY_ASSERT(a_around_clean, s1_around |-> !(set_valid[around_way] && set_dirty[around_way]))
  `WRY_ASSERT(a_around_no_install, s1_around |-> !s1_fill_write)
  `WRY_ASSERT(a_around_at_entry, s1_around |-> (s1_first_q && s1_adv))
  `WRY_ASSERT(a_settle_no_training,
              (out_load_o && out_settled_o) |-> (!mh_lk_hit_i && !ifq_ways_i[hit_way]))

endmodule
