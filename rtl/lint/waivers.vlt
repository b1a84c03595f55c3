// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package serves all four builds, so each build leaves some constants,
// types and fields unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/pk_pkg.sv"
