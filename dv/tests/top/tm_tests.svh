// =============================================================================
// tm_tests.svh : transparent march runs and signatures
// =============================================================================

task automatic run_tm_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 3 || name.substr(0, 2) != "tm_") begin
    known = 1'b0;
    return;
  end
  case (name)
    default: known = 1'b0;
  endcase
endtask

task automatic dispatch_tm(input string name, output bit known);
  /* verilator no_inline_task */
  run_tm_test(name, known);
endtask
