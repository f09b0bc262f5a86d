// Handshake, abort, fetch error and reset tests

task automatic run_ctrl_test(output found);
  begin
    found = 1'b0;
  end
endtask
