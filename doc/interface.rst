Chirripo-DCLS interface specification
=====================================

Design
------

Chirripo-DCLS sits between four out-of-order RV64GC cores and the SoC. Cores 0
and 1 form pair 0 and cores 2 and 3 form pair 1. The even core of a pair is its
primary and the odd core is its checker. Software switches each pair at run
time between split mode, where both cores run their own programs, and lock
mode, where the checker runs the primary's program 1 to 16 cycles behind it
(the skew) and every output of the two cores is compared. In lock mode the
primary's writes wait in a gated write buffer of 256 lines of 64 bytes until a
checkpoint has found the two architectural states equal. A mismatch rolls both
cores back to the last checkpoint instead of resetting the SoC. The two pairs
share only the APB register file and the fault output. One clock, shared with
the cores, and one synchronous active-low reset serve the whole block. A logic
BIST controller can take one core of a split pair offline for test while its
partner keeps running (see `Offline handshake`_).

.. code-block:: text

                +------------------------- cpo_pair (x2) -------------------------+
   primary AXI =>| cpo_rep -> cpo_axi_mux -> cpo_gate -> cpo_log ----------------->|=> m_axi[p]
   checker AXI =>|   |  (lock: checker sunk, fed from the delay line)              |
   retire, acks->|   +-> delay lines -> cpo_cmp -> cpo_seq <-> cpo_ckpt, cpo_align  |
   drain, flush<-|<- cpo_seq, cpo_align, cpo_ckpt      state ports <-> align, ckpt  |
   irq_i ------->|-> sync -> primary, checker (lock: primary's levels after skew)  |
                +-----------------------------------------------------------------+
   APB4 =======> cpo_regs (both pairs)                fault_o[1:0] <= both pairs

In this document a cycle is numbered by the value of the CYCLE register during
it. Cycle 0 is the first cycle after reset, the first cycle in which ``rst_n``
is high at the closing clock edge. A signal "in cycle t" is its value sampled at
the edge that closes cycle t, and a transfer happens in the cycle in which valid
and ready are both high.

Ports
-----

Every per-core vector holds core c (0 to 3) in bits ``[c*W +: W]``, where W is
the width of one core's field. Core c belongs to pair c/2 and is its primary
when c is even. Retire fields are per slot: slot s of core c uses bits
``[(c*6+s)*W +: W]``. Every per-pair vector holds pair p in bits ``[p*W +: W]``.

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 8 6 72

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Block clock, shared with the cores, 450 MHz in the reference flow.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. It resets every flop of the block.

Core AXI4 slave ports
~~~~~~~~~~~~~~~~~~~~~

Each core has one AXI4 master port with 128-bit data, 40-bit address and 6-bit
ID, which the block receives on these slave ports.

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``s_axi_awid``
     - in
     - 4x6
     - Write address ID.
   * - ``s_axi_awaddr``
     - in
     - 4x40
     - Write address.
   * - ``s_axi_awlen``
     - in
     - 4x8
     - Burst length minus one.
   * - ``s_axi_awsize``
     - in
     - 4x3
     - Beat size, log2 bytes.
   * - ``s_axi_awburst``
     - in
     - 4x2
     - FIXED, INCR or WRAP.
   * - ``s_axi_awlock``
     - in
     - 4x1
     - Exclusive access.
   * - ``s_axi_awcache``
     - in
     - 4x4
     - Memory attributes. Bit 1 clear marks a device access.
   * - ``s_axi_awprot``
     - in
     - 4x3
     - Protection attributes.
   * - ``s_axi_awvalid``, ``s_axi_awready``
     - in, out
     - 4x1
     - AW handshake.
   * - ``s_axi_wdata``
     - in
     - 4x128
     - Write data.
   * - ``s_axi_wstrb``
     - in
     - 4x16
     - Byte strobes.
   * - ``s_axi_wlast``
     - in
     - 4x1
     - Last beat of the burst.
   * - ``s_axi_wvalid``, ``s_axi_wready``
     - in, out
     - 4x1
     - W handshake.
   * - ``s_axi_bid``
     - out
     - 4x6
     - Write response ID.
   * - ``s_axi_bresp``
     - out
     - 4x2
     - OKAY, EXOKAY, SLVERR or DECERR.
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - out, in
     - 4x1
     - B handshake.
   * - ``s_axi_arid`` .. ``s_axi_arprot``
     - in
     - as AW
     - Read address channel, fields as on AW.
   * - ``s_axi_arvalid``, ``s_axi_arready``
     - in, out
     - 4x1
     - AR handshake.
   * - ``s_axi_rid``
     - out
     - 4x6
     - Read data ID.
   * - ``s_axi_rdata``
     - out
     - 4x128
     - Read data.
   * - ``s_axi_rresp``
     - out
     - 4x2
     - Read response.
   * - ``s_axi_rlast``
     - out
     - 4x1
     - Last beat of the burst.
   * - ``s_axi_rvalid``, ``s_axi_rready``
     - out, in
     - 4x1
     - R handshake.

Retire ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 12 60

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``core_ret_valid``
     - in
     - 4x6x1
     - Slot valid. Slots fill from slot 0.
   * - ``core_ret_pc``
     - in
     - 4x6x64
     - PC of the retired instruction.
   * - ``core_ret_insn``
     - in
     - 4x6x32
     - Instruction word.
   * - ``core_ret_rd``
     - in
     - 4x6x5
     - Destination register.
   * - ``core_ret_wen``
     - in
     - 4x6x1
     - Destination written.
   * - ``core_ret_wdata``
     - in
     - 4x6x64
     - Value written.

Drain, flush, state and interrupt ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``core_drain_req``
     - out
     - 4x1
     - Level. The core stops fetching and retiring and empties its pipeline.
   * - ``core_drain_ack``
     - in
     - 4x1
     - Level. The core is drained.
   * - ``core_flush_req``
     - out
     - 4x1
     - Level. The core cleans and invalidates its caches and predictors.
   * - ``core_flush_ack``
     - in
     - 4x1
     - Level. The flush is complete.
   * - ``core_st_valid``, ``core_st_ready``
     - out, in
     - 4x1
     - State-port request handshake.
   * - ``core_st_write``
     - out
     - 4x1
     - 1 for a write, 0 for a read.
   * - ``core_st_addr``
     - out
     - 4x10
     - State word address.
   * - ``core_st_wdata``
     - out
     - 4x64
     - Write data.
   * - ``core_st_rvalid``
     - in
     - 4x1
     - Read response valid.
   * - ``core_st_rdata``
     - in
     - 4x64
     - Read response data.
   * - ``irq_i``
     - in
     - 4x4
     - Interrupt levels from the SoC, asynchronous.
   * - ``core_irq_o``
     - out
     - 4x4
     - Interrupt levels delivered to the cores.

Offline handshake ports
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``offline_req``
     - in
     - 4x1
     - Level, driven from a flop of the requester. Asks for the core to be
       taken offline.
   * - ``offline_ack``
     - out
     - 4x1
     - Level, from a flop. The core is drained, flushed and isolated.
   * - ``offline_deny``
     - out
     - 4x1
     - Level, from a flop. The request was refused, or its drain or flush
       timed out.

Fabric AXI4 master ports
~~~~~~~~~~~~~~~~~~~~~~~~

One port per pair. Fields are as on the core ports except the IDs, which are 7
bits wide. The ID's most significant bit names the core of the pair (0 for the
primary, 1 for the checker) and the lower six bits are the core's own ID. Lines
that the gated write buffer drains use the fixed ID 0 (see `Drain`_).

.. list-table::
   :header-rows: 1
   :widths: 28 6 10 56

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``m_axi_awid``, ``m_axi_bid``, ``m_axi_arid``, ``m_axi_rid``
     - out, in, out, in
     - 2x7
     - Fabric IDs.
   * - ``m_axi_awaddr`` .. ``m_axi_awprot``
     - out
     - 2x as core
     - Write address channel.
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 2x1
     - AW handshake.
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 2x128, 2x16, 2x1
     - Write data channel.
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 2x1
     - W handshake.
   * - ``m_axi_bresp``
     - in
     - 2x2
     - Write response.
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 2x1
     - B handshake.
   * - ``m_axi_araddr`` .. ``m_axi_arprot``
     - out
     - 2x as core
     - Read address channel.
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 2x1
     - AR handshake.
   * - ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 2x128, 2x2, 2x1
     - Read data channel.
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 2x1
     - R handshake.

APB4 slave and fault output
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``s_apb_psel``, ``s_apb_penable``
     - in
     - 1
     - APB phase control.
   * - ``s_apb_pwrite``
     - in
     - 1
     - Write access.
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address in the 4 KB block.
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write strobes. A write must set all four.
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``s_apb_pready``
     - out
     - 1
     - High in every access phase (no wait states).
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data.
   * - ``s_apb_pslverr``
     - out
     - 1
     - Error response, see `Registers`_.
   * - ``fault_o``
     - out
     - 2
     - Dual rail. 2'b01 while no pair holds a fatal fault record, 2'b10 while
       either does. Driven by two separate flops. Never 2'b00 or 2'b11.

The top module takes two parameters. ``LINES`` (default 256) is the number of
gated lines per pair and ``MAX_SKEW`` (default 16) the largest skew the delay
lines hold. Smaller values are used only by unit tests and proofs.

Core contract
-------------

The cores are testbench models. Every core connected to the block must behave
as described here, and the block relies on nothing else.

Drain
  While ``drain_req`` is high the core fetches nothing new and retires nothing
  more. It discards every un-retired instruction, as when it takes an
  interrupt, with one exception. A device load at the head of the reorder
  buffer whose read has been issued is kept. In lock mode (control word bit 0
  set) that load stays un-retired until ``drain_req`` falls, even if its data
  arrives earlier. In split mode (bit 0 clear) the core completes and retires
  it before raising ``drain_ack``. ``drain_ack`` rises when the store buffer
  (64 entries) and the fill buffers are empty and every write has its
  response, and falls in the cycle after ``drain_req`` falls. A drained core
  issues no new AXI request. A device load whose R beat is taken while
  ``drain_req`` is low retires in that cycle. One whose R beat arrives while
  ``drain_req`` is high in lock mode retires in the first cycle in which the
  core sees ``drain_req`` low.

Flush
  ``flush_req`` may rise while the core runs or while it is drained. The core
  discards un-retired work, completes every AXI transaction already issued,
  cleans and invalidates L1D, invalidates L1I, the micro-op cache, the branch
  predictors and the TLBs, and raises ``flush_ack``. ``flush_ack`` falls in the
  cycle after ``flush_req`` falls. The core stays stopped while ``drain_req``
  is high.

State port
  A request is a valid/ready transfer with a write bit, a 10-bit word address
  and 64 bits of write data. ``core_st_ready`` is high whenever the core is
  drained (``drain_ack`` high), so the block moves one word a cycle. Read
  responses return in order after a fixed latency of 1 to 4 cycles, set by the
  core. Words 0 to 511 are the state image, with word 0 the PC. Word 512 is
  the lockstep control word, whose bit 0 makes L1D write-through.

Retire
  Up to six slots a cycle, filled from slot 0. Each slot gives PC, instruction,
  destination register, write enable and write data.

Device accesses
  An access with AxCACHE[1] clear is a device access. Device accesses are
  issued in program order, non-speculatively, one at a time and single beat.
  A device load's read is issued only when the load is at the head of the
  reorder buffer, so no instruction retires between the issue of its read and
  its own retirement.
  No read uses the ID of an outstanding device read. In lock mode no access
  crosses a 64-byte line and none is exclusive. The block refuses such
  accesses (see `Refusals`_), so the contract holds by construction.

Outstanding limit
  A core has at most 64 reads and 64 writes outstanding.

Modes and phases
----------------

Modes
~~~~~

A pair is always in one of three modes, reported in STATUS[1:0]. After reset
both pairs are in split mode with all four cores running.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Mode
     - Primary port
     - Checker port
     - Gated write buffer
     - Comparator
   * - SPLIT (0)
     - to the fabric
     - to the fabric
     - pass-through once empty
     - off
   * - LOCK (1)
     - to the fabric through the gate
     - sunk, inputs are the primary's delayed by the skew
     - gated epochs
     - on
   * - FAULT (2)
     - held drained
     - held drained
     - drains committed lines
     - off

In split mode both cores reach their pair's fabric port through a register
slice and a round-robin arbiter per channel. W beats follow AW order. B and R
are routed back by the ID's most significant bit. In lock mode only the
primary's requests reach the fabric. The checker's requests are taken and
dropped, and the checker receives exactly the primary's inputs (AXI readies and
responses, drain and flush requests, interrupt levels) ``skew`` cycles late.
In fault mode both cores are held with ``drain_req`` high.

STATUS[1:0] reads SPLIT during the entry phases, LOCK from the entry release to
the exit release (checkpoint and rollback included), and FAULT from the cycle
the fault is taken to the fault-clear release.

Phases
~~~~~~

STATUS[8:4] shows the pair's phase. Every phase that waits on a core, a state
transfer or the gate has a timeout of its class. The limit is 2 to the power of
the class's field in the TIMEOUT register.

.. list-table::
   :header-rows: 1
   :widths: 8 22 12 58

   * - Code
     - Phase
     - Timeout
     - Activity
   * - 0
     - ``CPO_PH_SPLIT``
     - gate
     - Steady split mode. The gate class applies only while the gate still
       drains after an exit or fault clear.
   * - 1
     - ``CPO_PH_EN_DRAIN``
     - drain
     - Entry. Both cores drain.
   * - 2
     - ``CPO_PH_EN_FLUSH``
     - flush
     - Entry. Both cores flush.
   * - 3
     - ``CPO_PH_EN_COPY``
     - state
     - Entry. N words are copied from the primary to the checker and the
       control word is set in both.
   * - 4
     - ``CPO_PH_EN_VERIFY``
     - state
     - Entry. Both states are read and compared, and image 0 is stored.
   * - 5
     - ``CPO_PH_EN_RELEASE``
     - none
     - Entry. Release cycle.
   * - 6
     - ``CPO_PH_LOCK``
     - none
     - Steady lock mode.
   * - 7
     - ``CPO_PH_CK_DRAIN``
     - drain
     - Checkpoint. Both cores drain, the checker skew cycles after the primary.
   * - 8
     - ``CPO_PH_CK_COMPARE``
     - state
     - Checkpoint. Both states are read and compared.
   * - 9
     - ``CPO_PH_CK_RELEASE``
     - none
     - Checkpoint. Commit and release.
   * - 10
     - ``CPO_PH_RB_FLUSH``
     - flush
     - Rollback. Both cores flush.
   * - 11
     - ``CPO_PH_RB_RESTORE``
     - state
     - Rollback. The active image is written into both cores.
   * - 12
     - ``CPO_PH_RB_RELEASE``
     - none
     - Rollback. Release.
   * - 13
     - ``CPO_PH_EX_FLUSH``
     - flush
     - Exit. The checker flushes.
   * - 14
     - ``CPO_PH_EX_WRITE``
     - state
     - Exit. Control words cleared, checker PC written.
   * - 15
     - ``CPO_PH_EX_RELEASE``
     - none
     - Exit. Both cores released.
   * - 16
     - ``CPO_PH_FAULT``
     - none
     - Steady fault mode, cores held drained.
   * - 17
     - ``CPO_PH_FC_DRAIN``
     - drain
     - Fault clear. Both cores confirmed drained.
   * - 18
     - ``CPO_PH_FC_FLUSH``
     - flush
     - Fault clear. Both cores flush.
   * - 19
     - ``CPO_PH_FC_WRITE``
     - state
     - Fault clear. Control words cleared, both PCs written.
   * - 20
     - ``CPO_PH_FC_RELEASE``
     - none
     - Fault clear. Both cores released in split mode.

A phase that has lasted 2^k cycles without reaching its end condition, where k
is its class's TIMEOUT field, raises a fatal fault with the cause of its class
no later than 2^k + 4 cycles after the phase began. An entry copies and
verifies the image in the single phase ``CPO_PH_EN_COPY``, so the state-class
timeout must exceed 2N + 64 cycles (2^11 for N = 512). A shorter one ends every
entry in a fault with cause ``CPO_CAUSE_TMO_STATE``. A checkpoint compare or a
restore at one word a cycle is therefore never cut short by the timeout, unless
a core stops taking or answering state requests.

Entry
~~~~~

An entry runs when a request for LOCK is taken in split mode. Its steps are:

1. Written settings become active (SKEW, INTERVAL, WATERMARK, RETRY_LIMIT,
   IMAGE_WORDS, TIMEOUT, IDLE). Interrupt levels to both cores are frozen.
   ``drain_req`` rises for both cores in the same cycle.
2. When both ``drain_ack`` are high, ``flush_req`` rises for both. When both
   ``flush_ack`` are high, ``flush_req`` falls. The delay lines are cleared and
   start recording the primary's (held) inputs from the flush request on.
3. N words (N = IMAGE_WORDS) are copied from the primary to the checker, one
   a cycle, and the control word (word 512) is written with bit 0 set in both.
4. Words 0 to N-1 of both cores are read back, one pair of words a cycle, and
   compared. The primary's words are stored as image 0. On a mismatch the copy
   and verify repeat, up to RETRY_LIMIT times. Past that the pair takes a fault
   with cause ``CPO_CAUSE_ENTRY_VERIFY``.
5. Release. The pair is in lock mode, the comparator and the gate's epochs are
   armed, and the primary's ``drain_req`` falls in cycle T. The checker's
   ``drain_req`` falls in cycle T + skew.

The gate does not need to be empty. Lines still draining from an earlier exit
stay committed and the new open epoch queues behind them.

Checkpoint
~~~~~~~~~~

A checkpoint runs in lock mode when a trigger is pending (see `Checkpoint
triggers`_). The primary's ``drain_req`` rises, and the checker's rises skew
cycles later through the delay line. Once both ``drain_ack`` are high, word i of
both cores is read in the same cycle for i = 0 to N-1, compared in a registered
stage, and the primary's word is written into the inactive image. If every word
matches, the open epoch is committed, the device-read log commits, the images
swap, the retry count clears, CNT_CKPT counts, and the primary's ``drain_req``
falls in cycle T (the checker's at T + skew). A mismatching word ends the
compare and starts a rollback.

The compare result is known three cycles after the last pair of state words is
read, and the commit takes effect one cycle later, in the primary's release
cycle T (in an exit, in the cycle in which the checker's ``flush_req`` rises). A
comparator mismatch flagged before the commit cancels it and starts a rollback,
even when every state word matched, and an exit then repeats its checkpoint. A
mismatch flagged from the commit on belongs to the next epoch. After a
checkpoint it rolls back to the image just committed while the committed lines
still drain. In an exit the comparator is already off.

Rollback
~~~~~~~~

A rollback starts on a comparator mismatch in lock mode or on a mismatch in a
checkpoint compare. Its steps are:

1. The comparator is disabled, the gate discards the open epoch and enters
   discard state, CNT_ROLLBACK counts, and the retry count is incremented. A
   count above RETRY_LIMIT turns the rollback into a fault with cause
   ``CPO_CAUSE_RETRY_LIMIT``. That fault is raised (cycle r of `Fault and
   fault clear`_) in the cycle before the one in which a rollback within the
   limit raises ``flush_req``, and no ``flush_req`` rises. For a comparator
   mismatch r is MISMATCH_TIME + 2, and both ``drain_req`` rise in
   MISMATCH_TIME + 1.
2. The checker is cut off the delay line. A responder answers every request the
   checker still has outstanding (OKAY, zero data, correct RLAST, one B per
   AW), and the primary's delayed responses are dropped.
3. ``drain_req`` and ``flush_req`` rise for both cores directly. The delay
   lines are cleared at the flush request and record the primary's held inputs
   from then on. The pair waits for both ``flush_ack``.
4. The active image is written into both cores at once, one word a cycle, for
   words 0 to N-1. A fault stops the restore (see `Fault and fault clear`_).
5. Release as in an entry: the primary's ``drain_req`` falls in cycle T and the
   checker's in T + skew. The gate leaves discard state and the device-read log
   replays.

A rollback restores memory as well as the cores, because the discarded writes
never reached the fabric. A core that re-executes the epoch sees the same read
data as before, except where another master changed memory meanwhile.

Exit
~~~~

An exit runs when a request for SPLIT is taken in lock mode. It first runs a
checkpoint, and a mismatch there rolls back and then repeats the checkpoint.
After the commit the cores stay drained and the pair does not pass through
``CPO_PH_CK_RELEASE``. The checker is cut off the delay line, the responder
answers every request it still has outstanding (as in a rollback, because the
primary's held device read may answer only after the commit), and the checker
is flushed directly. Both control words are
cleared and the checker's PC (word 0) is written with the BOOT address taken
when the exit started. An exit that a running checkpoint serves starts when the
compare result is known, so its BOOT includes a write whose access phase is in
the cycle before the checker's ``flush_req`` rises, and not one in that
cycle. Both cores are released in the same cycle, unskewed,
and the pair is in split mode with its own interrupt levels to each core.

The gate keeps draining the committed lines after the exit (see `After an
exit`_).

Fault and fault clear
~~~~~~~~~~~~~~~~~~~~~

A fatal fault, in any phase, sends the pair to ``CPO_PH_FAULT``. If the pair
was in lock mode the open epoch is discarded. Both cores are held with
``drain_req`` high, the comparator and the lock are off, and the fault record
is written (see `Faults`_). A queued mode request is dropped. The gate keeps
draining committed lines. A ``flush_req`` that is high at a fault stays high
until that core's ``flush_ack``. A fault in ``CPO_PH_EN_COPY`` or
``CPO_PH_EX_WRITE`` does not stop the state transfer under way, and the clear's
writes follow its end.

A fault during a checkpoint compare stops its state reads. A read already
taken by a core is waited for until 4 cycles (the largest read latency) have
passed since the last such read was taken. A read still unanswered then is
forgotten, so a core that stopped answering holds up neither the fault clear
nor the next checkpoint. A read response that arrives while no read of the
checkpoint is outstanding is dropped. Note that a core which answers later than
its read latency breaks the state-port rules, and its response can then be taken
as the answer to a later read.

A fault is raised in the cycle in which the pair's sequencer detects it, called
cycle r here. The pair is in ``CPO_PH_FAULT`` from cycle r + 1, and the record
and ``fault_o`` show the fault from cycle r + 2. A drained write whose B with
SLVERR or DECERR is taken at the pair's fabric port in cycle b raises its fault
in cycle b + 2.

Writing 1 to FAULT_CLEAR while the pair is in ``CPO_PH_FAULT`` clears the fault
record and runs the fault-clear sequence. Both cores are confirmed drained and
flushed. Then word 0 (the PC) is written with PBOOT in the primary and BOOT in
the checker (both taken when the clear started), word 512 (the control word) is
written with 0 in both, and both cores are released in the same cycle in split
mode. ``fault_o`` returns to 2'b01 in the cycle after the clear write, unless
the other pair holds a fault record. The clear does not change the event
counters (CNT_CKPT to CNT_OFFLINE_DENY).

The register file takes a FAULT_CLEAR write whose access phase is in cycle t
only when the pair is in ``CPO_PH_FAULT`` in cycle t and no fault is raised in
cycle t - 1 or cycle t. In those two cycles a new fault has not yet reached the
record, so a clear that is taken removes exactly the faults that the record
holds. For a fault raised in cycle r in any other phase, the first access phase
in which a clear is taken is in cycle r + 2, the cycle in which ``fault_o``
turns 2'b10 when no record was held before. For a drained write's error
response taken in cycle b, that is cycle b + 4.

When a FAULT_CLEAR write meets a new fault in this way, the fault wins. The
write gets PSLVERR and has no other effect. The record keeps its first fault
(FAULT_CAUSE and FAULT_DETAIL unchanged), FAULT_COUNT counts the new fault,
``fault_o`` stays 2'b10, and the pair stays in ``CPO_PH_FAULT`` until a later
FAULT_CLEAR is taken. CNT_REFUSED does not count a refused clear, unless it was
refused because a core was offline. A fault raised
after the clear has been taken, while the fault-clear sequence runs, sends the
pair back to ``CPO_PH_FAULT`` with a new record, as in any other phase.

A fault raised during ``CPO_PH_RB_RESTORE`` stops the restore. On each state
port, a write presented in cycle r + 1 is held until the core takes it, and no
further image word is presented from cycle r + 2 on. The restore has then
written words 0 to j of the active image into both cores, each once and in
order, for some j below IMAGE_WORDS (no word if the fault came before the
first). The fault-clear sequence leaves ``CPO_PH_FC_DRAIN`` only when both
cores are drained and both have taken the last restore write, so the clear's
first state-port write (word 0 with the boot address) follows every restore
write. After the clear each core holds its boot address in word 0 and 0 in
word 512, whatever part of the image the restore had written.

Release timing and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``core_irq_o`` of a core follows its own ``irq_i`` two cycles late (the
synchronizer) in split mode. In lock mode the primary gets its own levels two
cycles late and the checker gets the primary's ``core_irq_o`` delayed by the
skew. The checker's own ``irq_i`` is ignored in lock mode.

From the cycle in which a drain request rises for an entry, checkpoint or
rollback until release, the levels are frozen. The primary receives the value
it had in the cycle before the freeze, and the checker receives that same value
once the delay line delivers it (in an entry and a rollback, where the checker
is driven directly, from the freeze on). The checker's own levels play no part
while the freeze is on, so the two cores never differ only because their
interrupt lines did. Both cores therefore hold identical ``mip`` words when
their states are read. New levels reach the primary in its
release cycle T and the checker in T + skew. A level that reaches the
synchronizer output in cycle T therefore reaches each core in its own first
running cycle.

After a rollback the freeze and the checkpoint triggers stay held while
device-read log entries remain to be replayed. The freeze is lifted, and a
pending exit or checkpoint runs, no later than 4 cycles after the R beat that
answers the last replayed read is taken by the primary.

Mode requests
~~~~~~~~~~~~~

A write to MODE_REQ is a mode request. The pair has a queue one request deep.

* A request taken while the pair is steady (``CPO_PH_SPLIT`` or
  ``CPO_PH_LOCK``) starts at once. A request for the current steady mode
  completes at once and changes no counter.
* A request taken while the pair is busy (entry, checkpoint, rollback or exit)
  is queued, shown in STATUS[12] and STATUS[17:16], and runs when the pair is
  next steady. An exit request that finds a checkpoint trigger pending runs
  first, and its own checkpoint serves the trigger. An exit request queued
  while a checkpoint compares is served by that checkpoint when it matches, so
  the exit goes on from the commit without a second checkpoint.
* An exit stays under way through the rollbacks of its checkpoint, and a
  request queued meanwhile runs after it. A request taken in the cycle in
  which the primary's ``drain_req`` rises for a checkpoint is queued. One
  taken in the cycle before is handled as in steady lock mode, so an exit
  then runs with that checkpoint.
* A request that finds the queue full, the pair in fault mode, or a core of
  the pair offline, is refused with PSLVERR and counted in CNT_REFUSED. It has
  no other effect.

Offline handshake
-----------------

A logic BIST controller can take one core of a split pair offline while the
partner keeps running. The block drains and flushes the core, isolates it from
the pair's fabric port and raises ``offline_ack``. The controller then tests
and resets the core and lowers ``offline_req`` to hand it back, and the core
restarts at its reset vector. Core c belongs to pair p = c/2, and its partner
is core c XOR 1. Each core has its own four-phase handshake. ``offline_req[c]``
falls only after ``offline_ack[c]`` or ``offline_deny[c]`` has risen, and a new
request waits until both are low.

Acceptance
~~~~~~~~~~

A request of core c is seen in cycle t when ``offline_req[c]`` is high in t and
the core's handshake is idle, that is ``offline_ack[c]`` and
``offline_deny[c]`` are low and the core is not in its offline window. A
request seen in cycle t is accepted in cycle t when all of these hold in t:

* pair p is in ``CPO_PH_SPLIT``, where the gate may still drain after an exit
  or a fault clear;
* no mode request is queued (STATUS[12] clear);
* no MODE_REQ write for pair p is taken in cycle t (a write whose access phase
  is in t and gets no PSLVERR);
* the partner is not in its offline window;
* for the odd core, the even core's request is not seen in cycle t.

A request that is seen and not accepted is denied. When both cores of a pair
are seen in the same cycle, the even core's request is therefore decided by the
other rules and the odd core's is denied. An accepted request opens the core's
offline window. The core counts as offline from cycle t + 1 until the window
closes.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Accepted request
   * - t
     - ``offline_req[c]`` is seen and accepted.
   * - t + 1
     - ``core_drain_req[c]`` rises and the core counts as offline.
   * - d
     - ``core_drain_ack[c]`` is seen high, in cycle t + 1 or later.
   * - d + 1
     - ``core_flush_req[c]`` rises. ``core_drain_req[c]`` stays high.
   * - f
     - ``core_flush_ack[c]`` is seen high, in cycle d + 1 or later.
   * - f + 1
     - The core is isolated and ``offline_ack[c]`` rises.
   * - r
     - ``offline_req[c]`` is seen low while ``offline_ack[c]`` is high.
   * - r + 1
     - The isolation ends. ``core_drain_req[c]`` and ``core_flush_req[c]``
       fall.
   * - r + 2
     - ``offline_ack[c]`` falls and the window closes.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Denied request
   * - t
     - ``offline_req[c]`` is seen and not accepted.
   * - t + 1
     - ``offline_deny[c]`` rises.
   * - r
     - ``offline_req[c]`` is seen low.
   * - r + 1
     - ``offline_deny[c]`` falls.

Timeouts
~~~~~~~~

The drain wait begins in cycle t + 1 and the flush wait in cycle d + 1. They
use the pair's drain and flush timeout classes, with the fields kd ([4:0]) and
kf ([12:8]) of TIMEOUT as it reads back in cycle t. That is the written copy,
because a split pair runs no entry that would copy it to the active one, and a
TIMEOUT write taken in cycle t or later does not change the running request.

A wait that begins in cycle w and sees no ack in cycles w to w + 2^k, where k
is its field, ends in cycle w + 2^k + 1. In that cycle ``offline_deny[c]``
rises, ``core_drain_req[c]`` and ``core_flush_req[c]`` fall, and the window
closes. The core keeps running and no fault is raised. The deny then falls as
for a request denied at once. An ack seen in cycle w + 2^k is still taken. An
accepted request is therefore answered, by ``offline_ack[c]`` or
``offline_deny[c]``, no later than cycle t + 2^kd + 2^kf + 3, and a denied one
in cycle t + 1.

Isolation
~~~~~~~~~

From cycle f + 1 to cycle r the core's AWVALID, WVALID and ARVALID are ignored,
so nothing of it reaches the arbiter or the fabric, and its BREADY and RREADY
are ignored. AWREADY, WREADY, ARREADY, BVALID and RVALID to the core are low. A
B or R beat that the fabric returns for the core is taken and dropped, so it
can't block the partner. Under the core contract there is none, because the
flush completes every transaction. The core's ``core_irq_o`` follows its own
``irq_i`` two cycles late, also in fault mode. The partner's port, retire and
interrupt paths are not affected.

No pair operation touches the core in its window. No entry, exit or fault clear
can start there, so its retire beats, drain and flush acks and state port are
used by nothing but its own handshake.

Other requests in the window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While either core of pair p is in its window, a MODE_REQ or FAULT_CLEAR write
for pair p gets PSLVERR, changes nothing, and counts in CNT_REFUSED. This holds
for a write whose access phase is in any cycle from t + 1 to the last cycle
before the window closes, and a FAULT_CLEAR refused this way is counted,
although other refused clears are not. A write refused for its value or
strobes is refused as in `Registers`_ and not counted. A MODE_REQ write in the
acceptance cycle t is taken and the request is denied (see `Acceptance`_). A
MODE_REQ write in the cycle in which the window closes is taken as usual.

A fatal fault can reach a split pair in the window, for example a write error
during the post-exit drain or a gate timeout. The pair enters ``CPO_PH_FAULT``
and holds both cores with ``drain_req`` high as usual, but the offline core
counts as drained. The fault does not wait for it or flush it, and its
handshake goes on. The flush completes, ``offline_ack[c]`` rises and the
release follows the table. If the pair faulted in lock mode, the gate is in
discard state, so the write-backs of that flush are dropped, as is every write
of the faulted pair until the fault-clear release (see `Discard state`_). After
a fault taken in split mode or in an entry, the write-backs pass to the fabric
once the gate is empty. If the pair is in ``CPO_PH_FAULT`` in cycle r + 1,
``core_drain_req[c]`` stays high and only ``core_flush_req[c]`` falls. A drain or
flush timeout in fault mode ends the request with ``offline_deny[c]``, and
``core_drain_req[c]`` again stays high. Once the window has closed, a
FAULT_CLEAR releases both cores as in `Fault and fault clear`_.

A reset ends every window and handshake (see `Reset`_).

Status and counters
~~~~~~~~~~~~~~~~~~~

STATUS[24] shows the even core of the pair and STATUS[25] the odd core. The
bit reads 1 in a read whose setup phase is in the core's window, from cycle
t + 1 to the last cycle before the window closes. CNT_OFFLINE_DENY counts every
denial, at once or by a timeout. A denial whose ``offline_deny`` rises in cycle
e is included in a read whose setup phase is in cycle e + 1 or later. Two
denials in one cycle (both cores of the pair) count two.

Comparator
----------

In lock mode the comparator compares the primary's outputs, delayed by the
skew, with the checker's outputs of the same cycle. Valid and ready bits and
the acks are compared every cycle, and payloads while valid. Each core's retire
beat is folded into a 64-bit signature (a fixed linear hash over the valid
slots' fields, with invalid slots contributing zero) before the delay line. A
difference confined to one bit is always flagged. The comparison is made in two
registered stages, so an output the primary drives in cycle t is flagged no
later than cycle t + skew + 3.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Lane
     - Name
     - Compared
   * - 0
     - ``CPO_LANE_AW``
     - AW payload {id, addr, len, size, burst, lock, cache, prot}, while either
       core's AWVALID is high
   * - 1
     - ``CPO_LANE_W_DATA``
     - W payload {data, strb, last}, while either core's WVALID is high
   * - 2
     - ``CPO_LANE_AR``
     - AR payload, while either core's ARVALID is high
   * - 3
     - ``CPO_LANE_AWVALID``
     - AWVALID
   * - 4
     - ``CPO_LANE_WVALID``
     - WVALID
   * - 5
     - ``CPO_LANE_ARVALID``
     - ARVALID
   * - 6
     - ``CPO_LANE_BREADY``
     - BREADY
   * - 7
     - ``CPO_LANE_RREADY``
     - RREADY
   * - 8
     - ``CPO_LANE_DRAIN_ACK``
     - ``drain_ack``
   * - 9
     - ``CPO_LANE_FLUSH_ACK``
     - ``flush_ack``
   * - 10
     - ``CPO_LANE_RETIRE``
     - any slot valid, and the signature while either core's retire beat is
       valid
   * - 11
     - ``CPO_LANE_SELFTEST``
     - not a compared output, reads 0 in MISMATCH_LANE

The comparison starts at release (primary cycle T against checker cycle
T + skew). The comparator is armed in the release cycle T of an entry or a
rollback and compares from cycle T + skew on, so the checker's drained cycles
T to T + skew - 1 are never compared, and the earliest MISMATCH_TIME after a
release is T + skew + 2. It stays on through checkpoints, where the checker
takes the primary's inputs through the delay line, so their drained cycles are
compared like any other. After a mismatch no further mismatch is flagged until
the next release. A mismatch writes MISMATCH_TIME and MISMATCH_LANE and starts a
rollback.

Self-test
  On a cycle in which a payload lane (AW, W_DATA, AR or RETIRE) has its valid
  low on both sides, the comparator flips one bit of that lane's stage-1 input,
  expects the lane's flag one cycle later, and masks that lane alone. The bit
  rotates and the eligible lanes take turns. Every other lane is still compared
  in that cycle, so a real mismatch on a ready bit or an ack in a self-test
  cycle is flagged within skew + 3. Each injection counts in CNT_SELFTEST.
  Injections begin in cycle T + skew after an entry or rollback release, with
  the comparison. A missed injection is a fatal fault with cause
  ``CPO_CAUSE_SELFTEST``.

Gated write buffer
------------------

Each pair's gate sits on the pair's single fabric path behind the core
arbiter, so it sees one AXI port with 7-bit IDs in every mode. It stores LINES
(256) lines of 64 bytes with a byte-valid mask per line.

Split mode
~~~~~~~~~~

In split mode with the gate empty, the gate is a pass-through. Every request
and response passes with its ID unchanged, B and R come from the fabric, and
exclusive, line-crossing and device accesses pass like any other.

Intake and merging
~~~~~~~~~~~~~~~~~~

In lock mode the gate takes in one W beat a cycle. Every accepted write burst
goes into the open epoch. A beat writes the strobed bytes of the 16-byte block
that holds the beat's address, as computed by the AXI rules for its burst type.
A beat merges into the youngest line of all (the line allocated last) when that
line is in the open epoch, has the same line address (address bits 39:6), the
same AxPROT and the same AxCACHE, and neither the line nor the beat is a device
write. The ID may differ. Otherwise the beat allocates a new line. A merge never
goes into an older line, because that would let a later write pass a write
whose B the core has already seen. The beats of one burst therefore share one
line, and a younger write to the same bytes always lands in a younger or the
same line.

B is returned once the last beat of the burst is in the arrays. At the core
port it comes 8 cycles after the last W beat is taken there when BREADY is high
and no older B is waiting. At the gate's own port (see `Gate control
signals`_) that is no later than 4 cycles. B responses keep AW order per ID. A read whose AR is taken after the B
has been handed over sees the write.

Epochs
~~~~~~

Lines form one circular queue in allocation order, split into committed lines
(oldest) and the open epoch (youngest). A commit turns the whole open epoch into
committed lines, and a discard frees every line of the open epoch. Both take
effect in one cycle and neither waits for the drain, so several committed
epochs can queue. A commit only ever comes while the cores are drained, so
every write taken before it has had its B. A write taken after the commit
belongs to the next epoch and never merges into a committed line.

Drain
~~~~~

Committed lines leave in allocation order. The drain reads at most one line a
cycle and issues:

* for a normal line, one AW with ID 0, an address of the line base plus 16
  times the first beat that holds any valid byte, AWLEN equal to the last such
  beat minus the first, AWSIZE 16 bytes, INCR, AWLOCK 0 and the line's AxCACHE
  and AxPROT, followed by one W beat per 16-byte block with WSTRB equal to the
  block's byte-valid bits (a block in the middle may have WSTRB 0);
* for a device line, the original AW (its own ID, address, size, burst,
  attributes, AWLEN 0) and its one W beat with the original data and strobes.

All normal lines of a pair use the single fabric ID 0, which the fabric keeps
in order, so the core's own ordering survives the early B. A device line is
issued only when every older line has its B, and no younger line is issued
until the device line's B has returned. W beats leave one a cycle. With
streaming writes the gate takes in and releases one beat a cycle at once, and
an epoch change costs no cycle on either side. When the drain is idle, the AW
of a newly committed line appears at the fabric port 4 cycles after the
primary's release cycle T of the checkpoint, and within 6 cycles of the
gate's ``epoch_commit`` pulse.

Lines are freed in allocation order once their B has returned. A B with SLVERR
or DECERR frees its line like any other, raises a fatal fault with cause
``CPO_CAUSE_WRITE_ERROR``, and the drain goes on.

Reads and forwarding
~~~~~~~~~~~~~~~~~~~~

Every AR that the gate takes while it holds lines is matched against every
valid line in parallel. The AR always goes to the fabric with its own ID. A
normal AR taken at the core port is presented to the fabric 5 cycles later when
no older read waits ahead of it, the fabric's AR channel is ready and fewer
than four reads are being merged. At the gate's own port that is no later than
4 cycles after the gate takes it, under the same conditions. The R data seen
by the core holds, byte by byte, the youngest gated byte of the lines that
matched when the AR was taken, and the fabric's byte elsewhere. The fabric's
R order is kept, so reads of one ID stay in order. A line that a read still has
to merge is not freed. At most four reads with matches are merged at once, and
a fifth waits with ARREADY low. Only the bytes in a beat's active byte lanes are
specified.

The order of a read and a write to the same bytes is free when the AR is taken
before the write's B has been handed over. The read then returns either
version. A read taken after the B always sees the write. To keep that true, the
drain frees no line that a read is matching or still has to merge, and a normal
AR reaches the fabric no earlier than the cycle after the gate takes it. Every
match is masked with the line's valid bit in every cycle, so a discard or a
free in the cycle of the tag match never lets a read merge a line that is
gone.

Device writes
~~~~~~~~~~~~~

A device write enters the open epoch as a line of its own, is answered on
acceptance, and requests a checkpoint, which closes the epoch holding it. It
leaves as described in `Drain`_.

Device reads
~~~~~~~~~~~~

A device read is held in a side slot, which later normal reads pass. It is
issued to the fabric only when all of these hold:

* the gate holds no line and every drained write has its B;
* the device-read log has room;
* in lock mode, at least skew + 4 cycles have passed since the gate took the AR,
  so a faulty AR is flagged, and the discard has reached the gate, before the
  device sees it. The comparator may flag in the last cycle it is allowed
  (skew + 3) and the discard follows one cycle later;
* the gate is not in discard state.

The slot sees the log's room and the drain state one cycle late, so the read
leaves at the earliest in the cycle after all of these hold. In lock mode with
the gate empty, a device read reaches the fabric skew + 10 cycles after the
primary's core port takes it.

While it waits on lines of the open epoch, the held read requests a checkpoint,
at the latest once its skew + 4 cycles have passed.
A drained core keeps its waiting device load un-retired, so that checkpoint
completes, the epoch commits and drains, and the read then goes to the fabric.
A second device read (possible only after an exit, from the other core) waits
with ARREADY low until the slot is free.

Discard state
~~~~~~~~~~~~~

From the start of a rollback until its release, and in fault mode after a
fault taken in lock mode (from the entry release to the exit release), the gate
is in discard state. After a fault taken in split mode or in an entry, writes
pass as in split mode once the gate is empty, so a core's write-backs reach the
fabric. Writes are answered with OKAY and dropped. A write burst
belongs to the epoch, or to discard state, in which its AW was taken, and its
later beats follow it. A burst taken before the discard therefore stores nothing,
even if some of its beats arrive after the discard state ends. Normal reads are
served as usual. A device read not yet issued is answered with one beat of zero
data and OKAY, and is never issued. At the core port that answer comes no
earlier than 5 cycles after the primary's ``drain_req`` rises. A response that the gate makes itself waits
behind older reads of the same ID.

A normal read whose AR was taken before the discard and whose data is handed
over after it may or may not hold bytes of the discarded epoch, line by line. A
matched line that was copied into the read's merge buffer before the discard
keeps its bytes, and one not yet copied is left out. A byte written only by
lines that were left out therefore shows the committed image, from an older line
or the fabric (often zero in a fresh memory), and a byte that no line of the
discarded epoch wrote is the one a read taken after the discard would get. Such
data is never used, because the primary's ``drain_req`` rises in the cycle in
which the gate enters discard state, a drained core retires nothing more, and
its flush completes the read before any release. The testbench checks this in
``fault_discard_reads``.

After an exit
~~~~~~~~~~~~~

After an exit release, or a fault-clear release, the pair is in split mode at
once while the gate still drains its committed lines. Until the gate holds no
line and every B is back, the gate's own port takes no new write (AWREADY low),
forwards reads as in lock mode, and holds device reads until it is empty. An
exclusive or line-crossing AR also waits there with ARREADY low, so exclusive
accesses only ever meet the pass-through. Because ARREADY never depends on the
request offered in the same cycle, the gate checks a waiting AR first and takes
it a cycle later, so in this state it takes at most one AR every two cycles.
Then the gate is a pass-through. An entry that starts meanwhile does not wait,
because its open epoch queues behind the committed lines. In fault mode after a
lock-mode fault the gate is in discard state instead, so these reads are
refused there (see `Refusals`_), and the hold begins at the fault-clear
release.

The core ports see this through each core's two-entry request queues and the
arbiter's two-entry slices, which both cores share. A core port still takes up
to 4 AWs and 6 W beats before its AWREADY and WREADY fall, fewer when the other
core's writes fill the shared slices. Normal reads go on being taken. An
exclusive or line-crossing read is taken and waits in the shared AR slice until
the gate is a pass-through, and the later reads of both cores wait behind it,
so each core's ARREADY falls once its own queue is full.

Refusals
~~~~~~~~

In lock mode and in discard state the gate refuses an access that crosses a
64-byte line, an exclusive access (AxLOCK set) and a device burst (AxLEN not
zero). The state in the cycle in which the gate takes the AW or AR decides,
and the decision stays with the access even if the lock falls, or the gate
turns into a pass-through, before the access leaves the gate. A refused
write takes all its W beats, stores nothing, and gets one B with SLVERR. A
refused read gets AxLEN + 1 beats of zero data with SLVERR and RLAST on the
last, after older reads of the same ID. Each refusal pulses the protocol-error
event once, counted in CNT_PROTERR. A read of CNT_PROTERR whose access phase is
6 cycles after a refused write's last W beat was taken at the core port
includes it. For a refused read that is 5 cycles after its AR was taken at the
core port, later by the cycles it waits behind older reads.

Capacity, reserve and watermark
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The open epoch may hold at most 176 lines (the open limit), leaving a reserve
of 80 lines for the stores that reach the gate after a checkpoint is requested.
The reserve is 64 lines for the core's 64-entry store buffer, 12 lines for two
stores a cycle over the 6 cycles from the trigger to ``drain_req`` at the core,
and 4 lines for beats in the gate's intake pipeline. Open lines plus late stores
therefore never exceed 256, and an assertion checks the sum. For a smaller
LINES the open limit is floor(LINES x 11 / 16), for example 5 lines at LINES =
8.

WATERMARK is a percentage (25 to 100) of the open limit. At entry it is
converted to floor(WATERMARK x limit / 100) lines, with a minimum of 1, by a
constant multiply and shift (multiply by 1311, shift right by 17), which is
exact over the whole range. Reaching the watermark, or the open limit, requests
a checkpoint. When every line is in use, a beat that needs a new line waits
until the drain frees one, and the write gets no B meanwhile. The intake
pipeline may take a few such beats at the port (WREADY high) while it waits. An
older write whose beats all have lines still gets its B.

Gate control signals
~~~~~~~~~~~~~~~~~~~~

The gate's own testbench drives and checks these signals of ``cpo_gate``. Its
AXI ports are the pair's single port (``s_axi_*`` from the arbiter, 7-bit IDs)
and the path to the fabric (``m_axi_*``).

.. list-table::
   :header-rows: 1
   :widths: 20 6 74

   * - Signal
     - Dir
     - Meaning
   * - ``lock_active``
     - in
     - Level, high from the entry release to the exit release. High: gated
       epochs. Falling with lines held while ``gate_discard`` is low:
       post-exit drain.
   * - ``gate_discard``
     - in
     - Level. Its rising edge discards the open epoch, and while it is high the
       gate is in discard state. It only rises while ``lock_active`` is high and
       stays high for at least 16 cycles, because a rollback lasts longer than 64.
   * - ``epoch_commit``
     - in
     - Pulse. Commits the open epoch. It comes only while no write is in
       progress and every B has been handed over, and never while
       ``gate_discard`` is high.
   * - ``cfg_load``
     - in
     - Pulse at entry start. The gate converts ``cfg_wmark`` into a line count
       one cycle later, and the count is in effect by the entry release.
   * - ``cfg_wmark``
     - in
     - Active watermark percentage. It takes its new value in the cycle after
       ``cfg_load`` and is stable from then to the release.
   * - ``cfg_skew``
     - in
     - Active skew, used for the device-read hold of skew + 4 cycles.
   * - ``log_room``
     - in
     - Level. The log can take another device read.
   * - ``gate_ckpt_req``
     - out
     - Level, in lock mode outside discard state: the open epoch is at the
       watermark or the open limit, or holds a device write, or a held device
       read waits on open lines. It rises within 4 cycles of the cause (for a
       held read, of the end of its skew + 4 hold) and falls within 4 cycles of
       the commit or discard that removes it.
   * - ``gate_open_busy``
     - out
     - Level. The open epoch holds at least one line.
   * - ``gate_empty``
     - out
     - Level. No line is held and every drained write has its B. Pass-through
       traffic does not count.
   * - ``gate_write_error``
     - out
     - Pulse for each drained write whose B carries SLVERR or DECERR, within 4
       cycles of that B.
   * - ``gate_prot_error``
     - out
     - Pulse for each refused access, within 4 cycles of its last W beat (write)
       or its AR (read).

Checkpoint and rollback
-----------------------

Checkpoint triggers
~~~~~~~~~~~~~~~~~~~

In lock mode a checkpoint is requested when any of these holds:

* the primary has retired INTERVAL instructions since the last commit or
  rollback;
* the open epoch reaches the watermark or the open limit;
* a device write has been accepted into the open epoch;
* a held device read waits on lines of the open epoch;
* the device-read log is full;
* the open epoch holds at least one line and the primary has retired nothing
  for 2^IDLE cycles (idle checkpoint);
* an exit starts.

A trigger, once raised, is pending until a checkpoint or a rollback starts. No
checkpoint starts while device-read log entries remain to be replayed.

Retry limit
~~~~~~~~~~~

The retry count is the number of rollbacks since the last commit. It clears at
every commit and at the entry release, so entry verify retries do not carry
into lock mode. A rollback that would make it exceed RETRY_LIMIT
becomes a fault with cause ``CPO_CAUSE_RETRY_LIMIT``, so RETRY_LIMIT = 0 makes
the first mismatch fatal. Entry verify retries count against the same limit.

Device-read log
---------------

The log holds 8 entries per pair, each the AR (address, size, ID, attributes)
and the R beat of one device read. In record state every device read issued to
the fabric is appended when its R returns. A device read belongs to the epoch in
which its load retires. At a commit the log frees every entry except the
newest one, which it keeps as the first entry of the new epoch when the primary
has retired nothing since that entry's read was issued to the fabric (or
answered from the replay queue). Such a load is still waiting at the head of the
reorder buffer, and a drained core keeps it un-retired until ``drain_req``
falls. A device read still at the fabric at the commit is recorded into the new
epoch when its R returns. Device responses reach the core as soon as they are
recorded. When the log is full it requests a checkpoint and the gate holds
further device reads.

After a rollback the entries become a replay queue. Each device read from the
pair is compared with the next entry. A match is answered from the log, after
older reads of the same ID, without reaching the fabric. An address, size or ID
that differs from the entry is a fatal fault with cause
``CPO_CAUSE_REPLAY_DIVERGE``. A replayed entry stays in the log, as an entry of
the re-executed epoch, until the next commit. A commit that finds replay entries unused is a
fatal fault with cause ``CPO_CAUSE_REPLAY_UNUSED``, because the device has
already seen a read that the re-executed program did not repeat. Checkpoints
wait while replay entries remain, so that check alone can't end a replay that
the program never finishes. A pair that still holds replay entries
2\ :sup:`g` cycles after its rollback's release, where g is the gate-class
timeout, therefore faults with the same cause. The device sees every read
exactly once.

A device read that matches the next replay entry is answered without waiting
for log room or for older writes to leave, because the log may be full of
replay entries while checkpoints wait. It still waits out the hold of `Device
reads`_ before the log compares it, so that a faulty replayed AR leads to a
second rollback and not to a divergence fault. A device read that reaches the
log after a rollback has started and before release is answered with zero data
and OKAY and never issued.

Faults
------

A fatal fault writes FAULT_CAUSE and FAULT_DETAIL if no record is valid yet,
counts in FAULT_COUNT, and sets ``fault_o`` to 2'b10 in the same cycle that
FAULT_CAUSE[31] first reads 1. Unless stated, FAULT_DETAIL[4:0] holds the phase
code in which the fault was detected.

.. list-table::
   :header-rows: 1
   :widths: 6 28 40 26

   * - Code
     - Cause
     - Raised when
     - FAULT_DETAIL
   * - 1
     - ``CPO_CAUSE_TMO_DRAIN``
     - a drain-class phase times out
     - phase
   * - 2
     - ``CPO_CAUSE_TMO_FLUSH``
     - a flush-class phase times out
     - phase
   * - 3
     - ``CPO_CAUSE_TMO_STATE``
     - a state-class phase times out
     - phase
   * - 4
     - ``CPO_CAUSE_TMO_GATE``
     - the gate is not empty 2^k cycles after an exit or fault-clear release
     - phase
   * - 5
     - ``CPO_CAUSE_ENTRY_VERIFY``
     - the entry verify mismatches past the retry limit
     - [9:0] first mismatching word
   * - 6
     - ``CPO_CAUSE_RETRY_LIMIT``
     - a rollback would exceed the retry limit
     - [31] 1 if the last mismatch came from a checkpoint compare, then [9:0]
       its first mismatching word, otherwise 0. Lane flags are in
       MISMATCH_LANE.
   * - 7
     - ``CPO_CAUSE_SELFTEST``
     - the comparator missed its own injection
     - phase
   * - 8
     - ``CPO_CAUSE_REPLAY_DIVERGE``
     - a replayed device read differs from its log entry
     - phase
   * - 9
     - ``CPO_CAUSE_REPLAY_UNUSED``
     - a commit finds replay entries unused
     - phase
   * - 10
     - ``CPO_CAUSE_WRITE_ERROR``
     - a drained write gets SLVERR or DECERR
     - phase
   * - 11
     - ``CPO_CAUSE_MISMATCH``
     - a comparator mismatch that no rollback can take. Every mismatch in lock
       mode starts a rollback, so a complete block never raises it.
     - phase

A fault in either pair leaves the other pair untouched.

Targets
-------

Every target holds over the whole run-time range. N is IMAGE_WORDS. "Waits"
are the cycles in which some core of the pair has ``drain_req`` high with
``drain_ack`` low, or ``flush_req`` high with ``flush_ack`` low. Each verify
retry adds 2N to the entry budget. A rollback in an exit's checkpoint adds its
own rollback budget, up to N for the compare it cut short, and the cycles in
lock mode from its release to the start of the next checkpoint (the primary's
``drain_req`` rises). An exit taken while replay entries remain adds the cycles
from its request to the start of its checkpoint. Either checkpoint waits until
the replayed device reads are used.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Target
     - Limit
     - How it is observed
   * - Mismatch flag latency
     - skew + 3 cycles
     - The output is measured from the primary's cycle t in which it drives
       the output that the checker drives differently in its cycle t + skew.
       MISMATCH_TIME must not exceed t + skew + 3.
   * - Entry
     - 2N + 64 cycles beyond waits
     - From the cycle after the MODE_REQ write's access phase, taken in
       steady split mode, to release cycle T (the primary's ``drain_req``
       falls), minus waits.
   * - Exit
     - N + 64 cycles beyond waits
     - From the cycle after the MODE_REQ write's access phase, taken in
       steady lock mode, to the cycle both ``drain_req`` fall, minus waits.
   * - Rollback
     - N + 64 cycles beyond waits
     - From MISMATCH_TIME to release cycle T, minus waits. For a mismatch found
       by a checkpoint compare, from the cycle ``flush_req`` rises.
   * - Gate throughput
     - 1 beat a cycle in and out
     - In lock mode with the fabric always ready, the primary's W beats are
       taken every cycle it offers one while lines are free, the fabric W
       channel carries a beat every cycle while committed beats remain, and
       neither side has an idle cycle at an epoch change.

Registers
---------

The APB block is 4 KB with 32-bit registers and no wait states. A common block
sits at 0x000 and pair p's block at 0x100 + 0x100 x p. PSLVERR is returned, and
nothing changes, for:

* a read or write of an unmapped address (a read returns 0);
* a write to a read-only register;
* a write with PSTRB other than 4'b1111;
* a setting outside its range, or with any bit set outside its fields;
* a MODE_REQ value other than 0 or 1;
* a MODE_REQ write that the pair can't take (queue full, fault mode or a core
  offline), which is counted in CNT_REFUSED;
* a FAULT_CLEAR write while a core of the pair is offline, which is counted in
  CNT_REFUSED (see `Offline handshake`_);
* a FAULT_CLEAR write while the pair is not in ``CPO_PH_FAULT``, in the cycle
  a fault is raised or the cycle after (see `Fault and fault clear`_), or of
  any value other than 1.

Reads of FAULT_CLEAR return 0 without an error. Shadowed
settings keep two copies. A write updates the written copy, which reads back,
and the entry start copies every written value to the active copy that the
pair uses. At reset both copies hold the reset value. BOOT and PBOOT are taken
when an exit or fault clear starts, so a write to them while one runs applies
from the next one. An exit starts in the cycle in which its SPLIT request is
taken in lock mode, or, for a queued request, in the cycle in which it leaves
the queue. A fault clear starts with the FAULT_CLEAR write that is taken. A
write whose access phase is in the cycle in which the exit starts is used by
that exit. Counters are 32 bits and wrap.

Common block
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43504F01
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
   * - 0x008
     - CYCLE
     - RO
     - Free-running cycle count, 0 in the first cycle after reset, wraps. A
       read returns the value in its access cycle.
   * - 0x00C
     - FAULT_SUMMARY
     - RO
     - [0] pair 0 fault record valid, [1] pair 1 fault record valid, [3:2]
       ``fault_o``

Pair block
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 14 62

   * - Offset
     - Name
     - Access
     - Fields and reset value
   * - 0x00
     - MODE_REQ
     - RW
     - [1:0] target mode (0 split, 1 lock). Reads the last accepted request.
       Reset 0.
   * - 0x04
     - STATUS
     - RO
     - [1:0] mode, [8:4] phase, [12] request queued, [17:16] queued mode, [20]
       fault record valid, [24] even core offline, [25] odd core offline
   * - 0x08
     - SKEW
     - RW shadowed
     - [4:0] 1 to 16. Reset 2.
   * - 0x0C
     - INTERVAL
     - RW shadowed
     - [16:0] 256 to 65536 retired instructions. Reset 4096.
   * - 0x10
     - WATERMARK
     - RW shadowed
     - [6:0] 25 to 100 percent of the open limit. Reset 75.
   * - 0x14
     - RETRY_LIMIT
     - RW shadowed
     - [2:0] 0 to 7. Reset 3.
   * - 0x18
     - IMAGE_WORDS
     - RW shadowed
     - [9:0] 64 to 512. Reset 512.
   * - 0x1C
     - TIMEOUT
     - RW shadowed
     - log2 cycles, each 8 to 20: [4:0] drain, [12:8] flush, [20:16] state,
       [28:24] gate. Reset 16 in each field.
   * - 0x20
     - BOOT_LO
     - RW
     - Checker boot address [31:0]. Reset 0.
   * - 0x24
     - BOOT_HI
     - RW
     - Checker boot address [63:32]. Reset 0.
   * - 0x28
     - PBOOT_LO
     - RW
     - Primary boot address after a fault clear [31:0]. Reset 0.
   * - 0x2C
     - PBOOT_HI
     - RW
     - Primary boot address [63:32]. Reset 0.
   * - 0x30
     - IDLE
     - RW shadowed
     - [4:0] log2 idle cycles before an idle checkpoint, 8 to 20. Reset 12.
   * - 0x40
     - CNT_CKPT
     - RO
     - Committed checkpoints, the exit's included.
   * - 0x44
     - CNT_ROLLBACK
     - RO
     - Rollbacks started.
   * - 0x48
     - CNT_ENTRY
     - RO
     - Entries completed.
   * - 0x4C
     - CNT_EXIT
     - RO
     - Exits completed.
   * - 0x50
     - CNT_REFUSED
     - RO
     - Refused mode requests, and FAULT_CLEAR writes refused while a core is
       offline.
   * - 0x54
     - CNT_PROTERR
     - RO
     - Accesses refused in lock mode.
   * - 0x58
     - CNT_SELFTEST
     - RO
     - Self-test injections.
   * - 0x5C
     - CNT_OFFLINE_DENY
     - RO
     - Denied offline requests.
   * - 0x60
     - FAULT_CAUSE
     - RO
     - [3:0] cause of the first fatal fault since the last clear, [31] valid
   * - 0x64
     - FAULT_DETAIL
     - RO
     - Detail of that fault, see `Faults`_.
   * - 0x68
     - FAULT_COUNT
     - RO
     - Fatal faults since the last clear.
   * - 0x6C
     - FAULT_CLEAR
     - WO
     - Write 1 to clear the record and run the fault-clear sequence.
   * - 0x70
     - MISMATCH_TIME
     - RO
     - CYCLE value of the cycle in which the last comparator mismatch was
       flagged.
   * - 0x74
     - MISMATCH_LANE
     - RO
     - [11:0] lane flags of the last comparator mismatch.

Every counter, the fault record and MISMATCH_TIME and MISMATCH_LANE reset to 0.
A register read returns the value before any change made in the same cycle.

Reset
-----

The block has one clock domain, so a reset of that domain resets all of it:
both pairs return to split mode with all four cores running, settings take
their reset values, counters and fault records clear, CYCLE restarts, and the
gate and the log lose their contents. Lines accepted but not yet drained are
lost, which is why the block must be reset together with the cores and the
fabric. An AXI transaction cut by a reset can't be completed by either side.

The reset is synchronous. From the first clock edge at which ``rst_n`` is
sampled low until reset ends, every valid and ready output is low,
``drain_req`` and ``flush_req`` are low, ``offline_ack`` and ``offline_deny``
are low, ``core_st_valid`` is low, ``core_irq_o`` is 0, and ``fault_o`` is
2'b01. Before that first edge the outputs are unknown. No port accepts a
transfer while in reset, and no offline request is seen.

A reset in an offline window ends it, and every handshake is idle after the
reset. The offline handshake needs no opening delay, so a request that is high
in cycle 0 is seen in cycle 0 and answered from cycle 1. It can be accepted
there, because no MODE_REQ write is taken in cycle 0.

No ready output depends on ``rst_n`` in the same cycle. Each unit opens its
ports from a flop that reset clears, so every ready output is still low in
cycle 0 and the ports open in cycle 1. In cycle 1 every AXI ready output of
the block is high (AWREADY, WREADY and ARREADY of all four cores, BREADY and
RREADY of both fabric ports), so a transfer offered in cycle 0 is accepted in
cycle 1. The register file has no
such delay. An APB transfer whose setup phase is in cycle 0 completes in cycle
1 with no wait state. PREADY matters only in an access phase, so its value
outside one is not specified.

Run-time ranges
---------------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Setting
     - Range
     - Register
   * - Skew
     - 1 to 16 cycles
     - SKEW
   * - Checkpoint interval
     - 256 to 65,536 instructions
     - INTERVAL
   * - Watermark
     - 25 to 100 percent
     - WATERMARK
   * - Retry limit
     - 0 to 7
     - RETRY_LIMIT
   * - State image
     - 64 to 512 words
     - IMAGE_WORDS
   * - Phase timeouts
     - 2^8 to 2^20 cycles
     - TIMEOUT
   * - Idle checkpoint
     - 2^8 to 2^20 cycles
     - IDLE

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Two cores write one address in split mode.
     - The order is free. Memory ends with one of the two values.
   * - A read and a write to the same bytes in the gate.
     - A read taken after the write's B sees the write. A read taken before
       that returns either version.
   * - Writes to one line from two IDs in lock mode.
     - They merge only into the youngest line, so the younger write wins in
       memory and in every later read.
   * - Normal lines and a device write (for example DATA then GO).
     - The device write leaves only after every older line has its B, so the
       device sees GO last.
   * - A device read and older writes.
     - The read reaches the fabric only when the gate is empty and every B is
       back.
   * - A mode request during a checkpoint, rollback, entry or exit.
     - It is queued and runs when the pair is next steady. After a rollback an
       exit waits until the log has replayed every entry.
   * - A second queued mode request.
     - Refused with PSLVERR and counted.
   * - A MODE_REQ write in the same cycle as a fault.
     - The register file answers by the queue state of that cycle. A request it
       takes ends in fault mode and is dropped with the queue.
   * - FAULT_CLEAR while the gate still drains committed lines.
     - The drain goes on. After the fault-clear release the gate takes no
       write until it is empty (see `After an exit`_).
   * - FAULT_CLEAR in any phase other than ``CPO_PH_FAULT``.
     - Refused with PSLVERR.
   * - FAULT_CLEAR in the cycle a new fault is raised, or the cycle after.
     - The fault wins. The write gets PSLVERR, the record keeps its first fault
       and counts the new one, and the pair stays in ``CPO_PH_FAULT``.
   * - A fault during a rollback's restore, then FAULT_CLEAR.
     - The restore stops after the write presented in the cycle after the
       fault. The clear's state-port writes start only once both cores have
       taken that write.
   * - An interrupt level that changes in the release cycle.
     - It reaches the primary in cycle T and the checker in T + skew.
   * - A comparator mismatch during a checkpoint compare.
     - The rollback starts from whichever mismatch comes first. The other is
       ignored.
   * - A comparator mismatch flagged after every state word matched but
       before the commit.
     - The commit is cancelled and the rollback runs, so the epoch is
       discarded (see `Checkpoint`_).
   * - A checkpoint trigger and an exit request.
     - The exit runs, and its checkpoint serves the trigger.
   * - A device read and a checkpoint with a full gate.
     - The read is held. The checkpoint completes because the drained core
       keeps its device load un-retired, the epoch commits and drains, and the
       read then issues.
   * - A rollback while a device read is held.
     - The read is answered with zero data and is never issued.
   * - A settings write in lock mode.
     - It takes effect at the next entry.
   * - Both pairs change mode at once.
     - Independent. Each pair has its own sequencer, gate and fabric port.
   * - An offline request and a MODE_REQ write for its pair, taken in the same
       cycle.
     - The mode request is taken and the offline request is denied.
   * - A MODE_REQ write in any cycle of an offline window of its pair.
     - Refused with PSLVERR and counted in CNT_REFUSED. The offline handshake
       goes on.
   * - FAULT_CLEAR in an offline window of its pair.
     - Refused with PSLVERR and counted in CNT_REFUSED. The pair stays in
       fault mode until a clear taken after the window closes.
   * - Offline requests of both cores of a pair seen in the same cycle.
     - The even core's is decided as usual and the odd core's is denied.
   * - An offline request while the partner is offline, or while the pair is
       in any phase but ``CPO_PH_SPLIT`` or has a request queued.
     - Denied at once.
   * - A fatal fault in an offline window.
     - The pair enters fault mode and the offline core's handshake goes on. At
       its release the core stays with ``drain_req`` high.
   * - A reset in an offline window.
     - Every handshake is idle after the reset. A request still high in cycle
       0 starts a new one.
   * - A TIMEOUT write in an offline window.
     - The running request keeps the values of its acceptance cycle.
   * - Offline requests of the two pairs.
     - Independent.
