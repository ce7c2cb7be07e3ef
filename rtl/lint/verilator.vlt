// ============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Shared definitions
// ms_defs.vh is included in every module body, so each module carries the
// whole set of MS_ localparams and uses only a few of them. Verilator reports
// them against the including file, so the waiver matches the names.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'MS_*'"

// ms_span
// The search reads the diagonal, off-diagonal, reciprocal and shift fields
// of the R record and passes on only the fields of ms_llr, so the noise
// word's sigma and the spare bits go unread.
lint_off -rule UNUSEDSIGNAL -file "*/ms_span.v" -match "*'rot_vec_r'*"

// ms_llr
// The slot descriptors hold fields for other units, and the uplink build
// leaves the a-priori input unconnected inside.
lint_off -rule UNUSEDSIGNAL -file "*/ms_llr.v" -match "*'regs_slot_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*/ms_llr.v" -match "*'apri_vec_llr'*"
// Only the a-priori term of the iterative build follows the leaf stages.
lint_off -rule UNUSEDSIGNAL -file "*/ms_llr.v" -match "*'llr_valid_s*'*"
lint_off -rule UNUSEDSIGNAL -file "*/ms_llr.v" -match "*'llr_group_s*'*"
// Rounding the MMSE bias drops the low bits of its product.
lint_off -rule UNUSEDSIGNAL -file "*/ms_llr_metric.v" -match "*'bias_product'*"

// Macro models
// The simulation models of the ASAP7 macros hold one module per macro name
// in one file, and are read only by the lint of the macro-mapped build.
lint_off -rule DECLFILENAME -file "*/asap7_macros.v"
