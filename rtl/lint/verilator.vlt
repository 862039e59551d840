// =============================================================================
// lint/verilator.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Package constants
// The package serves both builds, the register map and the software header, so
// every build leaves some of its parameters unused.
lint_off -rule UNUSEDPARAM -file "*/spb_pkg.sv"

// GF multiplier
// The leading coefficient of the field polynomial follows from the field size,
// so bit 8 of the polynomial port is never read.
lint_off -rule UNUSEDSIGNAL -file "*/spb_gf_mul.sv" -match "*'poly'*"

// Engine configuration
// The engines take the whole engine configuration and read only the fields
// their step needs (the VN engine never reads the field or the budget).
lint_off -rule UNUSEDSIGNAL -file "*/spb_vn_engine.sv" -match "*'in_cfg'*"
