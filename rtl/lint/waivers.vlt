`verilator_config
// The clock gate model holds its enable in a latch, as the cell does.
lint_off -rule LATCH -file "*/wry_clk_gate.sv"
lint_off -rule COMBDLY -file "*/wry_clk_gate.sv"
// The synchronizer's last stage is the block reset, so its flops feed
// asynchronous resets by design.
lint_off -rule SYNCASYNCNET -file "*/wry_rst_sync.sv"
