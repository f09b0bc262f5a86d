// Pattern tests

`define RUN(result) svc(SVC_RUN, result)
`define FAULT_RUN(result) svc(SVC_FAULT_RUN, result)
`define PASS `CPO_BIST_RES_PASS

task automatic test_prpg_basic;
  begin
    svc(SVC_BOOT, 0);
    note("PRPG, divider 1, chain test first");
    `RUN(`PASS);
    note("PRPG without the chain test");
    s_chain_first = 1'b0;
    s_seed = next_random();
    `RUN(`PASS);
  end
endtask

task automatic test_det_basic;
  begin
    svc(SVC_BOOT, 0);
    note("deterministic, divider 1, 3 initialization steps, chain test first");
    s_mode = `CPO_BIST_MODE_DET;
    s_init = 4'd3;
    `RUN(`PASS);
    note("deterministic without the chain test");
    s_chain_first = 1'b0;
    s_base = s_base + 40'h1230;
    `RUN(`PASS);
  end
endtask

task automatic test_chain_only;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_CHAIN;
    note("chain test alone, divider 1");
    `RUN(`PASS);
    note("chain test alone, divider 2");
    s_divider = 5'd2;
    `RUN(`PASS);
    note("chain test alone, divider 16, length 21");
    s_divider = 5'd16;
    s_length = 17'd21;
    set_all_lengths(0, 21);
    `RUN(`PASS);
  end
endtask

task automatic test_divider(input [1:0] mode, input [4:0] divider);
  begin
    svc(SVC_BOOT, 0);
    s_mode = mode;
    s_divider = divider;
    s_init = 4'd2;
    s_patterns = 25'd3;
    $display("divider %0d, mode %0d, chain test first", divider, mode);
    `RUN(`PASS);
  end
endtask

task automatic test_pulses2;
  begin
    svc(SVC_BOOT, 0);
    s_pulses = 2'd2;
    note("two capture pulses, PRPG");
    `RUN(`PASS);
    note("two capture pulses, deterministic");
    s_mode = `CPO_BIST_MODE_DET;
    s_init = 4'd1;
    `RUN(`PASS);
  end
endtask

task automatic test_settle15;
  begin
    svc(SVC_BOOT, 0);
    s_settle = 4'd15;
    note("settle 15, PRPG, one pulse");
    `RUN(`PASS);
    note("settle 15, deterministic, two pulses, divider 2");
    s_mode = `CPO_BIST_MODE_DET;
    s_pulses = 2'd2;
    s_divider = 5'd2;
    `RUN(`PASS);
  end
endtask

task automatic test_init_range;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_init = 4'd0;
    note("deterministic, no initialization step");
    `RUN(`PASS);
    s_init = 4'd15;
    s_base = s_base + 40'h40;
    note("deterministic, 15 initialization steps");
    `RUN(`PASS);
  end
endtask

task automatic test_length_odd;
  begin
    svc(SVC_BOOT, 0);
    s_length = 17'd37;
    set_all_lengths(0, 37);
    note("length 37, PRPG");
    `RUN(`PASS);
    note("length 37, deterministic, 5 initialization steps");
    s_mode = `CPO_BIST_MODE_DET;
    s_init = 4'd5;
    `RUN(`PASS);
  end
endtask

task automatic test_length_4096;
  begin
    svc(SVC_BOOT, 0);
    s_length = 17'd4096;
    s_patterns = 25'd2;
    set_all_lengths(0, 4096);
    set_length(0, 0, 4095);
    set_length(0, 33, 1000);
    note("length 4096 with chains of 4095 and 1000 flops, PRPG");
    `RUN(`PASS);
    note("length 4096, deterministic");
    s_mode = `CPO_BIST_MODE_DET;
    s_init = 4'd7;
    s_chain_first = 1'b0;
    `RUN(`PASS);
  end
endtask

// The longest chain length, which needs every bit of the step counters
task automatic test_length_max;
  begin
    svc(SVC_BOOT, 0);
    s_length = 17'd65536;
    s_patterns = 25'd1;
    set_all_lengths(0, 4096);
    set_length(0, 10, 4095);
    note("chain test alone at length 65536 on chains of 4096 flops");
    s_mode = `CPO_BIST_MODE_CHAIN;
    `RUN(`PASS);
    note("one PRPG pattern at length 65536");
    s_mode = `CPO_BIST_MODE_PRPG;
    s_chain_first = 1'b0;
    `RUN(`PASS);
  end
endtask

task automatic test_unequal_chains;
  integer chain;
  begin
    svc(SVC_BOOT, 0);
    s_length = 17'd64;
    for (chain = 0; chain < 64; chain = chain + 1) set_length(0, chain, 1 + next_random() % 64);
    set_length(0, 5, 63);
    set_length(0, 9, 64);
    set_length(0, 12, 1);
    note("chains of 1 to 64 flops under a length of 64, PRPG");
    `RUN(`PASS);
    note("the same, deterministic");
    s_mode = `CPO_BIST_MODE_DET;
    s_init = 4'd4;
    `RUN(`PASS);
    note("the same, chain test alone at divider 2");
    s_mode = `CPO_BIST_MODE_CHAIN;
    s_divider = 5'd2;
    `RUN(`PASS);
  end
endtask

task automatic test_masks;
  begin
    svc(SVC_BOOT, 0);
    s_mask = next_random() & next_random();
    s_mask[7] = 1'b1;
    s_mask[40] = 1'b1;
    set_fault(0, 0, `TB_FAULT_STUCK_CHAIN, 7, 0, 1'b1);
    set_fault(0, 1, `TB_FAULT_BROKEN, 40, 5, 1'b0);
    note("masked stuck and broken chains pass, PRPG");
    `RUN(`PASS);
    note("the same, deterministic");
    s_mode = `CPO_BIST_MODE_DET;
    `RUN(`PASS);
    note("every chain masked");
    s_mask = {64{1'b1}};
    s_mode = `CPO_BIST_MODE_PRPG;
    `RUN(`PASS);
  end
endtask

task automatic test_stuck_at;
  begin
    svc(SVC_BOOT, 0);
    s_patterns = 25'd8;
    set_fault(0, 0, `TB_FAULT_STUCK_AT, 21, 6, 1'b0);
    note("stuck-at-0 on a capture net, PRPG");
    `FAULT_RUN(`CPO_BIST_RES_SIG_FAIL);
    set_fault(0, 0, `TB_FAULT_STUCK_AT, 50, 13, 1'b1);
    s_mode = `CPO_BIST_MODE_DET;
    note("stuck-at-1 on a capture net, deterministic, fault left raised");
    keep_fault = 1'b1;
    `FAULT_RUN(`CPO_BIST_RES_SIG_FAIL);
    note("a passing test leaves the raised fault alone");
    clear_faults(0);
    `RUN(`PASS);
    keep_fault = 1'b0;
    apb_write(`CPO_BIST_REG_FAULT_STATUS, 32'd1);
    fault_held = 1'b0;
    @(negedge clk);
    if (fault_o !== `CPO_BIST_FAULT_OK) tb_error("fault_o not cleared by software");
  end
endtask

task automatic test_slow_rise_two;
  begin
    svc(SVC_BOOT, 0);
    s_patterns = 25'd8;
    s_pulses = 2'd2;
    set_fault(0, 0, `TB_FAULT_SLOW_RISE, 3, 9, 1'b0);
    note("slow-to-rise flop with two capture pulses");
    `FAULT_RUN(`CPO_BIST_RES_SIG_FAIL);
  end
endtask

task automatic test_slow_rise_one;
  begin
    svc(SVC_BOOT, 0);
    s_patterns = 25'd8;
    s_pulses = 2'd1;
    set_fault(0, 0, `TB_FAULT_SLOW_RISE, 3, 9, 1'b0);
    note("slow-to-rise flop with one capture pulse is not caught");
    `FAULT_RUN(`PASS);
  end
endtask

task automatic test_broken_chain;
  begin
    svc(SVC_BOOT, 0);
    set_fault(0, 0, `TB_FAULT_BROKEN, 29, 7, 1'b1);
    note("chain 29 broken at flop 7");
    `RUN(`CPO_BIST_RES_CHAIN_FAIL);
    set_fault(0, 1, `TB_FAULT_BROKEN, 44, 0, 1'b0);
    note("chains 29 and 44 broken, chain test alone");
    s_mode = `CPO_BIST_MODE_CHAIN;
    `RUN(`CPO_BIST_RES_CHAIN_FAIL);
  end
endtask

task automatic test_stuck_chain;
  begin
    svc(SVC_BOOT, 0);
    set_fault(0, 0, `TB_FAULT_STUCK_CHAIN, 62, 0, 1'b0);
    set_fault(0, 1, `TB_FAULT_STUCK_CHAIN, 17, 0, 1'b1);
    note("chains 17 and 62 stuck, divider 2, deterministic");
    s_mode = `CPO_BIST_MODE_DET;
    s_divider = 5'd2;
    `RUN(`CPO_BIST_RES_CHAIN_FAIL);
    note("chain 62 alone stuck");
    clear_faults(0);
    set_fault(0, 0, `TB_FAULT_STUCK_CHAIN, 62, 0, 1'b1);
    `RUN(`CPO_BIST_RES_CHAIN_FAIL);
    note("every chain stuck, so the failing count is 64");
    clear_faults(0);
    set_fault(0, 0, `TB_FAULT_STUCK_ALL, 0, 0, 1'b0);
    s_mode = `CPO_BIST_MODE_CHAIN;
    s_divider = 5'd1;
    `RUN(`CPO_BIST_RES_CHAIN_FAIL);
    if (ref_fail_count != 64) tb_error("the reference model does not fail all 64 chains");
  end
endtask

task automatic test_every_core;
  integer core;
  begin
    svc(SVC_BOOT, 0);
    for (core = 0; core < 4; core = core + 1) begin
      s_core = core;
      set_all_lengths(core, 16 + core);
      s_length = 17'd19;
      s_mode = (core % 2) ? `CPO_BIST_MODE_DET : `CPO_BIST_MODE_PRPG;
      offline.answer_delay[core] = (core == 3) ? 1 : 3 + core * 20;
      s_seed = next_random();
      $display("[%0d] core %0d", cycle, core);
      `RUN(`PASS);
    end
  end
endtask

// Deterministic mode at divider 1 with the slowest fabric that must not stall a step
task automatic test_no_stall;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_chain_first = 1'b0;
    s_length = 17'd126;
    set_all_lengths(0, 126);
    s_patterns = 25'd12;
    mem.first_latency = 256;
    note("first beat 256 cycles after the address, then a beat a cycle, no initialization step");
    `RUN(`PASS);
    if (mon_stalls != 0) tb_error("a step after the first waited for data");
    $display("measured: %0d stall cycles at divider 1, %0d bursts, at most %0d outstanding",
             mon_stalls, mem.bursts, mem.max_outstanding);
    s_init = 4'd6;
    s_base = s_base + 40'h3450;
    note("the same with 6 initialization steps");
    `RUN(`PASS);
    if (mon_stalls != 0) tb_error("a step after the first waited for data");
    $display("measured: %0d stall cycles at divider 1, %0d bursts, at most %0d outstanding",
             mon_stalls, mem.bursts, mem.max_outstanding);
  end
endtask

// Deterministic mode on a fabric that stalls the stream at random
task automatic test_random_fabric;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_length = 17'd40;
    set_all_lengths(0, 40);
    s_patterns = 25'd6;
    s_init = 4'd3;
    mem.latency_mode = `TB_LAT_RANDOM;
    mem.latency_min = 1;
    mem.latency_max = 300;
    mem.gap_percent = 30;
    mem.arready_percent = 40;
    note("random latency, beat gaps and ARREADY, divider 1");
    `RUN(`PASS);
    note("the same at divider 2");
    s_divider = 5'd2;
    s_base = s_base + 40'h8880;
    `RUN(`PASS);
  end
endtask

// A stream that crosses a 4 KB boundary and wraps at the top of the address space
task automatic test_stream_wrap;
  begin
    svc(SVC_BOOT, 0);
    s_mode = `CPO_BIST_MODE_DET;
    s_patterns = 25'd6;
    s_base = 40'h12_3456_7F90;
    note("stream starting 112 bytes below a 4 KB boundary");
    `RUN(`PASS);
    s_base = 40'hFF_FFFF_FFD0;
    note("stream wrapping at 2^40");
    `RUN(`PASS);
  end
endtask

// Pattern time against its formula and budget at several settings
task automatic test_pattern_time;
  begin
    svc(SVC_BOOT, 0);
    s_length = 17'd21;
    set_all_lengths(0, 21);
    s_settle = 4'd7;
    s_pulses = 2'd2;
    s_divider = 5'd3;
    note("PRPG, length 21, settle 7, two pulses, divider 3");
    `RUN(`PASS);
    s_mode = `CPO_BIST_MODE_DET;
    s_init = 4'd9;
    s_settle = 4'd4;
    s_pulses = 2'd1;
    s_divider = 5'd1;
    note("deterministic, 9 initialization steps, settle 4, divider 1");
    `RUN(`PASS);
  end
endtask

// Every divider from 1 to 16, alternating the modes, with the chain test first at every third
task automatic test_divider_sweep;
  integer divider;
  begin
    svc(SVC_BOOT, 0);
    s_patterns = 25'd2;
    s_init = 4'd1;
    for (divider = 1; divider <= 16; divider = divider + 1) begin
      s_divider = divider;
      s_mode = (divider % 2) ? `CPO_BIST_MODE_PRPG : `CPO_BIST_MODE_DET;
      s_chain_first = (divider % 3) == 0;
      s_seed = next_random() | 64'd1;
      s_base = s_base + 40'h1000;
      $display("[%0d] divider %0d, mode %0d, chain test first %0d", cycle, divider, s_mode,
               s_chain_first);
      `RUN(`PASS);
    end
  end
endtask

task automatic run_run_test(output found);
  begin
    found = 1'b1;
    if (test_name == "prpg_basic") test_prpg_basic;
    else if (test_name == "det_basic") test_det_basic;
    else if (test_name == "chain_only") test_chain_only;
    else if (test_name == "prpg_div2") test_divider(`CPO_BIST_MODE_PRPG, 5'd2);
    else if (test_name == "prpg_div16") test_divider(`CPO_BIST_MODE_PRPG, 5'd16);
    else if (test_name == "det_div2") test_divider(`CPO_BIST_MODE_DET, 5'd2);
    else if (test_name == "det_div16") test_divider(`CPO_BIST_MODE_DET, 5'd16);
    else if (test_name == "divider_sweep") test_divider_sweep;
    else if (test_name == "pulses2") test_pulses2;
    else if (test_name == "settle15") test_settle15;
    else if (test_name == "init_range") test_init_range;
    else if (test_name == "length_odd") test_length_odd;
    else if (test_name == "length_4096") test_length_4096;
    else if (test_name == "unequal_chains") test_unequal_chains;
    else if (test_name == "length_max") test_length_max;
    else if (test_name == "masks") test_masks;
    else if (test_name == "stuck_at") test_stuck_at;
    else if (test_name == "slow_rise_two") test_slow_rise_two;
    else if (test_name == "slow_rise_one") test_slow_rise_one;
    else if (test_name == "broken_chain") test_broken_chain;
    else if (test_name == "stuck_chain") test_stuck_chain;
    else if (test_name == "every_core") test_every_core;
    else if (test_name == "no_stall") test_no_stall;
    else if (test_name == "random_fabric") test_random_fabric;
    else if (test_name == "stream_wrap") test_stream_wrap;
    else if (test_name == "pattern_time") test_pattern_time;
    else found = 1'b0;
  end
endtask
