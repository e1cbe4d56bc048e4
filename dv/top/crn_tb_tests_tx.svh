// Transmit, ARQ and statistics tests

// Run one test of this group if the name is one of its tests
task automatic run_test_tx(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
