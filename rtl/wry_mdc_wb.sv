// =============================================================================
// wry_mdc_wb.sv : metadata cache writeback buffer
// =============================================================================

module wry_mdc_wb
  import wry_pkg::*;
#(
  localparam int unsigned KEY_W = PART_W + ROW_IDX_W
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic [NUM_PART-1:0] part_drop_i,

  // Lookups from the lookup stage
  input  logic [KEY_W-1:0] miss_key_i,
  output logic             miss_hit_o,
  output logic [ WB_W-1:0] miss_idx_o,
  input  logic [KEY_W-1:0] vic_key_i,
  output logic             vic_hit_o,
  output logic [ WB_W-1:0] vic_idx_o,
  output logic             vic_open_o,
  output logic             free_valid_o,
  output logic [ WB_W-1:0] free_idx_o,

  // Entry updates
  input  logic                 alloc_valid_i,
  input  logic     [ WB_W-1:0] alloc_idx_i,
  input  logic     [KEY_W-1:0] alloc_key_i,
  input  logic                 replace_valid_i,
  input  logic     [ WB_W-1:0] replace_idx_i,
  input  logic                 cap_valid_i,
  input  logic     [ WB_W-1:0] cap_idx_i,
  input  wry_row_t             cap_data_i,
  input  logic                 pin_valid_i,
  input  logic     [ WB_W-1:0] pin_idx_i,
  input  logic                 unpin_valid_i,
  input  logic     [ WB_W-1:0] unpin_idx_i,
  input  logic     [ WB_W-1:0] rd_idx_i,
  output wry_row_t             rd_data_o,

  // Write port to wry_mdmem
  output logic        wb_req_valid_o,
  input  logic        wb_req_ready_i,
  output wry_wb_req_t wb_req_o,
  input  logic        wb_rsp_valid_i,
  input  wry_wb_rsp_t wb_rsp_i,

  output logic [NUM_PART-1:0] part_busy_o,
  output logic                writeback_o,
  output logic                discard_o
);

  `include "wry_assert.svh"

  typedef enum logic [2:0] {
    WB_FREE    = 3'd0,
    WB_PENDING = 3'd1,
    WB_ISSUED  = 3'd2,
    WB_DONE    = 3'd3,
    WB_GONE    = 3'd4
  } wb_state_e;

  wb_state_e   [NUM_WB-1:0]            state_q;
  wb_state_e   [NUM_WB-1:0]            state_d;
  logic        [NUM_WB-1:0][KEY_W-1:0] key_q;
  logic        [NUM_WB-1:0]            data_ok_q;
  logic        [NUM_WB-1:0]            pinned_q;
  logic        [NUM_WB-1:0]            pinned_d;
  logic        [NUM_WB-1:0]            refilled_q;
  logic        [NUM_WB-1:0]            gone_free;
  wry_row_t    [NUM_WB-1:0]            data_q;

  logic                                out_valid_q;
  wry_wb_req_t                         out_q;
  logic                                out_load;
  logic                                out_drop;
  logic                                out_free;
  logic                                drop_found;
  logic        [  WB_W-1:0]            drop_idx;
  logic        [NUM_WB-1:0]            drop_entry;
  logic                                issue_found;
  logic        [  WB_W-1:0]            issue_idx;

  // ===========================================================================
  // Lookups
  // ===========================================================================
  // A discarded entry whose row was refilled from it stays as WB_GONE while
  // its partition is dropped. The cached copy of that row then merges into it
  // when evicted, so the row is counted once. A gone entry is taken for a new
  // row only when no entry is free, to avoid a walk waiting on a full buffer.
  logic        [NUM_WB-1:0]            gone_live;
  logic                                gone_valid;
  logic        [  WB_W-1:0]            gone_idx;

  always_comb begin
    for (int i = 0; i < NUM_WB; i++) begin
      gone_live[i] = state_q[i] == WB_GONE && part_drop_i[key_q[i][KEY_W-1:ROW_IDX_W]];
    end
  end

  always_comb begin
    miss_hit_o   = 1'b0;
    miss_idx_o   = '0;
    vic_hit_o    = 1'b0;
    vic_idx_o    = '0;
    free_valid_o = 1'b0;
    free_idx_o   = '0;
    gone_valid   = 1'b0;
    gone_idx     = '0;
    for (int i = NUM_WB - 1; i >= 0; i--) begin
      if (state_q[i] != WB_FREE && state_q[i] != WB_GONE && key_q[i] == miss_key_i) begin
        miss_hit_o = 1'b1;
        miss_idx_o = WB_W'(i);
      end
      if (state_q[i] != WB_FREE && (state_q[i] != WB_GONE || gone_live[i]) && key_q[i] == vic_key_i)
      begin
        vic_hit_o = 1'b1;
        vic_idx_o = WB_W'(i);
      end
      if (state_q[i] == WB_FREE) begin
        free_valid_o = 1'b1;
        free_idx_o   = WB_W'(i);
      end
      if (state_q[i] == WB_GONE && !pinned_q[i] && data_ok_q[i]) begin
        gone_valid = 1'b1;
        gone_idx   = WB_W'(i);
      end
    end
    if (!free_valid_o) begin
      free_valid_o = gone_valid;
      free_idx_o   = gone_idx;
    end
  end

  // A buffered row can still take newer data until it is copied to the port
  assign vic_open_o = (state_q[vic_idx_o] == WB_PENDING) || (state_q[vic_idx_o] == WB_GONE);

  assign rd_data_o  = data_q[rd_idx_i];

  // ===========================================================================
  // Issue selection
  // ===========================================================================
  // The entry index is cast to its own width, so that no bound of the loop
  // can read past the last entry and leave the choice to the synthesis tool.
  always_comb begin
    issue_found = 1'b0;
    issue_idx   = '0;
    for (int i = NUM_WB - 1; i >= 0; i--) begin
      if (state_q[WB_W'(i)] == WB_PENDING && data_ok_q[WB_W'(i)]
          && !part_drop_i[key_q[WB_W'(i)][KEY_W-1:ROW_IDX_W]]
          && !(replace_valid_i && replace_idx_i == WB_W'(i))) begin
        issue_found = 1'b1;
        issue_idx   = WB_W'(i);
      end
    end
  end

  // ===========================================================================
  // Discard of a dropped partition
  // ===========================================================================
  // A write in the request register is withdrawn in the cycle its partition
  // is dropped, because it has not been handed over yet. Pending entries go
  // one per cycle after it, once their data has been captured.
  assign out_drop = out_valid_q && part_drop_i[out_q.part];
  assign out_free = !out_valid_q || wb_req_ready_i || out_drop;
  assign out_load = issue_found && out_free;

  always_comb begin
    drop_found = 1'b0;
    drop_idx   = '0;
    for (int i = NUM_WB - 1; i >= 0; i--) begin
      if (state_q[i] == WB_PENDING && data_ok_q[i] && part_drop_i[key_q[i][KEY_W-1:ROW_IDX_W]]) begin
        drop_found = 1'b1;
        drop_idx   = WB_W'(i);
      end
    end
  end

  always_comb begin
    drop_entry = '0;
    if (out_drop) begin
      drop_entry[out_q.id] = 1'b1;
    end else if (drop_found) begin
      drop_entry[drop_idx] = 1'b1;
    end
  end

  assign discard_o = out_drop || drop_found;

  // ===========================================================================
  // Entry state
  // ===========================================================================
  always_comb begin
    state_d  = state_q;
    pinned_d = pinned_q;
    for (int i = 0; i < NUM_WB; i++) begin
      if (pin_valid_i && pin_idx_i == WB_W'(i)) begin
        pinned_d[i] = 1'b1;
      end
      if (unpin_valid_i && unpin_idx_i == WB_W'(i)) begin
        pinned_d[i] = 1'b0;
      end
    end
    for (int i = 0; i < NUM_WB; i++) begin
      if (alloc_valid_i && alloc_idx_i == WB_W'(i)) begin
        state_d[i] = WB_PENDING;
      end
      if (out_load && issue_idx == WB_W'(i)) begin
        state_d[i] = WB_ISSUED;
      end
      // The data stays while a miss that was served from it has not copied it
      if (wb_rsp_valid_i && wb_rsp_i.id == WB_W'(i)) begin
        state_d[i] = pinned_d[i] ? WB_DONE : WB_FREE;
      end
      if (drop_entry[i]) begin
        if (refilled_q[i] || pinned_d[i]) begin
          state_d[i] = WB_GONE;
        end else begin
          state_d[i] = WB_FREE;
        end
      end
      if (state_q[i] == WB_DONE && !pinned_d[i]) begin
        state_d[i] = WB_FREE;
      end
      if (gone_free[i]) begin
        state_d[i] = WB_FREE;
      end
    end
  end

  // Gone entries are freed once the drop of their partition has ended
  always_comb begin
    for (int i = 0; i < NUM_WB; i++) begin
      gone_free[i] = state_q[i] == WB_GONE && !pinned_q[i] && data_ok_q[i]
                   && !part_drop_i[key_q[i][KEY_W-1:ROW_IDX_W]]
                   && !(alloc_valid_i && alloc_idx_i == WB_W'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= {NUM_WB{WB_FREE}};
      key_q      <= '0;
      data_ok_q  <= '0;
      pinned_q   <= '0;
      refilled_q <= '0;
    end else begin
      state_q  <= state_d;
      pinned_q <= pinned_d;
      for (int i = 0; i < NUM_WB; i++) begin
        if (pin_valid_i && pin_idx_i == WB_W'(i)) begin
          refilled_q[i] <= 1'b1;
        end
        if (alloc_valid_i && alloc_idx_i == WB_W'(i)) begin
          key_q[i]      <= alloc_key_i;
          data_ok_q[i]  <= 1'b0;
          refilled_q[i] <= 1'b0;
        end
        if (cap_valid_i && cap_idx_i == WB_W'(i)) begin
          data_ok_q[i] <= 1'b1;
        end
        if (replace_valid_i && replace_idx_i == WB_W'(i)) begin
          data_ok_q[i] <= 1'b0;
        end
      end
    end
  end

  // Row data has no reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_WB; i++) begin
      if (cap_valid_i && cap_idx_i == WB_W'(i)) begin
        data_q[i] <= cap_data_i;
      end
    end
  end

  // ===========================================================================
  // Write request register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
      out_q.id    <= issue_idx;
      out_q.part  <= key_q[issue_idx][KEY_W-1:ROW_IDX_W];
      out_q.row   <= key_q[issue_idx][ROW_IDX_W-1:0];
      out_q.data  <= data_q[issue_idx];
    end else if (wb_req_ready_i || out_drop) begin
      out_valid_q <= 1'b0;
    end
  end

  assign wb_req_valid_o = out_valid_q && !out_drop;
  assign wb_req_o       = out_q;
  assign writeback_o    = wb_req_valid_o && wb_req_ready_i;

  // A failed write frees its entry like any other; the partition is disabled
  // and invalidated elsewhere.
  logic unused;

  assign unused = wb_rsp_i.err;

  always_comb begin
    part_busy_o = '0;
    for (int i = 0; i < NUM_WB; i++) begin
      if (state_q[i] != WB_FREE && (state_q[i] != WB_GONE || pinned_q[i] || !data_ok_q[i])) begin
        part_busy_o[key_q[i][KEY_W-1:ROW_IDX_W]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(a_wb_req_stable, (wb_req_valid_o && !wb_req_ready_i) |=> ((wb_req_valid_o && $stable
                               (wb_req_o)) || out_drop))
  `WRY_ASSERT(a_wb_req_not_dropped, wb_req_valid_o |-> !part_drop_i[wb_req_o.part])
  `WRY_ASSERT(a_wb_alloc_free, alloc_valid_i |-> (state_q[alloc_idx_i] == WB_FREE)
                               || (state_q[alloc_idx_i] == WB_GONE && !pinned_q[alloc_idx_i]
                                   && data_ok_q[alloc_idx_i]))
  `WRY_ASSERT(a_wb_replace_open,
              replace_valid_i |-> state_q[replace_idx_i] inside {WB_PENDING, WB_GONE})
  `WRY_ASSERT(a_wb_rsp_issued, wb_rsp_valid_i |-> state_q[wb_rsp_i.id] == WB_ISSUED)
  `WRY_ASSERT(a_wb_cap_pending, cap_valid_i |-> state_q[cap_idx_i] inside {WB_PENDING, WB_GONE})
  `WRY_ASSERT(a_wb_done_pinned, state_q[vic_idx_o] == WB_DONE |-> pinned_q[vic_idx_o])

  // One buffered write per row
  logic        [NUM_WB-1:0]            held;

  always_comb begin
    for (int i = 0; i < NUM_WB; i++) begin
      held[i] = state_q[i] != WB_FREE && (state_q[i] != WB_GONE || gone_live[i]);
    end
  end

  for (genvar i = 0; i < NUM_WB; i++) begin : g_uniq
    for (genvar j = i + 1; j < NUM_WB; j++) begin : g_pair
      `WRY_ASSERT(a_wb_one_per_row, !(held[i] && held[j] && key_q[i] == key_q[j]))
`ifdef FORMAL
      f_wb_one_per_row :
      assert property (@(posedge clk_i) !rst_ni || !(held[i] && held[j] && key_q[i] == key_q[j]));
`endif
    end
  end

endmodule
