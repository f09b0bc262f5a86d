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
  idle-lane self-test.
- A gated write buffer of 256 lines of 64 bytes in two banks: epochs with commit and discard,
  merging only into the youngest line, ordered drain under one fabric ID, device lines issued
  alone, read forwarding of the youngest bytes, a device-read side slot, watermark and open
  limit, and the post-exit drain.
- Checkpoints on the instruction interval, the watermark, device accesses, a full log, idle
  epochs and exits, with a double-buffered state image, rollback through a restore of both
  cores and a retry limit.
- A device-read log of 8 entries per pair that replays device reads after a rollback, so the
  device sees each read once.
- Per-phase timeouts, fault records, counters and a dual-rail fault output. The C header
  `sw/include/cpo_regs.h` describes the register map.
- Murphi models of the epoch protocol and of the gate pipeline (`make model`), whose findings
  are in `doc/protocol_model.rst` and the specification.

## Using it

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `cpo_top.f` file list, `cpo_defs.vh` shared definitions |
| `sw/include/cpo_regs.h` | Register map for software |
| `doc/interface.rst` | The specification: ports, core contract, modes, ordering rules, registers |
| `doc/design_review.rst` | Cases that broke the plan, their fixes and the tests that cover them |
| `doc/protocol_model.rst` | The Murphi models of the epoch protocol and the gate pipeline |
| `doc/synthesis.rst` | How the design is synthesized and timed |
| `dv/` | Testbench, reference model, bound assertion checkers, unit testbench of the gate, mutants |
| `syn/` | Constraints, synthesis report summary, layout configuration |
| `model/` | Murphi models (`make model`) |
| `tools/` | Everything that names the team's synthesis, layout, simulation and equivalence tools |

The test command, which CI runs through `.ci/run`, is:

```
make -k lint test elab mutants
```

Other targets: `make synth` (full-size synthesis and timing at 450 MHz, outside CI) and
`make model` (protocol models, outside CI). The tools each step uses are listed in
`tools/README.rst`.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Entry overhead beyond drain and flush, N = 64 | at most 2N + 64 = 192 cycles | 144 cycles | `make test` (`entry_exit_time_64`) |
| Entry overhead, N = 512 | at most 1,088 cycles | 1,040 cycles | `make test` (`entry_exit_time_512`) |
| Exit overhead, N = 64 | at most N + 64 = 128 cycles | 78 cycles | `make test` (`entry_exit_time_64`) |
| Exit overhead, N = 512 | at most 576 cycles | 526 cycles | `make test` (`entry_exit_time_512`) |
| Rollback, mismatch to release beyond the flush, N = 64 | at most 128 cycles | 69 cycles | `make test` (`rollback_budget_64`) |
| Rollback, N = 512 | at most 576 cycles | 517 cycles | `make test` (`rollback_budget_512`) |
| Gate intake and release in lock | one beat a cycle each, no bubble at an epoch change | 512 beats in 512 cycles across three epoch changes | `make test` (`throughput_256` of the gate testbench) |
| Clock, ASAP7 slow corner | 450 MHz (2.222 ns) | worst slack -192.6 ps, 833 failing endpoints; the layout estimate misses by 42.5 ps | `make synth` |
| Size, full design | none | 308,751 cells, 68,140 flops, 64 macros, 60,734 um2 | `make synth` |

The mismatch flag latency (skew + 3) is checked on every lane by `mismatch_lanes`, which is
in the known-issues list below, so no figure is given for it here.

## Known issues

Each line names what does not work yet and why. The tests named here stay in the suite and
are listed in `dv/tests/known_issues.txt` or `dv/unit/gate/known_issues.txt`, so they run in
CI without failing it.

- Timing: `make synth` misses 450 MHz by 192.6 ps. The worst paths run from `rst_n` and from
  the gate's AR acceptance logic through `cpo_axi_mux` into the register slices of `cpo_rep`
  and `cpo_gate`, which combine ready logic over three units in one cycle. This is the second
  attempt at the clock (the first missed by 93.6 ps on a different path, since fixed). Layout
  (`make pnr`) has not been run.
- `retry_limit_0`, `retry_limit_7` and `write_error` fail: writes that the primary issues
  while a fault from lock mode is being entered are taken in discard state but still reach
  the fabric once the fault is cleared (the gate does not hold its discard state while
  `lock_active` is low). Until this is fixed a fault in lock mode can let unverified writes
  out, so it is a release blocker.
- `mismatch_lanes`, `rollback_budget_64` and `rollback_budget_512` pass their own checks in
  at least one simulator, but the gate's assertion `a_job_line_kept` fires just after a
  rollback starts (the team simulator reports it, Verilator stops on it): the discard can
  free a line that a forwarding job still holds.
- Gate unit test `free_after_b_8`: with 8 lines the gate takes a write for a new line while
  every line waits for its B.
- The protocol model's rules for replayed device reads (no wait for log room, the same hold as
  a new read before the compare) are in the specification but not yet checked in the log's
  RTL by a test.
- Mutants (`dv/mutants/mutants.tsv`, thirty deliberate test bugs drawn once): 18 are
  caught by their named test, and the units whose rows are all caught (`cpo_regs`,
  `cpo_chk_responder`, `cpo_gate_drain`, `cpo_gate_read`) run in CI. Nine survive and need a
  new test or a proof of equivalence: rows 5, 18 and 22 (`cpo_gate_fwd`), 10 (`cpo_ckpt`),
  12 (`cpo_seq`), 13 (`cpo_align`), 20 (`cpo_delay_line`), 28 (`cpo_gate`) and 29
  (`cpo_rep`). Rows 20 and 29 change reset values that are loaded before use, so they may be
  equivalent. Rows 14, 24 and 26 name `mismatch_lanes`, which fails on the unchanged design.
- Coverage, the formal proofs in CI and layout are not yet part of the flow. Icarus runs only
  the smoke list `dv/tests/smoke.txt`.
- Tests run on one fixed seed in CI (`SEEDS=1`); more seeds have not been run in full.
