`verilator_config
// The RAM model's random read data on a read-write collision is built in
// 32-bit words and truncated to the array width.
lint_off -rule WIDTHTRUNC -file "*/wry_ram_1r1w.sv"
