// =============================================================================
// wry_csr.sv : APB4 registers, PMU counters and interrupts
// =============================================================================

module wry_csr
  import wry_pkg::*;
#(
    parameter bit MDPF_EN  = 1'b1,
    parameter bit THIN_EN  = 1'b1,
    parameter bit DECAY_EN = 1'b1,
    parameter bit PROBE_EN = 1'b1,
    parameter bit VOTE_EN  = 1'b1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic           [        11:0] paddr_i,
    input  logic           [        31:0] pwdata_i,
    // Writes always update whole registers and protection is not checked.
    // verilator lint_off UNUSEDSIGNAL
    input  logic           [         3:0] pstrb_i,
    input  logic           [         2:0] pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          pready_o,
    output logic           [        31:0] prdata_o,
    output logic                          pslverr_o,
    output logic                          irq_o,
    output wry_cfg_t                      cfg_o,
    input  logic                          sampled_i,
    input  logic           [         2:0] degree_i,
    input  logic           [         2:0] xdegree_i,
    output logic           [NUM_PART-1:0] part_fence_o,
    output logic           [NUM_PART-1:0] part_drop_o,
    input  logic           [NUM_PART-1:0] part_busy_i,
    output logic                          flt_clear_o,
    output logic                          method_load_o,
    output logic                          walk_valid_o,
    output wry_walk_cmd_t                 walk_cmd_o,
    input  logic                          walk_done_i,
    input  logic           [NUM_PART-1:0] bus_err_i,
    input  wry_pmu_evin_t                 pmu_evin_i,
    input  wry_pmu_pctab_t                pmu_pctab_i,
    input  wry_pmu_mdc_t                  pmu_mdc_i,
    input  wry_pmu_upd_t                  pmu_upd_i,
    input  wry_pmu_pred_t                 pmu_pred_i,
    input  wry_pmu_pfq_t                  pmu_pfq_i,
    input  wry_pmu_mem_t                  pmu_mem_i,
    input  wry_pmu_thr_t                  pmu_thr_i
);

  `include "wry_assert.svh"

  // ===========================================================================
  // Map
  // ===========================================================================
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_METHOD = 12'h008;
  localparam logic [11:0] ADDR_FILTER = 12'h00C;
  localparam logic [11:0] ADDR_EPOCH_LEN = 12'h010;
  localparam logic [11:0] ADDR_DECAY = 12'h014;
  localparam logic [11:0] ADDR_ISSUE = 12'h018;
  localparam logic [11:0] ADDR_THROTTLE = 12'h01C;
  localparam logic [11:0] ADDR_STATUS = 12'h020;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h024;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h028;
  localparam logic [11:0] ADDR_CMD = 12'h02C;
  localparam logic [11:0] ADDR_BUILD = 12'h030;
  localparam logic [11:0] ADDR_VERSION = 12'h034;
  localparam logic [11:0] ADDR_PMU_CTRL = 12'h1FC;

  // Partition blocks at 0x040 + 0x10 * p, PMU counters at 0x100 + 4 * n
  localparam logic [5:0] PART_REGION = 6'h01;
  localparam logic [1:0] PART_BASE_LO = 2'd0;
  localparam logic [1:0] PART_BASE_HI = 2'd1;
  localparam logic [1:0] PART_CFG = 2'd2;
  localparam logic [3:0] PMU_REGION = 4'h1;
  localparam logic [3:0] XLAT_PMU_REGION = 4'h2;
  localparam int unsigned DATA_COUNTERS = 52;
  localparam int unsigned XLAT_COUNTERS = 16;
  localparam int unsigned NUM_COUNTERS = 80;
  localparam int unsigned COUNTER_W = 32;

  localparam logic [31:0] ID_VALUE = 32'h5752_5950;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd1;

  // Reset values
  localparam logic [6:0] CTRL_RESET = 7'h38;
  localparam logic [15:0] ROTATE_RESET = 16'h2000;
  localparam logic [23:0] EPOCH_RESET = 24'h00_4000;
  localparam logic [4:0] SHIFT_RESET = 5'd6;
  localparam logic [4:0] SIZE_RESET = 5'd18;

  // Field ranges
  localparam int unsigned HIST_MAX = 8;
  localparam int unsigned SPARSITY_MAX = 15;
  localparam int unsigned BATCH_MAX = 4;
  localparam int unsigned DEGREE_MAX = 4;
  localparam int unsigned PRUNE_MAX = ROW_ENTRIES;
  localparam int unsigned SIZE_MAX = ROW_IDX_W;

  localparam int unsigned BASE_LO_W = 26;
  localparam int unsigned BASE_HI_W = ROW_ADDR_W - BASE_LO_W;
  localparam int unsigned IRQ_W = 2 * NUM_PART;
  localparam int unsigned IRQ_IDX_W = $clog2(IRQ_W);
  localparam int unsigned SETTLE_CYCLES = 2;

  function automatic logic [31:0] clamp(input logic [31:0] value, input int unsigned min,
                                        input int unsigned max);
    if (value < min) begin
      clamp = min;
    end else if (value > max) begin
      clamp = max;
    end else begin
      clamp = value;
    end
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic      [            6:0]                 ctrl_q;
  logic      [            3:0]                 hist_q;
  logic      [            3:0]                 sparsity_q;
  logic      [            2:0]                 batch_q;
  logic      [            2:0]                 degree_q;
  logic      [            2:0]                 thin_frac_q;
  logic      [            3:0]                 prune_limit_q;
  logic      [           15:0]                 rotate_q;
  logic      [EPOCH_CNT_W-1:0]                 epoch_len_q;
  logic      [            4:0]                 decay_shift_q;
  logic      [   CREDIT_W-1:0]                 credits_q;
  logic      [            7:0]                 stale_limit_q;
  logic      [            7:0]                 mdpf_wait_q;
  logic      [            3:0]                 acc_low_q;
  logic      [            3:0]                 match_low_q;
  logic      [            3:0]                 match_high_q;
  logic      [      IRQ_W-1:0]                 irq_status_q;
  logic      [      IRQ_W-1:0]                 irq_enable_q;
  logic      [   NUM_PART-1:0][ROW_ADDR_W-1:0] part_base_q;
  logic      [   NUM_PART-1:0][           4:0] part_size_q;
  logic      [   NUM_PART-1:0]                 part_en_q;
  logic      [   NUM_PART-1:0]                 part_err_q;
  logic      [   NUM_PART-1:0]                 fence_q;
  logic      [   NUM_PART-1:0]                 drop_q;
  logic      [   NUM_PART-1:0]                 clean_q;
  logic                                        apb_ready_q;

  // Command in progress and invalidates queued behind it
  logic                                        cmd_active_q;
  wry_walk_e                                   cmd_kind_q;
  logic      [     PART_W-1:0]                 cmd_part_q;
  logic                                        cmd_walked_q;
  logic      [            1:0]                 cmd_settle_q;
  logic      [   NUM_PART-1:0]                 err_pending_q;

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic                                        access;
  logic                                        wr;
  logic                                        aligned;
  logic                                        in_part;
  logic      [     PART_W-1:0]                 part_sel;
  logic      [            1:0]                 part_reg;
  logic                                        in_pmu;
  logic      [            6:0]                 pmu_sel;
  logic                                        mapped;
  logic                                        read_only;

  assign access   = psel_i && penable_i;
  assign aligned  = paddr_i[1:0] == 2'b00;
  assign in_part  = paddr_i[11:6] == PART_REGION;
  assign part_sel = paddr_i[5:4];
  assign part_reg = paddr_i[3:2];
  assign in_pmu   = ((paddr_i[11:8] == PMU_REGION) && (paddr_i[7:2] < 6'(DATA_COUNTERS))) ||
                    ((paddr_i[11:8] == XLAT_PMU_REGION) && (paddr_i[7:2] < 6'(XLAT_COUNTERS)));

  // Counter 64 + k sits at 0x200 + 4 k, so bit 9 of the address is bit 6 of
  // the index.
  assign pmu_sel  = {paddr_i[9], paddr_i[7:2]};

  always_comb begin
    mapped    = 1'b0;
    read_only = 1'b0;
    if (aligned) begin
      unique case (paddr_i)
        ADDR_ID, ADDR_STATUS, ADDR_BUILD, ADDR_VERSION: begin
          mapped    = 1'b1;
          read_only = 1'b1;
        end
        ADDR_CTRL, ADDR_METHOD, ADDR_FILTER, ADDR_EPOCH_LEN, ADDR_DECAY, ADDR_ISSUE,
        ADDR_THROTTLE, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_CMD, ADDR_PMU_CTRL: begin
          mapped = 1'b1;
        end
        default: begin
          if (in_part) begin
            mapped = part_reg != 2'd3;
          end else if (in_pmu) begin
            mapped    = 1'b1;
            read_only = 1'b1;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Write checks
  // ===========================================================================
  logic                cmd_busy;
  logic [NUM_PART-1:0] part_idle;
  logic [         4:0] new_size;
  logic                cmd_kind_ok;
  logic                refused;

  assign cmd_busy = cmd_active_q || (err_pending_q != '0);

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      part_idle[p] = !fence_q[p] && !err_pending_q[p] &&
                     !(cmd_active_q && (cmd_part_q == PART_W'(p)));
    end
  end

  assign new_size    = 5'(clamp(32'(pwdata_i[12:8]), 0, SIZE_MAX));
  assign cmd_kind_ok = (pwdata_i[3:2] == WALK_FLUSH) || (pwdata_i[3:2] == WALK_INVALIDATE);

  always_comb begin
    refused = 1'b0;
    if (read_only) begin
      refused = 1'b1;
    end else if (paddr_i == ADDR_CMD) begin
      refused = cmd_busy || !cmd_kind_ok;
    end else if (in_part && (part_reg == PART_BASE_LO || part_reg == PART_BASE_HI)) begin
      refused = part_en_q[part_sel] || !part_idle[part_sel] || !clean_q[part_sel];
    end else if (in_part && (part_reg == PART_CFG)) begin
      // Disabling is always allowed. A size change needs a disabled, idle and
      // clean partition, and enabling needs an idle one.
      if ((new_size != part_size_q[part_sel]) &&
          (part_en_q[part_sel] || !part_idle[part_sel] || !clean_q[part_sel])) begin
        refused = 1'b1;
      end
      if (pwdata_i[0] && !part_en_q[part_sel] && !part_idle[part_sel]) begin
        refused = 1'b1;
      end
    end
  end

  logic wr_ok;

  assign wr    = access && pwrite_i;
  assign wr_ok = wr && mapped && !refused && apb_ready_q;

  // The port answers as in reset up to the edge at which ev_ready_o rises,
  // one edge after the synchronized reset is released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
    end
  end

  assign pready_o  = 1'b1;
  assign pslverr_o = access && (!apb_ready_q || !mapped || (pwrite_i && refused));

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q        <= CTRL_RESET;
      hist_q        <= 4'd4;
      sparsity_q    <= 4'd4;
      batch_q       <= 3'd2;
      degree_q      <= 3'd2;
      thin_frac_q   <= 3'd2;
      prune_limit_q <= 4'd4;
      rotate_q      <= ROTATE_RESET;
      epoch_len_q   <= EPOCH_RESET;
      decay_shift_q <= SHIFT_RESET;
      credits_q     <= 5'd16;
      stale_limit_q <= 8'd64;
      mdpf_wait_q   <= 8'd16;
      acc_low_q     <= 4'd2;
      match_low_q   <= 4'd1;
      match_high_q  <= 4'd3;
      irq_enable_q  <= '0;
      part_base_q   <= '0;
      part_size_q   <= {NUM_PART{SIZE_RESET}};
    end else if (wr_ok) begin
      unique case (paddr_i)
        ADDR_CTRL:       ctrl_q <= pwdata_i[6:0];
        ADDR_METHOD: begin
          hist_q        <= 4'(clamp(32'(pwdata_i[3:0]), 1, HIST_MAX));
          sparsity_q    <= 4'(clamp(32'(pwdata_i[7:4]), 1, SPARSITY_MAX));
          batch_q       <= 3'(clamp(32'(pwdata_i[10:8]), 1, BATCH_MAX));
          degree_q      <= 3'(clamp(32'(pwdata_i[14:12]), 1, DEGREE_MAX));
          thin_frac_q   <= pwdata_i[18:16];
          prune_limit_q <= 4'(clamp(32'(pwdata_i[23:20]), 1, PRUNE_MAX));
        end
        // A zero count or length would never end a rotation or an epoch,
        // so it is stored as one.
        ADDR_FILTER:     rotate_q <= 16'(clamp(32'(pwdata_i[15:0]), 1, 16'hFFFF));
        ADDR_EPOCH_LEN:  epoch_len_q <= 24'(clamp(32'(pwdata_i[23:0]), 1, 24'hFF_FFFF));
        ADDR_DECAY:      decay_shift_q <= pwdata_i[4:0];
        ADDR_ISSUE: begin
          credits_q     <= 5'(clamp(32'(pwdata_i[4:0]), 1, 31));
          stale_limit_q <= pwdata_i[15:8];
          mdpf_wait_q   <= 8'(clamp(32'(pwdata_i[23:16]), 1, 255));
        end
        ADDR_THROTTLE: begin
          acc_low_q    <= pwdata_i[3:0];
          match_low_q  <= pwdata_i[7:4];
          match_high_q <= pwdata_i[11:8];
        end
        ADDR_IRQ_ENABLE: irq_enable_q <= pwdata_i[IRQ_W-1:0];
        default: begin
          if (in_part && (part_reg == PART_BASE_LO)) begin
            part_base_q[part_sel][BASE_LO_W-1:0] <= pwdata_i[31:6];
          end
          if (in_part && (part_reg == PART_BASE_HI)) begin
            part_base_q[part_sel][ROW_ADDR_W-1:BASE_LO_W] <= pwdata_i[BASE_HI_W-1:0];
          end
          if (in_part && (part_reg == PART_CFG)) begin
            part_size_q[part_sel] <= new_size;
          end
        end
      endcase
    end
  end

  always_comb begin
    cfg_o              = '0;
    cfg_o.enable       = ctrl_q[0];
    cfg_o.secure_train = ctrl_q[1];
    cfg_o.order_ctx    = ctrl_q[2];
    cfg_o.mdpf_en      = ctrl_q[3];
    cfg_o.probe_en     = ctrl_q[4];
    cfg_o.throttle_en  = ctrl_q[5];
    cfg_o.xlat_en      = ctrl_q[6];
    cfg_o.hist         = hist_q;
    cfg_o.sparsity     = sparsity_q;
    cfg_o.batch        = batch_q;
    cfg_o.degree       = degree_q;
    cfg_o.thin_frac    = thin_frac_q;
    cfg_o.prune_limit  = prune_limit_q;
    cfg_o.rotate_count = rotate_q;
    cfg_o.epoch_len    = epoch_len_q;
    cfg_o.decay_shift  = decay_shift_q;
    cfg_o.credits      = credits_q;
    cfg_o.stale_limit  = stale_limit_q;
    cfg_o.mdpf_wait    = mdpf_wait_q;
    cfg_o.acc_low      = acc_low_q;
    cfg_o.match_low    = match_low_q;
    cfg_o.match_high   = match_high_q;
    cfg_o.part_en      = part_en_q;
    cfg_o.part_base    = part_base_q;
    cfg_o.part_size    = part_size_q;
  end

  // ===========================================================================
  // Partition enables, commands and errors
  // ===========================================================================
  logic                cmd_write;
  logic                err_start;
  logic [  PART_W-1:0] err_part;
  logic                walk_issue;
  logic                walk_end;
  logic [NUM_PART-1:0] enable_write;
  logic [NUM_PART-1:0] enable_rise;
  logic [NUM_PART-1:0] err_hit;
  logic [NUM_PART-1:0] err_covered;

  assign cmd_write = wr_ok && (paddr_i == ADDR_CMD);

  always_comb begin
    err_part = '0;
    for (int p = NUM_PART - 1; p >= 0; p--) begin
      if (err_pending_q[p]) err_part = PART_W'(p);
    end
  end

  assign err_start = !cmd_active_q && (err_pending_q != '0);
  assign walk_issue = cmd_active_q && !cmd_walked_q &&
                      (cmd_settle_q == 2'(SETTLE_CYCLES)) && !part_busy_i[cmd_part_q];
  assign walk_end = cmd_active_q && cmd_walked_q && walk_done_i;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      enable_write[p] = wr_ok && in_part && (part_reg == PART_CFG) && (part_sel == PART_W'(p));
      enable_rise[p]  = enable_write[p] && pwdata_i[0] && !part_en_q[p];
      err_hit[p]      = bus_err_i[p];

      // An error on a partition whose invalidate has not started its walk
      // yet needs no second invalidate.
      err_covered[p]  = cmd_active_q && !cmd_walked_q && (cmd_kind_q == WALK_INVALIDATE) &&
                        (cmd_part_q == PART_W'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_active_q  <= 1'b0;
      cmd_kind_q    <= WALK_NONE;
      cmd_part_q    <= '0;
      cmd_walked_q  <= 1'b0;
      cmd_settle_q  <= '0;
      err_pending_q <= '0;
      fence_q       <= '0;
      drop_q        <= '0;
      part_en_q     <= '0;
      part_err_q    <= '0;
      walk_valid_o  <= 1'b0;
      walk_cmd_o    <= '0;
      flt_clear_o   <= 1'b0;
      method_load_o <= 1'b0;
      clean_q       <= '1;
    end else begin
      walk_valid_o  <= walk_issue;
      flt_clear_o   <= (enable_rise != '0) || walk_end;

      // Every METHOD write reloads the degree, even with unchanged values.
      method_load_o <= wr_ok && (paddr_i == ADDR_METHOD);

      if (cmd_active_q && (cmd_settle_q != 2'(SETTLE_CYCLES))) begin
        cmd_settle_q <= cmd_settle_q + 1'b1;
      end
      if (walk_issue) begin
        cmd_walked_q <= 1'b1;
        walk_cmd_o   <= '{kind: cmd_kind_q, part: cmd_part_q};
      end

      // Completion. An invalidate that ends on a disabled partition leaves it
      // with no row cached or in flight.
      if (walk_end) begin
        cmd_active_q        <= 1'b0;
        fence_q[cmd_part_q] <= err_pending_q[cmd_part_q];
        drop_q[cmd_part_q]  <= err_pending_q[cmd_part_q];
        if ((cmd_kind_q == WALK_INVALIDATE) && !part_en_q[cmd_part_q]) begin
          clean_q[cmd_part_q] <= 1'b1;
        end
      end

      // Software command, or a queued invalidate
      if (cmd_write) begin
        cmd_active_q           <= 1'b1;
        cmd_kind_q             <= wry_walk_e'(pwdata_i[3:2]);
        cmd_part_q             <= pwdata_i[1:0];
        cmd_walked_q           <= 1'b0;
        cmd_settle_q           <= '0;
        fence_q[pwdata_i[1:0]] <= 1'b1;
        if (wry_walk_e'(pwdata_i[3:2]) == WALK_INVALIDATE) begin
          drop_q[pwdata_i[1:0]] <= 1'b1;
        end
      end else if (err_start) begin
        cmd_active_q            <= 1'b1;
        cmd_kind_q              <= WALK_INVALIDATE;
        cmd_part_q              <= err_part;
        cmd_walked_q            <= 1'b0;
        cmd_settle_q            <= '0;
        err_pending_q[err_part] <= 1'b0;
      end

      // Enables, then errors, which win
      for (int p = 0; p < NUM_PART; p++) begin
        if (enable_write[p]) begin
          part_en_q[p] <= pwdata_i[0];
        end
        if (enable_rise[p]) begin
          part_err_q[p] <= 1'b0;
          clean_q[p]    <= 1'b0;
        end
        if (err_hit[p]) begin
          part_en_q[p]  <= 1'b0;
          part_err_q[p] <= 1'b1;
          fence_q[p]    <= 1'b1;
          drop_q[p]     <= 1'b1;
          if (!err_covered[p]) begin
            err_pending_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  // Rows of a partition being invalidated are discarded rather than written
  // back, from the cycle after the command or the error response on.
  assign part_fence_o = fence_q;
  assign part_drop_o  = drop_q;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    if (walk_end) begin
      irq_set[IRQ_IDX_W'(cmd_part_q)] = 1'b1;
    end
    irq_set[IRQ_W-1:NUM_PART] = bus_err_i;
  end

  assign irq_clear = (wr_ok && (paddr_i == ADDR_IRQ_STATUS)) ? pwdata_i[IRQ_W-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ===========================================================================
  // Counters
  // ===========================================================================
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] count;
  logic                                   pmu_clear;

  assign pmu_clear = wr_ok && (paddr_i == ADDR_PMU_CTRL) && pwdata_i[0];

  wry_csr_pmu #(
      .NUM_COUNTERS(NUM_COUNTERS),
      .COUNTER_W   (COUNTER_W)
  ) u_pmu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (pmu_clear),
      .pmu_evin_i (pmu_evin_i),
      .pmu_pctab_i(pmu_pctab_i),
      .pmu_mdc_i  (pmu_mdc_i),
      .pmu_upd_i  (pmu_upd_i),
      .pmu_pred_i (pmu_pred_i),
      .pmu_pfq_i  (pmu_pfq_i),
      .pmu_mem_i  (pmu_mem_i),
      .pmu_thr_i  (pmu_thr_i),
      .count_o    (count)
  );

  // ===========================================================================
  // Read data, registered in the setup phase
  // ===========================================================================
  logic [        31:0] rdata;
  logic [NUM_PART-1:0] status_busy;

  always_comb begin
    for (int p = 0; p < NUM_PART; p++) begin
      status_busy[p] = fence_q[p] || (cmd_active_q && (cmd_part_q == PART_W'(p)));
    end
  end

  always_comb begin
    rdata = '0;
    if (aligned) begin
      unique case (paddr_i)
        ADDR_ID:         rdata = ID_VALUE;
        ADDR_CTRL:       rdata = 32'(ctrl_q);
        ADDR_METHOD: begin
          rdata = {
            8'd0,
            prune_limit_q,
            1'b0,
            thin_frac_q,
            1'b0,
            degree_q,
            1'b0,
            batch_q,
            sparsity_q,
            hist_q
          };
        end
        ADDR_FILTER:     rdata = 32'(rotate_q);
        ADDR_EPOCH_LEN:  rdata = 32'(epoch_len_q);
        ADDR_DECAY:      rdata = 32'(decay_shift_q);
        ADDR_ISSUE:      rdata = {8'd0, mdpf_wait_q, stale_limit_q, 3'd0, credits_q};
        ADDR_THROTTLE:   rdata = {20'd0, match_high_q, match_low_q, acc_low_q};
        ADDR_STATUS: begin
          rdata = {
            12'd0,
            xdegree_i,
            cmd_busy,
            part_err_q,
            status_busy,
            part_en_q,
            degree_i,
            sampled_i
          };
        end
        ADDR_IRQ_STATUS: rdata = 32'(irq_status_q);
        ADDR_IRQ_ENABLE: rdata = 32'(irq_enable_q);
        ADDR_BUILD:      rdata = {27'd0, VOTE_EN, PROBE_EN, DECAY_EN, THIN_EN, MDPF_EN};
        ADDR_VERSION:    rdata = {16'd0, VERSION_MAJOR, VERSION_MINOR};
        default: begin
          if (in_part) begin
            unique case (part_reg)
              PART_BASE_LO: rdata = {part_base_q[part_sel][BASE_LO_W-1:0], 6'd0};
              PART_BASE_HI: rdata = 32'(part_base_q[part_sel][ROW_ADDR_W-1:BASE_LO_W]);
              PART_CFG:     rdata = {19'd0, part_size_q[part_sel], 7'd0, part_en_q[part_sel]};
              default:      rdata = '0;
            endcase
          end else if (in_pmu) begin
            rdata = count[pmu_sel];
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_o <= '0;
    end else if (psel_i && !penable_i) begin
      prdata_o <= rdata;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `WRY_ASSERT(csr_walk_done_expected, walk_done_i |-> (cmd_active_q && cmd_walked_q))
  `WRY_ASSERT(csr_walk_pulse, walk_valid_o |=> !walk_valid_o)
  `WRY_ASSERT(csr_cmd_fenced, cmd_active_q |-> fence_q[cmd_part_q])
  `WRY_ASSERT(csr_err_fenced, (err_pending_q & ~fence_q) == '0)
  `WRY_ASSERT(csr_drop_fenced, (drop_q & ~fence_q) == '0)
  `WRY_ASSERT(csr_cmd_kind,
              cmd_active_q |-> (cmd_kind_q == WALK_FLUSH || cmd_kind_q == WALK_INVALIDATE))
  `WRY_ASSERT(csr_clean_disabled, (clean_q & part_en_q) == '0)

  // APB requester
  `WRY_ASSERT(csr_apb_enable_selected, penable_i |-> psel_i)
  `WRY_ASSERT(csr_apb_setup_then_access, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `WRY_ASSERT(csr_apb_address_held, (psel_i && !penable_i) |=> $stable({paddr_i, pwrite_i}))
  `WRY_ASSERT(csr_apb_write_data_held, (psel_i && !penable_i && pwrite_i) |=> $stable(pwdata_i))
  `WRY_ASSERT(csr_apb_one_access_cycle, (psel_i && penable_i) |=> !penable_i)

endmodule
