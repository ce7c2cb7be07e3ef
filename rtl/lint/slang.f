// ============================================================================
// slang.f : slang lint waivers
// ============================================================================

// Shared definitions
// ms_defs.vh is included in every module body, so each module carries the
// whole set of localparams and uses only a few of them. The file holds
// nothing but localparams, and slang can only waive a whole file.
--suppress-warnings ../include/ms_defs.vh

// Arithmetic width mismatch
// Index arithmetic mixes integer localparams with sized vectors, and
// products take operands of different widths on purpose. Verilator -Wall
// checks every width of the same code, so slang's copy of the check is off.
-Wno-arith-op-mismatch
