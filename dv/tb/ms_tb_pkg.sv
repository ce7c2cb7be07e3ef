// ============================================================================
// ms_tb_pkg.sv : top-level testbench classes
// ============================================================================

package ms_tb_pkg;

  `include "ms_defs.vh"
  `include "ms_model_dpi.svh"

  // --------------------------------------------------------------------------
  // Verdict counters
  // --------------------------------------------------------------------------
  int unsigned tb_errors = 0;
  longint unsigned tb_checks = 0;
  int unsigned tb_error_limit = 30;

  function automatic void tb_fail(string message);
    tb_errors++;
    $error("%s", message);
    if (tb_errors >= tb_error_limit) begin
      $display("too many errors");
      $display("TEST FAILED");
      $fatal(1, "stopping after %0d errors", tb_errors);
    end
  endfunction

  function automatic void tb_check(bit condition, string message);
    tb_checks++;
    if (!condition) tb_fail(message);
  endfunction

  function automatic void tb_count(int checks);
    tb_checks += longint'(checks);
  endfunction

  `include "ms_tb_memory.svh"
  `include "ms_tb_job.svh"
  `include "ms_tb_apb.svh"
  `include "ms_tb_error_log.svh"
  `include "ms_tb_software.svh"
  `include "ms_tb_scoreboard.svh"
  `include "ms_tb_frames.svh"
  `include "ms_tb_iter_scoreboard.svh"
  `include "ms_tb_case.svh"

endpackage
