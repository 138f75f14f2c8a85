// =============================================================================
// tmctl_tests.svh : transparent run control, aborts and refusals
// =============================================================================

task automatic run_tmctl_test(input string name, output bit known);
  /* verilator no_inline_task */
  known = 1'b1;
  if (name.len() < 6 || name.substr(0, 5) != "tmctl_") begin
    known = 1'b0;
    return;
  end
  case (name)
    default: known = 1'b0;
  endcase
endtask

task automatic dispatch_tmctl(input string name, output bit known);
  /* verilator no_inline_task */
  run_tmctl_test(name, known);
endtask
