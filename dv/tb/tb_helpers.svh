// Testbench helper tasks, included in tb_top

// Testbench arithmetic mixes integers and narrow fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// One APB transfer, carried out and checked by the bus process in tb_top
task automatic apb_command(input write, input [11:0] addr, input [31:0] wdata, input [3:0] strb,
                           input [1:0] check, input compare, input [31:0] expected,
                           input [31:0] mask);
  begin
    apb_cmd_write = write;
    apb_cmd_addr = addr;
    apb_cmd_wdata = wdata;
    apb_cmd_strb = strb;
    apb_cmd_check = check;
    apb_cmd_compare = compare;
    apb_cmd_expect = expected;
    apb_cmd_mask = mask;
    apb_cmd_valid = 1'b1;
    wait (!apb_cmd_valid);
  end
endtask

function automatic [11:0] pair_reg(input integer pair, input [7:0] offset);
  pair_reg = `CPO_PAIR_BASE + pair * `CPO_PAIR_STRIDE + {4'd0, offset};
endfunction

task automatic reg_read(input [11:0] addr, output [31:0] data);
  begin
    apb_command(1'b0, addr, 32'd0, 4'h0, `TB_APB_OKAY, 1'b0, 32'd0, 32'd0);
    data = apb_rsp_rdata;
  end
endtask

task automatic reg_write(input [11:0] addr, input [31:0] data);
  apb_command(1'b1, addr, data, 4'hF, `TB_APB_OKAY, 1'b0, 32'd0, 32'd0);
endtask

task automatic reg_expect(input [11:0] addr, input [31:0] expected, input [31:0] mask);
  apb_command(1'b0, addr, 32'd0, 4'h0, `TB_APB_OKAY, 1'b1, expected, mask);
endtask

// A read of an unmapped address: PSLVERR and zero data
task automatic reg_unmapped(input [11:0] addr);
  apb_command(1'b0, addr, 32'd0, 4'h0, `TB_APB_REFUSED, 1'b1, 32'd0, 32'hFFFF_FFFF);
endtask

// A write that must be refused and change nothing
task automatic reg_refused_body(input [11:0] addr, input [31:0] data, input [3:0] strb);
  reg [31:0] before_value;
  begin
    apb_command(1'b0, addr, 32'd0, 4'h0, `TB_APB_ANY, 1'b0, 32'd0, 32'd0);
    before_value = apb_rsp_rdata;
    apb_command(1'b1, addr, data, strb, `TB_APB_REFUSED, 1'b0, 32'd0, 32'd0);
    apb_command(1'b0, addr, 32'd0, 4'h0, `TB_APB_ANY, 1'b1, before_value,
                (addr == `CPO_REG_CYCLE) ? 32'd0 : 32'hFFFF_FFFF);
  end
endtask

// Core model access
task automatic core_setup(input integer core, input [63:0] state_seed, input [1:0] region,
                          input random_fill);
  case (core)
    0: core_slot[0].core.init_state(state_seed, region, random_fill);
    1: core_slot[1].core.init_state(state_seed, region, random_fill);
    2: core_slot[2].core.init_state(state_seed, region, random_fill);
    default: core_slot[3].core.init_state(state_seed, region, random_fill);
  endcase
endtask

task automatic core_program(input integer core, input [9:0] load, input [9:0] load_line,
                            input [9:0] store, input [9:0] store_line, input [9:0] dev_load,
                            input [9:0] dev_store);
  case (core)
    0: core_slot[0].core.set_mix(load, load_line, store, store_line, dev_load, dev_store, 60, 60);
    1: core_slot[1].core.set_mix(load, load_line, store, store_line, dev_load, dev_store, 60, 60);
    2: core_slot[2].core.set_mix(load, load_line, store, store_line, dev_load, dev_store, 60, 60);
    default:
    core_slot[3].core.set_mix(load, load_line, store, store_line, dev_load, dev_store, 60, 60);
  endcase
endtask

task automatic core_report(input integer core);
  case (core)
    0: core_slot[0].core.report_state();
    1: core_slot[1].core.report_state();
    2: core_slot[2].core.report_state();
    default: core_slot[3].core.report_state();
  endcase
endtask

task automatic core_halt_at(input integer core, input [63:0] at);
  case (core)
    0: core_slot[0].core.halt_at = at;
    1: core_slot[1].core.halt_at = at;
    2: core_slot[2].core.halt_at = at;
    default: core_slot[3].core.halt_at = at;
  endcase
endtask

task automatic core_hang(input integer core, input drain, input flush);
  case (core)
    0: begin
      core_slot[0].core.hang_drain = drain;
      core_slot[0].core.hang_flush = flush;
    end
    1: begin
      core_slot[1].core.hang_drain = drain;
      core_slot[1].core.hang_flush = flush;
    end
    2: begin
      core_slot[2].core.hang_drain = drain;
      core_slot[2].core.hang_flush = flush;
    end
    default: begin
      core_slot[3].core.hang_drain = drain;
      core_slot[3].core.hang_flush = flush;
    end
  endcase
endtask

task automatic core_inject(input integer core, input [4:0] kind, input [63:0] at,
                           input [9:0] word, input [5:0] bit_index, input sticky);
  case (core)
    0: core_slot[0].core.inject(kind, at, word, bit_index, sticky);
    1: core_slot[1].core.inject(kind, at, word, bit_index, sticky);
    2: core_slot[2].core.inject(kind, at, word, bit_index, sticky);
    default: core_slot[3].core.inject(kind, at, word, bit_index, sticky);
  endcase
endtask

task automatic core_disarm(input integer core);
  case (core)
    0: core_slot[0].core.inj_armed = 1'b0;
    1: core_slot[1].core.inj_armed = 1'b0;
    2: core_slot[2].core.inj_armed = 1'b0;
    default: core_slot[3].core.inj_armed = 1'b0;
  endcase
endtask

task automatic core_early_offer(input integer core);
  case (core)
    0: core_slot[0].core.early_offer = 1'b1;
    1: core_slot[1].core.early_offer = 1'b1;
    2: core_slot[2].core.early_offer = 1'b1;
    default: core_slot[3].core.early_offer = 1'b1;
  endcase
endtask

function automatic [63:0] core_spec(input integer core);
  case (core)
    0: core_spec = core_slot[0].core.spec_count;
    1: core_spec = core_slot[1].core.spec_count;
    2: core_spec = core_slot[2].core.spec_count;
    default: core_spec = core_slot[3].core.spec_count;
  endcase
endfunction

function automatic core_quiet(input integer core);
  case (core)
    0: core_quiet = core_slot[0].core.quiet();
    1: core_quiet = core_slot[1].core.quiet();
    2: core_quiet = core_slot[2].core.quiet();
    default: core_quiet = core_slot[3].core.quiet();
  endcase
endfunction

function automatic [63:0] core_inj_cycle(input integer core);
  case (core)
    0: core_inj_cycle = core_slot[0].core.inj_cycle;
    1: core_inj_cycle = core_slot[1].core.inj_cycle;
    2: core_inj_cycle = core_slot[2].core.inj_cycle;
    default: core_inj_cycle = core_slot[3].core.inj_cycle;
  endcase
endfunction

function automatic integer core_inj_count(input integer core);
  case (core)
    0: core_inj_count = core_slot[0].core.inj_count;
    1: core_inj_count = core_slot[1].core.inj_count;
    2: core_inj_count = core_slot[2].core.inj_count;
    default: core_inj_count = core_slot[3].core.inj_count;
  endcase
endfunction

function automatic [63:0] core_first_run(input integer core);
  case (core)
    0: core_first_run = core_slot[0].core.first_run_cycle;
    1: core_first_run = core_slot[1].core.first_run_cycle;
    2: core_first_run = core_slot[2].core.first_run_cycle;
    default: core_first_run = core_slot[3].core.first_run_cycle;
  endcase
endfunction

function automatic [3:0] core_first_irq(input integer core);
  case (core)
    0: core_first_irq = core_slot[0].core.first_run_irq;
    1: core_first_irq = core_slot[1].core.first_run_irq;
    2: core_first_irq = core_slot[2].core.first_run_irq;
    default: core_first_irq = core_slot[3].core.first_run_irq;
  endcase
endfunction

function automatic integer core_retired(input integer core);
  case (core)
    0: core_retired = core_slot[0].core.retired_total;
    1: core_retired = core_slot[1].core.retired_total;
    2: core_retired = core_slot[2].core.retired_total;
    default: core_retired = core_slot[3].core.retired_total;
  endcase
endfunction

function automatic integer core_b_errors(input integer core);
  case (core)
    0: core_b_errors = core_slot[0].core.b_errors;
    1: core_b_errors = core_slot[1].core.b_errors;
    2: core_b_errors = core_slot[2].core.b_errors;
    default: core_b_errors = core_slot[3].core.b_errors;
  endcase
endfunction

function automatic [63:0] core_early_cycle(input integer core);
  case (core)
    0: core_early_cycle = core_slot[0].core.early_cycle;
    1: core_early_cycle = core_slot[1].core.early_cycle;
    2: core_early_cycle = core_slot[2].core.early_cycle;
    default: core_early_cycle = core_slot[3].core.early_cycle;
  endcase
endfunction

// Fabric and reference access
task automatic fabric_setup(input integer pair, input [9:0] ready, input integer min_latency,
                            input integer max_latency, input random_fill);
  case (pair)
    0: begin
      pair_slot[0].mem.configure(seed, ready, min_latency, max_latency, 1'b1, 10'd100);
      pair_slot[0].mem.fill(seed, random_fill);
      pair_slot[0].ref_model.fill(seed, random_fill);
    end
    default: begin
      pair_slot[1].mem.configure(seed + 64'd77, ready, min_latency, max_latency, 1'b1, 10'd100);
      pair_slot[1].mem.fill(seed, random_fill);
      pair_slot[1].ref_model.fill(seed, random_fill);
    end
  endcase
endtask

task automatic fabric_error_at(input integer pair, input integer write_number);
  case (pair)
    0: pair_slot[0].mem.b_error_at = pair_slot[0].mem.writes_accepted + write_number;
    default: pair_slot[1].mem.b_error_at = pair_slot[1].mem.writes_accepted + write_number;
  endcase
endtask

function automatic integer fabric_errors_sent(input integer pair);
  case (pair)
    0: fabric_errors_sent = pair_slot[0].mem.b_errors_sent;
    default: fabric_errors_sent = pair_slot[1].mem.b_errors_sent;
  endcase
endfunction

function automatic fabric_idle(input integer pair);
  case (pair)
    0:
    fabric_idle = pair_slot[0].mem.idle() &&
        pair_slot[0].ref_model.ln_head == pair_slot[0].ref_model.ln_commit &&
        pair_slot[0].ref_model.ex_head == pair_slot[0].ref_model.ex_tail;
    default:
    fabric_idle = pair_slot[1].mem.idle() &&
        pair_slot[1].ref_model.ln_head == pair_slot[1].ref_model.ln_commit &&
        pair_slot[1].ref_model.ex_head == pair_slot[1].ref_model.ex_tail;
  endcase
endfunction

task automatic ref_image_words(input integer pair, input integer words);
  case (pair)
    0: pair_slot[0].ref_model.image_words = words;
    default: pair_slot[1].ref_model.image_words = words;
  endcase
endtask

// Reset everything; optionally offer transfers in the first cycle after it
task automatic apply_reset(input integer cycles, input early);
  begin
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    @(negedge clk);
    if (early) begin
      core_early_offer(0);
      core_early_offer(2);
      apb_cmd_write = 1'b0;
      apb_cmd_addr = `CPO_REG_ID;
      apb_cmd_wdata = 32'd0;
      apb_cmd_strb = 4'h0;
      apb_cmd_check = `TB_APB_OKAY;
      apb_cmd_compare = 1'b1;
      apb_cmd_expect = `CPO_ID_VALUE;
      apb_cmd_mask = 32'hFFFF_FFFF;
      apb_cmd_valid = 1'b1;
    end
    @(posedge clk);
    rst_n <= 1'b1;
  end
endtask

function automatic [63:0] core_early_ar_cycle(input integer core);
  case (core)
    0: core_early_ar_cycle = core_slot[0].core.early_ar_cycle;
    1: core_early_ar_cycle = core_slot[1].core.early_ar_cycle;
    2: core_early_ar_cycle = core_slot[2].core.early_ar_cycle;
    default: core_early_ar_cycle = core_slot[3].core.early_ar_cycle;
  endcase
endfunction

// Reset everything, offer transfers on the chosen cores and start an APB write in cycle 0
task automatic apply_reset_write(input integer cycles, input [3:0] cores, input [11:0] addr,
                                 input [31:0] data);
  integer core;
  begin
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    @(negedge clk);
    for (core = 0; core < 4; core = core + 1) if (cores[core]) core_early_offer(core);
    apb_cmd_write = 1'b1;
    apb_cmd_addr = addr;
    apb_cmd_wdata = data;
    apb_cmd_strb = 4'hF;
    apb_cmd_check = `TB_APB_OKAY;
    apb_cmd_compare = 1'b0;
    apb_cmd_expect = 32'd0;
    apb_cmd_mask = 32'd0;
    apb_cmd_valid = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
  end
endtask

// Program every core and memory, then reset
task automatic start_test(input random_fill);
  integer core;
  integer pair;
  begin
    @(negedge clk);
    note("setting up the core and fabric models");
    for (core = 0; core < 4; core = core + 1) begin
      core_setup(core, mix64(seed * 64'd16 + core), core % 2, random_fill);
      core_program(core, 10'd110, 10'd40, 10'd110, 10'd30, 10'd0, 10'd0);
    end
    for (pair = 0; pair < 2; pair = pair + 1) fabric_setup(pair, 10'd750, 2, 24, random_fill);
    apply_reset(6, 1'b0);
    note("reset released");
  end
endtask

// Boot addresses that keep each core in its own region
task automatic setup_boot_body(input integer pair);
  reg [63:0] checker_boot;
  reg [63:0] primary_boot;
  begin
    checker_boot = `TB_CODE_BASE + `TB_CODE_STRIDE;
    primary_boot = `TB_CODE_BASE;
    reg_write(pair_reg(pair, `CPO_REG_BOOT_LO), checker_boot[31:0]);
    reg_write(pair_reg(pair, `CPO_REG_BOOT_HI), checker_boot[63:32]);
    reg_write(pair_reg(pair, `CPO_REG_PBOOT_LO), primary_boot[31:0]);
    reg_write(pair_reg(pair, `CPO_REG_PBOOT_HI), primary_boot[63:32]);
  end
endtask

function automatic [4:0] steady_phase(input [1:0] mode);
  steady_phase = (mode == `CPO_MODE_LOCK) ? `CPO_PH_LOCK :
      (mode == `CPO_MODE_FAULT) ? `CPO_PH_FAULT : `CPO_PH_SPLIT;
endfunction

// Poll STATUS until the pair is steady in a mode
task automatic wait_mode_body(input integer pair, input [1:0] mode, input integer limit);
  reg [31:0] status;
  reg [63:0] start;
  reg done;
  begin
    start = cycle;
    done = 1'b0;
    while (!done) begin
      reg_read(pair_reg(pair, `CPO_REG_STATUS), status);
      if (status[1:0] == mode && status[8:4] == steady_phase(mode)) done = 1'b1;
      else if (cycle - start > limit) begin
        $display("[%0d] pair %0d STATUS 0x%08h, waiting for mode %0d", cycle, pair, status, mode);
        reg_read(pair_reg(pair, `CPO_REG_FAULT_CAUSE), status);
        $display("[%0d] pair %0d FAULT_CAUSE 0x%08h", cycle, pair, status);
        reg_read(pair_reg(pair, `CPO_REG_FAULT_DETAIL), status);
        $display("[%0d] pair %0d FAULT_DETAIL 0x%08h", cycle, pair, status);
        core_report(pair * 2);
        core_report(pair * 2 + 1);
        fail("a pair did not reach its mode in time");
      end else repeat (8) @(posedge clk);
    end
  end
endtask

task automatic request_mode(input integer pair, input [1:0] mode);
  reg_write(pair_reg(pair, `CPO_REG_MODE_REQ), {30'd0, mode});
endtask

task automatic enter_lock_body(input integer pair, input integer skew, input integer words,
                          input integer interval);
  reg [8*128-1:0] text;
  begin
    reg_write(pair_reg(pair, `CPO_REG_SKEW), skew);
    reg_write(pair_reg(pair, `CPO_REG_IMAGE_WORDS), words);
    reg_write(pair_reg(pair, `CPO_REG_INTERVAL), interval);
    ref_image_words(pair, words);
    $sformat(text, "pair %0d entering lock, skew %0d, %0d state words", pair, skew, words);
    note(text);
    request_mode(pair, `CPO_MODE_LOCK);
    wait_mode_body(pair, `CPO_MODE_LOCK, 200000);
    in_lock[pair] = 1'b1;
    repeat (skew + 4) @(posedge clk);
    $sformat(text, "pair %0d in lock, primary released in cycle %0d, checker in cycle %0d", pair,
             release_cycle[pair], checker_release_cycle[pair]);
    note(text);
    if (checker_release_cycle[pair] != release_cycle[pair] + skew)
      tb_error("the checker was not released skew cycles after the primary");
  end
endtask

task automatic exit_lock_body(input integer pair);
  reg [8*128-1:0] text;
  begin
    $sformat(text, "pair %0d leaving lock", pair);
    note(text);
    request_mode(pair, `CPO_MODE_SPLIT);
    wait_mode_body(pair, `CPO_MODE_SPLIT, 200000);
    in_lock[pair] = 1'b0;
    $sformat(text, "pair %0d in split mode", pair);
    note(text);
  end
endtask

// Stop the programs at an instruction count both cores of a locked pair reach
task automatic halt_all_body;
  integer pair;
  reg [63:0] target;
  begin
    @(negedge clk);
    for (pair = 0; pair < 2; pair = pair + 1)
      if (in_lock[pair]) begin
        target = core_spec(pair * 2);
        if (core_spec(pair * 2 + 1) > target) target = core_spec(pair * 2 + 1);
        core_halt_at(pair * 2, target + 64'd64);
        core_halt_at(pair * 2 + 1, target + 64'd64);
      end else begin
        core_halt_at(pair * 2, core_spec(pair * 2) + 64'd8);
        core_halt_at(pair * 2 + 1, core_spec(pair * 2 + 1) + 64'd8);
      end
  end
endtask

task automatic resume_all;
  integer core;
  begin
    @(negedge clk);
    for (core = 0; core < 4; core = core + 1) core_halt_at(core, 64'hFFFF_FFFF_FFFF_FFFF);
  end
endtask

task automatic wait_quiet_body(input integer limit);
  reg [63:0] start;
  begin
    start = cycle;
    while (!(core_quiet(0) && core_quiet(1) && core_quiet(2) && core_quiet(3))) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        core_report(0);
        core_report(1);
        core_report(2);
        core_report(3);
        fail("the cores did not go quiet after halting");
      end
    end
  end
endtask

task automatic wait_fabric_idle_body(input integer limit);
  reg [63:0] start;
  integer calm;
  begin
    start = cycle;
    calm = 0;
    while (calm < 64) begin
      @(posedge clk);
      if (fabric_idle(0) && fabric_idle(1)) calm = calm + 1;
      else calm = 0;
      if (cycle - start > limit) fail("committed writes did not all reach the fabric");
    end
  end
endtask

// Final memory against the reference model
task automatic check_memory;
  integer pair;
  integer index;
  integer bad;
  reg [127:0] expected;
  reg [127:0] seen;
  reg [127:0] mask;
  begin
    bad = 0;
    for (pair = 0; pair < 2; pair = pair + 1)
      for (index = 0; index < `TB_MEM_BEATS; index = index + 1) begin
        if (pair == 0) begin
          expected = pair_slot[0].ref_model.rmem[index];
          mask = ~strb_bits(pair_slot[0].ref_model.loose[index]);
          seen = pair_slot[0].mem.mem[index];
        end else begin
          expected = pair_slot[1].ref_model.rmem[index];
          mask = ~strb_bits(pair_slot[1].ref_model.loose[index]);
          seen = pair_slot[1].mem.mem[index];
        end
        if ((expected & mask) !== (seen & mask)) begin
          if (bad < 4)
            $display("[%0d] fabric %0d address %h holds %h, expected %h", cycle, pair,
                     `TB_MEM_BASE + index * 16, seen & mask, expected & mask);
          bad = bad + 1;
        end
      end
    if (bad != 0) tb_error("final memory differs from the reference model");
  end
endtask

task automatic check_pops;
  reg [8*128-1:0] text;
  begin
    $sformat(text, "device pops %0d and %0d, committed device loads %0d and %0d",
             pair_slot[0].mem.device_pops, pair_slot[1].mem.device_pops,
             pair_slot[0].ref_model.committed_dld, pair_slot[1].ref_model.committed_dld);
    note(text);
    if (pair_slot[0].mem.device_pops != pair_slot[0].ref_model.committed_dld ||
        pair_slot[1].mem.device_pops != pair_slot[1].ref_model.committed_dld)
      tb_error("device pops differ from the device loads that committed");
  end
endtask

// Stop the cores, leave lock, drain the fabric and compare
task automatic final_checks(input pops);
  integer pair;
  reg [8*128-1:0] text;
  begin
    note("halting the programs");
    halt_all();
    wait_quiet(60000);
    for (pair = 0; pair < 2; pair = pair + 1) if (in_lock[pair]) exit_lock(pair);
    wait_quiet(60000);
    note("waiting for the fabric to drain");
    wait_fabric_idle(200000);
    note("comparing final memory with the reference model");
    check_memory();
    if (pops) check_pops();
    $sformat(text, "reads checked %0d and %0d, fabric writes %0d and %0d, commits %0d and %0d",
             pair_slot[0].ref_model.reads_checked, pair_slot[1].ref_model.reads_checked,
             pair_slot[0].ref_model.fabric_writes, pair_slot[1].ref_model.fabric_writes,
             pair_slot[0].ref_model.commits, pair_slot[1].ref_model.commits);
    note(text);
    cov.report();
    repeat (4) @(posedge clk);
  end
endtask

// Run traffic for a number of cycles
task automatic run_cycles(input integer cycles);
  reg [8*128-1:0] text;
  begin
    $sformat(text, "running traffic for %0d cycles", cycles);
    note(text);
    repeat (cycles) @(posedge clk);
  end
endtask

// Injection limited to device or normal accesses
task automatic core_inject_select(input integer core, input [4:0] kind, input [63:0] at,
                                  input [9:0] word, input [5:0] bit_index, input [1:0] select);
  begin
    core_inject(core, kind, at, word, bit_index, 1'b0);
    case (core)
      0: core_slot[0].core.inj_select = select;
      1: core_slot[1].core.inj_select = select;
      2: core_slot[2].core.inj_select = select;
      default: core_slot[3].core.inj_select = select;
    endcase
  end
endtask

// Directed instructions, keyed by retired-instruction count
task automatic core_script_entry(input integer core, input integer index, input [3:0] kind,
                                 input [39:0] addr, input [6:0] id);
  case (core)
    0: core_slot[0].core.script_entry(index, kind, addr, id);
    1: core_slot[1].core.script_entry(index, kind, addr, id);
    2: core_slot[2].core.script_entry(index, kind, addr, id);
    default: core_slot[3].core.script_entry(index, kind, addr, id);
  endcase
endtask

task automatic core_script_start(input integer core, input [63:0] base, input integer length,
                                 input repeat_script);
  case (core)
    0: core_slot[0].core.script_start(base, length, repeat_script);
    1: core_slot[1].core.script_start(base, length, repeat_script);
    2: core_slot[2].core.script_start(base, length, repeat_script);
    default: core_slot[3].core.script_start(base, length, repeat_script);
  endcase
endtask

// Fabric always ready, with the shortest response latency
task automatic fabric_fast(input integer pair, input reorder_ids);
  case (pair)
    0: begin
      pair_slot[0].mem.configure(seed, 10'd1000, 0, 0, reorder_ids, 10'd0);
      pair_slot[0].mem.w_always = 1'b1;
    end
    default: begin
      pair_slot[1].mem.configure(seed + 64'd77, 10'd1000, 0, 0, reorder_ids, 10'd0);
      pair_slot[1].mem.w_always = 1'b1;
    end
  endcase
endtask

// Fabric with random backpressure and a latency range
task automatic fabric_timing(input integer pair, input [9:0] ready, input integer min_latency,
                             input integer max_latency);
  case (pair)
    0: pair_slot[0].mem.configure(seed, ready, min_latency, max_latency, 1'b1, 10'd100);
    default: pair_slot[1].mem.configure(seed + 64'd77, ready, min_latency, max_latency, 1'b1, 10'd100);
  endcase
endtask

// Offline requester: raise and drop a request from the requester's flop. Each call returns in
// the second half of a cycle, and the flop takes the new level at the next edge.
task automatic offline_raise(input integer core);
  begin
    @(negedge clk);
    while (offline_ack[core] || offline_deny[core]) @(negedge clk);
    offline_want[core] = 1'b1;
  end
endtask

task automatic offline_drop(input integer core);
  begin
    @(negedge clk);
    offline_want[core] = 1'b0;
  end
endtask

// Wait for the answer: 1 for ack, 2 for deny
task automatic offline_wait(input integer core, input integer limit, output integer answer);
  reg [63:0] start;
  reg [8*128-1:0] text;
  begin
    start = cycle;
    answer = 0;
    while (answer == 0) begin
      @(negedge clk);
      if (offline_ack[core]) answer = 1;
      else if (offline_deny[core]) answer = 2;
      else if (cycle - start > limit) begin
        $sformat(text, "core %0d got no answer to its offline request in %0d cycles", core, limit);
        fail(text);
      end
    end

    // Return once the monitor has recorded the answer's cycle
    @(negedge clk);
  end
endtask

// Drop the request and wait until the window has closed
task automatic offline_release(input integer core);
  begin
    offline_drop(core);
    while (offline_ack[core] || offline_deny[core] || offline_req[core]) @(negedge clk);
  end
endtask

// Expected outcome (0 any, 1 ack, 2 deny at once, 3 deny by a timeout)
task automatic offline_expect_outcome(input integer core, input [1:0] outcome);
  offline_expect[core*2+:2] = outcome;
endtask

// The TIMEOUT fields that the monitors expect of a pair's requests
task automatic offline_timeouts(input integer pair, input [31:0] timeout);
  integer core;
  begin
    for (core = pair * 2; core < pair * 2 + 2; core = core + 1) begin
      offline_drain_log[core*5+:5] = timeout[4:0];
      offline_flush_log[core*5+:5] = timeout[12:8];
    end
  end
endtask

// Hold or release the reset of one core model, and scan it
task automatic core_reset_hold(input integer core, input hold);
  case (core)
    0: core_slot[0].core.core_reset = hold;
    1: core_slot[1].core.core_reset = hold;
    2: core_slot[2].core.core_reset = hold;
    default: core_slot[3].core.core_reset = hold;
  endcase
endtask

task automatic core_scramble(input integer core, input on);
  case (core)
    0: core_slot[0].core.scramble = on;
    1: core_slot[1].core.scramble = on;
    2: core_slot[2].core.scramble = on;
    default: core_slot[3].core.scramble = on;
  endcase
endtask

function automatic [63:0] core_boot_pc(input integer core);
  case (core)
    0: core_boot_pc = core_slot[0].core.boot_image[`TB_W_PC];
    1: core_boot_pc = core_slot[1].core.boot_image[`TB_W_PC];
    2: core_boot_pc = core_slot[2].core.boot_image[`TB_W_PC];
    default: core_boot_pc = core_slot[3].core.boot_image[`TB_W_PC];
  endcase
endfunction

function automatic integer core_dirty(input integer core);
  case (core)
    0: core_dirty = core_slot[0].core.dirty_count();
    1: core_dirty = core_slot[1].core.dirty_count();
    2: core_dirty = core_slot[2].core.dirty_count();
    default: core_dirty = core_slot[3].core.dirty_count();
  endcase
endfunction

function automatic core_device_read(input integer core);
  case (core)
    0: core_device_read = core_slot[0].core.device_read_waiting();
    1: core_device_read = core_slot[1].core.device_read_waiting();
    2: core_device_read = core_slot[2].core.device_read_waiting();
    default: core_device_read = core_slot[3].core.device_read_waiting();
  endcase
endfunction
