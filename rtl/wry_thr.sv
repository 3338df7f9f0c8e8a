// =============================================================================
// wry_thr.sv : accuracy throttle, sampled mode and clock-gate enables
// =============================================================================

module wry_thr
  import wry_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // The unit reads only its own configuration fields.
    // verilator lint_off UNUSEDSIGNAL
    input  wry_cfg_t                     cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         acc_valid_i,
    input  wry_ev_type_e                 acc_type_i,
    input  logic                         acc_late_i,
    input  logic                         acc_xlat_i,
    input  logic                         method_load_i,
    input  logic                         upd_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  wry_upd_res_t                 upd_res_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         combine_idle_i,
    input  logic                         rank_idle_i,
    input  logic                         pfq_idle_i,
    input  logic                         probe_idle_i,
    output logic         [  EPOCH_W-1:0] decay_epoch_o,
    output logic                         sampled_o,
    output logic         [          2:0] degree_o,
    output logic         [          2:0] xdegree_o,
    output logic                         cg_pred_en_o,
    output logic                         cg_pfq_en_o,
    output logic                         ls_allow_o,
    output wry_pmu_thr_t                 pmu_o
);

  `include "wry_assert.svh"

  localparam int unsigned EPOCHS_W = 36;
  localparam int unsigned RATIO_W = 4;
  localparam int unsigned TOTAL_W = EPOCH_CNT_W + 1;
  localparam int unsigned PROD_W = TOTAL_W + RATIO_W;
  localparam int unsigned EIGHTHS = 3;

  localparam logic [2:0] DEGREE_MIN = 3'd1;
  localparam logic [2:0] DEGREE_MAX = 3'd4;
  localparam logic [2:0] DEGREE_RESET = 3'd2;

  localparam logic [EPOCH_CNT_W-1:0] COUNT_MAX = '1;

  // Two partial products of x times a 4-bit ratio, summed a stage later
  function automatic logic [1:0][PROD_W-1:0] ratio_terms(input logic [TOTAL_W-1:0] x,
                                                         input logic [RATIO_W-1:0] ratio);
    logic [PROD_W-1:0] xw;
    xw             = PROD_W'(x);
    ratio_terms[0] = (ratio[0] ? xw : '0) + (ratio[1] ? (xw << 1) : '0);
    ratio_terms[1] = (ratio[2] ? (xw << 2) : '0) + (ratio[3] ? (xw << 3) : '0);
  endfunction

  function automatic logic [2:0] clamp_degree(input logic [2:0] degree);
    if (degree < DEGREE_MIN) begin
      clamp_degree = DEGREE_MIN;
    end else if (degree > DEGREE_MAX) begin
      clamp_degree = DEGREE_MAX;
    end else begin
      clamp_degree = degree;
    end
  endfunction

  // ===========================================================================
  // Epochs
  // ===========================================================================
  logic [EPOCH_CNT_W-1:0] epoch_pos_q;
  logic [   EPOCHS_W-1:0] epochs_q;
  logic [   EPOCHS_W-1:0] epochs_d;
  logic                   epoch_end;
  logic                   sampled_q;
  logic                   sampled_d;

  // A shortened epoch length ends the running epoch at its next event.
  assign epoch_end = acc_valid_i && ((epoch_pos_q + 1'b1) >= cfg_i.epoch_len);
  assign epochs_d  = epochs_q + EPOCHS_W'(epoch_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_pos_q <= '0;
      epochs_q    <= '0;
    end else if (acc_valid_i) begin
      epoch_pos_q <= epoch_end ? '0 : epoch_pos_q + 1'b1;
      epochs_q    <= epochs_d;
    end
  end

  // The stamp is taken from the count after this cycle's epoch end, so an
  // event accepted in the next cycle already sees the new epoch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decay_epoch_o <= '0;
    end else begin
      decay_epoch_o <= EPOCH_W'(epochs_d >> cfg_i.decay_shift);
    end
  end

  // ===========================================================================
  // Per-epoch counts
  // ===========================================================================
  // Only the counts that a rule reads are kept. The data class drives the
  // mode and the data degree, and the translation class its own degree.
  logic                   useful;
  logic                   unused;
  logic                   training;
  logic                   match;
  logic                   x_useful;
  logic                   x_unused;
  logic [EPOCH_CNT_W-1:0] useful_q;
  logic [EPOCH_CNT_W-1:0] unused_q;
  logic [EPOCH_CNT_W-1:0] train_q;
  logic [EPOCH_CNT_W-1:0] match_q;
  logic [EPOCH_CNT_W-1:0] x_useful_q;
  logic [EPOCH_CNT_W-1:0] x_unused_q;
  logic [EPOCH_CNT_W-1:0] useful_d;
  logic [EPOCH_CNT_W-1:0] unused_d;
  logic [EPOCH_CNT_W-1:0] train_d;
  logic [EPOCH_CNT_W-1:0] match_d;
  logic [EPOCH_CNT_W-1:0] x_useful_d;
  logic [EPOCH_CNT_W-1:0] x_unused_d;

  assign useful   = acc_valid_i && !acc_xlat_i && (acc_type_i == EV_PF_HIT);
  assign unused   = acc_valid_i && !acc_xlat_i && (acc_type_i == EV_PF_UNUSED);
  assign x_useful = acc_valid_i && acc_xlat_i && (acc_type_i == EV_PF_HIT);
  assign x_unused = acc_valid_i && acc_xlat_i && (acc_type_i == EV_PF_UNUSED);
  assign training = upd_valid_i && !upd_res_i.xlat &&
                    ((upd_res_i.outcome == UPD_CHANGED) || (upd_res_i.outcome == UPD_UNCHANGED));
  assign match    = training && upd_res_i.all_present;

  assign useful_d   = (useful && (useful_q != COUNT_MAX)) ? useful_q + 1'b1 : useful_q;
  assign unused_d   = (unused && (unused_q != COUNT_MAX)) ? unused_q + 1'b1 : unused_q;
  assign train_d    = (training && (train_q != COUNT_MAX)) ? train_q + 1'b1 : train_q;
  assign match_d    = (match && (match_q != COUNT_MAX)) ? match_q + 1'b1 : match_q;
  assign x_useful_d = (x_useful && (x_useful_q != COUNT_MAX)) ? x_useful_q + 1'b1 : x_useful_q;
  assign x_unused_d = (x_unused && (x_unused_q != COUNT_MAX)) ? x_unused_q + 1'b1 : x_unused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      useful_q   <= '0;
      unused_q   <= '0;
      train_q    <= '0;
      match_q    <= '0;
      x_useful_q <= '0;
      x_unused_q <= '0;
    end else if (epoch_end) begin
      useful_q   <= '0;
      unused_q   <= '0;
      train_q    <= '0;
      match_q    <= '0;
      x_useful_q <= '0;
      x_unused_q <= '0;
    end else begin
      useful_q   <= useful_d;
      unused_q   <= unused_d;
      train_q    <= train_d;
      match_q    <= match_d;
      x_useful_q <= x_useful_d;
      x_unused_q <= x_unused_d;
    end
  end

  // ===========================================================================
  // Epoch rules, evaluated over four stages after the epoch ends
  // ===========================================================================
  // Stage 1: counts of the ended epoch
  logic                               s1_valid_q;
  logic [EPOCH_CNT_W-1:0]             s1_useful_q;
  logic [EPOCH_CNT_W-1:0]             s1_unused_q;
  logic [EPOCH_CNT_W-1:0]             s1_train_q;
  logic [EPOCH_CNT_W-1:0]             s1_match_q;
  logic [EPOCH_CNT_W-1:0]             s1_x_useful_q;
  logic [EPOCH_CNT_W-1:0]             s1_x_unused_q;

  // Stage 2: accuracy total and match-rate partial products
  logic                               s2_valid_q;
  logic [EPOCH_CNT_W-1:0]             s2_useful_q;
  logic [    TOTAL_W-1:0]             s2_total_q;
  logic                               s2_trained_q;
  logic [     PROD_W-1:0]             s2_match8_q;
  logic [            1:0][PROD_W-1:0] s2_low_terms_q;
  logic [            1:0][PROD_W-1:0] s2_high_terms_q;
  logic [EPOCH_CNT_W-1:0]             s2_x_useful_q;
  logic [    TOTAL_W-1:0]             s2_x_total_q;

  // Stage 3: match-rate products and accuracy partial products
  logic                               s3_valid_q;
  logic [     PROD_W-1:0]             s3_useful8_q;
  logic                               s3_feedback_q;
  logic [            1:0][PROD_W-1:0] s3_acc_terms_q;
  logic                               s3_trained_q;
  logic [     PROD_W-1:0]             s3_match8_q;
  logic [     PROD_W-1:0]             s3_low_q;
  logic [     PROD_W-1:0]             s3_high_q;
  logic [     PROD_W-1:0]             s3_x_useful8_q;
  logic                               s3_x_feedback_q;
  logic [            1:0][PROD_W-1:0] s3_x_acc_terms_q;

  // Stage 4: accuracy product and match-rate verdicts
  logic                               s4_valid_q;
  logic [     PROD_W-1:0]             s4_useful8_q;
  logic                               s4_feedback_q;
  logic [     PROD_W-1:0]             s4_acc_q;
  logic                               s4_match_low_q;
  logic                               s4_match_very_low_q;
  logic                               s4_match_high_q;
  logic                               s4_trained_q;
  logic [     PROD_W-1:0]             s4_x_useful8_q;
  logic                               s4_x_feedback_q;
  logic [     PROD_W-1:0]             s4_x_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= epoch_end;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (epoch_end) begin
      s1_useful_q   <= useful_d;
      s1_unused_q   <= unused_d;
      s1_train_q    <= train_d;
      s1_match_q    <= match_d;
      s1_x_useful_q <= x_useful_d;
      s1_x_unused_q <= x_unused_d;
    end

    s2_useful_q         <= s1_useful_q;
    s2_total_q          <= TOTAL_W'(s1_useful_q) + TOTAL_W'(s1_unused_q);
    s2_trained_q        <= s1_train_q != '0;
    s2_match8_q         <= PROD_W'(s1_match_q) << EIGHTHS;
    s2_low_terms_q      <= ratio_terms(TOTAL_W'(s1_train_q), cfg_i.match_low);
    s2_high_terms_q     <= ratio_terms(TOTAL_W'(s1_train_q), cfg_i.match_high);
    s2_x_useful_q       <= s1_x_useful_q;
    s2_x_total_q        <= TOTAL_W'(s1_x_useful_q) + TOTAL_W'(s1_x_unused_q);

    s3_useful8_q        <= PROD_W'(s2_useful_q) << EIGHTHS;
    s3_feedback_q       <= s2_total_q != '0;
    s3_acc_terms_q      <= ratio_terms(s2_total_q, cfg_i.acc_low);
    s3_trained_q        <= s2_trained_q;
    s3_match8_q         <= s2_match8_q;
    s3_low_q            <= s2_low_terms_q[0] + s2_low_terms_q[1];
    s3_high_q           <= s2_high_terms_q[0] + s2_high_terms_q[1];
    s3_x_useful8_q      <= PROD_W'(s2_x_useful_q) << EIGHTHS;
    s3_x_feedback_q     <= s2_x_total_q != '0;
    s3_x_acc_terms_q    <= ratio_terms(s2_x_total_q, cfg_i.acc_low);

    s4_useful8_q        <= s3_useful8_q;
    s4_feedback_q       <= s3_feedback_q;
    s4_acc_q            <= s3_acc_terms_q[0] + s3_acc_terms_q[1];
    s4_match_low_q      <= s3_trained_q && (s3_match8_q < s3_low_q);
    s4_match_very_low_q <= s3_trained_q && ((s3_match8_q << 2) < s3_low_q);
    s4_match_high_q     <= s3_trained_q && (s3_match8_q >= s3_high_q);
    s4_trained_q        <= s3_trained_q;
    s4_x_useful8_q      <= s3_x_useful8_q;
    s4_x_feedback_q     <= s3_x_feedback_q;
    s4_x_acc_q          <= s3_x_acc_terms_q[0] + s3_x_acc_terms_q[1];
  end

  // Stage 5: decision
  logic       acc_low;
  logic       x_acc_low;
  logic       epoch_low;
  logic       epoch_very_low;
  logic       apply;
  logic       low_q;
  logic       after_exit_q;
  logic [2:0] degree_q;
  logic [2:0] degree_d;
  logic [2:0] doubled;
  logic [2:0] xdegree_q;
  logic [2:0] xdegree_d;
  logic [2:0] x_doubled;
  logic [2:0] degree_cap;

  // An epoch without a data training is never low, whatever its accuracy,
  // so translation work alone can neither enter nor leave sampled mode. The
  // epoch in which an exit takes effect began in sampled mode, so it counts
  // as not low and entry again needs two low epochs after it.
  assign acc_low        = s4_feedback_q && (s4_useful8_q < s4_acc_q);
  assign x_acc_low      = s4_x_feedback_q && (s4_x_useful8_q < s4_x_acc_q);
  assign epoch_low      = !sampled_q && !after_exit_q && s4_trained_q &&
                          (s4_match_low_q || (acc_low && (degree_q == DEGREE_MIN)));
  assign epoch_very_low = !sampled_q && !after_exit_q && s4_match_very_low_q;
  assign apply          = s4_valid_q && cfg_i.throttle_en;
  assign degree_cap     = clamp_degree(cfg_i.degree);
  assign doubled        = (degree_q >= DEGREE_MAX) ? DEGREE_MAX : (degree_q << 1);
  assign x_doubled      = (xdegree_q >= DEGREE_MAX) ? DEGREE_MAX : (xdegree_q << 1);

  always_comb begin
    sampled_d = sampled_q;
    degree_d  = degree_q;
    xdegree_d = xdegree_q;
    if (apply) begin
      if (!sampled_q) begin
        if (epoch_very_low || (epoch_low && low_q)) begin
          sampled_d = 1'b1;
        end else begin
          if (acc_low) begin
            degree_d = clamp_degree(degree_q >> 1);
          end else begin
            degree_d = (doubled > degree_cap) ? degree_cap : doubled;
          end

          if (x_acc_low) begin
            xdegree_d = clamp_degree(xdegree_q >> 1);
          end else begin
            xdegree_d = (x_doubled > degree_cap) ? degree_cap : x_doubled;
          end
        end
      end else if (s4_match_high_q) begin
        sampled_d = 1'b0;
        degree_d  = DEGREE_MIN;
        xdegree_d = DEGREE_MIN;
      end
    end

    // Every METHOD write restarts the control, even with the same degree.
    if (method_load_i) begin
      degree_d  = degree_cap;
      xdegree_d = degree_cap;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q    <= 1'b0;
      degree_q     <= DEGREE_RESET;
      xdegree_q    <= DEGREE_RESET;
      low_q        <= 1'b0;
      after_exit_q <= 1'b0;
    end else begin
      sampled_q <= sampled_d;
      degree_q  <= degree_d;
      xdegree_q <= xdegree_d;
      if (s4_valid_q) begin
        low_q        <= epoch_low;
        after_exit_q <= sampled_q && !sampled_d;
      end
    end
  end

  assign sampled_o  = sampled_q;
  assign degree_o   = degree_q;
  assign xdegree_o  = xdegree_q;
  assign ls_allow_o = sampled_q;

  // ===========================================================================
  // Clock-gate enables
  // ===========================================================================
  // A clock stops only once its unit has seen sampled mode for a cycle and
  // reports idle, and restarts at the same edge that leaves sampled mode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_pred_en_o <= 1'b1;
      cg_pfq_en_o  <= 1'b1;
    end else begin
      cg_pred_en_o <= !(sampled_q && sampled_d && combine_idle_i && rank_idle_i);
      cg_pfq_en_o  <= !(sampled_q && sampled_d && pfq_idle_i && probe_idle_i);
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmu_o <= '0;
    end else begin
      pmu_o.useful      <= useful;
      pmu_o.late        <= useful && acc_late_i;
      pmu_o.unused      <= unused;
      pmu_o.mode_change <= sampled_d != sampled_q;
      pmu_o.x_useful    <= x_useful;
      pmu_o.x_late      <= x_useful && acc_late_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(thr_degree_range, (degree_q >= DEGREE_MIN) && (degree_q <= DEGREE_MAX))
  `WRY_ASSERT(thr_xdegree_range, (xdegree_q >= DEGREE_MIN) && (xdegree_q <= DEGREE_MAX))
  `WRY_ASSERT(thr_entry_at_decision, (!sampled_q && sampled_d) |-> $past(epoch_end, 4))
  `WRY_ASSERT(thr_entry_throttled, (!sampled_q && sampled_d) |-> cfg_i.throttle_en)
  `WRY_ASSERT(thr_exit_degree_one,
              (sampled_q && !sampled_d && !method_load_i) |=>
              (degree_q == DEGREE_MIN && xdegree_q == DEGREE_MIN))
  `WRY_ASSERT(thr_xdegree_held_sampled,
              (sampled_q && sampled_d && !method_load_i) |=> $stable(xdegree_q))
  `WRY_ASSERT(thr_stamp_next_epoch,
              epoch_end |=> (decay_epoch_o == EPOCH_W'(epochs_q >> cfg_i.decay_shift)))
  `WRY_ASSERT(thr_clocks_full, !sampled_q |=> (cg_pred_en_o && cg_pfq_en_o))
  `WRY_ASSERT(thr_leave_at_once, (sampled_q && !sampled_d) |=> (cg_pred_en_o && cg_pfq_en_o))

endmodule
