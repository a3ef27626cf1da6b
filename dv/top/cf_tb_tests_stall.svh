// Tag pipeline stall and protocol-model tests.

// DISPATCH
task automatic run_stall_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
