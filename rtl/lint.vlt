`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Packed message structs carry every field of a message; each consumer reads
// only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of signal are not used*"

// The large build's defaults in bmj_pkg are overridden by rtl/bmj_small.f, and
// the published pipeline latencies are sums that no single unit reads
lint_off -rule UNUSEDPARAM -file "*/bmj_pkg.sv" -match "*LARGE_*"
lint_off -rule UNUSEDPARAM -file "*/bmj_pkg.sv" -match "*RX_EVENT_DELAY*"
