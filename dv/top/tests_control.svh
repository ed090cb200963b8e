  // CONTROL TESTS
  task automatic run_control_test(string name, longint length, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
