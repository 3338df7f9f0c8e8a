// =============================================================================
// wry_pkg.sv : shared widths, types and hash functions
// =============================================================================

package wry_pkg;

  // ===========================================================================
  // Array sizes
  // ===========================================================================
  // WRY_SIZE_LAYOUT selects a reduced set for laying out the largest units
  // alone. Every pipeline stage and the row format stay as in the full set,
  // which is the only one that describes the block.
`ifdef WRY_SIZE_LAYOUT
  localparam int unsigned PC_SETS      = 4;
  localparam int unsigned STREAM_CANDS = 6;
  localparam int unsigned NUM_MSHR     = 4;
  localparam int unsigned NUM_WB       = 2;
  localparam int unsigned REPLAY_DEPTH = 8;
  localparam int unsigned PFQ_DEPTH    = 4;
  localparam int unsigned XPFQ_DEPTH   = 4;
  localparam int unsigned LBUF_DEPTH   = 16;
  localparam int unsigned RECENT_SETS  = 2;
  localparam int unsigned MDC_SETS     = 16;
`else
  localparam int unsigned PC_SETS      = 16;
  localparam int unsigned STREAM_CANDS = 24;
  localparam int unsigned NUM_MSHR     = 16;
  localparam int unsigned NUM_WB       = 8;
  localparam int unsigned REPLAY_DEPTH = 32;
  localparam int unsigned PFQ_DEPTH    = 16;
  localparam int unsigned XPFQ_DEPTH   = 8;
  localparam int unsigned LBUF_DEPTH   = 32;
  localparam int unsigned RECENT_SETS  = 16;
  localparam int unsigned MDC_SETS     = 128;
`endif

  // ===========================================================================
  // Address, identity and stamps
  // ===========================================================================
  localparam int unsigned PADDR_W     = 44;
  localparam int unsigned LINE_W      = 38;
  localparam int unsigned PC_HASH_W   = 16;
  localparam int unsigned PART_W      = 2;
  localparam int unsigned NUM_PART    = 4;
  localparam int unsigned SEQ_W       = 16;
  localparam int unsigned EPOCH_W     = 4;
  localparam int unsigned ROW_ADDR_W  = PADDR_W - 6;

  // ===========================================================================
  // PC table
  // ===========================================================================
  localparam int unsigned PC_WAYS     = 4;
  localparam int unsigned PC_ENTRIES  = PC_SETS * PC_WAYS;
  localparam int unsigned PC_SET_W    = $clog2(PC_SETS);
  localparam int unsigned PC_WAY_W    = $clog2(PC_WAYS);
  localparam int unsigned PC_IDX_W    = PC_SET_W + PC_WAY_W;
  localparam int unsigned PC_CTX_HI_W = PC_HASH_W - PC_SET_W;
  localparam int unsigned PC_TAG_W    = 1 + PC_CTX_HI_W + PART_W + 1;
  // An entry can be reallocated every cycle, and its generation must not
  // wrap while a request of the entry is in flight, so it covers 2^20 cycles.
  localparam int unsigned GEN_W       = 20;
  localparam int unsigned STAMP_W     = 2;
  localparam int unsigned ACC_W       = 8;
  localparam int unsigned RING_DEPTH  = 16;
  localparam int unsigned RING_IDX_W  = $clog2(RING_DEPTH);
  localparam int unsigned KEY_SLOTS   = 8;
  localparam int unsigned KEY_SLOT_W  = $clog2(KEY_SLOTS);
  localparam int unsigned MAX_HIST    = 8;
  localparam int unsigned SPARSE_W    = 4;

  // ===========================================================================
  // Metadata row
  // ===========================================================================
  localparam int unsigned ROW_ENTRIES = 11;
  localparam int unsigned POS_W       = 3;
  localparam int unsigned CONF_W      = 3;
  localparam int unsigned CONF_MAX    = (1 << CONF_W) - 1;
  localparam int unsigned KEY_TAG_W   = 20;
  localparam int unsigned ROW_IDX_W   = 18;
  localparam int unsigned ROW_BITS    = 512;

  // ===========================================================================
  // Metadata cache and memory port
  // ===========================================================================
  localparam int unsigned MDC_WAYS     = 8;
  localparam int unsigned MDC_SET_W    = $clog2(MDC_SETS);
  localparam int unsigned MDC_WAY_W    = $clog2(MDC_WAYS);
  localparam int unsigned MDC_SLOT_W   = MDC_SET_W + MDC_WAY_W;
  localparam int unsigned MDC_TAG_W    = PART_W + ROW_IDX_W - MDC_SET_W;
  localparam int unsigned MSHR_W       = $clog2(NUM_MSHR);
  localparam int unsigned WB_W         = $clog2(NUM_WB);
  localparam int unsigned MDPF_MIN_FREE_MSHR = NUM_MSHR / 4;

  localparam int unsigned AXI_ADDR_W  = PADDR_W;
  localparam int unsigned AXI_DATA_W  = 128;
  localparam int unsigned AXI_STRB_W  = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W    = 4;
  localparam int unsigned AXI_BEATS   = ROW_BITS / AXI_DATA_W;

  // ===========================================================================
  // Prediction path
  // ===========================================================================
  localparam int unsigned MERGE_CANDS  = STREAM_CANDS + ROW_ENTRIES;
  localparam int unsigned CPOS_W       = $clog2(MAX_HIST + 1);
  localparam int unsigned SUMCONF_W    = 6;
  localparam int unsigned CTX_W        = 4;
  localparam int unsigned STREAM_ID_W  = $clog2(STREAM_CANDS);
  localparam int unsigned LINE_ID_W    = $clog2(MERGE_CANDS);
  localparam int unsigned RANK_DEPTH   = 3;
  localparam int unsigned TRIG_DEPTH   = 16;
  localparam int unsigned TRIG_CNT_W   = $clog2(TRIG_DEPTH + 1);
  localparam int unsigned ROW_TURN     = 8;
  localparam int unsigned ROW_WAIT_MAX = 16;
  localparam int unsigned MAX_BATCH    = 4;
  localparam int unsigned MAX_DEGREE   = 4;
  localparam int unsigned MAX_PICK     = MAX_BATCH * MAX_DEGREE;
  localparam int unsigned PICK_CNT_W   = $clog2(MAX_PICK + 1);
  localparam int unsigned PFQ_LANES    = 4;
  localparam int unsigned PFQ_LANE_W   = $clog2(PFQ_LANES + 1);
  localparam int unsigned PFQ_OBS_RECS = PFQ_LANES + 2;
  localparam int unsigned PFQ_HEAD_REC = PFQ_LANES;
  localparam int unsigned PFQ_XLAT_REC = PFQ_LANES + 1;
  localparam int unsigned RECENT_WAYS  = 4;
  localparam int unsigned MAX_PROBES   = 4;
  localparam int unsigned CREDIT_W     = 5;

  // ===========================================================================
  // Translation class
  // ===========================================================================
  localparam int unsigned XSKID_DEPTH   = 8;
  localparam int unsigned XSKID_CNT_W   = $clog2(XSKID_DEPTH + 1);
  localparam int unsigned XSHARE        = 4;
  localparam int unsigned XSHARE_CNT_W  = $clog2(XSHARE + 1);
  localparam int unsigned XPFQ_CNT_W    = $clog2(XPFQ_DEPTH + 1);
  localparam int unsigned XWRITE_YIELD  = 2;
  localparam int unsigned L2_SKID_DEPTH = 16;
  localparam int unsigned L2_SKID_CNT_W = $clog2(L2_SKID_DEPTH + 1);

  // ===========================================================================
  // Throttle and sampling
  // ===========================================================================
  localparam int unsigned EPOCH_CNT_W     = 24;

  // ===========================================================================
  // L2 events
  // ===========================================================================
  typedef enum logic [1:0] {
    EV_DEMAND_MISS = 2'd0,
    EV_PF_HIT      = 2'd1,
    EV_PF_UNUSED   = 2'd2,
    EV_RESERVED    = 2'd3
  } wry_ev_type_e;

  typedef struct packed {
    wry_ev_type_e           ev_type;
    logic                   late;
    logic [LINE_W-1:0]      line;
    logic [PC_HASH_W-1:0]   pc_hash;
    logic [PART_W-1:0]      part;
    logic                   ns;
  } wry_l2_event_t;

  // MMU events have the layout of L2 events, with the page number in the
  // line field and the context identifier in the PC-hash field.
  typedef struct packed {
    wry_ev_type_e           ev_type;
    logic                   late;
    logic [LINE_W-1:0]      vpn;
    logic [PC_HASH_W-1:0]   ctx;
    logic [PART_W-1:0]      part;
    logic                   ns;
  } wry_mmu_event_t;

  // Events of both ports after numbering; xlat is the class (1 translation)
  typedef struct packed {
    logic                   xlat;
    wry_l2_event_t          ev;
    logic [SEQ_W-1:0]       seq;
    logic [EPOCH_W-1:0]     epoch;
  } wry_event_t;

  // ===========================================================================
  // Row layout (bit 0 is entry[0].line[0])
  // ===========================================================================
  typedef struct packed {
    logic [CONF_W-1:0]      conf;
    logic [POS_W-1:0]       pos;
    logic [LINE_W-1:0]      line;
  } wry_row_entry_t;

  typedef struct packed {
    logic [3:0]                              rsvd;
    logic [EPOCH_W-1:0]                      epoch;
    logic [KEY_TAG_W-1:0]                    key_tag;
    wry_row_entry_t [ROW_ENTRIES-1:0]        entry;
  } wry_row_t;

  // ===========================================================================
  // PC entry reference carried by metadata requests
  // ===========================================================================
  typedef struct packed {
    logic [PC_IDX_W-1:0]    idx;
    logic [GEN_W-1:0]       gen;
    logic [STAMP_W-1:0]     stamp;
    logic [LINE_W-1:0]      key_line;
    logic [ACC_W-1:0]       key_acc;
  } wry_pc_ref_t;

  // ===========================================================================
  // Metadata requests into wry_mdc
  // ===========================================================================
  typedef enum logic [1:0] {
    MD_PREDICT = 2'd0,
    MD_TRAIN   = 2'd1,
    MD_MDPF    = 2'd2
  } wry_md_op_e;

  typedef struct packed {
    logic                                    xlat;
    wry_md_op_e                              op;
    logic [PART_W-1:0]                       part;
    logic                                    ns;
    logic [ROW_IDX_W-1:0]                    row;
    logic [KEY_TAG_W-1:0]                    key_tag;
    logic                                    new_key;
    logic [EPOCH_W-1:0]                      epoch;
    logic [SEQ_W-1:0]                        seq;
    wry_pc_ref_t                             pc;
    logic [3:0]                              hist;
    logic [MAX_HIST-1:0][LINE_W-1:0]         succ;
  } wry_md_req_t;

  // ===========================================================================
  // Row update engine
  // ===========================================================================
  typedef struct packed {
    logic                                    xlat;
    logic [MDC_SLOT_W-1:0]                   slot;
    logic [PART_W-1:0]                       part;
    logic [KEY_TAG_W-1:0]                    key_tag;
    logic                                    new_key;
    logic [EPOCH_W-1:0]                      epoch;
    logic [SEQ_W-1:0]                        seq;
    logic [3:0]                              hist;
    logic [MAX_HIST-1:0][LINE_W-1:0]         succ;
  } wry_upd_cmd_t;

  typedef enum logic [2:0] {
    UPD_CHANGED    = 3'd0,
    UPD_UNCHANGED  = 3'd1,
    UPD_DISCARDED  = 3'd2
  } wry_upd_outcome_e;

  typedef struct packed {
    logic                                    xlat;
    logic [MDC_SLOT_W-1:0]                   slot;
    logic [PART_W-1:0]                       part;
    logic [SEQ_W-1:0]                        seq;
    wry_upd_outcome_e                        outcome;
    logic                                    all_present;
    logic [3:0]                              ins_dropped;
    wry_row_t                                row;
  } wry_upd_res_t;

  // ===========================================================================
  // Row responses to wry_combine
  // ===========================================================================
  typedef struct packed {
    logic                                    xlat;
    wry_pc_ref_t                             pc;
    logic [SEQ_W-1:0]                        seq;
    logic [PART_W-1:0]                       part;
    logic                                    ns;
    logic                                    hit;
    logic                                    tag_ok;
    wry_row_t                                row;
  } wry_pred_rsp_t;

  // ===========================================================================
  // DRAM side of wry_mdc
  // ===========================================================================
  typedef struct packed {
    logic [MSHR_W-1:0]                       id;
    logic [PART_W-1:0]                       part;
    logic [ROW_IDX_W-1:0]                    row;
  } wry_fill_req_t;

  typedef struct packed {
    logic [MSHR_W-1:0]                       id;
    logic                                    err;
    wry_row_t                                row;
  } wry_fill_rsp_t;

  typedef struct packed {
    logic [WB_W-1:0]                         id;
    logic [PART_W-1:0]                       part;
    logic [ROW_IDX_W-1:0]                    row;
    wry_row_t                                data;
  } wry_wb_req_t;

  // dropped marks a write withdrawn before its AW, which has no B response
  typedef struct packed {
    logic [WB_W-1:0]                         id;
    logic                                    err;
    logic                                    dropped;
  } wry_wb_rsp_t;

  // ===========================================================================
  // Metadata cache lookup pipeline
  // ===========================================================================
  typedef enum logic [1:0] {
    MDC_OP_REQ    = 2'd0,
    MDC_OP_REPLAY = 2'd1,
    MDC_OP_FILL   = 2'd2,
    MDC_OP_WALK   = 2'd3
  } wry_mdc_op_e;

  typedef struct packed {
    wry_mdc_op_e                             kind;
    wry_md_req_t                             req;
    logic [PART_W+ROW_IDX_W-1:0]             key;
    logic [MDC_SET_W-1:0]                    set;
    logic [MDC_SLOT_W-1:0]                   slot;
    logic                                    bypass;
  } wry_mdc_op_t;

  typedef enum logic [1:0] {
    MDC_OUT_PRED  = 2'd0,
    MDC_OUT_TRAIN = 2'd1,
    MDC_OUT_EVICT = 2'd2
  } wry_mdc_out_e;

  // One way of the tag array
  typedef struct packed {
    logic                                    live;
    logic [KEY_TAG_W-1:0]                    key_tag;
    logic [MDC_TAG_W-1:0]                    tag;
  } wry_mdc_tag_t;

  // ===========================================================================
  // Stream candidates and batches
  // ===========================================================================
  // Candidates of one line carry one line_id, so ranking never compares lines
  typedef struct packed {
    logic                                    valid;
    logic [LINE_W-1:0]                       line;
    logic [LINE_ID_W-1:0]                    line_id;
    logic [CPOS_W-1:0]                       pos;
    logic [SUMCONF_W-1:0]                    conf;
    logic [CTX_W-1:0]                        ctx;
  } wry_cand_t;

  typedef struct packed {
    logic                                    valid;
    logic [LINE_W-1:0]                       line;
    logic [STREAM_ID_W-1:0]                  line_id;
    logic [CPOS_W-1:0]                       pos;
    logic [SUMCONF_W-1:0]                    conf;
    logic [CTX_W-1:0]                        ctx;
  } wry_stream_cand_t;

  // ctx is the PC hash of the entry, the context identifier of a translation
  // entry; it leaves the block only with translation prefetches.
  typedef struct packed {
    logic                                    xlat;
    logic [PC_HASH_W-1:0]                    ctx;
    logic [PC_IDX_W-1:0]                     idx;
    logic [ACC_W-1:0]                        acc;
    logic [SEQ_W-1:0]                        seq;
    logic [PART_W-1:0]                       part;
    logic                                    ns;
    logic                                    after_merge;
  } wry_batch_hdr_t;

  typedef struct packed {
    wry_batch_hdr_t                          hdr;
    wry_cand_t [MERGE_CANDS-1:0]             cand;
  } wry_pool_in_t;

  typedef struct packed {
    wry_batch_hdr_t                          hdr;
    logic [PICK_CNT_W-1:0]                   count;
    logic [MAX_PICK-1:0][LINE_W-1:0]         line;
  } wry_batch_t;

  // Batch record of obs_batch_o: the batch without the context identifier,
  // with the class in the top bit
  typedef struct packed {
    logic                                    xlat;
    logic [PC_IDX_W-1:0]                     idx;
    logic [ACC_W-1:0]                        acc;
    logic [SEQ_W-1:0]                        seq;
    logic [PART_W-1:0]                       part;
    logic                                    ns;
    logic                                    after_merge;
    logic [PICK_CNT_W-1:0]                   count;
    logic [MAX_PICK-1:0][LINE_W-1:0]         line;
  } wry_obs_batch_t;

  // ===========================================================================
  // Prefetch, probe and metadata-prefetch records
  // ===========================================================================
  typedef struct packed {
    logic [LINE_W-1:0]                       line;
    logic [PART_W-1:0]                       part;
    logic                                    ns;
  } wry_pf_t;

  // Translation prefetch: bits 56:0 of an MMU event
  typedef struct packed {
    logic [LINE_W-1:0]                       vpn;
    logic [PC_HASH_W-1:0]                    ctx;
    logic [PART_W-1:0]                       part;
    logic                                    ns;
  } wry_xpf_t;

  typedef enum logic [2:0] {
    PF_ISSUED       = 3'd0,
    PF_RECENT       = 3'd1,
    PF_QUEUE_FULL   = 3'd2,
    PF_PROBE_HIT    = 3'd3,
    PF_STALE        = 3'd4,
    PF_FLUSHED      = 3'd5
  } wry_pf_outcome_e;

  typedef struct packed {
    logic                                    valid;
    wry_pf_t                                 pf;
    logic [SEQ_W-1:0]                        seq;
    wry_pf_outcome_e                         outcome;
  } wry_obs_pf_rec_t;

  // Records 0 to 3 are the lines handled in a cycle, record 4 the head of the
  // issue queue, record 5 the line that left the translation queue; bit r of
  // xlat is the class of record r
  typedef struct packed {
    logic [PFQ_OBS_RECS-1:0]                 xlat;
    wry_obs_pf_rec_t [PFQ_OBS_RECS-1:0]      rec;
  } wry_obs_pf_t;

  typedef enum logic [1:0] {
    MERGE_DONE     = 2'd0,
    MERGE_STALE    = 2'd1,
    MERGE_TAG_MISS = 2'd2
  } wry_merge_outcome_e;

  typedef struct packed {
    logic                                    xlat;
    logic [PC_IDX_W-1:0]                     idx;
    logic [SEQ_W-1:0]                        seq;
    logic [ACC_W-1:0]                        age;
    logic                                    hit;
    wry_merge_outcome_e                      outcome;
  } wry_obs_merge_t;

  typedef struct packed {
    logic                                    xlat;
    logic [SEQ_W-1:0]                        seq;
    logic [PART_W-1:0]                       part;
    wry_upd_outcome_e                        outcome;
  } wry_obs_upd_t;

  // Request and trigger queue occupancy and admission wait, every cycle
  localparam int unsigned REQ_DEPTH = 8;
  localparam int unsigned REQ_CNT_W = $clog2(REQ_DEPTH + 1);

  typedef struct packed {
    logic [L2_SKID_CNT_W-1:0]                skid_count;
    logic [XSHARE_CNT_W-1:0]                 xlat_inflight;
    logic [TRIG_CNT_W-1:0]                   trig_count;
    logic                                    trig_queued;
    logic [REQ_CNT_W-1:0]                    count;
    logic                                    admit_wait;
    wry_md_op_e                              head_op;
  } wry_obs_req_t;

  // Busy miss registers by the kind that allocated them, and what holds the
  // lookup stage, every cycle
  typedef struct packed {
    logic [MSHR_W:0]                         mshr_predict;
    logic [MSHR_W:0]                         mshr_train;
    logic [MSHR_W:0]                         mshr_mdpf;
    logic                                    hold_port;
    logic                                    hold_slots;
    logic                                    hold_out;
    logic                                    hold_order;
  } wry_obs_mdc_t;

  // One record per access processed by the PC table, in event order
  typedef struct packed {
    logic                                    xlat;
    logic [PC_IDX_W-1:0]                     idx;
    logic [SEQ_W-1:0]                        seq;
    logic                                    filter_clear;
    logic                                    sampled;
    logic                                    shed_batch;
    logic                                    shed_predict;
    logic                                    shed_train;
  } wry_obs_acc_t;

  // MMU port, two cycles after the events it describes
  typedef struct packed {
    logic                                    filtered;
    logic                                    dropped;
    logic                                    entered;
    logic [SEQ_W-1:0]                        seq;
  } wry_obs_mmu_t;

  // Key-list slots whose key took a row in a merge
  typedef struct packed {
    logic [PC_IDX_W-1:0]                     idx;
    logic [KEY_SLOTS-1:0]                    mask;
  } wry_key_take_t;

  // ===========================================================================
  // PC entry state seen by the prediction path
  // ===========================================================================
  // ctx_hi is the part of the PC hash above the set index
  typedef struct packed {
    logic                                    valid;
    logic [GEN_W-1:0]                        gen;
    logic [ACC_W-1:0]                        acc;
    logic [ACC_W-1:0]                        stream_base;
    logic                                    stream_live;
    logic [PART_W-1:0]                       part;
    logic                                    ns;
    logic                                    xlat;
    logic [PC_CTX_HI_W-1:0]                  ctx_hi;
  } wry_pc_state_t;

  typedef struct packed {
    logic                                    valid;
    logic [LINE_W-1:0]                       line;
    logic [ACC_W-1:0]                        acc;
  } wry_key_slot_t;

  typedef struct packed {
    logic [PC_IDX_W-1:0]                     idx;
    logic [GEN_W-1:0]                        gen;
    logic [ACC_W-1:0]                        acc;
    logic [SEQ_W-1:0]                        seq;
  } wry_batch_trig_t;

  typedef struct packed {
    logic [PC_IDX_W-1:0]                     idx;
    logic [ACC_W-1:0]                        base;
  } wry_stream_wr_t;

  // ===========================================================================
  // Run-time configuration from wry_csr
  // ===========================================================================
  typedef struct packed {
    logic                                    enable;
    logic                                    xlat_en;
    logic                                    secure_train;
    logic                                    order_ctx;
    logic                                    mdpf_en;
    logic                                    probe_en;
    logic                                    throttle_en;
    logic [3:0]                              hist;
    logic [3:0]                              sparsity;
    logic [2:0]                              batch;
    logic [2:0]                              degree;
    logic [2:0]                              thin_frac;
    logic [3:0]                              prune_limit;
    logic [15:0]                             rotate_count;
    logic [EPOCH_CNT_W-1:0]                  epoch_len;
    logic [4:0]                              decay_shift;
    logic [CREDIT_W-1:0]                     credits;
    logic [7:0]                              stale_limit;
    logic [7:0]                              mdpf_wait;
    logic [3:0]                              acc_low;
    logic [3:0]                              match_low;
    logic [3:0]                              match_high;
    logic [NUM_PART-1:0]                     part_en;
    logic [NUM_PART-1:0][ROW_ADDR_W-1:0]     part_base;
    logic [NUM_PART-1:0][4:0]                part_size;
  } wry_cfg_t;

  // ===========================================================================
  // Partition control
  // ===========================================================================
  typedef enum logic [1:0] {
    WALK_NONE       = 2'd0,
    WALK_FLUSH      = 2'd1,
    WALK_INVALIDATE = 2'd2
  } wry_walk_e;

  typedef struct packed {
    wry_walk_e                               kind;
    logic [PART_W-1:0]                       part;
  } wry_walk_cmd_t;

  // ===========================================================================
  // PMU increments, one group per unit
  // ===========================================================================
  // The first six count the L2 port alone, the x_ fields the MMU port
  typedef struct packed {
    logic accepted;
    logic drop_full;
    logic filt_disabled;
    logic filt_secure;
    logic filt_reserved;
    logic feedback;
    logic x_accepted;
    logic x_filt_reserved;
    logic x_filt_off;
    logic x_drop_full;
    logic x_feedback;
    logic x_filt_disabled;
    logic x_filt_secure;
  } wry_pmu_evin_t;

  typedef struct packed {
    logic access;
    logic key;
    logic key_new;
    logic predict;
    logic train;
    logic pc_alloc;
    logic shed_predict;
    logic shed_train;
    logic shed_train_new;
    logic shed_batch;
    logic x_trained;
    logic [1:0] x_share_shed;
  } wry_pmu_pctab_t;

  typedef struct packed {
    logic predict_hit;
    logic predict_miss;
    logic train_hit;
    logic train_miss;
    logic mdpf_hit;
    logic mdpf_miss;
    logic mdpf_drop;
    logic fill;
    logic writeback;
    logic data_access;
    logic fenced_discard;
    logic wb_discard;
  } wry_pmu_mdc_t;

  typedef struct packed {
    logic changed;
    logic unchanged;
    logic discarded;
    logic ins_dropped;
    logic thinned;
    logic pruned;
  } wry_pmu_upd_t;

  typedef struct packed {
    logic merge_done;
    logic merge_stale;
    logic batch;
  } wry_pmu_pred_t;

  typedef struct packed {
    logic [PFQ_LANE_W-1:0] candidate;
    logic [PFQ_LANE_W-1:0] filt_recent;
    logic [PFQ_LANE_W-1:0] drop_full;
    logic                  drop_probe;
    logic [PFQ_LANE_W-1:0] drop_stale;
    logic                  issued;
    logic                  mdpf_sent;
    logic [1:0]            mdpf_drop;
    logic [PICK_CNT_W-1:0] drop_overflow;
    logic [PFQ_LANE_W-1:0] x_candidate;
    logic [PFQ_LANE_W-1:0] x_recent;
    logic [PFQ_LANE_W-1:0] x_drop_full;
    logic [PICK_CNT_W-1:0] x_drop_overflow;
    logic [PFQ_LANE_W-1:0] x_drop_stale;
    logic                  x_issued;
    logic                  x_share_drop;
  } wry_pmu_pfq_t;

  typedef struct packed {
    logic dram_rd_row;
    logic dram_wr_row;
    logic bus_error;
  } wry_pmu_mem_t;

  typedef struct packed {
    logic useful;
    logic late;
    logic unused;
    logic mode_change;
    logic x_useful;
    logic x_late;
  } wry_pmu_thr_t;

  // ===========================================================================
  // Hashes
  // ===========================================================================
  // xlat is the class: 0 data (line address), 1 translation (page number).
  function automatic logic [ROW_IDX_W-1:0] wry_row_hash(input logic [LINE_W-1:0] line,
                                                        input logic              ns,
                                                        input logic              xlat);
    wry_row_hash = line[17:0]
                 ^ {line[26:18], line[35:27]}
                 ^ {14'd0, xlat, ns, line[37:36]};
  endfunction

  function automatic logic [ROW_IDX_W-1:0] wry_row_index(input logic [LINE_W-1:0] line,
                                                         input logic              ns,
                                                         input logic              xlat,
                                                         input logic [4:0]        size);
    logic [ROW_IDX_W-1:0] mask;
    mask = ~({ROW_IDX_W{1'b1}} << size);
    wry_row_index = wry_row_hash(line, ns, xlat) & mask;
  endfunction

  function automatic logic [KEY_TAG_W-1:0] wry_key_tag(input logic [LINE_W-1:0] line,
                                                       input logic              ns,
                                                       input logic              xlat);
    wry_key_tag = line[37:18]
                ^ {line[7:0], line[17:8], ns, ~xlat};
  endfunction

  // ===========================================================================
  // Sampled-mode key class: a line is in the sampled class when this is 0
  // ===========================================================================
  // Every other 3-bit group is folded. A fold of all groups would be a function
  // of the filter word, so sampled keys would crowd one word in eight.
  localparam int unsigned SAMPLE_CLASS_W = 3;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SAMPLE_CLASS_W-1:0] wry_sample_class(input logic [LINE_W-1:0] line);
    wry_sample_class = line[2:0] ^ line[8:6] ^ line[14:12] ^ line[20:18] ^ line[26:24]
                     ^ line[32:30];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned FLT_WORDS  = 512;
  localparam int unsigned FLT_WORD_W = $clog2(FLT_WORDS);
  localparam int unsigned FLT_BITS   = 64;
  localparam int unsigned FLT_BIT_W  = $clog2(FLT_BITS);

  typedef struct packed {
    logic [FLT_WORD_W-1:0]                   word;
    logic [2:0][FLT_BIT_W-1:0]               bitpos;
  } wry_flt_hash_t;

  function automatic wry_flt_hash_t wry_flt_hash(input logic [LINE_W-1:0] line,
                                                 input logic [PART_W-1:0] part,
                                                 input logic              ns,
                                                 input logic              xlat);
    logic [41:0] x;
    x = {xlat, part, ns, line};
    wry_flt_hash.word      = x[8:0] ^ x[17:9] ^ x[26:18] ^ x[35:27] ^ {3'd0, x[41:36]};
    wry_flt_hash.bitpos[0] = x[5:0] ^ x[23:18] ^ x[40:35];
    wry_flt_hash.bitpos[1] = x[11:6] ^ x[29:24] ^ {x[34:30], x[17]};
    wry_flt_hash.bitpos[2] = x[17:12] ^ x[35:30] ^ x[10:5];
  endfunction

  // The PC hash is split between set and tag, and the row check reads the
  // entries only, so these helpers leave some input bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PC_SET_W-1:0] wry_pc_set(input logic [PC_HASH_W-1:0] pc_hash);
    wry_pc_set = pc_hash[PC_SET_W-1:0];
  endfunction

  function automatic logic [PC_TAG_W-1:0] wry_pc_tag(input logic [PC_HASH_W-1:0] pc_hash,
                                                     input logic [PART_W-1:0]    part,
                                                     input logic                 ns,
                                                     input logic                 xlat);
    wry_pc_tag = {xlat, pc_hash[PC_HASH_W-1:PC_SET_W], part, ns};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Lazy decay: confidences halve once per elapsed epoch, modulo 16
  // ===========================================================================
  function automatic wry_row_t wry_decay(input wry_row_t           row,
                                         input logic [EPOCH_W-1:0] stamp);
    logic [EPOCH_W-1:0] elapsed;
    logic [1:0]         shift;
    elapsed   = stamp - row.epoch;
    shift     = (elapsed > 4'd3) ? 2'd3 : elapsed[1:0];
    wry_decay = row;
    for (int i = 0; i < ROW_ENTRIES; i++) begin
      wry_decay.entry[i].conf = row.entry[i].conf >> shift;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic wry_row_has_entries(input wry_row_t row);
    wry_row_has_entries = 1'b0;
    for (int i = 0; i < ROW_ENTRIES; i++) begin
      if (row.entry[i].conf != '0) wry_row_has_entries = 1'b1;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // DRAM address of a row
  // ===========================================================================
  function automatic logic [PADDR_W-1:0] wry_row_addr(input logic [ROW_ADDR_W-1:0] base,
                                                      input logic [ROW_IDX_W-1:0]  row);
    wry_row_addr = {base + ROW_ADDR_W'(row), 6'd0};
  endfunction

endpackage
