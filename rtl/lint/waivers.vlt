`verilator_config
// The clock gate model holds its enable in a latch, as the cell does.
lint_off -rule LATCH -file "*/wry_clk_gate.sv"
lint_off -rule COMBDLY -file "*/wry_clk_gate.sv"
