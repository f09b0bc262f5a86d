# Chirripo-DCLS

Version 1.1. This release holds two blocks: Chirripo-DCLS and its companion, the logic BIST
and scan-compression controller `cpo_bist_top` (see below), which tests one core of a pair at
speed while the core's partner keeps running. Chirripo-DCLS gained an offline handshake for it
and keeps its size.

Chirripo-DCLS is a split-lock safety controller for a cluster of four out-of-order RV64GC
cores. It serves two core pairs. Software switches each pair at run time between delayed
lockstep, with 1 to 16 cycles of skew, and independent execution. In lockstep a pair
recovers from a transient fault by rolling back to a checkpoint, and its stores are held in
a 16 KB gated write buffer until the epoch that made them has been verified.

```
                +-------------------------- cpo_pair (x2) ---------------------------+
 primary AXI ==>| cpo_rep --slice--+                                                  |
 checker AXI ==>|   |   --slice----+--> cpo_axi_mux ==> cpo_gate ==> cpo_log ==> m_axi |==> SoC
                |   |  (lock: checker sunk, fed from the delay line)                  |
 retire, acks ->|   +--> delay lines --> cpo_cmp --mismatch--> cpo_seq <--> cpo_ckpt  |
 drain, flush <-|<-- cpo_seq, cpo_align, cpo_ckpt     state ports <--> align, ckpt     |
 irq_i -> sync->|--> primary; checker gets the primary's levels skew cycles later     |
                +-------------------------------------------------------------------+
 APB4 ==> cpo_regs (both pairs)                     fault_o[1:0] (dual rail) <== both pairs
```

## Features

Every feature of the requirements is in the RTL, wired into the top level and exercised
there. Each item below is exercised by a self-checking test that passes (see
`dv/tests/tests.txt` and `dv/unit/gate/tests.txt`).

- Two independent core pairs, each switched at run time between split mode and delayed
  lockstep through the APB register file, with a one-deep request queue and refusal
  (PSLVERR) of a request that finds it full.
- Entry that drains and flushes both cores, copies the primary's state (64 to 512 words) into
  the checker, verifies both and releases them in one cycle with the checker 1 to 16 cycles
  behind. Exit through a final checkpoint, with the checker restarted at the boot address
  taken when the exit starts.
- Skew delay lines in RAM with a register bypass for skew 1, a two-stage bit-exact comparator
  over every AXI channel, the acks and a 64-bit retire signature, with per-lane flags and an
  idle-lane self-test whose injections are counted and whose miss is a fatal fault.
- A gated write buffer of 256 lines of 64 bytes in two banks: epochs with commit and discard,
  merging only into the youngest line, ordered drain under one fabric ID, device lines issued
  alone, read forwarding of the youngest bytes, a device-read side slot, watermark and open
  limit, and the post-exit drain.
- Checkpoints on the instruction interval, the watermark, device accesses, a full log, idle
  epochs and exits, with a double-buffered state image, rollback through a restore of both
  cores and a retry limit. A comparator mismatch flagged before the commit cancels it.
- A device-read log of 8 entries per pair that replays device reads after a rollback, so the
  device sees each read once, and faults on a diverging or unused replay.
- Per-phase timeouts, fault records with counts, event counters and a dual-rail fault output.
  A fault stops a rollback's restore before the fault clear writes the boot addresses, and a
  FAULT_CLEAR that meets a new fault is refused with PSLVERR. The C header
  `sw/include/cpo_regs.h` describes the register map, and the test `regs_header` checks it
  against the block.
- Every port opens from a reset flop one cycle after reset, so no ready depends on the reset
  pin or on another unit's payload in the same cycle.
- An offline handshake per core (`offline_req`, `offline_ack`, `offline_deny`) that takes one
  core of a split pair out of service while its partner runs: the core is drained, flushed
  and isolated before the ack, a request that can't be taken or whose drain or flush times out
  is denied, mode requests and fault clears for the pair are refused while a core is offline,
  and STATUS and CNT_OFFLINE_DENY show it.

## Logic BIST controller

The repository also holds a companion block, the logic BIST and scan-compression controller
`cpo_bist_top`. It tests one core at a time at speed while the core's partner keeps running
through Chirripo-DCLS, which takes the core offline on the controller's request. Its
specification is `doc/bist_interface.rst`, and it shares the clock and the reset of the cluster.

```
 APB4 ==> cpo_bist_regs --settings, start, abort--> cpo_bist_seq --offline_req/ack/deny--> Chirripo-DCLS
              ^  result, signature                     |      \--start, exit--> cpo_bist_occ
              |                                        v               | scan_en, clk_en, strobe
 m_axi (read) <== cpo_bist_fetch --8 channel bits--> cpo_bist_stim --ST--> cpo_bist_port ==> core k test port
                                                                              |  SO (registered 4:1)
                                   cpo_bist_resp (mask, MISR, chain check) <--+
 irq_o, fault_o[1:0] (dual rail) <== cpo_bist_regs
```

- Pseudo-random mode: a seeded 64-bit ring generator, a phase shifter to 64 chains (its table
  generated by `scripts/gen_phase_shifter.py`), 1 to 2^24 patterns, a chain mask and a 64-bit
  MISR with 64 parallel inputs.
- Deterministic mode: 8 channel bits a step injected into the cleared generator, 0 to 15
  initialization steps a pattern, and an AXI4 read master that streams the patterns from
  memory in bursts of up to 8 beats that never cross 4 KB, with several outstanding, RREADY
  always high and a 32-beat stream buffer.
- A chain test before the patterns or alone, which passes chains of any length up to the
  programmed one and records the lowest failing chain and the count.
- Launch-on-capture at speed with one or two pulses, a shift divider of 1 to 16 and 2 to 15
  settle cycles. Every scan-path register moves only with the shift strobe.
- The offline handshake with a timeout, an exit that always resets the core for 32 cycles
  with its clock running, and a test that ends only when no read burst is outstanding.
- Results (pass, signature mismatch, chain failure, denied, offline timeout, fetch error, fetch
  timeout, aborted), status, signature readback, a test count, `irq_o` and a dual-rail
  `fault_o`. Settings are taken at the start, and the C header `sw/include/cpo_bist_regs.h`
  describes the map.
- Cores not under test see their functional values in every cycle.

## Using it

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `cpo_top.f` and `cpo_bist_top.f` file lists, `cpo_defs.vh` and `cpo_bist_defs.vh` shared definitions |
| `sw/include/cpo_regs.h`, `sw/include/cpo_bist_regs.h` | Register maps for software |
| `doc/interface.rst` | The specification: ports, core contract, modes, ordering rules, registers, offline handshake |
| `doc/bist_interface.rst` | The logic BIST controller's specification |
| `doc/design_review.rst` | Cases that broke the plan, their fixes, the tests that cover them and the runs without the fixes |
| `doc/protocol_model.rst` | The Murphi models of the epoch protocol and the gate pipeline |
| `doc/formal.rst` | The formal proofs, their depths and results |
| `doc/coverage.rst` | How coverage is measured, the exclusions and the figures |
| `doc/mutants.rst` | The planted-fault table and its results |
| `doc/synthesis.rst` | How the design is synthesized and timed, with the latest figures |
| `doc/layout.rst` | How the design is laid out unit by unit, at which sizes and why, with the latest figures |
| `doc/signoff.rst` | Equivalence of the netlists and the gate-level runs, with the latest results |
| `dv/` | Testbenches, reference models, bound assertion checkers, coverage, planted faults, gate-level runs; `dv/bist/` is the logic BIST controller's testbench and `dv/cluster/` joins both blocks |
| `formal/` | SymbiYosys proofs of the gate, the sequencer, the commit and the logic BIST controller |
| `syn/` | Constraints, synthesis and layout report summaries, layout configuration |
| `model/` | Murphi models (`make model`) |
| `tools/` | Everything that names the team's synthesis, layout, simulation and equivalence tools |

The test command, which CI runs through `.ci/run`, is:

```
make -k lint test elab mutants coverage formal
```

`lint` runs Verilator and slang on both builds of Chirripo-DCLS and on the logic BIST
controller and checks the Verible formatting (`make format` applies it). `test` runs the
top-level tests in the team simulator and in Verilator, the smoke list in Icarus, the gate's own
tests, the tests that need a planted fault in a copy of the design (`dv/faults`), the logic BIST
controller's tests (`dv/bist`, smoke list in Icarus) and the cluster tests of both blocks
(`dv/cluster`, smoke list in Icarus). The Verilator runs of Chirripo-DCLS use the coverage
builds, and so do those of the logic BIST controller, so `coverage` reuses them and only
merges and judges the data of each block. `elab` checks both blocks for latches, loops and bad
nets. `mutants` and `formal` take in the logic BIST controller's planted faults and proofs.
Targets outside CI: `make synth` and `make synth-bist` (full-size synthesis and timing at
450 MHz), `make pnr` (layout under OpenROAD-flow-scripts, unit by unit, the pair and the top
whole, and the logic BIST controller whole), `make equiv-synth`, `make equiv-pnr`, `make
equiv-bist-synth`, `make gls-top`, `make gls-reset`, `make gls-bist` and `make gls-bist-reset`
(netlist sign-off), `make mutants-bist`, `make formal-bist-sva`, `make review-faults` (the
review table's tests on copies without their fixes), `make formal-deep` and `make formal-sva`
(longer proofs and the simulation versions of the properties) and `make model` (protocol
models). The tools each step uses are listed in `tools/README.rst`.

The top-level testbench runs each group of tests (one `dv/tb/tb_tests_*.svh` file) in a process
of its own and the composite helpers (lock entry and exit, mode waits, fault clears) in one
service process, so Verilator compiles it as several small functions. A new test file adds one
`TB_TEST_GROUP` line in `dv/tb/tb_top.sv`.

## Measured results

Every figure below was measured on the present RTL, except the layout and equivalence runs of
the units whose RTL has not changed since those runs (named in `doc/layout.rst`). The tests run on seed 1 unless the
test list gives a test its own seeds.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Mismatch flag latency, every lane, skew 1, 2 and 16 | at most skew + 3 cycles | skew + 2 cycles on all 11 lanes | `make test` (`mismatch_lanes`) |
| Entry overhead beyond drain and flush, N = 64 | at most 2N + 64 = 192 cycles | 144 cycles | `make test` (`entry_exit_time_64`) |
| Entry overhead, N = 512 | at most 1,088 cycles | 1,040 cycles | `make test` (`entry_exit_time_512`) |
| Entry overhead right after an exit, N = 64, 256, 512 | at most 2N + 64 | 144, 528 and 1,040 cycles | `make test` (`exit_then_entry`) |
| Exit overhead, N = 64 | at most N + 64 = 128 cycles | 78 cycles | `make test` (`entry_exit_time_64`) |
| Exit overhead, N = 512 | at most 576 cycles | 526 cycles | `make test` (`entry_exit_time_512`) |
| Rollback, mismatch to release beyond the flush, N = 64 | at most 128 cycles | 69 cycles | `make test` (`rollback_budget_64`) |
| Rollback, N = 512 | at most 576 cycles | 517 cycles | `make test` (`rollback_budget_512`) |
| Buffer intake and release in lock, skew 1 and 16 | one beat a cycle each, no bubble at an epoch change | 1.000 beats a cycle in and out, 0 stalls and 0 bubbles across 11 to 12 epoch changes | `make test` (`stream_skew1`, `stream_skew16`) |
| Offline handshake: answer to a request that can't be taken | next cycle | next cycle, every denial reason | `make test` (`offline_deny_modes`) |
| Offline handshake: drain and flush timeouts | a deny, no fault, the core keeps running | a deny exactly 2^k + 1 cycles after each wait began, no fault | `make test` (`offline_deny_timeout`) |
| Partner's reads while a core goes offline with a slow device read outstanding | never stalled by the offline core | 197 R beats taken while the device read waited, longest gap 110 cycles, 47 cycles during the isolation | `make test` (`offline_dirty_device`) |
| Clock, ASAP7 slow corner, full-size synthesized netlist | 450 MHz (2.222 ns) | met, worst slack 211.3 ps, no failing endpoint of 81,595 (315,263 cells, 64 macros) | `make synth` |
| The same at high effort | 450 MHz | met, worst slack 228.2 ps (311,033 cells) | `make synth SYNTH_EFFORT=high` |
| Synthesis tool's layout estimate of the whole top | 450 MHz | met with 79 ps (medium effort) and 58 ps (high effort); paths that cross a unit's port keep less than 100 ps in the estimate's share of them, the worst -20.9 ps (see the known issues) | `make synth`, `make synth SYNTH_EFFORT=high` |
| Layout, ASAP7, 450 MHz, WC and BC corners | every net routed, no router DRC violation, no negative setup or hold slack | 17 of 17 runs pass at full size: every unit of the pair and the top, the whole gate and its five units, and the pair and the top whole (351,739 cells and 64 macros for the top). Every net routed, 0 DRC, worst setup slack 493.6 ps (`cpo_gate_read`, WC), worst hold slack 19.4 ps (`cpo_top`, BC) (per run in the table below) | `make pnr` |
| Synthesized full-size netlist equal to the RTL | proved | proved whole, 64 macros compared at their pins, in 71 s | `make equiv-synth` |
| Routed netlists equal to the RTL | every routed netlist proved | 17 of 17 proved, the whole pair (35 s) and the whole top (93 s) included, and the logic BIST controller's as well | `make equiv-pnr` |
| Top-level test on the synthesized netlist | passes | `rollback_recover` passed on seeds 1, 2 and 3, and so did the five tests of the mended refusal, comparator start, device-read and reset cases and `fault_discard_reads` | `make gls-top` |
| Synthesized netlist leaving reset from X | every control output known | none unknown | `make gls-reset` |
| Self-checking tests | every test passes | Chirripo-DCLS: 98 of 98 top-level runs in the team simulator and in Verilator, 48 of 48 gate-unit runs in both, 7 of 7 in Icarus and 2 of 2 runs on planted-fault copies | `make test` |
| Line and branch coverage of the Chirripo-DCLS RTL | 90% each | 99.3% of lines (998 of 1,005), 99.1% of branches (1,008 of 1,017), 21 of 21 test plan cover points, 80 of 80 checker cover points | `make coverage` |
| Planted faults | 30 per block, each killed, proved equal or one of two waivers | 60 of 60: Chirripo-DCLS 23 killed, 5 proved equal, 2 waived; logic BIST controller 23 killed, 7 proved equal, none waived | `make mutants` |
| Formal proofs in CI | every task passes at its stated depth | 15 of 15 tasks pass: Chirripo-DCLS 10 (the commit proof and the sequencer's three proofs, its offline proof included, unbounded, the gate's line, write, read and reset checks and the commit's word checks bounded at the depths in `doc/formal.rst`) and the logic BIST controller's 5 | `make formal` |
| CI, fresh clone, empty HOME, 8 cores | about 30 minutes | 19 min 8 s, every step passing, with nothing else running but two short simulations at its start | `.ci/run` |
| CI, the same, restricted to 2 cores | under 120 minutes, CI's limit | 31 min 26 s, every step passing, with nothing else running on the machine (on a later commit than the 8-core run's, which differs from it only in documents and in the review-fault table that CI does not run) | `taskset -c 0,1 .ci/run` |

Layout runs, one a row, all at 450 MHz with the constraints of `syn/cpo_top.sdc` (the logic BIST
controller with its own, which give the same port delays). Slack is in picoseconds, the wall
time in seconds of the router's flow. Every unit of the pair and the top is laid out alone at
full size, the whole gate and its five units as well, and the pair and the top whole.

| Run | Cells | Macros | Area um2 | Nets routed | DRC | Setup WC | Setup BC | Hold WC | Hold BC | Wall s | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `cpo_sync` | 101 | 0 | 14.9 | 119 of 119 | 0 | 1,549.8 | 1,666.3 | 54.2 | 23.7 | 144 | `make pnr-cpo_sync` |
| `cpo_seq` | 998 | 0 | 120.4 | 1,079 of 1,079 | 0 | 1,104.7 | 1,230.4 | 45.6 | 26.0 | 62 | `make pnr-cpo_seq` |
| `cpo_cmp` | 1,506 | 0 | 163.9 | 2,216 of 2,216 | 0 | 1,205.9 | 1,501.2 | 38.3 | 26.0 | 36 | `make pnr-cpo_cmp` |
| `cpo_axi_mux` | 4,617 | 0 | 580.5 | 5,341 of 5,341 | 0 | 945.9 | 1,143.9 | 41.1 | 26.5 | 55 | `make pnr-cpo_axi_mux` |
| `cpo_ckpt` | 5,825 | 4 | 3,617.4 | 6,350 of 6,350 | 0 | 1,009.9 | 1,246.7 | 38.7 | 25.2 | 61 | `make pnr-cpo_ckpt` |
| `cpo_regs` | 6,596 | 0 | 873.1 | 6,797 of 6,797 | 0 | 675.2 | 1,139.5 | 36.5 | 28.2 | 63 | `make pnr-cpo_regs` |
| `cpo_align` | 7,031 | 0 | 967.2 | 7,463 of 7,463 | 0 | 1,221.3 | 1,278.9 | 47.2 | 27.3 | 69 | `make pnr-cpo_align` |
| `cpo_log` | 11,971 | 0 | 1,640.9 | 12,422 of 12,422 | 0 | 1,108.4 | 1,244.2 | 23.1 | 20.0 | 76 | `make pnr-cpo_log` |
| `cpo_gate_dev` | 435 | 0 | 50.9 | 521 of 521 | 0 | 1,126.8 | 1,236.0 | 49.9 | 34.4 | 57 | `make pnr-cpo_gate_dev` |
| `cpo_gate_intake` | 2,764 | 0 | 282.5 | 2,999 of 2,999 | 0 | 1,028.3 | 1,187.6 | 50.4 | 32.4 | 74 | `make pnr-cpo_gate_intake` |
| `cpo_gate_read` | 26,243 | 0 | 2,897.3 | 35,609 of 35,609 | 0 | 493.6 | 926.4 | 43.2 | 28.8 | 64 | `make pnr-cpo_gate_read` |
| `cpo_gate_drain` | 11,834 | 0 | 1,700.1 | 12,486 of 12,486 | 0 | 1,029.2 | 1,191.5 | 39.3 | 22.1 | 84 | `make pnr-cpo_gate_drain` |
| `cpo_gate_fwd` | 25,637 | 0 | 3,380.7 | 27,590 of 27,590 | 0 | 578.2 | 963.0 | 40.6 | 32.2 | 141 | `make pnr-cpo_gate_fwd` |
| `cpo_rep` | 48,658 | 8 | 7,132.6 | 51,919 of 51,919 | 0 | 888.4 | 1,120.8 | 31.8 | 20.8 | 119 | `make pnr-cpo_rep` |
| `cpo_gate` | 91,905 | 20 | 18,410.3 | 94,329 of 94,329 | 0 | 724.5 | 1,048.3 | 25.2 | 20.1 | 126 | `make pnr-cpo_gate` |
| `cpo_pair` | 168,903 | 32 | 32,404.5 | 174,509 of 174,509 | 0 | 721.4 | 1,208.4 | 44.5 | 19.7 | 181 | `make pnr-cpo_pair` |
| `cpo_top` | 351,739 | 64 | 66,128.0 | 362,576 of 362,576 | 0 | 638.1 | 1,070.3 | 36.3 | 19.4 | 531 | `make pnr-cpo_top` |
| `cpo_bist_top` | 24,460 | 0 | 3,491.1 | 25,008 of 25,008 | 0 | 742.3 | 1,322.4 | 42.7 | 21.0 | 102 | `make pnr-cpo_bist_top` |

### Logic BIST controller

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Shift stalls at divider 1, deterministic mode, first beat 256 cycles after its address, then a beat a cycle | none after the first step | 0 stalls, with 0 and 6 initialization steps | `make test` (`bist.no_stall`) |
| Pattern phase time | at most PATTERNS x ((INIT + LENGTH + P) x DIVIDER + 2 x SETTLE + 4) cycles | exactly PATTERNS x ((INIT + LENGTH + P) x DIVIDER + 2 x SETTLE + PULSES) in every test without stalls, for example 8,206 of a budget of 8,212 at length 4,096 and 975 of 984 at divider 16 | `make test` (`bist.pattern_time` and every pattern test) |
| Exit reset of the core under test | 32 cycles with its clock running | 32 cycles in every test that entered test mode | `make test` (every BIST test) |
| Clock, ASAP7 slow corner, synthesized netlist | 450 MHz (2.222 ns) | met, worst slack 398.5 ps, no failing endpoint of 6,496, layout estimate 407.5 ps | `make synth-bist` |
| Size | near or under 40,000 cells, to be laid out whole | 22,948 cells, 6,144 flops | `make synth-bist` |
| Layout, laid out whole, ASAP7, 450 MHz, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | 24,460 cells, every net routed, 0 DRC, worst setup slack 742.3 ps (WC), worst hold slack 21.0 ps (BC) | `make pnr-cpo_bist_top` |
| Synthesized and routed netlists equal to the RTL | proved | both proved, in 7 s and 10 s | `make equiv-bist-synth`, `make equiv-pnr-cpo_bist_top` |
| A test on the synthesized netlist that goes offline, runs a deterministic test with two pulses and returns the core | passes | `pulses2` passed, and so did every other of the 66 tests | `make gls-bist` |
| Synthesized netlist leaving reset from X | every control output known | all 12 control outputs (283 bits) known and at their specified values | `make gls-bist-reset` |
| Self-checking tests | every test passes | 66 of 66 in the team simulator and in Verilator, 12 of 12 in Icarus | `make test` (`test-bist-*`) |
| Cluster tests of both blocks | every test passes | 5 of 5 in the team simulator and in Verilator, 1 of 1 in Icarus | `make test` (`test-cluster-*`) |
| Line and branch coverage of the logic BIST RTL | 90% each | 100% of lines (502) and branches (333), three lines excluded with their reasons, 40 of 40 test plan cover points (every result, an abort in every step, every mode, every divider, one and two pulses), 39 of 39 checker cover points | `make coverage` |
| Proofs | every task passes | 5 of 5: the handshake, the exit reset and the clamps of cores not under test unbounded (PDR), the busy-time bound unbounded by 3-induction at small settings, and the release cover | `make formal` (`formal-bist`) |

## Known issues

Each line names what does not work or is not shown, and why. No test fails today, so every
known-issues list (`dv/tests/known_issues.txt`, `dv/unit/gate/known_issues.txt`,
`dv/bist/known_issues.txt`, `dv/cluster/known_issues.txt`) is empty. No known fault corrupts
data or hangs a pair whose cores keep the core contract, or a test of the logic BIST
controller.

- The synthesis tool's layout estimate gives each kept unit a share of every path that crosses
  its ports. Such paths keep less than 100 ps in that share, the worst at -20.9 ps: flops of
  the gate at its outputs toward the sequencer, the register file and the multiplexer (the
  empty flag into `gate_empty`, -20.9 ps at medium effort and -19.7 ps at high effort), the
  gate's AW outputs into the top's ports (-9.0 ps), the multiplexer's AR slice into the gate
  (5.8 ps at high effort), the register file's watermark setting and the fabric's BID into the
  gate (11.6 ps and 15.0 ps) and the log's `log_room` into the gate (41.5 ps). The estimate of the whole top meets the clock, as do the
  netlist and the layout of the whole top, but these paths have not been moved in the RTL. A
  flop at the far side's inputs would close the first group. An output slice after the gate's
  pass and drain selection closes the AW path but adds a cycle to split-mode writes, and with
  it `selftest_stuck_lane` failed (see the next item) (`doc/synthesis.rst`).
- `cpo_seq` does not ignore a comparator self-test miss once the pair is in fault mode. With the
  gate's AW and W outputs a cycle later (a trial, not this release), two misses of
  `selftest_stuck_lane` fell in consecutive cycles, so the fault event lasted two cycles,
  FAULT_COUNT read 2 and the fault pulse check fired. The released RTL passes that test on all
  its seeds.
- Each fault output keeps its two rails in two flops only because both registers carry the
  `keep` attribute. A synthesis run that ignores the attribute joins them into one flop and an
  inverter, and the equivalence proofs do not notice, because they allow joined flops.
- No routed netlist has been simulated at gate level. The gate-level tests run on the
  synthesized netlists (`doc/signoff.rst`).
- The gate's proofs are bounded and run at 4 lines. In CI the byte-level write checks run to a
  depth of 7 cycles and the read checks to 9, which reach no commit, because a depth of 14
  takes hours a task. Only the line-level checks (depth 16) reach a commit, the drain of its
  line and its B. That a commit follows matching states is proved in full for the control
  rules, and for the state words only up to the first checkpoint of a run (depths 22 and 23)
  (`doc/formal.rst`).
- The gate's proofs assume that a discard lasts at least 16 cycles. The sequencer is shown to
  keep it for N + 5 cycles after a rollback but only 5 after a fault and its clear, and the
  path from a drained core to an idle gate port is not proved.
- The reserve check (`dv/sva/cpo_gate_reserve_sva.sv`) ignores checkpoint requests for four
  cycles after a commit or discard, because the gate's request takes that long to fall, so a
  request raised in that window is counted up to four stores late.
- The eqy proofs of planted faults 5 and 22 (`cpo_gate_fwd`) take 4 to 10 minutes on a quiet
  machine. On a heavily loaded one they reached the runner's 15-minute limit, and
  `make mutants` then fails.
- The state port carries no tag, so a state-read response that a core returns more than 4
  cycles after a fault can be taken as the answer to a read of the next compare. Only a core
  that breaks the state port's latency in the core contract can cause this.
- The mismatch of a retire beat is flagged at skew + 2 cycles. A trial that flagged it at
  skew + 3, which the target allows, broke the device-read replay of `device_compare_replay`,
  so the replay relies on the cycle that the design has today.
- The reference model discards the open epoch at the fault clear, not at the fault, so
  `fault_discard_reads` checks the reads in fault mode itself.
- The reference model does not predict the answers to refused reads, so the tests that issue
  them (`refused_read_fault`, `refused_read_discard`) check those answers themselves. In
  `refused_read_discard` only one or two of the 17 rounds get the read taken in discard state
  during a rollback, and in several rounds of both tests the core model's flush drops the read
  before it is issued. Those rounds are logged, not checked. The gate's own tests
  `fault_reads_256` and `fault_reads_8` take such reads in discard state directly.
- A bound check that looks back a cycle (`$past`, `$rose`, `$fell`, `$stable`, or a register
  of the checker that reset does not clear) is off for the first edge after a reset (two edges
  in the offline checker), because it would compare the reset value with the value from before
  the reset. A few checks of ports that open one cycle after reset are off for that edge as
  well. Every other check, and every reset-value check, stays on.
- The bound check of the ENTER settle (`a_enter_settle`) checks only the first two gated cycles
  of each ENTER that no abort cuts short, not all SETTLE cycles.
- `selftest_stuck_lane` forces a flop inside the comparator, so it can't run on a netlist.
- `c_commit_cancel`, the checker cover point of a mismatch flagged between a matching compare
  and its commit, has a one-cycle window that moves with the program's state. The Verilator
  run of `cover_commit_cancel` reaches it on this RTL, but did not on earlier RTL, so a change
  elsewhere can make `make coverage` fail on it.
- Coverage counts a checker's cover point by its label, so the copies of a point in a
  `generate` loop (for example `c_result` of the logic BIST controller) count as one, hit if
  any copy is hit. The cluster testbench's runs are not counted.
- On 2 cores CI takes about 31 minutes of its 120-minute limit. The team simulator's top-level
  runs, the Verilator builds and the planted faults take most of it.
- Random tests, `mismatch_lanes` and `fault_discard_reads` run on two or three fixed seeds, and
  every other test on seed 1. Icarus runs only the smoke lists.
- The busy-time bound of the logic BIST controller is proved only at small settings (LENGTH 16,
  at most 2 patterns, divider 2), and no proof covers a reset in the middle of a test.
- An offline request during the post-exit drain of its pair can't complete a flush with dirty
  lines until the gate has drained, because the gate takes no write then. With the default
  timeouts the offline drain or flush timeout (a deny) and the gate timeout (a pair fault) race.
- The cluster testbench checks the pulse counts of the core under test, not the capture and
  exit waveforms cycle by cycle (the controller's own testbench does), and runs with interrupt
  levels at 0. It serves its composite operations from a service process and APB requesters of
  its own instead of those of the Chirripo-DCLS testbench, which are tied to that testbench's
  top.
- The port checker of the offline handshake can't tell the even core's writes from the gate's
  drained lines at the fabric port, so it checks isolation there for reads and the odd core's
  writes only. The isolation of every core is checked at the core ports.
- The reference model of the Chirripo-DCLS testbench commits a compared epoch only when the
  primary is released, so a fault between an exit's commit and its release makes it treat the
  committed epoch as discarded. `boot_take_busy` runs its exit with no stores to avoid that.
  The same test reaches the case of a fault clear that starts while the state-transfer unit
  still finishes an exit's transfer and checks the addresses each transfer writes, but on that
  path the exit's write leaves before the clear starts, so the per-transfer copy of the boot
  addresses is not itself shown at the ports.
