# Chirripo-DCLS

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

Every unit of the first release is in the RTL, wired into the top level and exercised there.
Each item below is exercised by a self-checking test that passes (see `dv/tests/tests.txt`
and `dv/unit/gate/tests.txt`), unless the known-issues list says otherwise.

- Two independent core pairs, each switched at run time between split mode and delayed
  lockstep through the APB register file, with a one-deep request queue and refusal
  (PSLVERR) of a request that finds it full.
- Entry that drains and flushes both cores, copies the primary's state (64 to 512 words) into
  the checker, verifies both and releases them in one cycle with the checker 1 to 16 cycles
  behind. Exit through a final checkpoint, with the checker restarted at a programmed boot
  address.
- Skew delay lines in RAM with a register bypass for skew 1, a two-stage bit-exact comparator
  over every AXI channel, the acks and a 64-bit retire signature, with per-lane flags and an
  idle-lane self-test whose injections are counted and whose miss is a fatal fault.
- A gated write buffer of 256 lines of 64 bytes in two banks: epochs with commit and discard,
  merging only into the youngest line, ordered drain under one fabric ID, device lines issued
  alone, read forwarding of the youngest bytes, a device-read side slot, watermark and open
  limit, and the post-exit drain.
- Checkpoints on the instruction interval, the watermark, device accesses, a full log, idle
  epochs and exits, with a double-buffered state image, rollback through a restore of both
  cores and a retry limit.
- A device-read log of 8 entries per pair that replays device reads after a rollback, so the
  device sees each read once, and faults on a diverging or unused replay.
- Per-phase timeouts, fault records with counts, event counters and a dual-rail fault output.
  The C header `sw/include/cpo_regs.h` describes the register map, and the test `regs_header`
  checks it against the block.
- Every port opens from a reset flop one cycle after reset, so no ready depends on the reset
  pin or on another unit's payload in the same cycle.

## Using it

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `cpo_top.f` file list, `cpo_defs.vh` shared definitions |
| `sw/include/cpo_regs.h` | Register map for software |
| `doc/interface.rst` | The specification: ports, core contract, modes, ordering rules, registers |
| `doc/design_review.rst` | Cases that broke the plan, their fixes and the tests that cover them |
| `doc/protocol_model.rst` | The Murphi models of the epoch protocol and the gate pipeline |
| `doc/formal.rst` | The formal proofs, their depths and results |
| `doc/coverage.rst` | How coverage is measured, the exclusions and the figures |
| `doc/mutants.rst` | The planted-fault table and its results |
| `doc/synthesis.rst` | How the design is synthesized and timed, with the latest figures |
| `dv/` | Testbenches, reference model, bound assertion checkers, coverage, planted faults |
| `formal/` | SymbiYosys proofs of the gate and the sequencer |
| `syn/` | Constraints, synthesis report summary, layout configuration |
| `model/` | Murphi models (`make model`) |
| `tools/` | Everything that names the team's synthesis, layout, simulation and equivalence tools |

The test command, which CI runs through `.ci/run`, is:

```
make -k lint test elab mutants coverage formal
```

`lint` runs Verilator and slang on both builds and checks the Verible formatting (`make format`
applies it). `test` runs the top-level tests in Verilator and the team simulator, the smoke list
in Icarus, the gate's own tests, and the tests that need a planted fault in a copy of the design
(`dv/faults`). `elab` checks the whole design for latches, loops and bad nets. Other targets:
`make synth` (full-size synthesis and timing at 450 MHz), `make formal-deep` and
`make formal-sva` (longer proofs and the simulation versions of the properties) and
`make model` (protocol models), all outside CI. The tools each step uses are listed in
`tools/README.rst`.

## Measured results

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
| Clock, ASAP7 slow corner, netlist | 450 MHz (2.222 ns) | met in the netlist, figures in `doc/synthesis.rst` | `make synth` |
| Line and branch coverage of the RTL | 90% each | 98.9% of lines, 98.2% of branches, 14 of 14 test plan cover points | `make coverage` |

## Known issues

Each line names what does not work yet and why. The failing tests stay in the suite and are
listed in `dv/tests/known_issues.txt`, so they run in CI without failing it.

No top-level or gate unit test fails today, so both known-issues lists are empty. What is
not done, or not shown, is this:

- Layout (`make pnr`), the equivalence check of a routed netlist and the gate-level
  simulation have not been run. The synthesized netlist meets 450 MHz, but the synthesis
  tool's layout estimate misses it, so the clock is not yet shown to hold after layout (the
  figures are in `doc/synthesis.rst`).
- Planted fault 28 (the reset value of the gate's pass-through flag) survives and is not
  proved equivalent. Its copy differs from the design only in payloads that sit under a low
  valid in the cycle after a reset, which no test can see and eqy does not accept. Until it is
  proved, the rows of `cpo_gate` itself do not run in CI. Rows 13 and 18 are waived with
  their reasons in `dv/mutants/mutants.tsv`.
- Planted fault 14 can't be applied: its line, the self-test fault in `cpo_seq`, was rewritten
  and now stands in three places. Until the row is resolved, the rows of `cpo_seq` do not run
  in CI (`doc/mutants.rst`).
- The top-level testbench inlines every test task into one C++ function of about 300,000
  lines. Verilator's front end needs about 6 minutes for it, and the function is compiled
  without optimization (`dv/tb/verilator_opt.mk`), which brought the build from about 33
  minutes to 7. The coverage build compiles it again. A whole CI run with this change has not
  been timed, and it is expected to exceed the half-hour aim.
- The gate's proofs are bounded and run at 4 lines. In CI the byte-level write checks run to
  a depth of 7 cycles, which reaches no commit, and reads see the youngest bytes only in
  `make formal-deep` (depth 11). That a commit follows matching states is not proved, because
  the proof takes the commit as a free input (`doc/formal.rst`).
- The tests that name a review case do not each show that they fail with the fix removed;
  that was checked only where a planted fault or a counterexample covers the same line.
- Random tests run on three fixed seeds and `mismatch_lanes` on three; every other test runs on
  seed 1. Icarus runs only the smoke list in `dv/tests/smoke.txt`.
- Settings written in lock mode are checked to wait for the next entry for SKEW and
  IMAGE_WORDS only; the other settings are only read back.
- The replay rules that a replayed device read waits for no log room and has the same hold as
  a new read are in the specification, but no test aims at them.
- A fault raised in fault mode in the same cycle as an accepted FAULT_CLEAR wins, and the clear
  is dropped without PSLVERR. The specification does not yet say which wins.
- A fault during a rollback's restore does not stop the checkpoint unit's restore writes,
  which with 512 words and an early FAULT_CLEAR could overlap the clear's own writes. No test
  reaches this.
- The late-store assertions of the gate count only from the open limit, so they do not check
  the 80-line reserve itself, and the check that a forwarding job keeps its lines is off for
  the whole discard state.
