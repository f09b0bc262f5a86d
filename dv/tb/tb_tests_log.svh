// Device-read log, self-test, register and fault-record tests, included in tb_tests.svh

// Run the test named by test_name if it belongs here
task automatic run_log_test(output reg found);
  begin
    found = 1'b1;
    case (test_name)
      default: found = 1'b0;
    endcase
  end
endtask
