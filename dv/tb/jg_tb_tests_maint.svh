  task automatic run_maint_test(string bare, output bit found);
    found = 1'b1;
    case (bare)
      default: found = 1'b0;
    endcase
  endtask
