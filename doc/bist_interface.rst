Logic BIST controller interface specification
=============================================

Design
------

The logic BIST controller (``cpo_bist_top``) tests one core of the cluster at a
time at speed, while the core's partner keeps running through Chirripo-DCLS.
It asks Chirripo-DCLS to take the core out of service, drives the core's test
port, shifts stimulus into the core's 64 internal scan chains, pulses the
core's clock for a launch-on-capture at the functional clock, folds the
responses into a signature and compares it with the expected one. It then
resets the core and hands it back. The stimulus comes either from an on-chip
pseudo-random generator or, in deterministic mode, from a compressed pattern
stream that the controller reads from SoC memory through its own AXI4
read-only master port.

One clock, shared with the cores (450 MHz in the reference flow), and one
synchronous active-low reset serve the controller. One engine serves all four
cores, so only one test runs at a time.

Cycles are numbered as in the Chirripo-DCLS interface specification: cycle 0
is the first cycle after reset, a signal "in cycle t" is its value sampled at
the clock edge that closes cycle t, and a transfer happens in the cycle in
which valid and ready are both high.

Ports
-----

Every per-core vector holds core k (0 to 3) in bits ``[k*W +: W]``, where W is
the width of one core's field.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, shared with the cores.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. It resets every flop of the controller.
   * - ``core_test_mode``
     - out
     - 4x1
     - The core is under test.
   * - ``core_scan_en``
     - out
     - 4x1
     - Scan flops shift when high and capture when low.
   * - ``core_clk_en``
     - out
     - 4x1
     - Enable of the core's clock gate.
   * - ``core_scan_in``
     - out
     - 4x64
     - One bit per internal chain.
   * - ``core_scan_out``
     - in
     - 4x64
     - The last flop of each chain.
   * - ``core_reset``
     - out
     - 4x1
     - Synchronous reset of the core.
   * - ``offline_req``
     - out
     - 4x1
     - Level. Asks Chirripo-DCLS to take the core out of service.
   * - ``offline_ack``
     - in
     - 4x1
     - Level. The core is drained, flushed and isolated.
   * - ``offline_deny``
     - in
     - 4x1
     - Level. The request was refused or timed out in Chirripo-DCLS.
   * - ``m_axi_arid``
     - out
     - 6
     - Always ``CPO_BIST_AXI_ID`` (0).
   * - ``m_axi_araddr``
     - out
     - 40
     - Byte address, 16-byte aligned.
   * - ``m_axi_arlen``
     - out
     - 8
     - Beats minus one, 0 to 7.
   * - ``m_axi_arsize``
     - out
     - 3
     - Always 3'd4 (16 bytes).
   * - ``m_axi_arburst``
     - out
     - 2
     - Always INCR (2'b01).
   * - ``m_axi_arlock``
     - out
     - 1
     - Always 0.
   * - ``m_axi_arcache``
     - out
     - 4
     - Always 4'b0011 (normal, non-cacheable, bufferable).
   * - ``m_axi_arprot``
     - out
     - 3
     - Always 3'b000.
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - Read address handshake.
   * - ``m_axi_rid``
     - in
     - 6
     - Ignored. Every response belongs to the one ID the controller uses.
   * - ``m_axi_rdata``
     - in
     - 128
     - Read data.
   * - ``m_axi_rresp``
     - in
     - 2
     - OKAY or an error (SLVERR, DECERR). EXOKAY is taken as OKAY.
   * - ``m_axi_rlast``
     - in
     - 1
     - Last beat of a burst.
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - Read data handshake. ``m_axi_rready`` is high in every cycle from
       cycle 1 on.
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
     - High in every cycle from cycle 1 on (no wait states).
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data.
   * - ``s_apb_pslverr``
     - out
     - 1
     - Error response, see `Registers`_.
   * - ``irq_o``
     - out
     - 1
     - Level, high while IRQ_STATUS[0] is set.
   * - ``fault_o``
     - out
     - 2
     - Dual rail. 2'b01 while FAULT_STATUS[0] is clear, 2'b10 while it is set.
       Driven by two separate flops. Never 2'b00 or 2'b11.

Every output toward the cores and the fabric, ``irq_o`` and ``fault_o``
leave a flop of the controller. ``s_apb_prdata`` and ``s_apb_pslverr`` are
selected in the access cycle from flops by an address registered in the setup
phase, so a read returns the value of its access cycle. The write channels of
AXI4 are not present, because the controller only reads.

Core test port
--------------

Each core has a test port, and every core connected to the controller must
behave as described here.

* The core has 64 internal scan chains. Chain c has a length of 1 to 65,536
  flops, chosen by the core. Flop 0 of a chain is at its scan-in end and its
  last flop drives ``core_scan_out[c]``.
* Every flop of the core takes a new value at the end of every cycle in which
  ``core_clk_en`` is high, and holds otherwise. The clock gate sits at the
  core's clock root.
* With ``core_scan_en`` high, a chain shifts: flop 0 takes ``core_scan_in[c]``
  and flop i takes flop i-1. With ``core_scan_en`` low, every flop takes its
  functional next value (a capture).
* With ``core_reset`` high in a cycle in which ``core_clk_en`` is high, the
  core resets. After ``core_reset`` falls the core starts at its reset vector.
* With ``core_test_mode`` high, the core's functional outputs may take any
  value. Chirripo-DCLS isolates the core while it is offline, so the fabric
  never sees them.

Outside a test, and for every core that is not under test, the controller
drives the functional values in every cycle, reset included:
``core_test_mode`` 0, ``core_scan_en`` 0, ``core_clk_en`` 1,
``core_scan_in`` 0 and ``core_reset`` 0. ``core_clk_en`` is low only while
``core_test_mode`` is high.

Test sequence
-------------

A test is started by writing CTRL.START. The settings (see `Registers`_) are
copied when the start is taken, so later writes change only the next test. A
test runs these steps on core k, the CORE setting:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Step
     - What happens
   * - OFFLINE (1)
     - ``offline_req[k]`` rises 1 to 3 cycles after the start is taken, and
       the controller waits for ``offline_ack[k]`` or ``offline_deny[k]``.
   * - ENTER (2)
     - ``core_test_mode`` and ``core_scan_en`` rise and ``core_clk_en``
       falls, all in one cycle (E0), 1 to 3 cycles after the ack is seen. The
       clock stays gated for SETTLE cycles, E0 to E0 + SETTLE - 1, unless an
       abort starts EXIT first.
   * - CHAIN (3)
     - The chain test, if MODE selects it (see `Chain test`_).
   * - LOAD (4)
     - A pattern's shift steps (see `Patterns`_).
   * - CAPTURE (5)
     - A pattern's capture (see `Capture waveform`_).
   * - UNLOAD (6)
     - The last shift, which moves the last response into the signature.
   * - COMPARE (7)
     - The signature is compared with EXPECT.
   * - EXIT (8)
     - The core is reset and leaves test mode (see `Exit`_).
   * - ONLINE (9)
     - ``offline_req[k]`` falls, and the controller waits for
       ``offline_ack[k]`` to fall.
   * - DRAIN (10)
     - The controller waits until no read burst is outstanding.

The step numbers are those shown in STATUS.STEP, which reads IDLE (0) between
tests. Steps that a test does not need are skipped. A test ends when busy
falls. Then RESULT, PATTERNS_DONE, FAIL_CHAIN, SIGNATURE and TEST_COUNT hold
its outcome, IRQ_STATUS[0] is set and, for a signature mismatch, a chain
failure or an offline timeout, FAULT_STATUS[0] is set. These all change in
the cycle in which STATUS.BUSY falls.

Shift steps
~~~~~~~~~~~

The controller moves the core's chains in shift steps. A step lasts DIVIDER
cycles (1 to 16) when its data is ready. In a strobe step ``core_clk_en`` is
low in the first DIVIDER - 1 cycles and high in the last one, the strobe
cycle, at the end of which the chains shift. ``core_scan_en`` is high
throughout. An initialization step (deterministic mode only) has the same
length but ``core_clk_en`` stays low, so only the ring generator moves.

Every register on the scan path moves only at the end of a strobe cycle, the
same clock edge at which the core's chains shift, and holds through capture,
settle and waits. The stimulus passes two such registers on its way to the
core, the stimulus register (ST) and the core's scan-in register (SI), and the
response one, the entry register (SO). A load therefore needs P = 2 strobe
steps beyond the chain length. At the end of a strobe cycle, and only then,
these happen together, each from the values before the edge:

* the core's chain c shifts in SI[c];
* SI takes ST;
* ST takes the next stimulus (see below);
* SO takes ``core_scan_out`` of core k;
* during the chain test, the chain check looks at SO (see `Chain test`_);
* while the signature is enabled, the MISR takes SO with the masked chains
  forced to 0 (see `Signature`_).

At the start of a test ST, SI and SO are 0. A load of a pattern has
LENGTH + P strobe steps, so that every flop of a chain of LENGTH flops holds
stimulus of that pattern and its whole response reaches the MISR. Software
programs only the chain length. A chain shorter than LENGTH is padded at its
scan-in end by the extra stimulus, which passes through it.

Capture waveform
~~~~~~~~~~~~~~~~

A capture follows the last strobe cycle of every load. Let t be that strobe
cycle. Then, with S the SETTLE setting (2 to 15) and N the PULSES setting (1
or 2):

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Cycles
     - ``core_scan_en``
     - ``core_clk_en``
     - Purpose
   * - t + 1 to t + S
     - 0
     - 0
     - settle
   * - t + S + 1 to t + S + N
     - 0
     - 1
     - capture pulses
   * - t + S + N + 1 to t + 2S + N
     - 1
     - 0
     - settle
   * - from t + 2S + N + 1
     - 1
     - per step
     - the next load or the unload

With two pulses the first launches a transition and the second captures it
one functional clock period later. The capture pulses run at the full clock
whatever the divider. A pattern therefore takes exactly
(INIT + LENGTH + P) x DIVIDER + 2S + N cycles when no step waits for data,
which is within the budget of (INIT + LENGTH + P) x DIVIDER + 2S + 4.

Chain test
~~~~~~~~~~

The chain test runs right after ENTER when MODE is CHAIN (2) or when
MODE.CHAIN_FIRST is set. It has 2 x LENGTH + P strobe steps. At strobe step n
(counted from 0) ST takes all ones when n mod 4 is 0 or 1, and all zeros when
n mod 4 is 2 or 3. Because ST and SI start at 0, every chain sees the repeating
sequence 0, 0, 1, 1 from its first shift.

Let E(n) be the value that SO takes at strobe step n, counted from 1. For
every chain that CHAIN_MASK does not mask, the check requires E(n) to be the
inverse of E(n - 2) for every n from LENGTH + 3 to 2 x LENGTH + 2. This holds
for a good chain of any length up to LENGTH, because the sequence inverts
every two steps whatever its phase. A chain fails if any of its checks fails.
After the last step, FAIL_CHAIN.FIRST holds the lowest failing chain and
FAIL_CHAIN.COUNT the number of failing chains (both 0 when none fails). If a
chain fails, the test ends with result CHAIN_FAIL through EXIT, without
patterns. Otherwise the patterns follow, the first pattern's first step
starting in the cycle after the chain check is final (the third cycle after
the last strobe), or, with MODE CHAIN, the test ends with result PASS through
EXIT. After an abort cuts the chain test short, FAIL_CHAIN holds the failures
found by the checks made before it.

Patterns
~~~~~~~~

A test has PATTERNS patterns (1 to 2^24). Each pattern is a load followed by
a capture. After the last capture comes the unload, a load of LENGTH + P
strobe steps during which the stimulus is idle: ST takes 0 and the ring
generator holds. A test therefore ends its patterns with PATTERNS loads,
PATTERNS captures and one unload. The unload has no initialization steps.
PATTERNS_DONE counts the captures done. A capture counts once its last pulse is
given, so a read whose access phase is in the cycle after that pulse
(t + S + N + 1) shows it.

Ring generator
~~~~~~~~~~~~~~

The ring generator is a 64-bit linear feedback shift register G with the
characteristic polynomial x^64 + x^63 + x^61 + x^60 + 1. One step of it is

.. code-block:: text

   feedback = G[63] ^ G[62] ^ G[60] ^ G[59]
   G'       = {G[62:0], feedback}

In deterministic mode the 8 channel bits D[7:0] of the step are then XORed
into G'[8j] for j = 0 to 7 (bits 0, 8, 16, up to 56). The phase shifter
output F is 64 bits, and F[c] is the XOR of three bits of G, given in the
table below. Wherever a step loads ST with stimulus, ST takes F of G before
the step, and G then moves one step.

.. include:: bist_phase_taps.rst

Pseudo-random mode
~~~~~~~~~~~~~~~~~~

MODE PRPG (0). G is set to SEED (nonzero) before the first strobe step of the
first pattern and moves at every strobe step of every load, never during a
capture or the unload. Each load has LENGTH + P strobe steps and no
initialization step.

Deterministic mode
~~~~~~~~~~~~~~~~~~

MODE DETERMINISTIC (1). G is cleared before the first step of every pattern.
Each load starts with INIT initialization steps (0 to 15), which move G with
channel injection but leave ST, SI and the core alone, followed by
LENGTH + P strobe steps, each of which loads ST from G and then moves G with
channel injection. A pattern thus uses INIT + LENGTH + P steps of 8 channel
bits, and the whole test uses PATTERNS x (INIT + LENGTH + P) steps.

The stream is one continuous bit string in memory starting at BASE (16-byte
aligned). Bit b of the string is bit b mod 128 of the 128-bit beat at byte
address BASE + 16 x floor(b / 128). Step s of the test (counted from 0 over
all patterns, initialization steps included) takes string bits 8s to 8s + 7,
and channel bit j is string bit 8s + j. There is no padding between patterns.
The unload uses no channel bits. The controller reads exactly the beats that
hold the string: beats 0 to ceil(PATTERNS x (INIT + LENGTH + P) / 16) - 1.
Addresses wrap at 2^40.

Pattern fetch
~~~~~~~~~~~~~

In deterministic mode the controller asks for the first burst no earlier than
E0 and no later than E0 + 32, and stops when the last beat has been asked for,
or at the end cause of the test. It reads the
beats in address order, each once, in INCR bursts. A burst ends at the next
128-byte boundary or at the last beat of the string, whichever comes first, so
it has 1 to 8 beats and never crosses a 4 KB boundary. Several bursts can be
outstanding. A burst is asked for only when the stream buffer has room for all
its beats besides those of the bursts already outstanding, so
``m_axi_rready`` never falls. The stream buffer holds 32 beats (4,096 bits).

When a step is due and its channel bits have not arrived, the step waits
with the core's clock gated. The wait begins in the step's last cycle (its
strobe cycle, or the last cycle of an initialization step), at any DIVIDER. Waiting for the first step's data is not a
stall. With DIVIDER 1, a first beat returned within 256 cycles of its
address and one beat a cycle after it, no step after the first waits.

A step that has waited FETCH_TIMEOUT cycles (2 to the power of TIMEOUT.FETCH,
8 to 20) ends the test with result FETCH_TIMEOUT. For a wait that begins in
cycle D, the fetch timeout is taken in cycle D + FETCH_TIMEOUT unless the step
has left its wait by then, and it fixes the result in that cycle. The first step's wait counts
too, and it includes the first burst's latency, so FETCH_TIMEOUT must exceed
the fabric's first-beat latency by at least 64 cycles. A response with RRESP SLVERR
or DECERR ends the test with result FETCH_ERROR. In both cases, and after an
abort, no read address is presented later than the second cycle after the
end cause is taken (an address already waiting completes), data already
buffered is dropped, and the beats still outstanding are taken and dropped. A test ends only when no burst is
outstanding, so a later test never takes an earlier test's data.

Signature
~~~~~~~~~

The MISR is a 64-bit register M with 64 parallel inputs and the polynomial of
the ring generator. It is cleared when a test starts and again before the first
step of the first pattern. At a strobe step of the second load on, and of the unload, it takes
X = SO & ~CHAIN_MASK:

.. code-block:: text

   feedback = M[63] ^ M[62] ^ M[60] ^ M[59]
   M'       = {M[62:0], feedback} ^ X

The first load does not feed the MISR, because it unloads the chain test's
sequence or, with no chain test, the core's unknown state. After the unload
the MISR is compared with EXPECT in the COMPARE cycle, the cycle after the
unload's last strobe: equal gives PASS, different gives SIG_FAIL. SIGNATURE
reads M at any time. It holds the final value after a test, whatever the
result, until the next test starts. A test that never reaches its patterns
(DENIED, OFFLINE_TIMEOUT, CHAIN_FAIL or an early abort) therefore leaves it at
0.

Exit
~~~~

Every test that entered test mode leaves it through EXIT, whatever its
result. Let X0 be the first cycle of EXIT. In X0 to X0 + 31,
``core_test_mode`` is 0, ``core_scan_en`` 0, ``core_clk_en`` 1,
``core_scan_in`` 0 and ``core_reset`` 1, so the core is reset with its clock
running. From X0 + 32
``core_reset`` is 0. ``offline_req[k]`` is low from X0 + 33. X0 is at most 4
cycles after the cycle in which the result is fixed: the COMPARE cycle, the
third cycle after the chain test's last strobe (when the chain check is
final), the cycle in which an abort, an error response or a fetch timeout is
taken. An ABORT is taken in the cycle of its write's access phase. When
several are fixed in one cycle, the end causes win over the compare and the
chain check, in the order of `Meeting requests`_.

After ``offline_ack[k]`` is seen low and no burst is outstanding, busy falls
within 3 cycles.

Offline handshake
~~~~~~~~~~~~~~~~~

The handshake is four-phase with levels: ``offline_req[k]`` falls only after
``offline_ack[k]`` or ``offline_deny[k]`` has risen, and rises again only
after both are low. Chirripo-DCLS drains and flushes the core before its ack,
so the core has nothing outstanding and no dirty data when test mode starts.

* Ack: ENTER follows. An ack and a deny seen high together count as a deny.
* Deny: ``offline_req[k]`` falls within 2 cycles, the test ends with result
  DENIED once ``offline_deny[k]`` is seen low. Test mode is never entered.
* No answer within OFFLINE_TIMEOUT cycles (2 to the power of
  TIMEOUT.OFFLINE, 8 to 20) of the request's rise: the test ends with result
  OFFLINE_TIMEOUT within 4 cycles, busy falls and the fault is raised. An
  answer seen in cycle R + 2^k - 1, where R is the request's first high cycle
  and k the field, is in time, and one seen in R + 2^k is not.
  ``offline_req[k]`` stays high, as the protocol requires, and STATUS.PENDING
  is set. When the answer comes, the request falls within 2 cycles (an ack is
  released without entering test mode), and PENDING clears once the answer
  is seen low. A start is refused while PENDING is set.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 58

   * - Code
     - Result
     - Fault
     - Cause
   * - 0
     - NONE
     - no
     - No test has ended since reset.
   * - 1
     - PASS
     - no
     - The signature equals EXPECT, or the chain test alone passed.
   * - 2
     - SIG_FAIL
     - yes
     - The signature differs from EXPECT.
   * - 3
     - CHAIN_FAIL
     - yes
     - At least one unmasked chain failed the chain test.
   * - 4
     - DENIED
     - no
     - Chirripo-DCLS denied the offline request.
   * - 5
     - OFFLINE_TIMEOUT
     - yes
     - No answer to the offline request in time.
   * - 6
     - FETCH_ERROR
     - no
     - A pattern read returned an error response.
   * - 7
     - FETCH_TIMEOUT
     - no
     - A step waited too long for pattern data.
   * - 8
     - ABORTED
     - no
     - Software aborted the test.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - START while busy or while PENDING is set
     - Refused with PSLVERR. Nothing changes.
   * - START in PRPG mode with SEED 0
     - Refused with PSLVERR. Nothing changes.
   * - A setting written during a test
     - The written copy changes and reads back. The running test keeps the
       copy taken at its start.
   * - ABORT while idle
     - No effect, no error.
   * - ABORT in OFFLINE
     - The abort does not fix the result while the request is unanswered, and
       the controller still waits for the answer. If the answer comes first,
       ``offline_req`` falls within 2 cycles of it (an ack is released without
       entering test mode) and the test ends with result ABORTED. If the
       offline timeout comes first, the test ends as OFFLINE_TIMEOUT. An
       ABORT taken in the cycle in which ``offline_ack`` is seen counts as an
       abort in ENTER, and one taken in the cycle in which ``offline_deny`` is
       seen leaves the result DENIED.
   * - ABORT from ENTER to COMPARE, before the result is fixed
     - Result ABORTED. EXIT starts within 4 cycles, the fetch stops, and the
       test ends as described under `Exit`_.
   * - ABORT in EXIT, ONLINE or DRAIN, or after the result is fixed
     - No effect. The ABORT written in the cycle in which busy falls has no
       effect either.
   * - An error response and a fetch timeout or an abort in one cycle
     - The first listed wins: offline timeout, fetch error, fetch timeout,
       abort. The result is fixed by the first cause and never changes.
   * - Beats that arrive after the stream was stopped
     - Taken and dropped.
   * - An answer from Chirripo-DCLS after an offline timeout
     - Released as described under `Offline handshake`_.
   * - START and ABORT in one write
     - Refused with PSLVERR.
   * - A write of 1 to IRQ_STATUS[0] or FAULT_STATUS[0] whose access phase is
       in the last cycle in which STATUS.BUSY reads 1
     - The end wins. The bit stays set, so no end goes unseen. A write in the
       next cycle, the first in which BUSY reads 0, clears it.

Registers
---------

The APB block is 4 KB with 32-bit registers. ``s_apb_pready`` is high in every
cycle from cycle 1 on, so a transfer whose setup phase is in cycle 0 completes
in cycle 1. PSLVERR is returned, and nothing changes, for:

* a read or write of an unmapped address (a read returns 0);
* a write to a read-only register;
* a write with PSTRB other than 4'b1111;
* a setting written with a field outside its range, or a write to any
  register with a bit set outside its fields;
* a refused START (see `Meeting requests`_).

A register read returns the value before any change made in the same cycle.
Counters are 32 bits and wrap. STATUS.STEP follows the port waveform with no
lag, shows ENTER from the cycle before E0, and reads IDLE from the cycle before
BUSY falls.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - Offset
     - Name
     - Access
     - Fields and reset value
   * - 0x000
     - ID
     - RO
     - 0x43504F42
   * - 0x004
     - VERSION
     - RO
     - 0x00010100
   * - 0x008
     - CTRL
     - WO
     - [0] START, [1] ABORT. Write 1 to act. Reads return 0.
   * - 0x00C
     - STATUS
     - RO
     - [0] BUSY, [1] PENDING, [7:4] STEP, [11:8] RESULT of the last test
       ended. Reset 0.
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - [0] a test has ended. Write 1 to clear. Reset 0.
   * - 0x014
     - FAULT_STATUS
     - RW1C
     - [0] a test has ended with a faulting result. Write 1 to clear.
       Reset 0.
   * - 0x020
     - CORE
     - RW
     - [1:0] core under test. Reset 0.
   * - 0x024
     - MODE
     - RW
     - [1:0] 0 PRPG, 1 DETERMINISTIC, 2 CHAIN (chain test only), [4]
       CHAIN_FIRST. Reset 0.
   * - 0x028
     - CAPTURE
     - RW
     - [1:0] PULSES, 1 or 2. [11:8] SETTLE, 2 to 15. [20:16] DIVIDER, 1 to 16.
       Reset PULSES 1, SETTLE 2, DIVIDER 1.
   * - 0x02C
     - INIT
     - RW
     - [3:0] initialization steps per pattern, 0 to 15. Reset 0.
   * - 0x030
     - LENGTH
     - RW
     - [16:0] longest chain, 16 to 65536. Reset 16.
   * - 0x034
     - PATTERNS
     - RW
     - [24:0] 1 to 2^24. Reset 1.
   * - 0x038
     - SEED_LO
     - RW
     - Ring generator seed [31:0]. Reset 1.
   * - 0x03C
     - SEED_HI
     - RW
     - Seed [63:32]. Reset 0.
   * - 0x040
     - CHAIN_MASK_LO
     - RW
     - Chains 31 to 0, 1 masks. Reset 0.
   * - 0x044
     - CHAIN_MASK_HI
     - RW
     - Chains 63 to 32. Reset 0.
   * - 0x048
     - BASE_LO
     - RW
     - [31:4] pattern stream address [31:4]. Bits [3:0] must be 0. Reset 0.
   * - 0x04C
     - BASE_HI
     - RW
     - [7:0] address [39:32]. Reset 0.
   * - 0x050
     - EXPECT_LO
     - RW
     - Expected signature [31:0]. Reset 0.
   * - 0x054
     - EXPECT_HI
     - RW
     - Expected signature [63:32]. Reset 0.
   * - 0x058
     - TIMEOUT
     - RW
     - log2 cycles, each 8 to 20: [4:0] OFFLINE, [12:8] FETCH. Reset 16 in
       each field.
   * - 0x060
     - PATTERNS_DONE
     - RO
     - [24:0] captures done in the current or last test. Reset 0.
   * - 0x064
     - FAIL_CHAIN
     - RO
     - [5:0] FIRST, the lowest failing chain, [14:8] COUNT, failing chains,
       0 to 64. Reset 0.
   * - 0x068
     - SIGNATURE_LO
     - RO
     - MISR [31:0]. Reset 0.
   * - 0x06C
     - SIGNATURE_HI
     - RO
     - MISR [63:32]. Reset 0.
   * - 0x070
     - TEST_COUNT
     - RO
     - Tests ended, whatever their result. Reset 0.

PATTERNS_DONE, FAIL_CHAIN, SIGNATURE_LO and SIGNATURE_HI clear when a test starts, so
a read whose access phase follows the START's, in cycle s + 2 or later, returns 0 until the
test changes them. The C header
``sw/include/cpo_bist_regs.h`` describes this map.

Reset
-----

The controller is reset with the cluster: the cores, Chirripo-DCLS and the
fabric share its reset, because a core left scrambled by a cut-off test must
be reset anyway. A reset in mid-test ends the test with no result: every
register returns to its reset value, and a read burst cut by the reset can't
be completed by either side.

From the first clock edge at which ``rst_n`` is sampled low until reset ends,
every core sees ``core_test_mode`` 0, ``core_scan_en`` 0, ``core_clk_en`` 1,
``core_scan_in`` 0 and ``core_reset`` 0, every ``offline_req`` is low,
``m_axi_arvalid``, ``m_axi_rready`` and ``s_apb_pready`` are low, ``irq_o`` is
0 and ``fault_o`` is 2'b01. Before that first edge the outputs are unknown.
No port accepts a transfer while in reset, and ``m_axi_rready`` and
``s_apb_pready`` rise at the start of cycle 1.

Timing
------

Shifting at DIVIDER 1 runs at the full clock. In PRPG mode no step ever
waits. In deterministic mode no step after the first waits when every burst
returns its first beat within 256 cycles of its address and then one beat a
cycle. The ring generator, phase shifter and MISR each take one or two XOR
levels per step, and the scan-out selection of the core under test is a
registered 4:1 multiplexer per chain, the entry register SO.
