// ============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Shared definitions
// ms_defs.vh is included in every module body, so each module carries the
// whole set of MS_ localparams and uses only a few of them. Verilator reports
// them against the including file, so the waiver matches the names.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MS_*'"
