`verilator_config
// Waivers for Verilator -Wall, each with its reason

// Packed message structs carry every field of a message; each consumer reads
// only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*" -match "*Bits of signal are not used*"
