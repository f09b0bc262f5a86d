// Calls of the composite helpers, carried out by the helper service in tb_top

task automatic wait_mode(input integer pair, input [1:0] mode, input integer limit);
  helper_call(`TB_SVC_WAIT_MODE, pair, mode, limit, 0);
endtask

task automatic enter_lock(input integer pair, input integer skew, input integer words,
                          input integer interval);
  helper_call(`TB_SVC_ENTER_LOCK, pair, skew, words, interval);
endtask

task automatic exit_lock(input integer pair);
  helper_call(`TB_SVC_EXIT_LOCK, pair, 0, 0, 0);
endtask

task automatic setup_boot(input integer pair);
  helper_call(`TB_SVC_SETUP_BOOT, pair, 0, 0, 0);
endtask

task automatic reg_refused(input [11:0] addr, input [31:0] data, input [3:0] strb);
  helper_call(`TB_SVC_REG_REFUSED, addr, data, strb, 0);
endtask

task automatic halt_all;
  helper_call(`TB_SVC_HALT_ALL, 0, 0, 0, 0);
endtask

task automatic wait_quiet(input integer limit);
  helper_call(`TB_SVC_WAIT_QUIET, limit, 0, 0, 0);
endtask

task automatic wait_fabric_idle(input integer limit);
  helper_call(`TB_SVC_WAIT_FABRIC_IDLE, limit, 0, 0, 0);
endtask

task automatic expect_counters(input integer pair, input integer entries, input integer exits,
                               input integer rollbacks);
  helper_call(`TB_SVC_EXPECT_COUNTERS, pair, entries, exits, rollbacks);
endtask

task automatic expect_no_fault(input integer pair);
  helper_call(`TB_SVC_EXPECT_NO_FAULT, pair, 0, 0, 0);
endtask

task automatic wait_change(input [11:0] addr, input [31:0] old_value, input integer limit,
                           output [31:0] value);
  begin
    helper_call(`TB_SVC_WAIT_CHANGE, addr, old_value, limit, 0);
    value = svc_result;
  end
endtask

task automatic wait_injection(input integer core, input integer limit);
  helper_call(`TB_SVC_WAIT_INJECTION, core, limit, 0, 0);
endtask

task automatic wait_fault(input integer limit);
  helper_call(`TB_SVC_WAIT_FAULT, limit, 0, 0, 0);
endtask

task automatic clear_fault(input integer pair);
  helper_call(`TB_SVC_CLEAR_FAULT, pair, 0, 0, 0);
endtask
