// Receive link tests: switches, slips, loss and relock, line gaps

// Run the named link test, found stays low for other names
task automatic run_link_test(string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
