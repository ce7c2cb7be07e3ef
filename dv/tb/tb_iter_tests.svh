// ============================================================================
// tb_iter_tests.svh : test sequences of the iterative build
// ============================================================================

task automatic iter_test(string name);
  case (name)
    default: tb_fail($sformatf("unknown test %s", name));
  endcase
endtask
