// =============================================================================
// tb_wb_count.sv : writeback and discard counts of the write path
// =============================================================================

module tb_wb_count;
  import wry_pkg::*;

  localparam int unsigned KEY_W = PART_W + ROW_IDX_W;
  localparam int B_LATENCY = 20;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic                  clk_i = 1'b0;
  logic                  rst_ni = 1'b0;
  wry_cfg_t              cfg;
  logic [  NUM_PART-1:0] part_drop = '0;

  logic [     KEY_W-1:0] vic_key = '0;
  logic                  alloc_valid = 1'b0;
  logic [     KEY_W-1:0] alloc_key = '0;
  logic                  cap_valid = 1'b0;
  logic [      WB_W-1:0] cap_idx = '0;
  wry_row_t              cap_data = '0;
  logic                  pin_valid = 1'b0;
  logic                  unpin_valid = 1'b0;
  logic [      WB_W-1:0] pin_idx = '0;
  logic                  miss_hit;
  logic [      WB_W-1:0] miss_idx;
  logic                  vic_hit;
  logic [      WB_W-1:0] vic_idx;
  logic                  vic_open;
  logic                  free_valid;
  logic [      WB_W-1:0] free_idx;
  wry_row_t              rd_data;
  logic [  NUM_PART-1:0] wb_busy;
  logic                  writeback;
  logic                  discard;

  logic                  wb_req_valid;
  logic                  wb_req_ready;
  wry_wb_req_t           wb_req;
  logic                  wb_rsp_valid;
  wry_wb_rsp_t           wb_rsp;

  logic                  fill_req_ready;
  logic                  fill_rsp_valid;
  wry_fill_rsp_t         fill_rsp;
  logic [  NUM_PART-1:0] err_mask;
  wry_pmu_mem_t          pmu_mem;

  logic                  awvalid;
  logic                  awready = 1'b1;
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  bvalid = 1'b0;
  logic                  bready;
  logic [  AXI_ID_W-1:0] bid = '0;
  logic [           1:0] bresp = '0;
  logic                  arvalid;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  rready;

  always #5 clk_i = ~clk_i;

  wry_mdc_wb u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .part_drop_i    (part_drop),
      .miss_key_i     (vic_key),
      .miss_hit_o     (miss_hit),
      .miss_idx_o     (miss_idx),
      .vic_key_i      (vic_key),
      .vic_hit_o      (vic_hit),
      .vic_idx_o      (vic_idx),
      .vic_open_o     (vic_open),
      .free_valid_o   (free_valid),
      .free_idx_o     (free_idx),
      .alloc_valid_i  (alloc_valid),
      .alloc_idx_i    (free_idx),
      .alloc_key_i    (alloc_key),
      .replace_valid_i(1'b0),
      .replace_idx_i  ('0),
      .cap_valid_i    (cap_valid),
      .cap_idx_i      (cap_idx),
      .cap_data_i     (cap_data),
      .pin_valid_i    (pin_valid),
      .pin_idx_i      (pin_idx),
      .unpin_valid_i  (unpin_valid),
      .unpin_idx_i    (pin_idx),
      .rd_idx_i       ('0),
      .rd_data_o      (rd_data),
      .wb_req_valid_o (wb_req_valid),
      .wb_req_ready_i (wb_req_ready),
      .wb_req_o       (wb_req),
      .wb_rsp_valid_i (wb_rsp_valid),
      .wb_rsp_i       (wb_rsp),
      .part_busy_o    (wb_busy),
      .writeback_o    (writeback),
      .discard_o      (discard)
  );

  wry_mdmem u_mem (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .part_drop_i     (part_drop),
      .fill_req_valid_i(1'b0),
      .fill_req_ready_o(fill_req_ready),
      .fill_req_i      ('0),
      .fill_rsp_valid_o(fill_rsp_valid),
      .fill_rsp_ready_i(1'b1),
      .fill_rsp_o      (fill_rsp),
      .wb_req_valid_i  (wb_req_valid),
      .wb_req_ready_o  (wb_req_ready),
      .wb_req_i        (wb_req),
      .wb_rsp_valid_o  (wb_rsp_valid),
      .wb_rsp_o        (wb_rsp),
      .err_mask_o      (err_mask),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (1'b1),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (1'b0),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arcache_o (arcache),
      .m_axi_arprot_o  (arprot),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (rready),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   ('0),
      .m_axi_rlast_i   (1'b0),
      .pmu_o           (pmu_mem)
  );

  // ===========================================================================
  // Write responder and counts
  // ===========================================================================
  // Each write is answered B_LATENCY cycles after its last W beat, with
  // SLVERR for the rows listed in error_rows.
  typedef struct {
    int id;
    int due;
    bit err;
  } b_due_t;

  int     cycle = 0;
  int     aw_count = 0;
  int     wb_count = 0;
  int     discard_count = 0;
  int     handover_count = 0;
  int     failed = 0;
  int     aw_row_id[int];
  bit     error_rows[int];
  b_due_t b_queue[$];
  int     aw_rows[$];

  always_ff @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rst_ni) begin
      if (awvalid && awready) begin
        aw_count <= aw_count + 1;
        aw_rows.push_back(int'(awaddr[AXI_ADDR_W-1:6]));
        aw_row_id[int'(awid)] = int'(awaddr[AXI_ADDR_W-1:6]);
      end
      if (wvalid && wlast) begin
        b_queue.push_back('{id: int'(awid), due: cycle + B_LATENCY,
                            err: error_rows.exists(aw_row_id[int'(awid)])});
      end
      if (writeback) wb_count <= wb_count + 1;
      if (discard) discard_count <= discard_count + 1;
      if (wb_req_valid && wb_req_ready) handover_count <= handover_count + 1;
      if (bvalid && bready) void'(b_queue.pop_front());
    end
  end

  always_ff @(negedge clk_i) begin
    bvalid <= b_queue.size() > 0 && b_queue[0].due <= cycle;
    bid    <= b_queue.size() > 0 ? AXI_ID_W'(b_queue[0].id) : '0;
    bresp  <= (b_queue.size() > 0 && b_queue[0].err) ? 2'b10 : 2'b00;
  end

  task automatic fail(input string msg);
    failed++;
    $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  function automatic logic [KEY_W-1:0] key_of(input int part, input int row);
    return {PART_W'(part), ROW_IDX_W'(row)};
  endfunction

  // An eviction enters the buffer, and its data follow a cycle later. A
  // refill takes the row from its entry in the cycle after the data.
  task automatic evict(input int part, input int row, output int idx, input bit refill = 0);
    @(negedge clk_i);
    if (!free_valid) fail("no free writeback entry");
    idx         = int'(free_idx);
    vic_key     = key_of(part, row);
    alloc_key   = key_of(part, row);
    alloc_valid = 1'b1;
    @(negedge clk_i);
    alloc_valid = 1'b0;
    cap_valid   = 1'b1;
    cap_idx     = WB_W'(idx);
    cap_data    = wry_row_t'({16{32'(row)}});
    @(negedge clk_i);
    cap_valid = 1'b0;
    pin_valid = refill;
    pin_idx   = WB_W'(idx);
  endtask

  // Raises part_drop of a partition for the cycle after the next handover,
  // so the write is taken by wry_mdmem and dropped before its AW.
  task automatic drop_after_handover(input int part);
    int guard = 0;
    do begin
      @(negedge clk_i);
      pin_valid = 1'b0;
      guard++;
    end while (!(wb_req_valid && wb_req_ready) && guard < 200);
    if (guard == 200) fail("no write handed over");
    set_drop(part, 1'b1);
  endtask

  // part_drop_i comes from a flop, so it changes just after an edge
  task automatic set_drop(input int part, input bit value);
    @(posedge clk_i);
    #1 part_drop[part] = value;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk_i);
  endtask

  task automatic settle();
    int guard = 0;
    while ((wb_busy != '0 || b_queue.size() > 0) && guard < 1000) begin
      @(negedge clk_i);
      guard++;
    end
    if (guard == 1000) fail("write path did not settle");
    idle(4);
  endtask

  task automatic expect_counts(input string what, input int aw, input int written,
                               input int discarded);
    if (aw_count != aw || wb_count != written || discard_count != discarded) begin
      fail($sformatf("%s: AW %0d, written %0d, discarded %0d, expected %0d %0d %0d", what,
                     aw_count, wb_count, discard_count, aw, written, discarded));
    end else begin
      $display("%s: AW %0d, written %0d, discarded %0d, handed over %0d", what, aw_count,
               wb_count, discard_count, handover_count);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int idx;

    cfg = '0;
    for (int p = 0; p < NUM_PART; p++) cfg.part_base[p] = ROW_ADDR_W'(p) << 20;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    idle(4);

    // Written: one AW, one count
    evict(0, 5, idx);
    settle();
    expect_counts("written", 1, 1, 0);

    // Handed over, then dropped before its AW: a discard and no write
    evict(1, 7, idx);
    drop_after_handover(1);
    settle();
    if (wb_busy[1]) fail("partition 1 still busy after the drop");
    set_drop(1, 1'b0);
    expect_counts("dropped before AW", 1, 1, 1);

    // Raised on AW before the drop: it completes and counts as written
    awready = 1'b0;
    evict(2, 9, idx);
    while (!awvalid) @(negedge clk_i);
    set_drop(2, 1'b1);
    idle(3);
    awready = 1'b1;
    settle();
    set_drop(2, 1'b0);
    expect_counts("raised before the drop", 2, 2, 1);

    // A write answered with SLVERR was issued and counts as written
    error_rows[(2 << 20) + 11] = 1'b1;
    evict(2, 11, idx);
    settle();
    expect_counts("error response", 3, 3, 1);

    // Two rows of one partition: the first is raised while AW is held, the
    // second waits in the request register and is withdrawn by the drop
    awready = 1'b0;
    evict(3, 20, idx);
    evict(3, 21, idx);
    while (!awvalid) @(negedge clk_i);
    idle(2);
    set_drop(3, 1'b1);
    idle(3);
    awready = 1'b1;
    settle();
    set_drop(3, 1'b0);
    expect_counts("held behind a raised AW", 4, 4, 2);

    // A row refilled from its entry, dropped before its AW and evicted again
    // within the same drop is counted once
    evict(0, 30, idx, 1);
    drop_after_handover(0);
    idle(6);
    unpin_valid = 1'b1;
    @(negedge clk_i);
    unpin_valid = 1'b0;
    idle(2);
    evict(0, 30, idx);
    settle();
    set_drop(0, 1'b0);
    expect_counts("refilled row evicted again", 4, 4, 3);

    // The dropped writes never reached AW
    foreach (aw_rows[n]) begin
      if (aw_rows[n] == (1 << 20) + 7 || aw_rows[n] == 30)
        fail($sformatf("dropped row %0h raised on AW", aw_rows[n]));
    end

    $display("%0d failed", failed);
    if (failed != 0) $fatal(1, "tb_wb_count failed");
    $finish;
  end

endmodule
