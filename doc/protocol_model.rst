Protocol models
===============

Two Murphi models check the epoch protocol of the gated write buffer. The
message model (``model/epoch.m``) follows whole transactions through the pair,
the gate, the checkpoint sequence, the device-read log and the fabric. The
pipeline model (``model/gate_pipe.m``) follows the gate's own pipeline cycle by
cycle, with its tag, valid and pointer tables, the forwarding jobs and the
drain. Both are written at the smallest size at which requests collide. Every
message that a state does not expect is an error, and every run must also reach
each of its cover points.

The rules that the models showed to be needed are collected in `Rules for the
gate and the specification`_. Each counterexample below is written as a case
that you can turn into a directed test.

Running the models
------------------

You run both models with ``make model``, which calls ``model/run.sh``. The
script needs the Debian package ``rumur`` and a C compiler. It generates each
verifier, compiles it with ``cc -O2 -mcx16`` and runs it with a limit of 300
seconds, writing everything under ``build/model/``. It prints one line per run
with the exit status, the run time and the state count, and it exits non-zero
if any run fails, times out or misses a cover point.

Besides the passing runs, the script checks that each rule in `Rule switches`_
is needed. It runs the model once with the rule broken and expects the
counterexample named in the table. A broken rule that no longer fails counts as
a failure, because the check that should catch it has gone dead. These runs use
one thread, so that the search order and the counterexample are the same every
time.

The figures below were measured on a host with 8 hardware threads. A complete
``make model`` took 6 minutes 51 seconds, most of it in the C compiler.

.. list-table::
   :header-rows: 1
   :widths: 30 40 12 10 8

   * - Run
     - Size
     - States
     - Time
     - Result
   * - ``epoch``
     - 8 programs, see `Message model`_
     - 66,212
     - 2 s
     - pass
   * - ``gate_pipe``
     - 4 lines, 3 writes, 2 reads, 2 epoch events, progress checked
     - 301,190
     - 46 s
     - pass
   * - ``gate_pipe_two_lines``
     - 2 lines, 3 writes, 3 reads, 2 epoch events, progress checked
     - 172,054
     - 25 s
     - pass
   * - ``gate_pipe_three_reads``
     - 4 lines, 3 writes, 3 reads, 2 epoch events, safety only
     - 792,650
     - 64 s
     - pass

Message model
-------------

Contents
~~~~~~~~

The pair is seen as its primary core, because in lock mode only the primary's
port reaches the gate. The checker shows up only through faults: a fault makes
the primary diverge, and the divergence is found either by the comparator within
its window or by the state compare of the next checkpoint.

The core runs a fixed program. Stores retire at the head of the reorder buffer
into a one-entry store buffer. A normal load can be issued one instruction ahead
of the oldest and waits for an empty store buffer. Device accesses are issued
at the head, one at a time, with the store buffer empty. A wrong-path load
leaves an AR behind and retires nothing. A drain squashes un-retired loads except
a device load at the head whose AR is out, and it waits for the store buffer and
for every response of a squashed load. Software requests the exit at a fixed
point of the program.

The gate holds the lines in allocation order with committed lines ahead of the
open epoch. A write merges only into the youngest line while it is open. The
drain issues committed lines in order, all normal lines under one fabric ID, and
a device line only when every older line has its B, holding back younger lines
until the device line's own B. A read takes the youngest gated bytes of every
matching line over the fabric's bytes. Device reads wait in the side slot, which
later normal reads pass. The log records every device read that the side slot
issues, commits as described in `Rules for the gate and the specification`_,
and replays after a rollback. The fabric keeps order per ID and reorders freely
across IDs, and the device has a write register and a read FIFO whose value
counts the pops.

The sequencer starts a checkpoint on any of its triggers: the interval (at any
time once the core has retired something and is not waiting for an interrupt),
the open limit, a device write in the open epoch, a held device read that needs
a commit, a full log, an idle core with open lines, and a pending exit. It
defers every trigger while replay entries remain. A checkpoint drains, compares
and commits or rolls back. A rollback discards the open epoch, answers a held
device read with zero data, flushes the core and restores it.

Three timed paths use a cycle counter: the comparator flag, the delay from the
flag to ``gate_discard`` and the side-slot hold. The skew is scaled down to 1,
so the comparator window is 4 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Parameter
     - Value
     - Note
   * - Memory
     - 2 line addresses of 2 bytes
     - values are the number of the writing operation
   * - Core IDs
     - 2
     - normal lines drain under a third fabric ID
   * - Gate lines
     - 3
     - open limit 2, reserve 1
   * - Late stores after the trigger
     - 1
     - the trigger latency of the full design
   * - Log entries
     - 2
     -
   * - Faults per run
     - 2
     - corrupt store data, corrupt device AR or a state-only fault
   * - Comparator window, discard latency, hold
     - 4, 1, 5 cycles
     -

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Program
     - Operations
     - Collision it sets up
   * - 0
     - write X byte 0 (ID 0), write X both bytes (ID 1), write X byte 1 (ID 0),
       read X (ID 1), write Y
     - merging across IDs, youngest-line rule, forwarded read
   * - 1
     - write X, device write (doorbell), exit, device read (status), write X,
       read X
     - doorbell and status across an exit, writes held after exit
   * - 2
     - three writes, device read, younger normal read, write, device read
     - held device read with a full gate, a normal read passing it
   * - 3
     - four writes to alternating lines, then wait for interrupt
     - open limit and reserve, store before WFI
   * - 4
     - three device reads, write
     - full log, log commit, replay
   * - 5
     - write, wrong-path load on ID 1, device read on ID 1, read, device write,
       write
     - gate-made responses behind an older read of the same ID
   * - 6
     - write, device write, write to the same line, device read, read
     - device line with a younger line in the same epoch
   * - 7
     - exit, two writes, device read, write, read
     - exit racing stores, device read after exit

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Ownership
     - A write that reaches memory never carries corrupt data, and a device read
       that reaches the device never comes from a corrupt AR.
   * - Data
     - A load sees the bytes of the youngest older write in program order. A
       device load sees its own FIFO entry. At the end, memory equals the
       memory of a fault-free run of the program, every device write has
       arrived and the FIFO has been popped once per device read.
   * - Order
     - Committed writes leave once and in program order across IDs. Device
       writes arrive in order, each after every older write. A device read
       reaches the device after every older write, including a doorbell written
       before an exit. Each device read pops the FIFO exactly once.
   * - Responses
     - An R must belong to the oldest outstanding read of its ID. A replayed
       read must match its log entry.
   * - Progress
     - No state is stuck, and from every reachable state the program can still
       complete with the gate empty.

Twelve cover points show that the collisions happen. Among them are a log entry
kept across a commit, a fault during replay, a device line waiting for older B
responses, a mismatch flagged during a checkpoint drain, a log answer waiting
behind an older read of its ID and an idle checkpoint after the last store.

Pipeline model
--------------

Contents
~~~~~~~~

The model is one rule per clock cycle. Its inputs in each cycle are a write
beat, an AR, the fabric's W ready, a fabric B and a control event (commit,
``gate_discard`` rising or ``gate_discard`` falling).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stage
     - Timing in the model
   * - Write intake
     - A beat taken in cycle a gets its merge decision and allocation in a + 1,
       where the tag and valid flops and the tail are updated. Its RAM write is
       in a + 2, and B is handed over with it.
   * - Read intake
     - An AR taken in cycle r is compared with every tag in r + 1, which also
       sends the AR to the fabric at the earliest. In r + 2 the reduce stage
       starts a job, or lets the read complete from the fabric alone.
   * - Forwarding jobs
     - Each job reads its oldest pending line each cycle from a bank that the
       drain and older jobs leave free, and overlays it in the merge buffer.
   * - Drain
     - Reads the next committed line into its output register, which sends the
       W beat when the fabric is ready. The fabric writes memory as late as it
       may, at the B. A line is freed the cycle after its B, in order, unless a
       read still needs it.
   * - Commit and discard
     - A commit takes effect in the cycle of its pulse. A discard takes effect
       once the intake pipeline holds no older beat. Beats taken while
       ``gate_discard`` is high are dropped.

The tables are the tag, valid and data arrays with two banks by line index bit
0, the head, used and open counts (the commit pointer is head plus used minus
open, the tail is head plus used), the drain count, the in-flight and returned
counts, the compare and reduce stage registers, and per job its pending-line
vector and merge buffer. A line holds one data byte, and each write stores its
own sequence number, so every value names the write that produced it.

The environment follows the core contract. A commit comes only when no beat is
in the intake pipeline or being taken, because the cores are drained and every
B has been handed over. ``gate_discard`` falls only when every read is complete
and the intake pipeline is empty, because the flush completes every issued
transaction. The core keeps the open epoch plus the beat in intake below the
number of lines, as the open limit and its reserve do.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Forwarding
     - A job never reads a line that was freed or reallocated since its AR was
       compared, and reads only lines of its own address.
   * - Data
     - A read returns a write to its own address, at least as young as every
       write whose B was handed over before its AR was taken. A read taken
       after a discard never returns a discarded write. Reads that meet a
       rollback go to a core that is being flushed and are not checked.
   * - Beats
     - A merge stays in the beat's own epoch. A commit or a discard takes only
       the lines of its own epoch. The drain reads a line only after the RAM
       holds the line's last beat, and a line leaves once before it is freed.
       The valid bits are exactly the lines in use, and the open lines hold only
       the open epoch.
   * - Progress
     - From every reachable state the pipeline can drain every committed line
       and finish every read and beat.

The ``gate_pipe_two_lines`` run also reaches the stalls that the larger runs
cannot at their sizes: intake waiting for a free line, a matching read waiting
for a job, and a line reused after it was freed.

Counterexamples
---------------

Each case gives the stimulus, the expected result, the result seen in the model
and the rule that removes it. The constant in brackets reproduces the trace.

Side-slot hold shorter than the discard path (``HOLD_CYCLES`` = 4)
  Stimulus: in lock mode at skew s, the primary issues a device AR with a wrong
  address, and the gate takes it in the cycle it leaves the core. The comparator
  flags it at the last cycle allowed, s + 3 cycles later, and ``gate_discard``
  rises one cycle after the flag. Expected: the read is answered with zero data
  and never reaches the device. Seen: a hold of s + 3 cycles releases the AR
  from the side slot one cycle before ``gate_discard`` rises, and the device
  pops its FIFO for an unverified read. Rule 1 removes it.

Log entry freed before the core has its data (``LOG_FREE_RULE`` = 2)
  Stimulus: two device reads fill the log. The R of the second one comes back
  from the fabric, and the log-full checkpoint drains and commits before the R
  beat reaches the primary (hold RREADY low at the primary, or stall the R
  path). After the release the core takes the data and retires the load. A
  fault is then found at the next checkpoint. Expected: the rollback returns to
  the second read, which is answered from the log, and the FIFO is popped twice
  in all. Seen: the commit freed the entry because its R was back, the read goes
  to the device again and the FIFO is popped three times. Freeing every entry
  whose R is back (``LOG_FREE_RULE`` = 1) fails the same way when the R beat
  reaches the drained core. Rule 2 removes both.

Replayed read waits for log room (``REPLAY_WAITS`` = 1)
  Stimulus: device reads fill the log, and a fault makes the next checkpoint
  roll back to a point before the first logged read. Expected: the re-executed
  read is answered from the log. Seen: the side slot waits for log room,
  which only a commit can make, while no checkpoint starts until the replay
  ends. The pair hangs. Rule 3 removes it.

Replayed read compared before its hold (``REPLAY_HOLD`` = 0)
  Stimulus: after a rollback, while the log replays, a second transient fault
  corrupts the primary's device AR. Expected: the comparator flags it within
  its window and the pair rolls back again. Seen: the log compares the AR with
  its entry at once and raises the fatal replay divergence, so a transient
  fault ends in fault mode. Rule 4 removes it.

Forwarding job reads a line that is gone (``MATCH_REQUALIFY`` = 0)
  Stimulus: a read matches a line of the open epoch in the compare stage, and
  ``gate_discard`` rises in the same cycle. Expected: the job reads only lines
  that are still valid. Seen: the job starts from the registered match vector
  and reads the discarded line. The same happens without a discard when the
  drain frees a matched line in the cycle the reduce stage starts its job,
  because the guard covers only lines that a job already has. Rule 5 removes it.

Read misses a write it had the B for (``GUARD_REDUCE`` = 0)
  Stimulus: line L holding X = 1 is committed and its W is sent. The core,
  which had its B long ago, reads X. The read is compared in the cycle in which
  the fabric returns L's B, so the fabric read may still return the old X. The
  reduce stage starts a job with L, and in the same cycle the drain frees L,
  because no job had L at the start of that cycle. The job then drops L as
  invalid. Expected: the read returns 1. Seen: it returns the fabric's old 0.
  Rule 6 removes it. With rule 6 alone (the guard without the valid mask) the
  case of rule 5 comes back, so both are needed.

Rule switches
-------------

Every rule in `Rules for the gate and the specification`_ is a constant near
the top of its model, set to the value the gate must follow. ``model/run.sh``
breaks each one and expects the counterexample below. Four of them break rules
that the design already had, and show that the models catch those faults too.

.. list-table::
   :header-rows: 1
   :widths: 32 12 56

   * - Constant
     - Broken
     - Counterexample expected
   * - ``HOLD_CYCLES``
     - 4
     - an unverified read reaches the device
   * - ``LOG_FREE_RULE``
     - 1 or 2
     - a device read pops the FIFO twice
   * - ``REPLAY_WAITS``
     - 1
     - the program can no longer complete
   * - ``REPLAY_HOLD``
     - 0
     - a replayed read differs from its entry
   * - ``LATE_STORES``
     - 2
     - the program can no longer complete, because the reserve is smaller than
       the stores that arrive after the trigger
   * - ``IDLE_CHECKPOINT``
     - 0
     - a store before WFI stays in the open epoch, and the model deadlocks
   * - ``MERGE_OWN_ID``
     - 1
     - merging into the youngest line of the same ID makes a load miss the
       youngest bytes
   * - ``DRAIN_CORE_IDS``
     - 1
     - draining normal lines under their own IDs lets the fabric reorder them
   * - ``MATCH_REQUALIFY``
     - 0
     - a job reads a freed line
   * - ``GUARD_REDUCE``
     - 0
     - a read misses a write whose B it had

Two constants in ``model/gate_pipe.m`` were set the other way once and gave no
counterexample, and ``model/run.sh`` does not run them. With ``B_AFTER_RAM`` = 0
the B is handed over at the merge decision, one cycle before the RAM write, and
reads still see the write, because the tag match and the RAM read take longer.
The specified B timing therefore has one cycle of margin. With
``DISCARD_WAITS`` = 0 the discard takes effect the cycle after ``gate_discard``
rises without waiting for older beats, and nothing is lost. By then no older
beat can still be in the merge decision, and a RAM write into a discarded line
is harmless.

Rules for the gate and the specification
----------------------------------------

The gate RTL and the interface specification must follow these rules. Rules 1
to 4 change what the specification says under Gated write buffer, Device reads
and under Device-read log. Rules 5 and 6 add to Reads and forwarding.

1. A lock-mode device read leaves the side slot no earlier than skew + 3 + L - D
   cycles after the gate takes it, where L is the number of cycles from
   ``cmp_mismatch`` to ``gate_discard`` at the side slot and D the number of
   cycles from the primary's AR to the gate taking it. With the sequencer
   registering ``gate_discard`` (L = 1) and no credit taken for D, the hold is
   skew + 4 cycles. The side slot must not issue in a cycle in which
   ``gate_discard`` is high.
2. At a commit the log frees exactly the entries whose R beat the primary
   accepted while its ``drain_req`` was low. An entry whose R is still at the
   fabric or in the gate's R path, or was accepted while ``drain_req`` was high,
   stays as the first entry of the new epoch. The core retires a device load in
   the first cycle in which it holds the data and ``drain_req`` is low, and the
   core models must do exactly that.
3. A device read that matches the next replay entry is answered from the log
   without waiting for log room or for older writes to leave. Those two
   conditions apply only while the log records.
4. A replayed device read waits out the same hold as any lock-mode device read
   before the log compares it with its entry.
5. The reduce stage and every forwarding job keep only lines whose valid bit is
   set, so the match vector is masked with the valid bits in every cycle.
6. The drain frees a line only when no job still has to read it and the read in
   the reduce stage does not have it in its match vector. The AR of a normal
   read goes to the fabric no earlier than the cycle after the gate takes it.

The rule switches also show that four rules the design already had are
needed: a merge only into the youngest line, a single fabric ID for all normal
lines, a reserve at least as large as the stores that arrive after the trigger,
and the idle checkpoint.

Modelling decisions
-------------------

These choices were made where the design documents leave a point open or where
a smaller model keeps the same behaviour.

* The pair is modelled as its primary, and the checker appears only through
  faults. In lock mode the checker's port is sunk, so only the primary's
  traffic reaches the gate.
* A fault either corrupts the data of a store, corrupts a device AR, or changes
  only the state. Corrupt outputs start the comparator window, and a state-only
  fault is found by the next state compare. At most two faults happen per run,
  and there is no retry limit or fault mode.
* The exit is requested at a fixed point of the program. An exit that could be
  requested at any time would give every stuck state a way out and hide
  deadlocks from the progress check.
* The core issues device accesses only with an empty store buffer, as a fence
  would. The gate then sees every older write before the device read.
* The time from a checkpoint trigger to ``drain_req`` at the core is modelled by
  letting the core retire one more store past the open limit. The reserve of 1
  line must cover it.
* The interval trigger can fire at any time once the core has retired
  something and is not waiting for an interrupt. A waiting core retires nothing,
  so it cannot reach the interval.
* The log appends an entry when the side slot issues the read and fills it when
  the R returns. In split mode the log is idle, so it is cleared at the exit.
* In the message model the fabric samples memory when it answers a read and
  writes memory when it answers a write. In the pipeline model it samples
  memory when the AR leaves and writes memory at the B, the worst case for
  reads.
* A pipeline read that meets a rollback is not checked, because its data goes
  to a core that is being flushed. A job may read a discarded line only in
  the cycle of the discard, and rule 5 drops it after that.

What the models leave out
-------------------------

The message model leaves out the checker as a separate core, entry and a second
exit, the checker's own traffic after an exit, interrupts and their freeze,
refusals (line-crossing, exclusive and device-burst accesses), bursts of more
than one beat, AxPROT and AxCACHE other than the device attribute, watermarks
below 100 percent, write errors, timeouts and reset. It has 2 addresses and 2
IDs only.

The pipeline model leaves out device lines and the side slot, bursts and byte
masks, attributes, the post-exit mode, the watermark, the split between AW and
W, the merge of the buffer into fabric R beats, and B order per ID. At 4 lines
it runs 3 writes, so the intake never finds the gate full there. That stall is
covered by the 2-line run. The progress check runs only with 2 reads, and the
3-read run at 4 lines checks safety alone, because with progress it runs past
five minutes.

Neither model has interrupts, so a replay always finds the reads it expects. If
a re-executed program does not repeat a logged read, the replay never ends, and
because checkpoints are deferred while replay entries remain, the fatal fault
for unused replay entries can never be raised. The specification should bound
that wait, for example with the gate-class timeout while ``log_replaying`` is
high.
