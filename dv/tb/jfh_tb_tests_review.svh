  task automatic run_review(string name, output bit handled);
    handled = 1'b0;
  endtask
