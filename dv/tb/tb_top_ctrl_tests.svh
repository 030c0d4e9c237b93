// Counter, interrupt, injection and reset tests

// Run the named control test, found stays low for other names
task automatic run_ctrl_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
