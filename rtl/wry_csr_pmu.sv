// =============================================================================
// wry_csr_pmu.sv : performance counters
// =============================================================================

module wry_csr_pmu
  import wry_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 80,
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
  localparam int unsigned CNT_SHED_TRAIN_NEW = 50;
  localparam int unsigned CNT_SHED_BATCH = 51;
  localparam int unsigned CNT_XLAT_EV_ACCEPTED = 64;
  localparam int unsigned CNT_XLAT_EV_FILT_RESERVED = 65;
  localparam int unsigned CNT_XLAT_EV_FILT_OFF = 66;
  localparam int unsigned CNT_XLAT_EV_DROP_FULL = 67;
  localparam int unsigned CNT_XLAT_EV_FEEDBACK = 68;
  localparam int unsigned CNT_XLAT_EV_FILT_DISABLED = 69;
  localparam int unsigned CNT_XLAT_EV_FILT_SECURE = 70;
  localparam int unsigned CNT_XLAT_EV_TRAINED = 71;
  localparam int unsigned CNT_XLAT_PF_CANDIDATES = 72;
  localparam int unsigned CNT_XLAT_PF_RECENT = 73;
  localparam int unsigned CNT_XLAT_PF_DROP_FULL = 74;
  localparam int unsigned CNT_XLAT_PF_DROP_STALE = 75;
  localparam int unsigned CNT_XLAT_PF_ISSUED = 76;
  localparam int unsigned CNT_XLAT_PF_USEFUL = 77;
  localparam int unsigned CNT_XLAT_PF_LATE = 78;
  localparam int unsigned CNT_XLAT_SHARE_SHED = 79;

  // Indices 52 to 63 have no counter and read as zero
  function automatic bit present(input int unsigned n);
    return (n <= CNT_SHED_BATCH) || (n >= CNT_XLAT_EV_ACCEPTED);
  endfunction

  // ===========================================================================
  // Increment map
  // ===========================================================================
  // One increment per counter and cycle: a row is 64 bytes, and the issue
  // stage reports up to four lines a cycle plus the lines lost at its input.
  localparam int unsigned AMT_W = 7;

  logic [NUM_COUNTERS-1:0][AMT_W-1:0] amount_d;
  logic [NUM_COUNTERS-1:0][AMT_W-1:0] amount_q;

  always_comb begin
    amount_d = '0;
    amount_d[CNT_EV_ACCEPTED]      = AMT_W'(pmu_evin_i.accepted);
    amount_d[CNT_EV_DROP_FULL]     = AMT_W'(pmu_evin_i.drop_full);
    amount_d[CNT_EV_FILT_DISABLED] = AMT_W'(pmu_evin_i.filt_disabled);
    amount_d[CNT_EV_FILT_SECURE]   = AMT_W'(pmu_evin_i.filt_secure);
    amount_d[CNT_SHED_PREDICT]     = AMT_W'(pmu_pctab_i.shed_predict);
    amount_d[CNT_EV_FILT_RESERVED] = AMT_W'(pmu_evin_i.filt_reserved);
    amount_d[CNT_EV_FEEDBACK]      = AMT_W'(pmu_evin_i.feedback);
    amount_d[CNT_EV_TRAINED]       = AMT_W'(pmu_pctab_i.access);
    amount_d[CNT_KEYS]             = AMT_W'(pmu_pctab_i.key);
    amount_d[CNT_KEYS_NEW]         = AMT_W'(pmu_pctab_i.key_new);
    amount_d[CNT_PREDICTS]         = AMT_W'(pmu_pctab_i.predict);
    amount_d[CNT_TRAININGS]        = AMT_W'(pmu_pctab_i.train);
    amount_d[CNT_PC_ALLOC]         = AMT_W'(pmu_pctab_i.pc_alloc);
    amount_d[CNT_PREDICT_HIT]      = AMT_W'(pmu_mdc_i.predict_hit);
    amount_d[CNT_PREDICT_MISS]     = AMT_W'(pmu_mdc_i.predict_miss);
    amount_d[CNT_TRAIN_HIT]        = AMT_W'(pmu_mdc_i.train_hit);
    amount_d[CNT_TRAIN_MISS]       = AMT_W'(pmu_mdc_i.train_miss);
    amount_d[CNT_MDPF_HIT]         = AMT_W'(pmu_mdc_i.mdpf_hit);
    amount_d[CNT_MDPF_MISS]        = AMT_W'(pmu_mdc_i.mdpf_miss);
    amount_d[CNT_MDPF_DROP_MSHR]   = AMT_W'(pmu_mdc_i.mdpf_drop);
    amount_d[CNT_FILLS]            = AMT_W'(pmu_mdc_i.fill);
    amount_d[CNT_WRITEBACKS]       = AMT_W'(pmu_mdc_i.writeback);
    amount_d[CNT_DATA_ACCESS]      = AMT_W'(pmu_mdc_i.data_access);
    amount_d[CNT_FENCED_DISCARD]   = AMT_W'(pmu_mdc_i.fenced_discard);
    amount_d[CNT_UPD_CHANGED]      = AMT_W'(pmu_upd_i.changed);
    amount_d[CNT_UPD_UNCHANGED]    = AMT_W'(pmu_upd_i.unchanged);
    amount_d[CNT_UPD_DISCARDED]    = AMT_W'(pmu_upd_i.discarded);
    amount_d[CNT_UPD_INS_DROPPED]  = AMT_W'(pmu_upd_i.ins_dropped);
    amount_d[CNT_UPD_THINNED]      = AMT_W'(pmu_upd_i.thinned);
    amount_d[CNT_UPD_PRUNED]       = AMT_W'(pmu_upd_i.pruned);
    amount_d[CNT_MERGE_DONE]       = AMT_W'(pmu_pred_i.merge_done);
    amount_d[CNT_MERGE_STALE]      = AMT_W'(pmu_pred_i.merge_stale);
    amount_d[CNT_BATCHES]          = AMT_W'(pmu_pred_i.batch);
    amount_d[CNT_PF_CANDIDATES]    = AMT_W'(pmu_pfq_i.candidate) + AMT_W'(pmu_pfq_i.drop_overflow);
    amount_d[CNT_PF_RECENT]        = AMT_W'(pmu_pfq_i.filt_recent);
    amount_d[CNT_PF_DROP_FULL]     = AMT_W'(pmu_pfq_i.drop_full) + AMT_W'(pmu_pfq_i.drop_overflow);
    amount_d[CNT_PF_DROP_PROBE]    = AMT_W'(pmu_pfq_i.drop_probe);
    amount_d[CNT_PF_DROP_STALE]    = AMT_W'(pmu_pfq_i.drop_stale);
    amount_d[CNT_PF_ISSUED]        = AMT_W'(pmu_pfq_i.issued);
    amount_d[CNT_MDPF_SENT]        = AMT_W'(pmu_pfq_i.mdpf_sent);
    amount_d[CNT_MDPF_DROP_WAIT]   = AMT_W'(pmu_pfq_i.mdpf_drop);
    amount_d[CNT_DRAM_READ_BYTES]  = pmu_mem_i.dram_rd_row ? AMT_W'(ROW_BITS / 8) : '0;
    amount_d[CNT_DRAM_WRITE_BYTES] = pmu_mem_i.dram_wr_row ? AMT_W'(ROW_BITS / 8) : '0;
    amount_d[CNT_BUS_ERRORS]       = AMT_W'(pmu_mem_i.bus_error);
    amount_d[CNT_PF_USEFUL]        = AMT_W'(pmu_thr_i.useful);
    amount_d[CNT_PF_LATE]          = AMT_W'(pmu_thr_i.late);
    amount_d[CNT_PF_UNUSED]        = AMT_W'(pmu_thr_i.unused);
    amount_d[CNT_MODE_CHANGES]     = AMT_W'(pmu_thr_i.mode_change);
    amount_d[CNT_SHED_TRAIN]       = AMT_W'(pmu_pctab_i.shed_train);
    amount_d[CNT_WB_DISCARD]       = AMT_W'(pmu_mdc_i.wb_discard);
    amount_d[CNT_SHED_TRAIN_NEW]   = AMT_W'(pmu_pctab_i.shed_train_new);
    amount_d[CNT_SHED_BATCH]       = AMT_W'(pmu_pctab_i.shed_batch);

    // Translation class
    amount_d[CNT_XLAT_EV_ACCEPTED]      = AMT_W'(pmu_evin_i.x_accepted);
    amount_d[CNT_XLAT_EV_FILT_RESERVED] = AMT_W'(pmu_evin_i.x_filt_reserved);
    amount_d[CNT_XLAT_EV_FILT_OFF]      = AMT_W'(pmu_evin_i.x_filt_off);
    amount_d[CNT_XLAT_EV_DROP_FULL]     = AMT_W'(pmu_evin_i.x_drop_full);
    amount_d[CNT_XLAT_EV_FEEDBACK]      = AMT_W'(pmu_evin_i.x_feedback);
    amount_d[CNT_XLAT_EV_FILT_DISABLED] = AMT_W'(pmu_evin_i.x_filt_disabled);
    amount_d[CNT_XLAT_EV_FILT_SECURE]   = AMT_W'(pmu_evin_i.x_filt_secure);
    amount_d[CNT_XLAT_EV_TRAINED]       = AMT_W'(pmu_pctab_i.x_trained);
    amount_d[CNT_XLAT_PF_CANDIDATES]    = AMT_W'(pmu_pfq_i.x_candidate) +
                                          AMT_W'(pmu_pfq_i.x_drop_overflow);
    amount_d[CNT_XLAT_PF_RECENT]        = AMT_W'(pmu_pfq_i.x_recent);
    amount_d[CNT_XLAT_PF_DROP_FULL]     = AMT_W'(pmu_pfq_i.x_drop_full) +
                                          AMT_W'(pmu_pfq_i.x_drop_overflow);
    amount_d[CNT_XLAT_PF_DROP_STALE]    = AMT_W'(pmu_pfq_i.x_drop_stale);
    amount_d[CNT_XLAT_PF_ISSUED]        = AMT_W'(pmu_pfq_i.x_issued);
    amount_d[CNT_XLAT_PF_USEFUL]        = AMT_W'(pmu_thr_i.x_useful);
    amount_d[CNT_XLAT_PF_LATE]          = AMT_W'(pmu_thr_i.x_late);
    amount_d[CNT_XLAT_SHARE_SHED]       = AMT_W'(pmu_pctab_i.x_share_shed) +
                                          AMT_W'(pmu_pfq_i.x_share_drop);
  end


  // ===========================================================================
  // Counters
  // ===========================================================================
  // Increments are registered first, so the 32-bit add starts from a flop and
  // not from another unit's logic. Lines lost at the issue input buffer were
  // offered and dropped as queue full, so both counters take their count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amount_q <= '0;
      count_o  <= '0;
    end else if (clear_i) begin
      amount_q <= '0;
      count_o  <= '0;
    end else begin
      amount_q <= amount_d;
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        if (present(n)) begin
          count_o[n] <= count_o[n] + COUNTER_W'(amount_q[n]);
        end
      end
    end
  end

endmodule
