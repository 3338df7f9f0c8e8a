// =============================================================================
// wry_mdc_miss.sv : miss registers, waiter lists and replay
// =============================================================================

module wry_mdc_miss
  import wry_pkg::*;
#(
  localparam int unsigned KEY_W  = PART_W + ROW_IDX_W,
  localparam int unsigned WAIT_W = $clog2(REPLAY_DEPTH),
  localparam int unsigned CNT_W  = MSHR_W + 1,
  localparam int unsigned WCNT_W = WAIT_W + 1
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NUM_PART-1:0] part_fence_i,
  input logic                sampled_i,

  // Lookup and allocation from the lookup stage
  input  logic        [ KEY_W-1:0] lk_key_i,
  output logic                     lk_hit_o,
  output logic        [MSHR_W-1:0] lk_idx_o,
  output logic        [MSHR_W-1:0] free_idx_o,
  output logic        [ CNT_W-1:0] free_cnt_o,
  output logic        [WCNT_W-1:0] wait_free_cnt_o,
  input  logic                     alloc_valid_i,
  input  logic        [ KEY_W-1:0] alloc_key_i,
  input  logic                     alloc_from_wb_i,
  input  logic        [  WB_W-1:0] alloc_wb_idx_i,
  input  logic                     alloc_xlat_i,
  input  logic                     wait_valid_i,
  input  logic        [MSHR_W-1:0] wait_mshr_i,
  input  wry_md_req_t              wait_req_i,

  // Fill operation into the lookup pipeline
  output logic                     fop_valid_o,
  output logic     [    KEY_W-1:0] fop_key_o,
  input  logic                     fop_take_i,
  input  logic                     fill_done_i,
  input  logic     [MDC_WAY_W-1:0] fill_way_i,
  output logic                     fop_defer_o,
  output logic                     fop_dirty_o,
  output logic                     fr_defer_o,
  output wry_row_t                 fr_row_o,
  input  logic                     fr_in_use_i,
  output logic                     fr_closed_o,
  output logic     [    KEY_W-1:0] fr_key_o,

  // Write-around of a sampled-mode training
  output logic                     around_ok_o,
  input  logic                     fill_around_i,
  output logic                     around_busy_o,
  input  logic                     around_drop_i,
  input  logic                     res_around_i,
  input  logic                     res_changed_i,
  input  wry_row_t                 res_row_i,
  output logic                     around_wb_o,

  // Replays into the lookup pipeline
  output logic                         rp_valid_o,
  output wry_md_req_t                  rp_req_o,
  output logic        [MDC_SLOT_W-1:0] rp_slot_o,
  output logic                         rp_bypass_o,
  input  logic                         rp_take_i,

  // Fills served from the writeback buffer
  output logic     [WB_W-1:0] wbf_idx_o,
  input  wry_row_t            wbf_data_i,
  output logic                wb_unpin_valid_o,
  output logic     [WB_W-1:0] wb_unpin_idx_o,

  // DRAM side
  output logic          fill_req_valid_o,
  input  logic          fill_req_ready_i,
  output wry_fill_req_t fill_req_o,
  input  logic          fill_rsp_valid_i,
  output logic          fill_rsp_ready_o,
  input  wry_fill_rsp_t fill_rsp_i,

  // Trainings of a row waiting on its fill
  input  logic [KEY_W-1:0] row_key_i,
  output logic             row_train_o,

  output logic [NUM_PART-1:0] part_busy_o,
  output logic [NUM_PART-1:0] fr_busy_o,
  output logic                fill_o,
  output logic                discard_o,
  output logic                discard_xlat_o,
  output logic                xlat_mdpf_done_o,
  output logic [ CNT_W-1:0]   obs_predict_o,
  output logic [ CNT_W-1:0]   obs_train_o,
  output logic [ CNT_W-1:0]   obs_mdpf_o
);

  `include "wry_assert.svh"

  localparam int unsigned REQ_W = $bits(wry_md_req_t);

  function automatic logic [CNT_W-1:0] free_count(input logic [NUM_MSHR-1:0] valid);
    free_count = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      free_count = free_count + CNT_W'(!valid[i]);
    end
  endfunction

  function automatic logic [WCNT_W-1:0] wait_free_count(input logic [REPLAY_DEPTH-1:0] valid);
    wait_free_count = '0;
    for (int i = 0; i < REPLAY_DEPTH; i++) begin
      wait_free_count = wait_free_count + WCNT_W'(!valid[i]);
    end
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  logic          [    NUM_MSHR-1:0]             mshr_valid_q;
  logic          [    NUM_MSHR-1:0][ KEY_W-1:0] mshr_key_q;
  logic          [    NUM_MSHR-1:0]             mshr_from_wb_q;
  logic          [    NUM_MSHR-1:0][  WB_W-1:0] mshr_wb_idx_q;
  logic          [    NUM_MSHR-1:0]             mshr_need_req_q;
  logic          [    NUM_MSHR-1:0]             mshr_loaded_q;
  logic          [    NUM_MSHR-1:0]             mshr_train_q;
  logic          [    NUM_MSHR-1:0]             mshr_xlat_mdpf_q;
  logic          [    NUM_MSHR-1:0]             mshr_one_train_q;
  wry_md_op_e    [    NUM_MSHR-1:0]             mshr_op_q;
  logic          [    NUM_MSHR-1:0][WAIT_W-1:0] head_q;
  logic          [    NUM_MSHR-1:0][WAIT_W-1:0] tail_q;
  logic          [    NUM_MSHR-1:0]             listed_q;

  logic          [REPLAY_DEPTH-1:0]             wslot_valid_q;
  logic          [REPLAY_DEPTH-1:0][PART_W-1:0] wslot_part_q;
  logic          [REPLAY_DEPTH-1:0]             wslot_train_q;
  logic          [REPLAY_DEPTH-1:0]             wslot_xlat_q;
  logic          [REPLAY_DEPTH-1:0][WAIT_W-1:0] next_q;

  logic                                         fr_valid_q;
  logic          [      MSHR_W-1:0]             fr_mshr_q;
  logic                                         fr_discard_q;
  logic                                         fr_issued_q;
  logic                                         fr_filled_q;
  logic          [   MDC_WAY_W-1:0]             fr_way_q;
  logic                                         fr_defer_q;
  wry_row_t                                     fr_row_q;
  logic                                         train_seen_q;
  logic                                         fr_around_q;
  logic                                         around_popped_q;
  logic                                         around_end_q;
  logic                                         around_changed_q;
  logic                                         fr_again_q;
  logic                                         fr_again_dirty_q;
  logic          [       KEY_W-1:0]             fr_key_q;

  logic                                         rp_valid_q;
  logic                                         rp_bypass_q;

  logic                                         freq_valid_q;
  wry_fill_req_t                                freq_q;

  // ===========================================================================
  // Lookup and free entries
  // ===========================================================================
  logic                                         wfree_found;
  logic          [      WAIT_W-1:0]             wfree_idx;
  logic          [       CNT_W-1:0]             free_cnt_q;
  logic          [      WCNT_W-1:0]             wait_free_cnt_q;

  always_comb begin
    lk_hit_o    = 1'b0;
    lk_idx_o    = '0;
    free_idx_o  = '0;
    wfree_found = 1'b0;
    wfree_idx   = '0;
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      if (mshr_valid_q[i] && mshr_key_q[i] == lk_key_i) begin
        lk_hit_o = 1'b1;
        lk_idx_o = MSHR_W'(i);
      end
      if (!mshr_valid_q[i]) begin
        free_idx_o = MSHR_W'(i);
      end
    end
    for (int i = REPLAY_DEPTH - 1; i >= 0; i--) begin
      if (!wslot_valid_q[i]) begin
        wfree_found = 1'b1;
        wfree_idx   = WAIT_W'(i);
      end
    end
  end

  // ===========================================================================
  // Fill register load
  // ===========================================================================
  logic              fr_load_dram;
  logic              fr_load_wb;
  logic              wbf_found;
  logic [MSHR_W-1:0] wbf_mshr;
  logic [MSHR_W-1:0] load_mshr;
  logic              load_discard;

  always_comb begin
    wbf_found = 1'b0;
    wbf_mshr  = '0;
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      if (mshr_valid_q[i] && mshr_from_wb_q[i] && !mshr_loaded_q[i]) begin
        wbf_found = 1'b1;
        wbf_mshr  = MSHR_W'(i);
      end
    end
  end

  // Fills from the writeback buffer go first: each holds a buffer entry that
  // a fill from DRAM may need for its victim.
  assign fill_rsp_ready_o = !fr_valid_q && !wbf_found;
  assign fr_load_dram = fill_rsp_valid_i && fill_rsp_ready_o;
  assign fr_load_wb = wbf_found && !fr_valid_q;
  assign load_mshr = fr_load_dram ? fill_rsp_i.id : wbf_mshr;
  assign load_discard     = (fr_load_dram && fill_rsp_i.err)
                          || part_fence_i[mshr_key_q[load_mshr][KEY_W-1:ROW_IDX_W]];
  assign wbf_idx_o = mshr_wb_idx_q[wbf_mshr];
  assign wb_unpin_valid_o = fr_load_wb;
  assign wb_unpin_idx_o = mshr_wb_idx_q[wbf_mshr];
  assign fill_o = fr_load_dram && !fill_rsp_i.err;

  assign fop_valid_o = fr_valid_q && !fr_discard_q && !fr_issued_q;
  assign fop_key_o = mshr_key_q[fr_mshr_q];
  assign fr_row_o = fr_row_q;

  // A fill with a training among its waiters leaves the data write to that
  // training's result, so the row is written once, already trained. A fill
  // installed again after a write-around carries the trained row already.
  assign fop_defer_o = mshr_train_q[fr_mshr_q] && !fr_again_q;
  assign fop_dirty_o = fr_again_q && fr_again_dirty_q;
  assign fr_defer_o = fr_defer_q;

  // ===========================================================================
  // Replay engine
  // ===========================================================================
  // Waiters of the fill register's entry are popped in list order once the
  // fill is in the array. A waiter of a fenced partition, or of a failed fill,
  // is dropped at the pop.
  logic              draining;
  logic              pop;
  logic              pop_drop;
  logic [WAIT_W-1:0] pop_idx;
  logic              join_fr;
  logic              fr_release;
  logic              pop_install;
  logic              around_close;
  logic              around_again;

  // The training that installs a deferred fill is never dropped here. If its
  // partition is fenced, S1 discards it and clears the valid bit of the way.
  assign draining    = fr_valid_q && (fr_discard_q || fr_filled_q);
  assign pop_idx     = head_q[fr_mshr_q];
  assign pop         = draining && listed_q[fr_mshr_q] && (!rp_valid_q || rp_take_i)
                    && !(fr_around_q && around_popped_q);
  assign pop_install = fr_defer_q && !train_seen_q && wslot_train_q[pop_idx];
  assign pop_drop    = fr_discard_q || (part_fence_i[wslot_part_q[pop_idx]] && !pop_install);
  assign join_fr     = wait_valid_i && (wait_mshr_i == fr_mshr_q);
  assign fr_release  = draining && !listed_q[fr_mshr_q] && !join_fr && !rp_valid_q && !fr_in_use_i
                    && (!fr_around_q || around_end_q);
  assign discard_o   = pop && pop_drop;

  // Closed waiter list
  // Once the fill is in the array or discarded, no request of the row enters
  // the lookup stage until the fill register is released, so the list only
  // shrinks. A request already in S1 in the first closed cycle still joins.
  // A write-around keeps the list open, because its joiners are installed
  // with the trained row, and it ends with one update result.
  assign fr_closed_o = draining && !fr_around_q;
  assign fr_key_o    = fr_key_q;

  // Translation requests completed here: a dropped waiter, and a translation
  // metadata prefetch whose fill is installed or discarded
  assign discard_xlat_o   = discard_o && wslot_xlat_q[pop_idx];
  assign xlat_mdpf_done_o = (fill_done_i && mshr_xlat_mdpf_q[fr_mshr_q])
                          || ((fr_load_dram || fr_load_wb) && load_discard && mshr_xlat_mdpf_q[load_mshr]);

  // ===========================================================================
  // Write-around
  // ===========================================================================
  // In sampled mode a DRAM fill whose only waiter is one data training is not
  // installed. The training is applied to the fill data, and a changed row
  // goes to the writeback buffer in the cycle the miss register is freed, so
  // the row is always found in the miss register or in the buffer. The fill
  // register stays with the miss register until then. Requests that join in
  // the meantime wait, and the trained row is then installed as a fill.
  assign around_ok_o   = sampled_i && mshr_one_train_q[fr_mshr_q] && !fr_again_q;
  assign around_busy_o = fr_valid_q && fr_around_q;
  assign around_close  = fr_valid_q && fr_around_q && around_end_q;
  assign around_again  = around_close && (listed_q[fr_mshr_q] || join_fr);
  assign around_wb_o   = around_close && !around_again && around_changed_q;

  assign rp_valid_o  = rp_valid_q;
  assign rp_bypass_o = rp_bypass_q;
  assign rp_slot_o   = {mshr_key_q[fr_mshr_q][MDC_SET_W-1:0], fr_way_q};

  wry_ram_1r1w #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(REQ_W)
  ) u_wait_ram (
      .clk_i  (clk_i),
      .re_i   (pop && !pop_drop),
      .raddr_i(pop_idx),
      .rdata_o(rp_req_o),
      .we_i   (wait_valid_i),
      .waddr_i(wfree_idx),
      .wmask_i({REQ_W{1'b1}}),
      .wdata_i(wait_req_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fr_valid_q   <= 1'b0;
      fr_mshr_q    <= '0;
      fr_discard_q <= 1'b0;
      fr_issued_q  <= 1'b0;
      fr_filled_q  <= 1'b0;
      fr_way_q     <= '0;
      fr_defer_q   <= 1'b0;
      train_seen_q <= 1'b0;
      rp_valid_q   <= 1'b0;
      rp_bypass_q  <= 1'b0;

      fr_around_q      <= 1'b0;
      around_popped_q  <= 1'b0;
      around_end_q     <= 1'b0;
      around_changed_q <= 1'b0;
      fr_again_q       <= 1'b0;
      fr_again_dirty_q <= 1'b0;
      fr_key_q         <= '0;
    end else begin
      if (fr_load_dram || fr_load_wb) begin
        fr_valid_q   <= 1'b1;
        fr_mshr_q    <= load_mshr;
        fr_key_q     <= mshr_key_q[load_mshr];
        fr_discard_q <= load_discard;
        fr_issued_q  <= 1'b0;
        fr_filled_q  <= 1'b0;
        fr_defer_q   <= 1'b0;
        train_seen_q <= 1'b0;
        fr_again_q   <= 1'b0;
      end else if (fr_release) begin
        fr_valid_q <= 1'b0;
      end
      if (fop_take_i) begin
        fr_issued_q <= 1'b1;
      end
      if (fill_done_i) begin
        fr_filled_q <= 1'b1;
        fr_way_q    <= fill_way_i;
        fr_defer_q  <= fop_defer_o && !fill_around_i;
      end

      // Write-around state
      if (fr_load_dram || fr_load_wb) begin
        fr_around_q <= 1'b0;
      end else if (fill_done_i) begin
        fr_around_q      <= fill_around_i;
        around_popped_q  <= 1'b0;
        around_end_q     <= 1'b0;
        around_changed_q <= 1'b0;
      end else if (around_again) begin
        fr_around_q      <= 1'b0;
        fr_again_q       <= 1'b1;
        fr_again_dirty_q <= around_changed_q;
        fr_issued_q      <= 1'b0;
        fr_filled_q      <= 1'b0;
        train_seen_q     <= 1'b0;
      end
      if (pop && fr_around_q) begin
        around_popped_q <= 1'b1;
        if (pop_drop) begin
          around_end_q <= 1'b1;
        end
      end
      if (around_drop_i) begin
        around_end_q <= 1'b1;
      end
      if (res_around_i) begin
        around_end_q     <= 1'b1;
        around_changed_q <= res_changed_i;
      end

      if (pop && !pop_drop) begin
        rp_valid_q  <= 1'b1;
        rp_bypass_q <= !train_seen_q;
        if (wslot_train_q[pop_idx]) begin
          train_seen_q <= 1'b1;
        end
      end else if (rp_take_i) begin
        rp_valid_q <= 1'b0;
      end
    end
  end

  // Fill data has no reset. A written-around row is kept here, trained.
  always_ff @(posedge clk_i) begin
    if (fr_load_dram) begin
      fr_row_q <= fill_rsp_i.row;
    end else if (fr_load_wb) begin
      fr_row_q <= wbf_data_i;
    end else if (res_around_i && res_changed_i) begin
      fr_row_q <= res_row_i;
    end
  end

  // ===========================================================================
  // Free counts
  // ===========================================================================
  // The free counts are kept in flops, because the admission rule that reads
  // them drives the PC table's ready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_cnt_q      <= CNT_W'(NUM_MSHR);
      wait_free_cnt_q <= WCNT_W'(REPLAY_DEPTH);
    end else begin
      free_cnt_q      <= free_cnt_q - CNT_W'(alloc_valid_i) + CNT_W'(fr_release);
      wait_free_cnt_q <= wait_free_cnt_q - WCNT_W'(wait_valid_i) + WCNT_W'(pop);
    end
  end

  assign free_cnt_o      = free_cnt_q;
  assign wait_free_cnt_o = wait_free_cnt_q;

  // ===========================================================================
  // Miss registers and waiter lists
  // ===========================================================================
  logic [MSHR_W-1:0] freq_sel;
  logic              freq_found;
  logic              freq_load;

  always_comb begin
    freq_found = 1'b0;
    freq_sel   = '0;
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      if (mshr_valid_q[i] && mshr_need_req_q[i]) begin
        freq_found = 1'b1;
        freq_sel   = MSHR_W'(i);
      end
    end
  end

  assign freq_load = freq_found && (!freq_valid_q || fill_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_valid_q     <= '0;
      mshr_key_q       <= '0;
      mshr_from_wb_q   <= '0;
      mshr_wb_idx_q    <= '0;
      mshr_need_req_q  <= '0;
      mshr_loaded_q    <= '0;
      mshr_train_q     <= '0;
      mshr_xlat_mdpf_q <= '0;
      mshr_one_train_q <= '0;
      mshr_op_q        <= '0;
      head_q           <= '0;
      tail_q           <= '0;
      listed_q         <= '0;
      wslot_valid_q    <= '0;
      wslot_part_q     <= '0;
      wslot_train_q    <= '0;
      wslot_xlat_q     <= '0;
      next_q           <= '0;
    end else begin
      // Allocation
      if (alloc_valid_i) begin
        mshr_valid_q[free_idx_o]     <= 1'b1;
        mshr_key_q[free_idx_o]       <= alloc_key_i;
        mshr_from_wb_q[free_idx_o]   <= alloc_from_wb_i;
        mshr_wb_idx_q[free_idx_o]    <= alloc_wb_idx_i;
        mshr_need_req_q[free_idx_o]  <= !alloc_from_wb_i;
        mshr_loaded_q[free_idx_o]    <= 1'b0;
        mshr_train_q[free_idx_o]     <= 1'b0;
        mshr_xlat_mdpf_q[free_idx_o] <= !wait_valid_i && alloc_xlat_i;
        mshr_op_q[free_idx_o]        <= wait_valid_i ? wait_req_i.op : MD_MDPF;
        mshr_one_train_q[free_idx_o] <= wait_valid_i && wait_req_i.op == MD_TRAIN && !wait_req_i.xlat
                                      && !alloc_from_wb_i;
      end
      if (freq_load) begin
        mshr_need_req_q[freq_sel] <= 1'b0;
      end
      if (fr_load_dram || fr_load_wb) begin
        mshr_loaded_q[load_mshr] <= 1'b1;
      end
      if (fr_release) begin
        mshr_valid_q[fr_mshr_q] <= 1'b0;
      end

      // Lists that hold a training, and lists of more than one request
      if (wait_valid_i && wait_req_i.op == MD_TRAIN) begin
        mshr_train_q[wait_mshr_i] <= 1'b1;
      end
      if (wait_valid_i && !alloc_valid_i) begin
        mshr_one_train_q[wait_mshr_i] <= 1'b0;
      end

      // Waiter slots
      if (wait_valid_i) begin
        wslot_valid_q[wfree_idx] <= 1'b1;
        wslot_part_q[wfree_idx]  <= wait_req_i.part;
        wslot_train_q[wfree_idx] <= (wait_req_i.op == MD_TRAIN);
        wslot_xlat_q[wfree_idx]  <= wait_req_i.xlat;
      end
      if (pop) begin
        wslot_valid_q[pop_idx] <= 1'b0;
      end

      // List of the fill register's entry; an append and a pop can meet
      if (pop && wait_valid_i && wait_mshr_i == fr_mshr_q) begin
        if (head_q[fr_mshr_q] == tail_q[fr_mshr_q]) begin
          head_q[fr_mshr_q] <= wfree_idx;
        end else begin
          head_q[fr_mshr_q] <= next_q[pop_idx];
          next_q[tail_q[fr_mshr_q]] <= wfree_idx;
        end
        tail_q[fr_mshr_q] <= wfree_idx;
      end else begin
        if (pop) begin
          head_q[fr_mshr_q] <= next_q[pop_idx];
          if (head_q[fr_mshr_q] == tail_q[fr_mshr_q]) begin
            listed_q[fr_mshr_q] <= 1'b0;
          end
        end
        if (wait_valid_i) begin
          if (!listed_q[wait_mshr_i] || (alloc_valid_i && wait_mshr_i == free_idx_o)) begin
            head_q[wait_mshr_i] <= wfree_idx;
          end else begin
            next_q[tail_q[wait_mshr_i]] <= wfree_idx;
          end
          tail_q[wait_mshr_i]   <= wfree_idx;
          listed_q[wait_mshr_i] <= 1'b1;
        end
      end
    end
  end

  // A list that has held a training keeps its flag until the MSHR is freed,
  // so the check can also hold for a training already replayed.
  always_comb begin
    row_train_o = 1'b0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (mshr_valid_q[i] && mshr_train_q[i] && mshr_key_q[i] == row_key_i) begin
        row_train_o = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Fill request register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_valid_q <= 1'b0;
      freq_q       <= '0;
    end else if (freq_load) begin
      freq_valid_q <= 1'b1;
      freq_q.id    <= freq_sel;
      freq_q.part  <= mshr_key_q[freq_sel][KEY_W-1:ROW_IDX_W];
      freq_q.row   <= mshr_key_q[freq_sel][ROW_IDX_W-1:0];
    end else if (fill_req_ready_i) begin
      freq_valid_q <= 1'b0;
    end
  end

  assign fill_req_valid_o = freq_valid_q;
  assign fill_req_o       = freq_q;

  // A fill that will still be written into the array
  always_comb begin
    fr_busy_o = '0;
    if (fr_valid_q && !fr_discard_q) begin
      fr_busy_o[mshr_key_q[fr_mshr_q][KEY_W-1:ROW_IDX_W]] = 1'b1;
    end
  end

  always_comb begin
    part_busy_o = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (mshr_valid_q[i]) begin
        part_busy_o[mshr_key_q[i][KEY_W-1:ROW_IDX_W]] = 1'b1;
      end
    end
    for (int i = 0; i < REPLAY_DEPTH; i++) begin
      if (wslot_valid_q[i]) begin
        part_busy_o[wslot_part_q[i]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Observation
  // ===========================================================================
  always_comb begin
    obs_predict_o = '0;
    obs_train_o   = '0;
    obs_mdpf_o    = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (mshr_valid_q[i]) begin
        unique case (mshr_op_q[i])
          MD_PREDICT: obs_predict_o = obs_predict_o + 1'b1;
          MD_TRAIN:   obs_train_o = obs_train_o + 1'b1;
          default:    obs_mdpf_o = obs_mdpf_o + 1'b1;
        endcase
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_fill_req_stable,
              (fill_req_valid_o && !fill_req_ready_i) |=> (fill_req_valid_o && $stable(fill_req_o)))
  `WRY_ASSERT(a_mshr_alloc_free, alloc_valid_i |-> !mshr_valid_q[free_idx_o])
  `WRY_ASSERT(a_wait_no_overflow, wait_valid_i |-> wfree_found)
  `WRY_ASSERT(a_wait_to_valid_mshr, (wait_valid_i && !alloc_valid_i) |-> mshr_valid_q[wait_mshr_i])
  `WRY_ASSERT(
      a_fill_rsp_for_request,
      fr_load_dram |-> (mshr_valid_q[fill_rsp_i.id] && !mshr_need_req_q[fill_rsp_i.id] && !mshr_loaded_q[fill_rsp_i.id] && !mshr_from_wb_q[fill_rsp_i.id]))
  `WRY_ASSERT(a_pop_listed, pop |-> wslot_valid_q[pop_idx])
  `WRY_ASSERT(a_free_count, free_cnt_q == free_count(mshr_valid_q))
  `WRY_ASSERT(a_wait_free_count, wait_free_cnt_q == wait_free_count(wslot_valid_q))
  `WRY_ASSERT(a_fill_done_once, fill_done_i |-> (fr_valid_q && fr_issued_q && !fr_filled_q))

  // A closed list takes no waiter after its first closed cycle
`ifndef SYNTHESIS
  logic closed_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_before_q <= 1'b0;
    end else begin
      closed_before_q <= fr_closed_o && !fr_release;
    end
  end

  `WRY_ASSERT(a_closed_no_join, (fr_closed_o && closed_before_q) |-> !join_fr)
  `WRY_ASSERT(a_closed_key, fr_valid_q |-> (fr_key_q == mshr_key_q[fr_mshr_q]))
`endif

  // A write-around ends with the miss register freed or the row installed
  `WRY_ASSERT(a_around_closes, (around_close && !around_again) |-> fr_release)
  `WRY_ASSERT(a_around_one_pop, (pop && fr_around_q) |-> !around_popped_q)
  `WRY_ASSERT(a_around_dram_only, fill_around_i |-> !mshr_from_wb_q[fr_mshr_q])
  `WRY_ASSERT(a_around_result_once,
              (res_around_i || around_drop_i) |-> (around_busy_o && !around_end_q))

  // A deferred fill keeps its MSHR until its installing training has been
  // replayed, and that training is in its list
  `WRY_ASSERT(a_install_before_release, fr_release |-> (!fr_defer_q || train_seen_q))
  `WRY_ASSERT(a_install_listed, (draining && fr_defer_q && !train_seen_q) |-> listed_q[fr_mshr_q])

  // One miss register per row
  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_uniq
    for (genvar j = i + 1; j < NUM_MSHR; j++) begin : g_pair
      `WRY_ASSERT(a_mshr_one_per_row,
                  !(mshr_valid_q[i] && mshr_valid_q[j] && mshr_key_q[i] == mshr_key_q[j]))
`ifdef FORMAL
      f_mshr_one_per_row :
      assert property (@(posedge clk_i) !rst_ni || !(mshr_valid_q[i]
                                           && mshr_valid_q[j] && mshr_key_q[i] == mshr_key_q[j]));
`endif
    end
  end

endmodule
