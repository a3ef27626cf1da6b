// Random profile tests.

// DISPATCH
task automatic run_random_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
