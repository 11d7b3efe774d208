// Tests for lines and branches that no other test reaches

  task automatic run_lines_test(input string name, output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
