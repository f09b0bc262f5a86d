// Reset phases of the netlist checks

// Check each cycle once the rising edge has settled
task automatic run_checked(input integer cycles);
  integer index;
  begin
    for (index = 0; index < cycles; index = index + 1) begin
      @(posedge clk);
      #4;
      check_outputs;
      cycle = cycle + 1;
    end
  end
endtask

// Run the three phases and report, numbering the cycles after reset from first_open
task automatic run_reset_phases(input string name, input integer first_open);
  integer index;
  begin
    errors = 0;
    cycle = 0;
    check_apb = 1'b0;
    in_reset = 1'b1;
    for (index = 0; index < OUTPUTS; index = index + 1) reported[index] = 1'b0;
    rst_n = 1'b0;

    // Hold reset with every other input unknown
    phase = "reset, inputs X";
    $display("%0s: %0s for %0d cycles", name, phase, UNKNOWN_INPUT_CYCLES);
    run_checked(UNKNOWN_INPUT_CYCLES);

    // Hold reset with idle handshakes
    phase = "reset, inputs idle";
    $display("%0s: %0s for %0d cycles", name, phase, QUIET_RESET_CYCLES);
    @(negedge clk);
    quiet_inputs;
    check_apb = 1'b1;
    run_checked(QUIET_RESET_CYCLES);

    // Leave reset with idle handshakes
    phase = "after reset";
    $display("%0s: %0s for %0d cycles", name, phase, OPEN_CYCLES);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    cycle = first_open;
    run_checked(OPEN_CYCLES);

    if (errors == 0) $display("PASS %0s", name);
    else $error("FAIL %0s: %0d output checks saw X or a wrong value", name, errors);
  end
endtask
