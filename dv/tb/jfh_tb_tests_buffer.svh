  task automatic run_buffer(string name, output bit handled);
    handled = 1'b0;
  endtask
