// Register tests

task automatic run_regs_test(output found);
  begin
    found = 1'b0;
  end
endtask
