// =============================================================================
// tb_csr.sv : register map testbench
// =============================================================================

module tb_csr;
  import wry_pkg::*;

  localparam int unsigned TIMEOUT_NS = 2000000;

  // XLAT_DEGREE (STATUS bits 19:17) at 2, its value outside the STATUS checks
  localparam logic [31:0] STATUS_XDEGREE_2 = 32'h0004_0000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic          [        11:0] paddr;
  logic          [        31:0] pwdata;
  logic                         pready;
  logic          [        31:0] prdata;
  logic                         pslverr;
  logic                         irq;
  wry_cfg_t                     cfg;
  logic                         sampled;
  logic          [         2:0] degree;
  logic          [         2:0] xdegree;
  logic          [NUM_PART-1:0] fence;
  logic          [NUM_PART-1:0] drop;
  logic          [NUM_PART-1:0] part_busy;
  logic                         flt_clear;
  logic                         method_load;
  logic                         walk_valid;
  wry_walk_cmd_t                walk_cmd;
  logic                         walk_done;
  logic          [NUM_PART-1:0] bus_err;
  wry_pmu_evin_t                pmu_evin;
  wry_pmu_pctab_t               pmu_pctab;
  wry_pmu_pfq_t                 pmu_pfq;
  wry_pmu_mem_t                 pmu_mem;
  wry_pmu_thr_t                 pmu_thr;

  wry_csr #(
      .MDPF_EN (1'b1),
      .THIN_EN (1'b0),
      .DECAY_EN(1'b1),
      .PROBE_EN(1'b0),
      .VOTE_EN (1'b1)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hF),
      .pprot_i        (3'd0),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .cfg_o          (cfg),
      .sampled_i      (sampled),
      .degree_i       (degree),
      .xdegree_i      (xdegree),
      .part_fence_o   (fence),
      .part_drop_o    (drop),
      .part_busy_i    (part_busy),
      .flt_clear_o    (flt_clear),
      .method_load_o  (method_load),
      .walk_valid_o   (walk_valid),
      .walk_cmd_o     (walk_cmd),
      .walk_done_i    (walk_done),
      .bus_err_i      (bus_err),
      .pmu_evin_i     (pmu_evin),
      .pmu_pctab_i    (pmu_pctab),
      .pmu_mdc_i      ('0),
      .pmu_upd_i      ('0),
      .pmu_pred_i     ('0),
      .pmu_pfq_i      (pmu_pfq),
      .pmu_mem_i      (pmu_mem),
      .pmu_thr_i      (pmu_thr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #(TIMEOUT_NS);
    $display("tb_csr: time-out");
    $display("0 passed, 1 failed");
    $fatal(1);
  end

  int passed;
  logic [31:0] clamp_words[4] = '{32'h0, 32'hFFFF_FFFF, 32'h0095_9F90, 32'h00C0_5A3C};
  int failed;
  int walks;
  int clears;
  int method_loads;

  always @(posedge clk) begin
    if (walk_valid) walks++;
    if (flt_clear) clears++;
    if (method_load) method_loads++;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_csr: FAIL %s", what);
    end
  endfunction

  // ===========================================================================
  // APB driver
  // ===========================================================================
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err,
                    input string what);
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, addr, data, rdata, err);
    check(err == exp_err, $sformatf(
          "%s: write 0x%03h error %0d, expected %0d", what, addr, err, exp_err));
  endtask

  task automatic rd(input logic [11:0] addr, input logic [31:0] exp, input bit exp_err,
                    input string what);
    logic [31:0] rdata;
    bit          err;
    apb(1'b0, addr, '0, rdata, err);
    check(err == exp_err && rdata == exp, $sformatf(
          "%s: read 0x%03h = 0x%08h error %0d, expected 0x%08h error %0d",
          what,
          addr,
          rdata,
          err,
          exp,
          exp_err
          ));
  endtask

  task automatic rd_value(input logic [11:0] addr, output logic [31:0] value);
    bit err;
    apb(1'b0, addr, '0, value, err);
  endtask

  // ===========================================================================
  // Expected values, written from the register tables
  // ===========================================================================
  function automatic int unsigned lim(int unsigned v, int unsigned lo, int unsigned hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic logic [31:0] method_stored(logic [31:0] w);
    return (lim(w[3:0], 1, 8)) | (lim(w[7:4], 1, 15) << 4) | (lim(w[10:8], 1, 4) << 8) |
        (lim(w[14:12], 1, 4) << 12) | (32'(w[18:16]) << 16) | (lim(w[23:20], 1, 11) << 20);
  endfunction

  function automatic logic [31:0] issue_stored(logic [31:0] w);
    return lim(w[4:0], 1, 31) | (32'(w[15:8]) << 8) | (lim(w[23:16], 1, 255) << 16);
  endfunction

  // ===========================================================================
  // Translation counters and their sources
  // ===========================================================================
  // Each source field of the unit PMU groups feeds the counters that the
  // counter table names. Lines lost at the input buffer were offered, so
  // x_drop_overflow feeds XLAT_PF_CANDIDATES as well as XLAT_PF_DROP_FULL.
  localparam int NUM_SOURCES = 19;

  int unsigned expected[80];

  function automatic int unsigned source_max(input int source);
    case (source)
      8, 9, 10, 12: return 4;
      11:           return 16;
      16, 18:       return 2;
      default:      return 1;
    endcase
  endfunction

  task automatic drive_source(input int source, input int unsigned value);
    case (source)
      0: begin
        pmu_evin.x_accepted <= 1'(value);
        expected[64] += value;
      end
      1: begin
        pmu_evin.x_filt_reserved <= 1'(value);
        expected[65] += value;
      end
      2: begin
        pmu_evin.x_filt_off <= 1'(value);
        expected[66] += value;
      end
      3: begin
        pmu_evin.x_drop_full <= 1'(value);
        expected[67] += value;
      end
      4: begin
        pmu_evin.x_feedback <= 1'(value);
        expected[68] += value;
      end
      5: begin
        pmu_evin.x_filt_disabled <= 1'(value);
        expected[69] += value;
      end
      6: begin
        pmu_evin.x_filt_secure <= 1'(value);
        expected[70] += value;
      end
      7: begin
        pmu_pctab.x_trained <= 1'(value);
        expected[71] += value;
      end
      8: begin
        pmu_pfq.x_candidate <= 3'(value);
        expected[72] += value;
      end
      9: begin
        pmu_pfq.x_recent <= 3'(value);
        expected[73] += value;
      end
      10: begin
        pmu_pfq.x_drop_full <= 3'(value);
        expected[74] += value;
      end
      11: begin
        pmu_pfq.x_drop_overflow <= 5'(value);
        expected[72] += value;
        expected[74] += value;
      end
      12: begin
        pmu_pfq.x_drop_stale <= 3'(value);
        expected[75] += value;
      end
      13: begin
        pmu_pfq.x_issued <= 1'(value);
        expected[76] += value;
      end
      14: begin
        pmu_thr.x_useful <= 1'(value);
        expected[77] += value;
      end
      15: begin
        pmu_thr.x_late <= 1'(value);
        expected[78] += value;
      end
      16: begin
        pmu_pctab.x_share_shed <= 2'(value);
        expected[79] += value;
      end
      17: begin
        pmu_pfq.x_share_drop <= 1'(value);
        expected[79] += value;
      end
      default: begin
        pmu_pfq.mdpf_drop <= 2'(value);
        expected[40] += value;
      end
    endcase
  endtask

  task automatic idle_sources();
    pmu_evin  <= '0;
    pmu_pctab <= '0;
    pmu_pfq   <= '0;
    pmu_thr   <= '0;
  endtask

  task automatic check_counters(input string what);
    for (int n = 0; n < 80; n++) begin
      if (n < 52 || n >= 64) begin
        rd(12'(12'h100 + 4 * n), 32'(expected[n]), 0, $sformatf("%s, counter %0d", what, n));
      end
    end
  endtask

  task automatic pulse_walk_done();
    @(posedge clk);
    walk_done <= 1'b1;
    @(posedge clk);
    walk_done <= 1'b0;
  endtask

  task automatic pulse_bus_err(input int p);
    @(posedge clk);
    bus_err    <= '0;
    bus_err[p] <= 1'b1;
    @(posedge clk);
    bus_err <= '0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
    logic [31:0] rdata;
    bit          err;
    int          walks_before;
    int          clears_before;

    passed        = 0;
    failed        = 0;
    walks         = 0;
    clears        = 0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    sampled       = 1'b0;
    degree        = 3'd2;
    xdegree       = 3'd2;
    part_busy     = '0;
    walk_done     = 1'b0;
    bus_err       = '0;
    pmu_evin      = '0;
    pmu_pctab     = '0;
    pmu_pfq       = '0;
    pmu_mem       = '0;
    pmu_thr       = '0;
    rst_n         = 1'b0;

    // Access in reset
    apb(1'b0, 12'h000, '0, rdata, err);
    check(err && rdata == '0, "read in reset answers with an error and zero");
    apb(1'b1, 12'h004, 32'h1, rdata, err);
    check(err, "write in reset answers with an error");

    // A write whose access phase completes one edge after the release (the
    // third edge of the block) still meets reset.
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= 12'h004;
    pwdata  <= 32'h0000_0001;
    @(posedge clk);
    rst_n   <= 1'b1;
    penable <= 1'b1;
    @(posedge clk);
    check(pready && pslverr, "write completing at the third edge answers with an error");
    psel    <= 1'b0;
    penable <= 1'b0;
    rd(12'h004, 32'h0000_0038, 0, "write at the third edge changed nothing");

    // A read whose access phase completes one edge later is answered
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= 12'h000;
    rst_n   <= 1'b1;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    check(pready && !pslverr && prdata == 32'h5752_5950,
          $sformatf("read completing at the fourth edge: 0x%08h error %0d", prdata, pslverr));
    psel    <= 1'b0;
    penable <= 1'b0;

    // Reset values
    rd(12'h000, 32'h5752_5950, 0, "ID");
    rd(12'h004, 32'h0000_0038, 0, "CTRL reset");
    rd(12'h008, 32'h0042_2244, 0, "METHOD reset");
    rd(12'h00C, 32'h0000_2000, 0, "FILTER reset");
    rd(12'h010, 32'h0000_4000, 0, "EPOCH_LEN reset");
    rd(12'h014, 32'h0000_0006, 0, "DECAY reset");
    rd(12'h018, 32'h0010_4010, 0, "ISSUE reset");
    rd(12'h01C, 32'h0000_0312, 0, "THROTTLE reset");
    rd(12'h020, 32'h0000_0004 | STATUS_XDEGREE_2, 0, "STATUS reset with degree 2");
    rd(12'h024, 32'h0, 0, "IRQ_STATUS reset");
    rd(12'h028, 32'h0, 0, "IRQ_ENABLE reset");
    rd(12'h030, 32'h0000_0015, 0, "BUILD");
    rd(12'h034, 32'h0000_0101, 0, "VERSION 1.1");
    for (int p = 0; p < NUM_PART; p++) begin
      rd(12'(12'h040 + 16 * p), 32'h0, 0, "PART_BASE_LO reset");
      rd(12'(12'h044 + 16 * p), 32'h0, 0, "PART_BASE_HI reset");
      rd(12'(12'h048 + 16 * p), 32'h0000_1200, 0, "PART_CFG reset");
    end
    for (int n = 0; n < 52; n++) rd(12'(12'h100 + 4 * n), 32'h0, 0, "PMU reset");
    for (int n = 64; n < 80; n++) rd(12'(12'h100 + 4 * n), 32'h0, 0, "translation PMU reset");
    check(
        cfg.credits == 5'd16 && cfg.mdpf_en && cfg.probe_en && cfg.throttle_en &&
          cfg.epoch_len == 24'h4000 && cfg.part_size[3] == 5'd18,
        "cfg after reset");
    check(!cfg.xlat_en && !cfg.enable && !cfg.secure_train && !cfg.order_ctx,
          "XLAT_EN and the other clear CTRL bits after reset");

    // Clamping
    foreach (clamp_words[i]) begin
      logic [31:0] w;
      w = clamp_words[i];
      wr(12'h008, w, 0, "METHOD write");
      rd(12'h008, method_stored(w), 0, "METHOD clamped");
      wr(12'h018, w, 0, "ISSUE write");
      rd(12'h018, issue_stored(w), 0, "ISSUE clamped");
    end
    check(cfg.prune_limit == 4'd11 && cfg.credits == 5'd28, "cfg follows the clamped fields");
    wr(12'h008, 32'h0042_2244, 0, "METHOD restore");
    wr(12'h018, 32'h0010_4010, 0, "ISSUE restore");
    repeat (2) @(posedge clk);
    method_loads = 0;
    wr(12'h008, 32'h0042_2244, 0, "METHOD written unchanged");
    wr(12'h008, 32'h0042_2344, 0, "METHOD with a new BATCH and the same DEGREE");
    wr(12'h018, 32'h0010_4010, 0, "ISSUE written");
    repeat (2) @(posedge clk);
    check(method_loads == 2, "one degree reload per METHOD write, none for ISSUE");
    wr(12'h008, 32'h0042_2244, 0, "METHOD restore");
    wr(12'h00C, 32'h0, 0, "FILTER zero");
    rd(12'h00C, 32'h1, 0, "FILTER zero stored as one");
    wr(12'h010, 32'hFF00_0000, 0, "EPOCH_LEN zero");
    rd(12'h010, 32'h1, 0, "EPOCH_LEN zero stored as one");
    wr(12'h014, 32'hFFFF_FFFF, 0, "DECAY");
    rd(12'h014, 32'h1F, 0, "DECAY keeps its field");
    wr(12'h01C, 32'hFFFF_FABC, 0, "THROTTLE");
    rd(12'h01C, 32'h0000_0ABC, 0, "THROTTLE keeps its fields");
    check(cfg.acc_low == 4'hC && cfg.match_low == 4'hB && cfg.match_high == 4'hA,
          "cfg throttle fields");
    wr(12'h048, 32'h0000_1F00, 0, "PART_CFG size 31");
    rd(12'h048, 32'h0000_1200, 0, "PART_CFG size clamped to 18");
    wr(12'h058, 32'h0000_0900, 0, "PART_CFG size 9");
    rd(12'h058, 32'h0000_0900, 0, "PART_CFG size 9 kept");

    // XLAT_EN follows the write at the edge that ends its access cycle
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= 12'h004;
    pwdata  <= 32'h0000_0078;
    @(posedge clk);
    penable <= 1'b1;
    #1;
    check(!cfg.xlat_en, "XLAT_EN still clear in the access cycle of its write");
    @(posedge clk);
    #1;
    check(cfg.xlat_en && cfg.mdpf_en && cfg.probe_en && cfg.throttle_en && !cfg.enable,
          "XLAT_EN set from the edge that ends the access cycle");
    check(!pslverr, "CTRL write with XLAT_EN accepted");
    psel    <= 1'b0;
    penable <= 1'b0;
    rd(12'h004, 32'h0000_0078, 0, "CTRL with XLAT_EN");
    wr(12'h004, 32'hFFFF_FFFF, 0, "CTRL all ones");
    rd(12'h004, 32'h0000_007F, 0, "CTRL keeps bits 6:0");
    check(cfg.xlat_en && cfg.enable && cfg.secure_train && cfg.order_ctx, "cfg of CTRL all ones");
    wr(12'h004, 32'h0000_0038, 0, "CTRL back to its reset value");
    rd(12'h004, 32'h0000_0038, 0, "XLAT_EN cleared");
    check(!cfg.xlat_en, "cfg XLAT_EN cleared");
    wr(12'h004, 32'h0000_0040, 0, "XLAT_EN alone");
    rd(12'h004, 32'h0000_0040, 0, "XLAT_EN alone read back");
    check(cfg.xlat_en && !cfg.mdpf_en && !cfg.probe_en && !cfg.throttle_en, "cfg XLAT_EN alone");
    wr(12'h004, 32'h0000_0038, 0, "CTRL restore");

    // Error responses
    wr(12'h000, 32'h1, 1, "ID is read-only");
    wr(12'h020, 32'h1, 1, "STATUS is read-only");
    wr(12'h030, 32'h0, 1, "BUILD is read-only");
    wr(12'h104, 32'h5, 1, "PMU is read-only");
    wr(12'h034, 32'hFFFF_FEFF, 1, "VERSION is read-only");
    rd(12'h034, 32'h0000_0101, 0, "VERSION unchanged by a write");
    wr(12'h1CC, 32'h5, 1, "last PMU counter is read-only");
    rd(12'h1CC, 32'h0, 0, "last PMU counter unchanged by a write");
    rd(12'h038, 32'h0, 1, "unmapped 0x038");
    rd(12'h04C, 32'h0, 1, "unmapped 0x04C");
    for (int n = 52; n < 63; n++) begin
      rd(12'(12'h100 + 4 * n), 32'h0, 1, $sformatf("unmapped counter index %0d", n));
    end
    rd(12'h240, 32'h0, 1, "unmapped 0x240 after the translation counters");
    rd(12'h2FC, 32'h0, 1, "unmapped 0x2FC");
    rd(12'h300, 32'h0, 1, "unmapped 0x300");
    wr(12'h200, 32'h5, 1, "first translation counter is read-only");
    wr(12'h23C, 32'h5, 1, "last translation counter is read-only");
    rd(12'h200, 32'h0, 0, "first translation counter unchanged by a write");
    rd(12'h23C, 32'h0, 0, "last translation counter unchanged by a write");
    wr(12'h1D0, 32'h5, 1, "unmapped 0x1D0 write");
    rd(12'h800, 32'h0, 1, "unmapped 0x800");
    rd(12'h005, 32'h0, 1, "unaligned 0x005");
    rd(12'h035, 32'h0, 1, "unaligned 0x035");
    wr(12'h038, 32'h1, 1, "unmapped write");
    rd(12'h02C, 32'h0, 0, "CMD reads zero");
    rd(12'h1FC, 32'h0, 0, "PMU_CTRL reads zero");
    wr(12'h02C, 32'h0000_0000, 1, "CMD kind 0 refused");
    wr(12'h02C, 32'h0000_000C, 1, "CMD kind 3 refused");

    // Partition programming
    wr(12'h040, 32'hDEAD_BEFF, 0, "PART_BASE_LO[0]");
    wr(12'h044, 32'hFFFF_FABC, 0, "PART_BASE_HI[0]");
    rd(12'h040, 32'hDEAD_BEC0, 0, "PART_BASE_LO[0] low bits read zero");
    rd(12'h044, 32'h0000_0ABC, 0, "PART_BASE_HI[0]");
    check(cfg.part_base[0] == 38'({12'hABC, 32'hDEAD_BEC0} >> 6), "cfg part base is base >> 6");
    clears_before = clears;
    wr(12'h048, 32'h0000_1201, 0, "enable partition 0");
    repeat (2) @(posedge clk);
    check(clears == clears_before + 1, "enabling pulses the filter clear");
    check(cfg.part_en[0], "cfg enable");
    wr(12'h040, 32'h0, 1, "base write refused while enabled");
    wr(12'h044, 32'h0, 1, "base high write refused while enabled");
    wr(12'h048, 32'h0000_0A01, 1, "size change refused while enabled");
    rd(12'h048, 32'h0000_1201, 0, "PART_CFG unchanged");
    wr(12'h048, 32'h0000_1200, 0, "disable allowed");
    wr(12'h048, 32'h0000_1201, 0, "enable again");

    // Flush command with the event path busy
    part_busy <= 4'b0010;
    walks_before = walks;
    wr(12'h02C, 32'h0000_0005, 0, "flush partition 1");
    #1;
    check(fence == 4'b0010, "fence rises with the command");
    rd(12'h020, 32'h0001_0214 | STATUS_XDEGREE_2, 0, "STATUS busy and command busy");
    repeat (10) @(posedge clk);
    check(walks == walks_before, "no walk while the event path is busy");
    wr(12'h02C, 32'h0000_0006, 1, "second command refused");
    wr(12'h050, 32'h1000, 1, "base of a fenced partition refused");
    part_busy <= '0;
    repeat (6) @(posedge clk);
    check(walks == walks_before + 1, "one walk once the event path drains");
    check(walk_cmd.kind == WALK_FLUSH && walk_cmd.part == 2'd1, "walk command");
    clears_before = clears;
    pulse_walk_done();
    @(posedge clk);
    check(fence == 4'b0000, "fence clears at completion");
    @(posedge clk);
    check(clears == clears_before + 1, "flush completion clears the filter");
    rd(12'h024, 32'h0000_0002, 0, "WALK_DONE[1] set");
    check(!irq, "interrupt masked");
    wr(12'h028, 32'h0000_00FF, 0, "IRQ_ENABLE");
    @(posedge clk);
    check(irq, "interrupt raised when enabled");
    wr(12'h024, 32'h0000_0001, 0, "W1C of another bit");
    rd(12'h024, 32'h0000_0002, 0, "WALK_DONE[1] kept");
    wr(12'h024, 32'h0000_0002, 0, "W1C");
    rd(12'h024, 32'h0000_0000, 0, "WALK_DONE[1] cleared");
    check(!irq, "interrupt falls");

    // Invalidate clears the filter at completion
    wr(12'h02C, 32'h0000_000B, 0, "invalidate partition 3");
    repeat (6) @(posedge clk);
    check(walk_cmd.kind == WALK_INVALIDATE && walk_cmd.part == 2'd3, "invalidate walk");
    clears_before = clears;
    pulse_walk_done();
    repeat (2) @(posedge clk);
    check(clears == clears_before + 1, "invalidate completion clears the filter");
    wr(12'h024, 32'hFF, 0, "clear all");

    // Bus error on an enabled partition, behind a command in progress
    walks_before = walks;
    wr(12'h02C, 32'h0000_0004, 0, "flush partition 0");
    repeat (6) @(posedge clk);
    pulse_bus_err(0);
    @(posedge clk);
    check(!cfg.part_en[0], "bus error disables the partition");
    rd(12'h020, 32'h0001_1104 | STATUS_XDEGREE_2, 0, "STATUS error, busy, command busy");
    rd(12'h024, 32'h0000_0010, 0, "BUS_ERR[0] set");
    pulse_walk_done();
    repeat (8) @(posedge clk);
    check(walks == walks_before + 2, "queued invalidate walks after the flush");
    check(walk_cmd.kind == WALK_INVALIDATE && walk_cmd.part == 2'd0, "error invalidate");
    check(fence[0], "partition stays fenced until the invalidate ends");
    wr(12'h048, 32'h0000_1201, 1, "enable refused while fenced");
    pulse_walk_done();
    @(posedge clk);
    check(fence == '0, "fence clears after the invalidate");
    rd(12'h024, 32'h0000_0011, 0, "WALK_DONE[0] and BUS_ERR[0]");
    rd(12'h020, 32'h0000_1004 | STATUS_XDEGREE_2, 0, "error recorded, partition disabled");
    wr(12'h040, 32'h0000_1000, 0, "base writable once disabled and idle");
    clears_before = clears;
    wr(12'h048, 32'h0000_1201, 0, "re-enable");
    rd(12'h020, 32'h0000_0014 | STATUS_XDEGREE_2, 0, "error cleared on enable");
    @(posedge clk);
    check(clears == clears_before + 1, "re-enable clears the filter");
    wr(12'h024, 32'hFF, 0, "clear all");

    // Moving or resizing needs a disabled, idle and clean partition
    wr(12'h068, 32'h0000_1201, 0, "enable partition 2");
    wr(12'h068, 32'h0000_1200, 0, "disable partition 2");
    wr(12'h060, 32'h0000_2000, 1, "base refused after an enable with no invalidate since");
    wr(12'h064, 32'h0000_0001, 1, "base high refused likewise");
    wr(12'h068, 32'h0000_0A00, 1, "size change refused likewise");
    wr(12'h068, 32'h0000_1200, 0, "PART_CFG with the same size accepted");
    wr(12'h02C, 32'h0000_0006, 0, "flush partition 2");
    repeat (6) @(posedge clk);
    pulse_walk_done();
    repeat (2) @(posedge clk);
    wr(12'h060, 32'h0000_2000, 1, "base refused after a flush");
    wr(12'h02C, 32'h0000_000A, 0, "invalidate partition 2");
    wr(12'h060, 32'h0000_2000, 1, "base refused while the invalidate runs");
    repeat (6) @(posedge clk);
    pulse_walk_done();
    repeat (2) @(posedge clk);
    wr(12'h060, 32'h0000_2000, 0, "base accepted after an invalidate of the disabled partition");
    wr(12'h068, 32'h0000_0A00, 0, "size change accepted likewise");
    rd(12'h068, 32'h0000_0A00, 0, "size 10 stored");
    wr(12'h068, 32'h0000_0A01, 0, "enable partition 2 again");
    wr(12'h02C, 32'h0000_000A, 0, "invalidate the enabled partition 2");
    wr(12'h068, 32'h0000_0A01, 0, "writing ENABLE on an enabled partition is no enable");
    repeat (6) @(posedge clk);
    pulse_walk_done();
    repeat (2) @(posedge clk);
    wr(12'h068, 32'h0000_0A00, 0, "disable partition 2");
    wr(12'h060, 32'h0000_4000, 1, "base refused after an invalidate of the enabled partition");
    wr(12'h068, 32'h0000_1200, 1, "size change refused likewise");
    wr(12'h02C, 32'h0000_000A, 0, "invalidate partition 2");
    wr(12'h068, 32'h0000_0A01, 1, "enable refused while its command runs");
    repeat (6) @(posedge clk);
    pulse_walk_done();
    repeat (2) @(posedge clk);
    wr(12'h068, 32'h0000_0A01, 0, "enable accepted once idle");
    wr(12'h068, 32'h0000_0A00, 0, "disable partition 2");
    wr(12'h024, 32'hFF, 0, "clear all");

    // Errors of two partitions in one cycle fence both at the next edge
    walks_before = walks;
    @(posedge clk);
    bus_err <= 4'b1010;
    #1;
    check(drop == '0 && fence == '0, "no partition dropped in the cycle of the errors");
    @(posedge clk);
    bus_err <= '0;
    #1;
    check(drop == 4'b1010 && fence == 4'b1010, "both partitions dropped at the next edge");
    check(!cfg.part_en[1] && !cfg.part_en[3], "both partitions disabled");
    rd(12'h024, 32'h0000_00A0, 0, "BUS_ERR[1] and BUS_ERR[3] set");
    rd(12'h020, 32'h0001_AA14 | STATUS_XDEGREE_2, 0,
       "STATUS error and busy for both partitions");
    repeat (4) @(posedge clk);
    check(walks == walks_before + 1 && walk_cmd.kind == WALK_INVALIDATE && walk_cmd.part == 2'd1,
          "invalidate of partition 1 first");
    pulse_walk_done();
    repeat (6) @(posedge clk);
    check(drop == 4'b1000, "partition 1 released, partition 3 still dropped");
    check(walks == walks_before + 2 && walk_cmd.kind == WALK_INVALIDATE && walk_cmd.part == 2'd3,
          "invalidate of partition 3 next");
    pulse_walk_done();
    @(posedge clk);
    check(drop == '0 && fence == '0, "both invalidates complete");
    rd(12'h024, 32'h0000_00AA, 0, "WALK_DONE and BUS_ERR of both partitions");
    wr(12'h024, 32'hFF, 0, "clear all");
    wr(12'h058, 32'h0000_1201, 0, "enable partition 1 again");
    wr(12'h078, 32'h0000_1201, 0, "enable partition 3 again");
    rd(12'h020, 32'h0000_00B4 | STATUS_XDEGREE_2, 0, "errors cleared on enable");
    wr(12'h058, 32'h0000_1200, 0, "disable partition 1");
    wr(12'h078, 32'h0000_1200, 0, "disable partition 3");

    // Sampled mode and degree in STATUS. BUSY has no metadata-cache term.
    sampled  <= 1'b1;
    degree   <= 3'd1;
    rd(12'h020, 32'h0000_0013 | STATUS_XDEGREE_2, 0, "STATUS with sampled mode at degree 1");
    sampled  <= 1'b0;
    degree   <= 3'd2;
    for (int d = 1; d <= 4; d++) begin
      xdegree <= 3'(d);
      rd(12'h020, 32'h0000_0014 | (32'(d) << 17), 0, $sformatf("STATUS XLAT_DEGREE %0d", d));
    end

    // DEGREE and XLAT_DEGREE are taken in the setup phase of the read
    xdegree <= 3'd1;
    degree  <= 3'd1;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= 12'h020;
    xdegree <= 3'd3;
    degree  <= 3'd4;
    @(posedge clk);
    penable <= 1'b1;
    xdegree <= 3'd4;
    degree  <= 3'd2;
    @(posedge clk);
    check(!pslverr && prdata == 32'h0006_0018,
          $sformatf("STATUS degrees of the setup phase: 0x%08h", prdata));
    psel    <= 1'b0;
    penable <= 1'b0;
    xdegree <= 3'd2;
    degree  <= 3'd2;

    // Counters
    @(posedge clk);
    for (int i = 0; i < 7; i++) begin
      pmu_pfq.issued <= 1'b1;
      pmu_mem.dram_rd_row <= (i % 2) == 0;
      pmu_thr.mode_change <= i == 3;
      pmu_evin.accepted <= 1'b1;
      @(posedge clk);
    end
    pmu_pfq  <= '0;
    pmu_mem  <= '0;
    pmu_thr  <= '0;
    pmu_evin <= '0;
    repeat (3) @(posedge clk);
    rd(12'h100, 32'd7, 0, "EV_ACCEPTED");
    rd(12'h198, 32'd7, 0, "PF_ISSUED");
    rd(12'h1A4, 32'd256, 0, "DRAM_READ_BYTES counts 64 per row");
    rd(12'h1BC, 32'd1, 0, "MODE_CHANGES");
    rd(12'h1A8, 32'd0, 0, "DRAM_WRITE_BYTES untouched");
    wr(12'h1FC, 32'h0, 0, "PMU_CTRL without clear");
    rd(12'h198, 32'd7, 0, "PF_ISSUED kept");
    wr(12'h1FC, 32'h1, 0, "PMU_CTRL clear");
    rd(12'h198, 32'd0, 0, "PF_ISSUED cleared");
    rd(12'h1A4, 32'd0, 0, "DRAM_READ_BYTES cleared");

    // Lines lost at the issue input buffer count as offered and as queue full
    @(posedge clk);
    pmu_pfq.candidate     <= 3'd3;
    pmu_pfq.filt_recent   <= 3'd2;
    pmu_pfq.drop_overflow <= 5'd6;
    @(posedge clk);
    pmu_pfq.candidate     <= 3'd0;
    pmu_pfq.filt_recent   <= 3'd0;
    pmu_pfq.drop_full     <= 3'd2;
    pmu_pfq.drop_overflow <= 5'd16;
    @(posedge clk);
    pmu_pfq <= '0;
    repeat (3) @(posedge clk);
    rd(12'h184, 32'd25, 0, "PF_CANDIDATES with several lines and lost lines");
    rd(12'h188, 32'd2, 0, "PF_RECENT with two lines in one cycle");
    rd(12'h18C, 32'd24, 0, "PF_DROP_FULL with lost lines");

    // Shed new-key trainings count in SHED_TRAIN_NEW alone
    @(posedge clk);
    for (int i = 0; i < 5; i++) begin
      pmu_pctab.access         <= 1'b1;
      pmu_pctab.shed_train_new <= i != 2;
      pmu_pctab.key            <= i == 2;
      pmu_pctab.key_new        <= i == 2;
      @(posedge clk);
    end
    pmu_pctab <= '0;
    repeat (3) @(posedge clk);
    rd(12'h1C8, 32'd4, 0, "SHED_TRAIN_NEW");
    rd(12'h11C, 32'd5, 0, "EV_TRAINED");
    rd(12'h120, 32'd1, 0, "KEYS beside shed new-key trainings");
    rd(12'h124, 32'd1, 0, "KEYS_NEW beside shed new-key trainings");
    wr(12'h1FC, 32'h1, 0, "PMU_CTRL clear");
    rd(12'h1C8, 32'd0, 0, "SHED_TRAIN_NEW cleared");

    // Shed batch triggers count in SHED_BATCH alone
    @(posedge clk);
    for (int i = 0; i < 9; i++) begin
      pmu_pctab.access     <= 1'b1;
      pmu_pctab.shed_batch <= i inside {0, 1, 2, 5, 8};
      @(posedge clk);
    end
    pmu_pctab <= '0;
    repeat (3) @(posedge clk);
    rd(12'h1CC, 32'd5, 0, "SHED_BATCH");
    rd(12'h11C, 32'd9, 0, "EV_TRAINED beside shed batches");
    rd(12'h180, 32'd0, 0, "BATCHES untouched by shed batches");
    rd(12'h110, 32'd0, 0, "SHED_PREDICT untouched by shed batches");
    rd(12'h1C0, 32'd0, 0, "SHED_TRAIN untouched by shed batches");
    rd(12'h1C8, 32'd0, 0, "SHED_TRAIN_NEW untouched by shed batches");
    wr(12'h1FC, 32'h0, 0, "PMU_CTRL without clear");
    rd(12'h1CC, 32'd5, 0, "SHED_BATCH kept");
    wr(12'h1FC, 32'h1, 0, "PMU_CTRL clear");
    rd(12'h1CC, 32'd0, 0, "SHED_BATCH cleared");
    @(posedge clk);
    pmu_pctab.shed_batch <= 1'b1;
    repeat (2) @(posedge clk);
    pmu_pctab.shed_batch <= 1'b0;
    repeat (3) @(posedge clk);
    rd(12'h1CC, 32'd2, 0, "SHED_BATCH counts again after the clear");

    // Translation counters, one source field at a time
    wr(12'h1FC, 32'h1, 0, "PMU_CTRL clear before the translation counters");
    foreach (expected[n]) expected[n] = 0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      @(posedge clk);
      for (int i = 0; i < 12; i++) begin
        drive_source(source, (i == 0) ? source_max(source) : $urandom_range(source_max(source)));
        @(posedge clk);
      end
      idle_sources();
      repeat (3) @(posedge clk);
      check_counters($sformatf("source %0d alone", source));
    end

    // Every source in every cycle
    @(posedge clk);
    for (int i = 0; i < 40; i++) begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        drive_source(source, $urandom_range(source_max(source)));
      end
      @(posedge clk);
    end
    idle_sources();
    repeat (3) @(posedge clk);
    check_counters("all sources together");
    for (int n = 64; n < 80; n++) begin
      check(expected[n] != 0, $sformatf("counter %0d was exercised", n));
    end

    wr(12'h1FC, 32'h0, 0, "PMU_CTRL without clear");
    check_counters("translation counters kept");
    wr(12'h1FC, 32'h1, 0, "PMU_CTRL clear");
    foreach (expected[n]) expected[n] = 0;
    check_counters("translation counters cleared");
    @(posedge clk);
    drive_source(16, 2);
    drive_source(17, 1);
    @(posedge clk);
    idle_sources();
    repeat (3) @(posedge clk);
    rd(12'h23C, 32'd3, 0, "XLAT_SHARE_SHED takes two sheds and a drop in one cycle");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
