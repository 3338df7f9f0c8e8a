// =============================================================================
// wry_mdmem.sv : AXI4 manager for the metadata table
// =============================================================================

`include "wry_assert.svh"

module wry_mdmem
  import wry_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Only the partition bases of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wry_cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  NUM_PART-1:0] part_drop_i,
    input  logic                           fill_req_valid_i,
    output logic                           fill_req_ready_o,
    input  wry_fill_req_t                  fill_req_i,
    output logic                           fill_rsp_valid_o,
    input  logic                           fill_rsp_ready_i,
    output wry_fill_rsp_t                  fill_rsp_o,
    input  logic                           wb_req_valid_i,
    output logic                           wb_req_ready_o,
    input  wry_wb_req_t                    wb_req_i,
    output logic                           wb_rsp_valid_o,
    output wry_wb_rsp_t                    wb_rsp_o,
    output logic          [  NUM_PART-1:0] err_mask_o,
    output logic                           m_axi_awvalid_o,
    input  logic                           m_axi_awready_i,
    output logic          [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic          [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic          [           7:0] m_axi_awlen_o,
    output logic          [           2:0] m_axi_awsize_o,
    output logic          [           1:0] m_axi_awburst_o,
    output logic          [           3:0] m_axi_awcache_o,
    output logic          [           2:0] m_axi_awprot_o,
    output logic                           m_axi_wvalid_o,
    input  logic                           m_axi_wready_i,
    output logic          [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic          [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                           m_axi_wlast_o,
    input  logic                           m_axi_bvalid_i,
    output logic                           m_axi_bready_o,
    input  logic          [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic          [           1:0] m_axi_bresp_i,
    output logic                           m_axi_arvalid_o,
    input  logic                           m_axi_arready_i,
    output logic          [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic          [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic          [           7:0] m_axi_arlen_o,
    output logic          [           2:0] m_axi_arsize_o,
    output logic          [           1:0] m_axi_arburst_o,
    output logic          [           3:0] m_axi_arcache_o,
    output logic          [           2:0] m_axi_arprot_o,
    input  logic                           m_axi_rvalid_i,
    output logic                           m_axi_rready_o,
    input  logic          [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic          [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic          [           1:0] m_axi_rresp_i,
    input  logic                           m_axi_rlast_i,
    output wry_pmu_mem_t                   pmu_o
);

  // ===========================================================================
  // Burst shape and sizes
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned BEAT_W      = $clog2(AXI_BEATS);
  localparam int unsigned LAST_BEAT   = AXI_BEATS - 1;
  localparam int unsigned BUF_DEPTH   = NUM_MSHR * AXI_BEATS;
  localparam int unsigned BUF_ADDR_W  = MSHR_W + BEAT_W;
  localparam int unsigned DONE_CNT_W  = MSHR_W + 1;
  localparam int unsigned OWED_MAX    = NUM_MSHR + NUM_WB;
  localparam int unsigned OWED_W      = $clog2(OWED_MAX + 1);

  localparam logic [7:0] AXI_LEN        = 8'(AXI_BEATS - 1);
  localparam logic [2:0] AXI_SIZE       = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE      = 4'b0011;
  localparam logic [2:0] AXI_PROT       = 3'b010;
  localparam logic [1:0] AXI_RESP_OKAY  = 2'b00;
  // verilog_format: on

  typedef struct packed {
    logic [PART_W-1:0]    part;
    logic [ROW_IDX_W-1:0] row;
  } row_key_t;

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  logic                  fill_take;
  logic                  wb_take;
  logic                  ar_take;
  logic                  aw_take;
  logic                  w_take;
  logic                  r_take;
  logic                  b_take;
  logic                  rsp_take;
  logic                  r_last;
  logic                  r_error;
  logic                  b_error;
  logic                  ar_load;
  logic     [MSHR_W-1:0] ar_sel;
  row_key_t              fill_key;
  row_key_t              wb_key;
  logic     [NUM_WB-1:0] b_clear;
  logic     [NUM_WB-1:0] wr_clear;
  logic                  aw_drop;
  logic     [  WB_W-1:0] aw_id_q;

  assign fill_key = '{part: fill_req_i.part, row: fill_req_i.row};
  assign wb_key   = '{part: wb_req_i.part, row: wb_req_i.row};

  assign fill_take = fill_req_valid_i && fill_req_ready_o;
  assign wb_take   = wb_req_valid_i && wb_req_ready_o;
  assign ar_take   = m_axi_arvalid_o && m_axi_arready_i;
  assign aw_take   = m_axi_awvalid_o && m_axi_awready_i;
  assign w_take    = m_axi_wvalid_o && m_axi_wready_i;
  assign r_take    = m_axi_rvalid_i && m_axi_rready_o;
  assign b_take    = m_axi_bvalid_i && m_axi_bready_o;
  assign rsp_take  = fill_rsp_valid_o && fill_rsp_ready_i;
  assign b_error   = b_take && (m_axi_bresp_i != AXI_RESP_OKAY);

  always_comb begin
    b_clear = '0;
    if (b_take) b_clear[WB_W'(m_axi_bid_i)] = 1'b1;
  end

  // A write dropped before its AW ends like one answered on B
  always_comb begin
    wr_clear = b_clear;
    if (aw_drop) wr_clear[aw_id_q] = 1'b1;
  end

  // ===========================================================================
  // Write tracking
  // ===========================================================================
  // A write is tracked from its request until its response, so reads of its
  // row wait for the response even before the AW goes out.
  logic     [NUM_WB-1:0] wr_busy_q;
  logic     [NUM_WB-1:0] wr_aw_done_q;
  row_key_t [NUM_WB-1:0] wr_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q    <= '0;
      wr_aw_done_q <= '0;
    end else begin
      wr_busy_q <= wr_busy_q & ~wr_clear;
      if (aw_take) wr_aw_done_q[WB_W'(m_axi_awid_o)] <= 1'b1;
      if (wb_take) begin
        wr_busy_q[wb_req_i.id]    <= 1'b1;
        wr_aw_done_q[wb_req_i.id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_take) wr_key_q[wb_req_i.id] <= wb_key;
  end

  // ===========================================================================
  // Read slots, one per miss register
  // ===========================================================================
  logic     [NUM_MSHR-1:0]             rd_busy_q;
  logic     [NUM_MSHR-1:0]             rd_issued_q;
  logic     [NUM_MSHR-1:0][NUM_WB-1:0] rd_wait_q;
  logic     [NUM_MSHR-1:0][BEAT_W-1:0] rd_beat_q;
  logic     [NUM_MSHR-1:0]             rd_err_q;
  row_key_t [NUM_MSHR-1:0]             rd_key_q;
  logic     [NUM_MSHR-1:0]             rd_ready;
  logic     [  NUM_WB-1:0]             fill_wait;
  logic     [  MSHR_W-1:0]             rsp_id_q;
  logic     [  MSHR_W-1:0]             r_id;

  assign r_id   = MSHR_W'(m_axi_rid_i);
  assign r_last = r_take && (rd_beat_q[r_id] == BEAT_W'(LAST_BEAT));

  // A new read waits for every write of its row that is tracked, including
  // one requested in the same cycle.
  always_comb begin
    for (int w = 0; w < NUM_WB; w++) begin
      fill_wait[w] = (wr_busy_q[w] && !wr_clear[w] && (wr_key_q[w] == fill_key)) ||
          (wb_take && (wb_req_i.id == WB_W'(w)) && (wb_key == fill_key));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q   <= '0;
      rd_issued_q <= '0;
      rd_wait_q   <= '0;
      rd_beat_q   <= '0;
      rd_err_q    <= '0;
    end else begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        rd_wait_q[i] <= rd_wait_q[i] & ~wr_clear;

        // A read not yet loaded for AR waits for a write of its row. The bit
        // is harmless on a read loaded in this cycle, which no longer waits.
        if (wb_take && rd_busy_q[i] && !rd_issued_q[i] && (rd_key_q[i] == wb_key)) begin
          rd_wait_q[i][wb_req_i.id] <= 1'b1;
        end
      end

      if (ar_load) rd_issued_q[ar_sel] <= 1'b1;

      if (r_take) begin
        rd_beat_q[r_id] <= rd_beat_q[r_id] + 1'b1;
        if (m_axi_rresp_i != AXI_RESP_OKAY) rd_err_q[r_id] <= 1'b1;
      end

      if (rsp_take) begin
        rd_busy_q[rsp_id_q]   <= 1'b0;
        rd_issued_q[rsp_id_q] <= 1'b0;
      end

      if (fill_take) begin
        rd_busy_q[fill_req_i.id]   <= 1'b1;
        rd_issued_q[fill_req_i.id] <= 1'b0;
        rd_wait_q[fill_req_i.id]   <= fill_wait;
        rd_beat_q[fill_req_i.id]   <= '0;
        rd_err_q[fill_req_i.id]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_take) rd_key_q[fill_req_i.id] <= fill_key;
  end

  assign r_error = r_last && (rd_err_q[r_id] || (m_axi_rresp_i != AXI_RESP_OKAY));

  // ===========================================================================
  // AR channel
  // ===========================================================================
  logic                   ar_valid_q;
  logic     [ MSHR_W-1:0] ar_id_q;
  row_key_t               ar_key_q;
  logic     [PADDR_W-1:0] ar_addr_q;

  // Reads take AR in round-robin order from the slot after the last one
  // issued. A fixed order would let low slots hold back a high slot for as
  // long as their own reads keep coming, and the generation of a PC entry
  // relies on every read finishing within a bounded time.
  logic [MSHR_W-1:0] ar_next_q;
  logic [MSHR_W-1:0] ar_slot;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      rd_ready[i] = rd_busy_q[i] && !rd_issued_q[i] && (rd_wait_q[i] == '0);
    end
    ar_sel  = '0;
    ar_slot = '0;
    for (int n = NUM_MSHR - 1; n >= 0; n--) begin
      ar_slot = ar_next_q + MSHR_W'(n);
      if (rd_ready[ar_slot]) ar_sel = ar_slot;
    end
  end

  assign ar_load = (rd_ready != '0) && (!ar_valid_q || m_axi_arready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_next_q <= '0;
    end else if (ar_load) begin
      ar_next_q <= ar_sel + MSHR_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_id_q   <= ar_sel;
      ar_key_q  <= rd_key_q[ar_sel];
      ar_addr_q <= wry_row_addr(cfg_i.part_base[rd_key_q[ar_sel].part], rd_key_q[ar_sel].row);
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = AXI_ID_W'(ar_id_q);
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = AXI_LEN;
  assign m_axi_arsize_o  = AXI_SIZE;
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arcache_o = AXI_CACHE;
  assign m_axi_arprot_o  = AXI_PROT;

  // ===========================================================================
  // R channel and beat buffer
  // ===========================================================================
  logic                  buf_re;
  logic [BUF_ADDR_W-1:0] buf_raddr;
  logic [AXI_DATA_W-1:0] buf_rdata;

  assign m_axi_rready_o = live_q;

  wry_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_beat_buf (
      .clk_i  (clk_i),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata),
      .we_i   (r_take),
      .waddr_i({r_id, rd_beat_q[r_id]}),
      .wmask_i({AXI_DATA_W{1'b1}}),
      .wdata_i(m_axi_rdata_i)
  );

  // ===========================================================================
  // Completed rows
  // ===========================================================================
  logic [  NUM_MSHR-1:0][MSHR_W-1:0] done_id_q;
  logic [    MSHR_W-1:0]             done_wptr_q;
  logic [    MSHR_W-1:0]             done_rptr_q;
  logic [DONE_CNT_W-1:0]             done_cnt_q;
  logic                              unload_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wptr_q <= '0;
      done_rptr_q <= '0;
      done_cnt_q  <= '0;
    end else begin
      if (r_last) done_wptr_q <= done_wptr_q + 1'b1;
      if (unload_start) done_rptr_q <= done_rptr_q + 1'b1;
      done_cnt_q <= done_cnt_q + DONE_CNT_W'(r_last) - DONE_CNT_W'(unload_start);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_last) done_id_q[done_wptr_q] <= r_id;
  end

  // ===========================================================================
  // Row assembly and fill response
  // ===========================================================================
  // The response register is refilled beat by beat from the buffer. A new row
  // starts in the cycle the previous one is taken.
  logic                  rsp_owned_q;
  logic                  rsp_valid_q;
  logic                  rsp_err_q;
  wry_row_t              rsp_row_q;
  logic                  read_busy_q;
  logic     [BEAT_W-1:0] read_beat_q;
  logic                  land_valid_q;
  logic     [BEAT_W-1:0] land_beat_q;
  logic     [BEAT_W-1:0] read_beat;

  assign unload_start = (done_cnt_q != '0) && !read_busy_q && (!rsp_owned_q || rsp_take);
  assign read_beat    = unload_start ? '0 : read_beat_q;
  assign buf_re       = unload_start || read_busy_q;
  assign buf_raddr    = {unload_start ? done_id_q[done_rptr_q] : rsp_id_q, read_beat};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_owned_q  <= 1'b0;
      rsp_valid_q  <= 1'b0;
      read_busy_q  <= 1'b0;
      read_beat_q  <= '0;
      land_valid_q <= 1'b0;
      land_beat_q  <= '0;
    end else begin
      if (rsp_take) begin
        rsp_owned_q <= 1'b0;
        rsp_valid_q <= 1'b0;
      end
      if (unload_start) rsp_owned_q <= 1'b1;

      if (unload_start) begin
        read_busy_q <= 1'b1;
        read_beat_q <= BEAT_W'(1);
      end else if (read_busy_q) begin
        read_beat_q <= read_beat_q + 1'b1;
        if (read_beat_q == BEAT_W'(LAST_BEAT)) read_busy_q <= 1'b0;
      end

      land_valid_q <= buf_re;
      land_beat_q  <= read_beat;
      if (land_valid_q && (land_beat_q == BEAT_W'(LAST_BEAT))) rsp_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (unload_start) rsp_id_q <= done_id_q[done_rptr_q];
    if (land_valid_q) begin
      rsp_row_q[AXI_DATA_W*land_beat_q+:AXI_DATA_W] <= buf_rdata;
      if (land_beat_q == BEAT_W'(LAST_BEAT)) rsp_err_q <= rd_err_q[rsp_id_q];
    end
  end

  assign fill_req_ready_o = live_q;
  assign fill_rsp_valid_o = rsp_valid_q;
  assign fill_rsp_o.id    = rsp_id_q;
  assign fill_rsp_o.err   = rsp_err_q;
  assign fill_rsp_o.row   = rsp_row_q;

  // ===========================================================================
  // AW and W channels
  // ===========================================================================
  // An AW is held back while the AR register carries a read of the same row,
  // so the read is issued first. Once raised it stays up until taken.
  logic                   aw_pending_q;
  logic                   aw_shown_q;
  row_key_t               aw_key_q;
  logic     [PADDR_W-1:0] aw_addr_q;
  logic                   aw_conflict;
  logic                   w_active_q;
  logic     [ BEAT_W-1:0] w_beat_q;
  wry_row_t               w_data_q;

  // A write of a partition being invalidated is dropped while its AW is
  // still down. An AW already raised cannot be withdrawn under AXI, so that
  // write completes.
  assign aw_conflict     = ar_valid_q && (ar_key_q == aw_key_q);
  assign aw_drop         = aw_pending_q && !aw_shown_q && part_drop_i[aw_key_q.part];
  assign m_axi_awvalid_o = aw_pending_q && (aw_shown_q || (!aw_conflict && !aw_drop));
  assign wb_req_ready_o  = live_q && !aw_pending_q && !w_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_pending_q <= 1'b0;
      aw_shown_q   <= 1'b0;
      w_active_q   <= 1'b0;
      w_beat_q     <= '0;
    end else begin
      if (m_axi_awvalid_o) aw_shown_q <= 1'b1;
      if (aw_take) aw_pending_q <= 1'b0;
      if (aw_drop) begin
        aw_pending_q <= 1'b0;
        w_active_q   <= 1'b0;
      end
      if (w_take) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_beat_q == BEAT_W'(LAST_BEAT)) w_active_q <= 1'b0;
      end
      if (wb_take) begin
        aw_pending_q <= 1'b1;
        aw_shown_q   <= 1'b0;
        w_active_q   <= 1'b1;
        w_beat_q     <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_take) begin
      aw_id_q   <= wb_req_i.id;
      aw_key_q  <= wb_key;
      aw_addr_q <= wry_row_addr(cfg_i.part_base[wb_req_i.part], wb_req_i.row);
      w_data_q  <= wb_req_i.data;
    end else if (w_take) begin
      w_data_q <= w_data_q >> AXI_DATA_W;
    end
  end

  assign m_axi_awid_o    = AXI_ID_W'(aw_id_q);
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = AXI_LEN;
  assign m_axi_awsize_o  = AXI_SIZE;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awcache_o = AXI_CACHE;
  assign m_axi_awprot_o  = AXI_PROT;

  // W beats follow their own AW
  assign m_axi_wvalid_o  = w_active_q && (aw_shown_q || m_axi_awvalid_o);
  assign m_axi_wdata_o   = w_data_q[AXI_DATA_W-1:0];
  assign m_axi_wstrb_o   = {AXI_STRB_W{1'b1}};
  assign m_axi_wlast_o   = w_beat_q == BEAT_W'(LAST_BEAT);

  // ===========================================================================
  // B channel and write response
  // ===========================================================================
  // A dropped write is answered in place of a B response, flagged so that
  // the buffer counts it as discarded and not as written.
  logic        wb_rsp_valid_q;
  wry_wb_rsp_t wb_rsp_q;

  assign m_axi_bready_o = live_q && !aw_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_rsp_valid_q <= 1'b0;
    end else begin
      wb_rsp_valid_q <= b_take || aw_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_drop) begin
      wb_rsp_q.id      <= aw_id_q;
      wb_rsp_q.err     <= 1'b0;
      wb_rsp_q.dropped <= 1'b1;
    end else if (b_take) begin
      wb_rsp_q.id      <= WB_W'(m_axi_bid_i);
      wb_rsp_q.err     <= b_error;
      wb_rsp_q.dropped <= 1'b0;
    end
  end

  assign wb_rsp_valid_o = wb_rsp_valid_q;
  assign wb_rsp_o       = wb_rsp_q;

  // ===========================================================================
  // Bus errors
  // ===========================================================================
  // A read and a write can fail in one cycle, so the partitions go out as a
  // mask and both are fenced together.
  logic [NUM_PART-1:0] err_hit;
  logic [NUM_PART-1:0] err_mask_q;
  logic [  OWED_W-1:0] err_owed_q;
  logic                err_pulse;

  always_comb begin
    err_hit = '0;
    if (r_error) err_hit[rd_key_q[r_id].part] = 1'b1;
    if (b_error) err_hit[wr_key_q[WB_W'(m_axi_bid_i)].part] = 1'b1;
  end

  // The PMU takes one error a cycle, so the second error of a cycle is
  // counted later. The backlog stays below OWED_MAX because every read and
  // write moves four beats, and only transactions in flight can bunch up.
  assign err_pulse = err_owed_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_mask_q <= '0;
      err_owed_q <= '0;
    end else begin
      err_mask_q <= err_hit;
      err_owed_q <= err_owed_q + OWED_W'(r_error) + OWED_W'(b_error) - OWED_W'(err_pulse);
    end
  end

  assign err_mask_o = err_mask_q;

  // ===========================================================================
  // PMU
  // ===========================================================================
  logic rd_row_q;
  logic wr_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_row_q <= 1'b0;
      wr_row_q <= 1'b0;
    end else begin
      rd_row_q <= r_last;
      wr_row_q <= b_take;
    end
  end

  assign pmu_o.dram_rd_row = rd_row_q;
  assign pmu_o.dram_wr_row = wr_row_q;
  assign pmu_o.bus_error   = err_pulse;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSUME_STABLE(a_ar_stable, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o})
  `WRY_ASSUME_STABLE(a_aw_stable, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o})
  `WRY_ASSUME_STABLE(a_w_stable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `WRY_ASSUME_STABLE(a_fill_rsp_stable, fill_rsp_valid_o, fill_rsp_ready_i, fill_rsp_o)

  `WRY_ASSERT(
      a_burst_shape,
      (m_axi_arlen_o == AXI_LEN) && (m_axi_awlen_o == AXI_LEN) && (m_axi_arsize_o == AXI_SIZE) && (m_axi_awsize_o == AXI_SIZE))
  `WRY_ASSERT(a_ar_aligned, m_axi_arvalid_o |-> (m_axi_araddr_o[5:0] == '0))
  `WRY_ASSERT(a_aw_aligned, m_axi_awvalid_o |-> (m_axi_awaddr_o[5:0] == '0))
  `WRY_ASSERT(a_r_last, r_take |-> (m_axi_rlast_i == (rd_beat_q[r_id] == BEAT_W'(LAST_BEAT))))
  `WRY_ASSERT(
      a_r_issued,
      r_take |-> (rd_busy_q[r_id] && rd_issued_q[r_id] && !(ar_valid_q && (ar_id_q == r_id))))
  `WRY_ASSERT(a_r_id_range, r_take |-> ((AXI_ID_W + 1)'(m_axi_rid_i) < (AXI_ID_W + 1)'(NUM_MSHR)))
  `WRY_ASSERT(a_b_issued, b_take |-> (m_axi_bid_i < AXI_ID_W'(NUM_WB)))
  `WRY_ASSERT(a_b_known_write,
              b_take |-> (wr_busy_q[WB_W'(m_axi_bid_i)] && wr_aw_done_q[WB_W'(m_axi_bid_i)]))
  `WRY_ASSERT(
      a_fill_id_free,
      fill_take |-> (!rd_busy_q[fill_req_i.id] || (rsp_take && (rsp_id_q == fill_req_i.id))))
  `WRY_ASSERT(a_wb_id_free, wb_take |-> !wr_busy_q[wb_req_i.id])
  `WRY_ASSERT(a_buf_no_collision, (buf_re && r_take) |-> (buf_raddr != {r_id, rd_beat_q[r_id]}))
  `WRY_ASSERT(a_ar_one_per_id, ar_load |-> !rd_issued_q[ar_sel])
  `WRY_ASSERT(a_done_bound, done_cnt_q <= DONE_CNT_W'(NUM_MSHR))
  `WRY_ASSERT(a_err_owed_bound, err_owed_q < OWED_W'(OWED_MAX))
  `WRY_ASSERT(a_rsp_owned, rsp_valid_q |-> rsp_owned_q)
  `WRY_ASSERT(a_drop_no_b, aw_drop |-> !b_take)
  `WRY_ASSERT(a_drop_no_w, aw_drop |-> !w_take)
  `WRY_ASSERT(a_aw_not_dropped, m_axi_awvalid_o |-> (aw_shown_q || !part_drop_i[aw_key_q.part]))

`ifndef SYNTHESIS
  // Error fence as seen on the AXI responses
  logic [NUM_PART-1:0] check_resp_err;
  logic [NUM_PART-1:0] check_resp_err_q;
  logic [NUM_PART-1:0] check_fenced_q;
  logic [NUM_PART-1:0] check_drop_q;
  logic [NUM_PART-1:0] check_fenced;

  // A partition counts as fenced from the second cycle after its error
  // response until part_drop_i falls, which ends the invalidate. The flags
  // are taken from the R and B ports, not from err_mask_o.
  always_comb begin
    check_resp_err = '0;
    for (int p = 0; p < NUM_PART; p++) begin
      if (r_last && (rd_err_q[r_id] || (m_axi_rresp_i != AXI_RESP_OKAY)) &&
          (rd_key_q[r_id].part == PART_W'(p))) begin
        check_resp_err[p] = 1'b1;
      end
      if (b_take && (m_axi_bresp_i != AXI_RESP_OKAY) &&
          (wr_key_q[WB_W'(m_axi_bid_i)].part == PART_W'(p))) begin
        check_resp_err[p] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_resp_err_q <= '0;
      check_fenced_q   <= '0;
      check_drop_q     <= '0;
    end else begin
      check_resp_err_q <= check_resp_err;
      check_fenced_q   <= (check_fenced_q & ~(check_drop_q & ~part_drop_i)) | check_resp_err_q;
      check_drop_q     <= part_drop_i;
    end
  end

  assign check_fenced = check_fenced_q & ~(check_drop_q & ~part_drop_i);

  `WRY_ASSERT(a_aw_after_error, (m_axi_awvalid_o && !aw_shown_q) |-> !check_fenced[aw_key_q.part])
`endif

`ifndef SYNTHESIS
  // Memory latency of the integration rules: each read ends with its last
  // beat, and each write with its B response, at most MEM_LATENCY_MAX
  // cycles after the first cycle of its ARVALID or AWVALID.
  localparam int unsigned MEM_LATENCY_MAX = 4096;
  localparam int unsigned MEM_AGE_W = $clog2(MEM_LATENCY_MAX + 2);

  logic [NUM_MSHR-1:0]                rd_open;
  logic [NUM_MSHR-1:0]                rd_timed_q;
  logic [NUM_MSHR-1:0][MEM_AGE_W-1:0] rd_age_q;
  logic [  NUM_WB-1:0]                wr_open;
  logic [  NUM_WB-1:0]                wr_timed_q;
  logic [  NUM_WB-1:0][MEM_AGE_W-1:0] wr_age_q;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      rd_open[i] = rd_timed_q[i] || (ar_valid_q && (ar_id_q == MSHR_W'(i)));
    end
    for (int w = 0; w < NUM_WB; w++) begin
      wr_open[w] = wr_timed_q[w] || (m_axi_awvalid_o && (aw_id_q == WB_W'(w)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_timed_q <= '0;
      rd_age_q   <= '0;
      wr_timed_q <= '0;
      wr_age_q   <= '0;
    end else begin
      for (int i = 0; i < NUM_MSHR; i++) begin
        if (r_last && (r_id == MSHR_W'(i))) begin
          rd_timed_q[i] <= 1'b0;
          rd_age_q[i]   <= '0;
        end else if (rd_open[i]) begin
          rd_timed_q[i] <= 1'b1;
          if (rd_age_q[i] <= MEM_AGE_W'(MEM_LATENCY_MAX)) rd_age_q[i] <= rd_age_q[i] + 1'b1;
        end
      end
      for (int w = 0; w < NUM_WB; w++) begin
        if (b_take && (WB_W'(m_axi_bid_i) == WB_W'(w))) begin
          wr_timed_q[w] <= 1'b0;
          wr_age_q[w]   <= '0;
        end else if (wr_open[w]) begin
          wr_timed_q[w] <= 1'b1;
          if (wr_age_q[w] <= MEM_AGE_W'(MEM_LATENCY_MAX)) wr_age_q[w] <= wr_age_q[w] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_assert_read_latency
    `WRY_ASSERT(a_read_latency_rule, rd_open[i] |-> (rd_age_q[i] <= MEM_AGE_W'(MEM_LATENCY_MAX)))
  end
  for (genvar w = 0; w < NUM_WB; w++) begin : g_assert_write_latency
    `WRY_ASSERT(a_write_latency_rule, wr_open[w] |-> (wr_age_q[w] <= MEM_AGE_W'(MEM_LATENCY_MAX)))
  end
`endif

  // One tracked write per row, and no read issued over a write of its row
  for (genvar w = 0; w < NUM_WB; w++) begin : g_assert_write
    `WRY_ASSERT(a_one_write_per_row, (wb_take && wr_busy_q[w]) |-> (wr_key_q[w] != wb_key))
    `WRY_ASSERT(a_read_after_write,
                (ar_take && wr_busy_q[w] && wr_aw_done_q[w]) |-> (wr_key_q[w] != ar_key_q))
  end

endmodule
