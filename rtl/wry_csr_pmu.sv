// =============================================================================
// wry_csr_pmu.sv : performance counters
// =============================================================================

module wry_csr_pmu
  import wry_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 50,
    parameter int unsigned COUNTER_W    = 32
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             clear_i,
    input  wry_pmu_evin_t                                    pmu_evin_i,
    input  wry_pmu_pctab_t                                   pmu_pctab_i,
    input  wry_pmu_mdc_t                                     pmu_mdc_i,
    input  wry_pmu_upd_t                                     pmu_upd_i,
    input  wry_pmu_pred_t                                    pmu_pred_i,
    input  wry_pmu_pfq_t                                     pmu_pfq_i,
    input  wry_pmu_mem_t                                     pmu_mem_i,
    input  wry_pmu_thr_t                                     pmu_thr_i,
    output logic           [NUM_COUNTERS-1:0][COUNTER_W-1:0] count_o
);

  // Counter indices
  localparam int unsigned CNT_EV_ACCEPTED = 0;
  localparam int unsigned CNT_EV_DROP_FULL = 1;
  localparam int unsigned CNT_EV_FILT_DISABLED = 2;
  localparam int unsigned CNT_EV_FILT_SECURE = 3;
  localparam int unsigned CNT_SHED_PREDICT = 4;
  localparam int unsigned CNT_EV_FILT_RESERVED = 5;
  localparam int unsigned CNT_EV_FEEDBACK = 6;
  localparam int unsigned CNT_EV_TRAINED = 7;
  localparam int unsigned CNT_KEYS = 8;
  localparam int unsigned CNT_KEYS_NEW = 9;
  localparam int unsigned CNT_PREDICTS = 10;
  localparam int unsigned CNT_TRAININGS = 11;
  localparam int unsigned CNT_PC_ALLOC = 12;
  localparam int unsigned CNT_PREDICT_HIT = 13;
  localparam int unsigned CNT_PREDICT_MISS = 14;
  localparam int unsigned CNT_TRAIN_HIT = 15;
  localparam int unsigned CNT_TRAIN_MISS = 16;
  localparam int unsigned CNT_MDPF_HIT = 17;
  localparam int unsigned CNT_MDPF_MISS = 18;
  localparam int unsigned CNT_MDPF_DROP_MSHR = 19;
  localparam int unsigned CNT_FILLS = 20;
  localparam int unsigned CNT_WRITEBACKS = 21;
  localparam int unsigned CNT_DATA_ACCESS = 22;
  localparam int unsigned CNT_FENCED_DISCARD = 23;
  localparam int unsigned CNT_UPD_CHANGED = 24;
  localparam int unsigned CNT_UPD_UNCHANGED = 25;
  localparam int unsigned CNT_UPD_DISCARDED = 26;
  localparam int unsigned CNT_UPD_INS_DROPPED = 27;
  localparam int unsigned CNT_UPD_THINNED = 28;
  localparam int unsigned CNT_UPD_PRUNED = 29;
  localparam int unsigned CNT_MERGE_DONE = 30;
  localparam int unsigned CNT_MERGE_STALE = 31;
  localparam int unsigned CNT_BATCHES = 32;
  localparam int unsigned CNT_PF_CANDIDATES = 33;
  localparam int unsigned CNT_PF_RECENT = 34;
  localparam int unsigned CNT_PF_DROP_FULL = 35;
  localparam int unsigned CNT_PF_DROP_PROBE = 36;
  localparam int unsigned CNT_PF_DROP_STALE = 37;
  localparam int unsigned CNT_PF_ISSUED = 38;
  localparam int unsigned CNT_MDPF_SENT = 39;
  localparam int unsigned CNT_MDPF_DROP_WAIT = 40;
  localparam int unsigned CNT_DRAM_READ_BYTES = 41;
  localparam int unsigned CNT_DRAM_WRITE_BYTES = 42;
  localparam int unsigned CNT_BUS_ERRORS = 43;
  localparam int unsigned CNT_PF_USEFUL = 44;
  localparam int unsigned CNT_PF_LATE = 45;
  localparam int unsigned CNT_PF_UNUSED = 46;
  localparam int unsigned CNT_MODE_CHANGES = 47;
  localparam int unsigned CNT_SHED_TRAIN = 48;
  localparam int unsigned CNT_WB_DISCARD = 49;

  // ===========================================================================
  // Increment map
  // ===========================================================================
  logic [NUM_COUNTERS-1:0] inc_d;
  logic [NUM_COUNTERS-1:0] inc_q;
  logic [  PICK_CNT_W-1:0] overflow_q;

  always_comb begin
    inc_d                       = '0;
    inc_d[CNT_EV_ACCEPTED]      = pmu_evin_i.accepted;
    inc_d[CNT_EV_DROP_FULL]     = pmu_evin_i.drop_full;
    inc_d[CNT_EV_FILT_DISABLED] = pmu_evin_i.filt_disabled;
    inc_d[CNT_EV_FILT_SECURE]   = pmu_evin_i.filt_secure;
    inc_d[CNT_SHED_PREDICT]     = pmu_pctab_i.shed_predict;
    inc_d[CNT_EV_FILT_RESERVED] = pmu_evin_i.filt_reserved;
    inc_d[CNT_EV_FEEDBACK]      = pmu_evin_i.feedback;
    inc_d[CNT_EV_TRAINED]       = pmu_pctab_i.access;
    inc_d[CNT_KEYS]             = pmu_pctab_i.key;
    inc_d[CNT_KEYS_NEW]         = pmu_pctab_i.key_new;
    inc_d[CNT_PREDICTS]         = pmu_pctab_i.predict;
    inc_d[CNT_TRAININGS]        = pmu_pctab_i.train;
    inc_d[CNT_PC_ALLOC]         = pmu_pctab_i.pc_alloc;
    inc_d[CNT_PREDICT_HIT]      = pmu_mdc_i.predict_hit;
    inc_d[CNT_PREDICT_MISS]     = pmu_mdc_i.predict_miss;
    inc_d[CNT_TRAIN_HIT]        = pmu_mdc_i.train_hit;
    inc_d[CNT_TRAIN_MISS]       = pmu_mdc_i.train_miss;
    inc_d[CNT_MDPF_HIT]         = pmu_mdc_i.mdpf_hit;
    inc_d[CNT_MDPF_MISS]        = pmu_mdc_i.mdpf_miss;
    inc_d[CNT_MDPF_DROP_MSHR]   = pmu_mdc_i.mdpf_drop;
    inc_d[CNT_FILLS]            = pmu_mdc_i.fill;
    inc_d[CNT_WRITEBACKS]       = pmu_mdc_i.writeback;
    inc_d[CNT_DATA_ACCESS]      = pmu_mdc_i.data_access;
    inc_d[CNT_FENCED_DISCARD]   = pmu_mdc_i.fenced_discard;
    inc_d[CNT_UPD_CHANGED]      = pmu_upd_i.changed;
    inc_d[CNT_UPD_UNCHANGED]    = pmu_upd_i.unchanged;
    inc_d[CNT_UPD_DISCARDED]    = pmu_upd_i.discarded;
    inc_d[CNT_UPD_INS_DROPPED]  = pmu_upd_i.ins_dropped;
    inc_d[CNT_UPD_THINNED]      = pmu_upd_i.thinned;
    inc_d[CNT_UPD_PRUNED]       = pmu_upd_i.pruned;
    inc_d[CNT_MERGE_DONE]       = pmu_pred_i.merge_done;
    inc_d[CNT_MERGE_STALE]      = pmu_pred_i.merge_stale;
    inc_d[CNT_BATCHES]          = pmu_pred_i.batch;
    inc_d[CNT_PF_CANDIDATES]    = pmu_pfq_i.candidate;
    inc_d[CNT_PF_RECENT]        = pmu_pfq_i.filt_recent;
    inc_d[CNT_PF_DROP_FULL]     = pmu_pfq_i.drop_full;
    inc_d[CNT_PF_DROP_PROBE]    = pmu_pfq_i.drop_probe;
    inc_d[CNT_PF_DROP_STALE]    = pmu_pfq_i.drop_stale;
    inc_d[CNT_PF_ISSUED]        = pmu_pfq_i.issued;
    inc_d[CNT_MDPF_SENT]        = pmu_pfq_i.mdpf_sent;
    inc_d[CNT_MDPF_DROP_WAIT]   = pmu_pfq_i.mdpf_drop;
    inc_d[CNT_DRAM_READ_BYTES]  = pmu_mem_i.dram_rd_row;
    inc_d[CNT_DRAM_WRITE_BYTES] = pmu_mem_i.dram_wr_row;
    inc_d[CNT_BUS_ERRORS]       = pmu_mem_i.bus_error;
    inc_d[CNT_PF_USEFUL]        = pmu_thr_i.useful;
    inc_d[CNT_PF_LATE]          = pmu_thr_i.late;
    inc_d[CNT_PF_UNUSED]        = pmu_thr_i.unused;
    inc_d[CNT_MODE_CHANGES]     = pmu_thr_i.mode_change;
    inc_d[CNT_SHED_TRAIN]       = pmu_pctab_i.shed_train;
    inc_d[CNT_WB_DISCARD]       = pmu_mdc_i.wb_discard;
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  // Pulses are registered first, so the 32-bit add starts from a flop and not
  // from another unit's logic. Lines lost at the issue input buffer were
  // offered and dropped as queue full, so both counters take their count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q      <= '0;
      overflow_q <= '0;
      count_o    <= '0;
    end else if (clear_i) begin
      inc_q      <= '0;
      overflow_q <= '0;
      count_o    <= '0;
    end else begin
      inc_q      <= inc_d;
      overflow_q <= pmu_pfq_i.drop_overflow;
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        if (inc_q[n]) begin
          if (n == CNT_DRAM_READ_BYTES || n == CNT_DRAM_WRITE_BYTES) begin
            count_o[n] <= count_o[n] + COUNTER_W'(ROW_BITS / 8);
          end else if (n == CNT_PF_CANDIDATES || n == CNT_PF_DROP_FULL) begin
            count_o[n] <= count_o[n] + 1'b1 + COUNTER_W'(overflow_q);
          end else begin
            count_o[n] <= count_o[n] + 1'b1;
          end
        end else if (n == CNT_PF_CANDIDATES || n == CNT_PF_DROP_FULL) begin
          count_o[n] <= count_o[n] + COUNTER_W'(overflow_q);
        end
      end
    end
  end

endmodule
