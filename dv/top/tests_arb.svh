  task automatic run_arb_tests(string name, test_result result, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
