==========================================================
Caloocan-IST logic BIST and scan-compression subsystem
==========================================================

--------------------------------
Interface specification
--------------------------------

.. contents::
   :depth: 2

1 Design
========

The subsystem (``cist_lbist_top``) tests the logic of one partition of a chip
through the partition's scan chains. In the field it runs logic BIST. A
64-bit ring generator, loaded from a seed, feeds every chain through a phase
shifter, the partition captures at speed, and the responses are masked,
folded and compacted into a 64-bit MISR whose final value is compared with a
golden signature. In manufacturing the same ring generator expands
deterministic patterns from a few tester channels into many chains, and the
responses are compacted back onto the channels. A bypass mode concatenates
the chains behind each channel for diagnosis.

One instance serves one partition. It asks the system for the partition,
isolates it, drives its clock gates, scan enable, test point enable and reset,
and hands it back at the end. The subsystem does not depend on the self-test
manager and can be used alone.

The three modes are summarized below.

.. table:: Modes

   ============  ===============================  ===================================  ==============================
   Mode          Chain stimulus                   Responses                            Result
   ============  ===============================  ===================================  ==============================
   LBIST         ring generator, seeded, free     masked, folded into the MISR         pass or fail, snapshots
   Compression   tester beats injected into the   masked per pattern, XOR-compacted    compared by the tester
                 ring generator                   onto the output channels
   Bypass        channels into concatenated       last chain of each group onto its    compared by the tester
                 chains                           channel
   ============  ===============================  ===================================  ==============================

The subsystem runs on one clock, ``clk_i``, at 333 MHz. The parameters below
set its size. The ring generator and the MISR are 64 bits wide in every
configuration.

.. table:: Parameters

   ==================  =======  ================================================================
   Parameter           Default  Meaning
   ==================  =======  ================================================================
   ``NUM_CHAINS``      128      scan chains, a multiple of ``NUM_CHANNELS``, 16 to 256
   ``NUM_CHANNELS``    8        stream channels in each direction, 1 to 32
   ``NUM_DOMAINS``     2        partition clock domains, 1 to 8
   ``CHAIN_LEN_W``     12       width of the chain length, chains of up to 2^CHAIN_LEN_W - 1 cells
   ``SNAP_DEPTH``      8        snapshot FIFO entries, 1 to 15
   ==================  =======  ================================================================

The following names are used throughout. ``L`` is the programmed chain length
(``CHAIN_LEN``), ``P`` the pattern count (``PATTERN_COUNT``), ``D`` the shift
divider (``SHIFT_DIV`` plus one), ``S`` the settle time (``SETTLE``), ``W``
the partition reset width (``RESET_WIDTH``), ``N`` the capture train length
in pulses, ``G`` the group size ``NUM_CHAINS / NUM_CHANNELS``, ``H`` the
number of header beats and ``I`` the number of initialisation beats
(``INIT_BEATS``).

2 Ports
=======

All ports are synchronous to ``clk_i``. The partition clocks ``part_clk_o``
are ``clk_i`` through one integrated clock gate per domain. The ports are
listed below.

.. table:: Ports

   ===================  =====  ===============  ==============================================================
   Port                 Dir    Width            Description
   ===================  =====  ===============  ==============================================================
   ``clk_i``            in     1                clock
   ``sys_rst_ni``       in     1                chip reset, synchronous, active low
   ``rst_ni``           in     1                subsystem reset, synchronous, active low
   ``psel_i``           in     1                APB4 select
   ``penable_i``        in     1                APB4 enable
   ``pwrite_i``         in     1                APB4 write
   ``paddr_i``          in     12               APB4 byte address
   ``pwdata_i``         in     32               APB4 write data
   ``pstrb_i``          in     4                APB4 write strobes
   ``pprot_i``          in     3                APB4 protection, ignored
   ``pready_o``         out    1                APB4 ready
   ``prdata_o``         out    32               APB4 read data
   ``pslverr_o``        out    1                APB4 error
   ``irq_o``            out    1                interrupt, active high, level
   ``part_req_o``       out    1                the subsystem asks for the partition
   ``part_gnt_i``       in     1                the system hands over the quiesced partition
   ``part_iso_o``       out    1                the system clamps the partition's inputs and outputs
   ``part_rst_no``      out    1                partition reset request, synchronous, active low
   ``test_point_en_o``  out    1                enables the partition's control and observe test points
   ``part_clk_en_i``    in     ``NUM_DOMAINS``  functional clock enable of each domain from the system
   ``part_clk_o``       out    ``NUM_DOMAINS``  gated clock of each domain
   ``scan_en_o``        out    1                scan enable of every chain
   ``scan_in_o``        out    ``NUM_CHAINS``   scan input of each chain
   ``scan_out_i``       in     ``NUM_CHAINS``   scan output of each chain
   ``sin_valid_i``      in     1                tester input beat valid
   ``sin_ready_o``      out    1                tester input beat ready
   ``sin_data_i``       in     ``NUM_CHANNELS`` tester input beat, one bit per channel
   ``sout_valid_o``     out    1                tester output beat valid
   ``sout_ready_i``     in     1                tester output beat ready
   ``sout_data_o``      out    ``NUM_CHANNELS`` tester output beat, one bit per channel
   ===================  =====  ===============  ==============================================================

Every output comes straight from a register except ``part_clk_o``,
``pready_o``, ``prdata_o``, ``pslverr_o``, ``sin_ready_o``, ``sout_valid_o``
and ``sout_data_o``. The APB outputs are selected in the access cycle from
registers, because reads and write checks use the values held before the
completing edge at zero wait states (section 10.1). The stream outputs are
formed in the cycle from registers and the two resets, because ready must
fall while the input stage is blocked and still allow one beat per cycle,
and both must be low from the first cycle of a reset. Of these outputs only
``sin_ready_o`` has a path from another input port, ``part_gnt_i``, because
a revoke withholds the shift grant in the cycle it is sampled. A beat taken
in that cycle is flushed. ``part_clk_en_i`` reaches the clock gates without a
register while the system owns the partition.

Timing in this document counts ``clk_i`` rising edges. A signal that changes
"at edge e" holds its new value in the cycle that follows edge e and is first
sampled with that value at edge e + 1. An input "sampled at edge e" is the
value it held in the cycle before edge e. A pulse "at edge e" is a rising
edge of ``part_clk_o`` that coincides with edge e.

3 Clocks and resets
===================

Each partition clock is ``clk_i`` through a latch-based clock gate
(``cist_clock_gate``). While the system owns the partition the gate of domain
``d`` follows ``part_clk_en_i[d]``, so the partition needs no clock gate of
its own at its root. While the subsystem owns the partition the gates pass
only test pulses and the release clocks of section 4.4. These are the only
clocks that the subsystem drives.

Both resets are synchronous and active low. The table below states what each
reset does alone.

.. table:: Resets

   ==============  =========================================================================================
   Reset           Effect
   ==============  =========================================================================================
   ``sys_rst_ni``  Resets the whole subsystem. It is asserted with the chip, so the partition and the system
                   are reset with it. While it is low ``part_req_o``, ``part_iso_o``, ``scan_en_o`` and
                   ``test_point_en_o`` are low, ``part_rst_no`` is high and each gate follows
                   ``part_clk_en_i``. These take effect at the edge that samples it low, and the gates
                   from the next pulse on, so the pulse that starts at that edge is the one the run had
                   scheduled.
   ``rst_ni``      Resets the register file, the controller, the ring generator, the response path and the
                   stream port. The clock controller and the partition boundary are not reset. They see
                   ``rst_ni`` as a data input and start the release of section 4.4 when it is sampled low
                   while the subsystem requests or owns the partition. The release uses the settle time and
                   reset width copied at the start of the run. Registers, status, signature, snapshots and
                   every beat in the stream pipeline are lost, and the tester restarts its pattern set.
   ==============  =========================================================================================

While ``rst_ni`` or ``sys_rst_ni`` is low, ``pready_o``, ``sin_ready_o`` and
``sout_valid_o`` are low, so no port accepts a transfer while the logic
behind it is in reset. An APB access may start in the first cycle after
reset ends and completes without wait states. A transfer that was in its setup
or access phase during the reset completes after the reset. ``pready_o`` stays
low in the first cycle after the reset and rises in the second, and the
transfer is performed or refused by the rules of section 10.1 on the state
then. A write to a locked register is therefore refused while the release of
section 4.4 keeps STATUS.BUSY high. Stream ports accept beats again only in a
new run.

4 Partition ownership
=====================

4.1 Handshake
-------------

The partition belongs to the system until the subsystem is granted it. The
handshake is four-phase: ``part_req_o`` rises, ``part_gnt_i`` rises,
``part_req_o`` falls, ``part_gnt_i`` falls. The system raises grant only while
request is high and the partition is idle and drained. Grant rises at the
earliest in the cycle after request was sampled high. A fall of grant while
request is still high and the partition is owned revokes the partition.

Request may also fall before grant, when a run is aborted or ``rst_ni`` is
sampled low while the subsystem waits. The system must then not raise grant,
or must drop a grant that it raised in the cycle before request fell. The
subsystem ignores a grant that it samples at the edge at which its request
falls or later while its request is low, touches nothing, and raises request
again only after grant has been sampled low.

``part_req_o`` rises at edge ``w + 2`` after a START write that completes at
edge ``w``. If grant is still high from an earlier handshake, request waits
until it has been sampled low.

4.2 Isolation
-------------

When grant is first sampled high at edge ``g`` while request is high, the
subsystem owns the partition. From that edge:

1. ``part_iso_o`` is high from edge ``g``.
2. ``test_point_en_o`` follows TEST_POINT.EN from edge ``g + 1``.
3. ``scan_en_o`` rises at edge ``g + 2``.
4. No edge of ``part_clk_o`` reaches the partition after edge ``g``, except
   the shift pulses, capture pulses and release clocks of this document.

While ``part_iso_o`` is high the system clamps the partition's outputs to
their safe values and its inputs to the constants below. Isolation holds the
inputs as well as the outputs, because a capture pulse loads cells that are
fed by the inputs, so the constants are a condition of every golden
signature.

.. table:: Isolation constants of the partition's inputs

   =====================================================  ==============
   Input class                                            Clamped value
   =====================================================  ==============
   data, address and response payload                     0
   valid, request and handshake strobes                   inactive (0)
   ready and acknowledge                                  0
   interrupts, timer ticks and event lines                inactive (0)
   active-low controls                                    inactive (1)
   functional clock enables (``part_clk_en_i``)           ignored
   =====================================================  ==============

``test_point_en_o`` is high only while the subsystem owns the partition and
no release is in progress. It rises after isolation and before scan enable
first rises, and it falls with scan enable at the start of every release.

4.3 Partition free
------------------

STATUS.PART_FREE is high after ``sys_rst_ni`` and falls when request rises.
After a release it rises again at the first edge after request has fallen
at which grant is sampled low. Until then the subsystem reads as busy and a
START is refused, so a new run can never meet the grant of the old one.

4.4 Release
-----------

Every run ends with one release sequence. It starts on the end of a run, an
APB abort, a revoked grant or ``rst_ni``. Let ``t0`` be the edge at which the
release starts.

.. table:: Start of the release

   ==========================  ===============================================================
   Cause                       ``t0``
   ==========================  ===============================================================
   end of run                  the edge of the last shift pulse of the unload pass
   revoke                      the edge at which grant is sampled low while owned
   ``rst_ni``                  the edge at which ``rst_ni`` is sampled low
   abort                       ``w + 1``, where the CMD write with ABORT completes at edge ``w``
   ==========================  ===============================================================

If a test pulse has reached the partition since grant, a pulse at ``t0``
included, the release is as follows:

1. At ``t0`` ``scan_en_o`` and ``test_point_en_o`` fall. No test pulse comes
   after ``t0``. A pulse at ``t0`` itself, enabled in the cycle before, still
   occurs.
2. No edge reaches the partition from ``t0 + 1`` to ``t0 + S``.
3. At ``t0 + S`` ``part_rst_no`` falls and every gate passes ``clk_i`` from
   edge ``t0 + S + 1``.
4. At ``t0 + S + W`` ``part_req_o`` falls. The partition has then seen ``W``
   clock edges with its reset asserted.
5. At the first edge ``e > t0 + S + W`` at which grant is sampled low,
   ``part_rst_no`` rises, ``part_iso_o`` falls, each gate returns to
   ``part_clk_en_i`` and STATUS.PART_FREE rises. Until then the partition
   stays in reset, isolated and clocked.

If no test pulse has reached the partition yet, its state is intact and the
release skips the settle time and the reset. ``part_req_o``, ``scan_en_o``
and ``test_point_en_o`` fall at ``t0``, and step 5 follows from edge
``t0 + 1``.

``S`` and ``W`` are copied into the partition domain when the run starts,
because ``rst_ni`` clears the registers. From ``t0`` to the fall of request
at most ``S + W`` cycles pass, 31 at the largest settings, so request falls
at most 32 cycles after the edge at which an abort completes and at most 31
cycles after a revoke or ``rst_ni`` is sampled. Every case is within the
48-cycle bound of the subsystem's plan.

A release in progress ignores every further cause. An abort while no run is
requested or owned is ignored.

4.5 Protocol model
------------------

The handshake and the release are model-checked cycle by cycle with a system
that samples request at each edge, so it can raise grant in the cycle request
falls, drop grant at any point while owned, and resume traffic once both
signals are low (``make model``, model ``cist_lbist_own``). The model has
settle time and reset width of two cycles, one run at a time, and no scan
data. It checks that live traffic never meets isolation, reset, scan enable or
a test pulse, that no test pulse comes without isolation, that isolation
holds while grant is high after a release, and that request falls within the
release bound. Three rules of this section are each switched off in a variant
and give a counterexample: ignoring a grant sampled as request falls, raising
request only after grant was sampled low, and holding reset and isolation
until grant is low. Each counterexample is repeated by a top-level test (abort
in the grant cycle, START while the old grant is high, and the release with
grant held high).

5 Scan structure
================

5.1 Boundary registers
----------------------

Every chain ``c`` has a scan-in register ``SI[c]`` in front of its first cell
and a scan-out register ``SO[c]`` behind its last cell. ``scan_in_o[c]`` is
``SI[c]``. Chain ``c`` has ``len[c]`` cells, with ``len[c] <= L``. A chain
shorter than ``L`` is padded at its scan-in end, so its first unload bits
come from the previous load.

At every shift pulse the following happen together, each from the values
held before the pulse:

- ``SI[c]`` takes the stimulus of chain ``c`` (sections 6.2, 7.3 and 8).
- Cell 0 of chain ``c`` takes ``SI[c]``, and cell ``i`` takes cell ``i - 1``.
- ``SO[c]`` takes ``scan_out_i[c]``, the last cell of chain ``c``.
- The ring generator takes one step (section 6.1).
- In LBIST mode with compaction on, the MISR takes the folded, masked
  ``SO`` values (section 6.4).
- The compactor register takes the compacted ``SO`` values (section 7.4).

A capture pulse changes only the partition's cells. ``SI``, ``SO``, the ring
generator and the MISR advance only on shift pulses, so stalls and the shift
rate never change which bit reaches which cell. ``SI`` and ``SO`` are cleared
at the start of every run and by ``rst_ni``. These two clears are the only
changes of ``scan_in_o`` while the partition is not owned or a release runs.
Scan enable is low during both, so no cell takes the cleared value.

5.2 Pulses per load
-------------------

A load shifts every chain once through its boundary registers. The table
below gives the shift pulses of one load.

.. table:: Shift pulses per load

   ====================  ==================  ========================================
   Mode                  Pulses per load     At the default size with ``L`` = 4,095
   ====================  ==================  ========================================
   LBIST, compression    ``L + 2``           4,097
   Bypass                ``G * (L + 2)``     65,552
   ====================  ==================  ========================================

The counters are sized for the bypass case at the largest ``L``.

A run applies ``P`` patterns, each a load followed by a capture, and then one
unload pass, which is a load without a capture. During each load the
responses of the previous pattern are unloaded.

5.3 Shift pulses
----------------

A shift pulse is an edge of every ``part_clk_o[d]`` with ``scan_en_o`` high
in the cycle before. Shift pulses obey three rules:

1. A shift pulse comes at least ``D`` cycles after the previous test pulse of
   the run, shift or capture.
2. A shift pulse comes at least ``S`` cycles after ``scan_en_o`` rose.
3. Otherwise a shift pulse comes as early as its data allow. In LBIST mode
   that is always. In compression and bypass mode it is the edge two cycles
   after its shift beat moved on from the input stage (section 9.2).

6 LBIST mode
============

6.1 Ring generator
------------------

The ring generator ``R`` is a 64-bit shift register in internal form with the
primitive polynomial x^64 + x^4 + x^3 + x + 1. One step is::

   R' = {R[62:0], 0} ^ (R[63] ? 64'h1B : 0) ^ J

``J`` is the injection vector. In LBIST and bypass mode ``J`` is zero. In
compression mode bit ``floor(64 * k / NUM_CHANNELS)`` of ``J`` is channel
``k`` of the beat, and the other bits are zero. In LBIST mode ``R`` is loaded
from PRPG_SEED when the run starts and steps on every shift pulse through
all loads.

6.2 Phase shifter
-----------------

The stimulus of chain ``c`` in LBIST and compression mode is the XOR of three
bits of ``R``, taken before the shift pulse::

   stimulus[c] = R[tap0[c]] ^ R[tap1[c]] ^ R[tap2[c]]

The tap table of Appendix A is generated by ``scripts/lbist/taps.py`` and
committed with it. No two chains share a tap set. Each tap set yields the ring
sequence at some phase, and the script keeps a set only when no 64-bit window
of its sequence appears within 8,192 steps in any of the 16 chains before it.
A configuration with fewer chains uses the first ``NUM_CHAINS`` rows.

6.3 Mask and fold
-----------------

The response of chain ``c`` is ``SO[c] & ~CHAIN_MASK[c]``. Bit ``j`` of the
fold is the XOR of the masked responses of every chain ``c`` with
``c mod 64 = j``. With fewer than 64 chains the upper bits of the fold are
zero.

6.4 MISR
--------

The MISR ``M`` uses the same polynomial as the ring generator::

   M' = {M[62:0], 0} ^ (M[63] ? 64'h1B : 0) ^ fold

``M`` is loaded from MISR_SEED when the run starts. It steps on every shift
pulse of loads 2 to ``P + 1``. The first load carries the partition's state
from before the run and is not compacted, so ``M`` holds through it.
SIG_LO and SIG_HI read ``M`` at any time.

6.5 Compare and status
----------------------

Let ``a_end`` be the edge of the last shift pulse of the unload pass. At edge
``a_end + 2`` STATUS.DONE rises, STATUS.PASS or STATUS.FAIL rises as ``M``
equals GOLDEN or not, and IRQ_STATUS.RUN_END is set.

6.6 Snapshots
-------------

When SNAP_CFG.EN is set with interval ``k``, the MISR is pushed into the
snapshot FIFO after load ``j`` (``j >= 2``) whenever ``j - 1`` is a multiple
of ``2^k``, and after load ``P + 1`` if ``P`` is not a multiple of ``2^k``.
Each snapshot therefore holds the signature after the responses of a
multiple of ``2^k`` patterns, and the last one holds the final signature.
The push takes effect at the edge after the last shift pulse of its load. A
push into a full FIFO is dropped and sets STATUS.SNAP_OVF, which stays set
until the next START. START empties the FIFO. SNAP_LO and SNAP_HI read the
oldest entry (zero when empty), and a write of 1 to SNAP_POP that completes
at edge ``w`` removes it at edge ``w + 1``, as an abort takes effect one edge
after its write. STATUS.SNAP_COUNT gives the number of entries.

6.7 Pattern timing
------------------

The timing of one LBIST run is fixed by the settings. With grant sampled at
edge ``g``:

1. ``scan_en_o`` rises at ``g + 2`` and the first shift pulse is at
   ``f = g + 2 + S``.
2. Within a load, shift pulses are exactly ``D`` cycles apart. The last pulse
   of a load is at ``a = f + (L + 1) * D``.
3. ``scan_en_o`` falls at ``a``. The capture pulses are at ``a + S`` to
   ``a + S + N - 1`` on the domains selected by CAPTURE.DOMAINS, on
   consecutive edges. Domains not selected get no capture pulse.
4. ``scan_en_o`` rises at ``a + S + N - 1``, with the last capture pulse.
5. The next load's first shift pulse is at ``a + S + N - 1 + max(S, D)``.

One pattern therefore takes ``T = (L + 1) * D + S + N - 1 + max(S, D)``
cycles, which is ``L + 2 * S + N`` at ``D`` = 1. The first pulse of a train
launches and the later ones capture at speed, so a train of two pulses tests
transition faults and one pulse tests stuck-at faults. The last shift pulse
of the run is at ``a_end = g + 2 + S + P * T + (L + 1) * D``.

7 Compression mode
==================

7.1 Pattern format
------------------

In compression mode the tester sends every pattern as ``H`` header beats,
``I`` initialisation beats and ``L + 2`` shift beats, in that order, and then
the unload pass in the same format. The header holds
``NUM_CHAINS + 2 + NUM_DOMAINS`` bits, so
``H = ceil((NUM_CHAINS + 2 + NUM_DOMAINS) / NUM_CHANNELS)``, 17 at the default
size. Header beat ``j`` carries header bit ``j * NUM_CHANNELS + k`` on
channel ``k``. Bits beyond the header are ignored.

.. table:: Header bits

   ==================================================  ==========================================
   Bits                                                Meaning
   ==================================================  ==========================================
   ``0`` to ``NUM_CHAINS - 1``                         mask of chain ``c``, 1 masks its response
   ``NUM_CHAINS`` to ``NUM_CHAINS + 1``                train length minus one
   ``NUM_CHAINS + 2`` to ``NUM_CHAINS + 1 + NUM_DOMAINS``  capture domain mask
   ==================================================  ==========================================

The mask in a pattern's header applies to the unload during that pattern's
shift beats, which carries the response of the previous pattern. The train
length and domain mask apply to that pattern's capture, and in the unload
pass they are ignored. A domain mask of zero gives a capture with the full
timing of section 6.7 and no pulse.

7.2 Ring generator
------------------

Every header beat clears the ring generator, so each pattern's encoding
depends only on its own beats. Every initialisation beat and every shift beat
steps the ring generator with the beat injected (section 6.1). An
initialisation beat steps only the ring generator, with no pulse. A shift
beat steps it with its shift pulse.

7.3 Stimulus
------------

The stimulus of chain ``c`` at a shift pulse is the phase shifter output of
section 6.2 from ``R`` before the pulse. Because ``SI`` adds one cell and
the load has ``L + 2`` pulses, every cell of a chain is loaded from the
pattern's own beats.

7.4 Compactor
-------------

Output channel ``k`` of a shift beat is the XOR of ``SO[c] & ~mask[c]`` over
every chain ``c`` with ``c mod NUM_CHANNELS = k``, taken before the beat's
shift pulse. Every chain reaches exactly one channel. Header and
initialisation beats give all-zero output beats. The output beats of the
first pattern's shift beats carry the partition's state from before the run.

8 Bypass mode
=============

In bypass mode there are no header or initialisation beats. Every input beat
is a shift beat and each load takes ``G * (L + 2)`` beats. The stimulus of
chain ``c`` is channel ``c`` of the beat for ``c < NUM_CHANNELS`` and
``SO[c - NUM_CHANNELS]`` otherwise. Output channel ``k`` of a beat is
``SO[k + (G - 1) * NUM_CHANNELS]`` before the beat's shift pulse, unmasked.
Channel ``k`` therefore sees one chain of
``sum over j of (len[k + j * NUM_CHANNELS] + 2)`` cells. The capture of every
pattern uses CAPTURE.TRAIN and CAPTURE.DOMAINS. The ring generator is not
used.

9 Stream port
=============

9.1 Flow control
----------------

The input and output each have valid and ready. A beat moves at an edge at
which both are sampled high. Every input beat gives exactly one output beat,
in order. An input beat is accepted only while the number of input beats
accepted in the run minus the number of output beats taken is below 6, the
depth of the output FIFO, so no output beat is ever lost or duplicated. With
``sout_ready_i`` high and ``D`` = 1 the port accepts one beat every cycle
while the beats of a load flow.

``sin_ready_o`` is low:

- outside a compression or bypass run, and before ``scan_en_o`` first rises
  in the run (edge ``g + 2``),
- after the last shift beat of a pattern has been accepted, until the edge at
  which ``scan_en_o`` rises after that pattern's capture train,
- after the last shift beat of the unload pass has been accepted,
- while the input stage holds a beat that cannot move on, and while the
  output reservation above is full,
- during a flush and during either reset.

A stalled input holds the partition without pulses, with no time-out.
Software ends such a run with an abort.

9.2 Pipeline and latency
------------------------

An input beat accepted at edge ``t`` sits in the input stage. It moves on in
the first cycle in which it may: a header or initialisation beat in cycle
``t``, a shift beat in the first cycle ``x >= t`` that places its pulse at
edge ``x + 2`` within the rules of section 5.3. The beat then acts at edge
``x + 2``: a header beat writes its header bits, an initialisation beat
steps the ring generator, and a shift beat's pulse occurs. Its output beat is
offered on ``sout_valid_o`` from edge ``x + 3``. With the output ready and no
wait, the latency from input to output is therefore 3 cycles.

At ``D`` = 1, with the output ready and ``H + I + 3 >= S``, a tester without
flow control sends the ``H + I + L + 2`` beats of a pattern on consecutive
cycles and then leaves exactly ``S + N + 1`` idle cycles before the next
pattern's first header beat. The first header beat may be sent so that it is
accepted at edge ``g + 3``.

9.3 End of run and flush
------------------------

The release starts with the last shift pulse of the unload pass. The run ends
when the last output beat has been taken by the tester. STATUS.DONE rises and
IRQ_STATUS.RUN_END is set at the edge after it. PASS and FAIL are not used in
these modes.

An abort or a revoked grant during a compression or bypass run flushes every
beat in the pipeline and the output FIFO. From ``t0`` of section 4.4
``sin_ready_o`` and ``sout_valid_o`` are low until the flush is done, at most
4 cycles later, and STATUS.FLUSHING is high meanwhile, so the tester's next
pattern set starts aligned. For an abort ``sin_ready_o`` is already low from
edge ``w``. A beat that moves at edge ``t0`` itself is the last one of the old
run. A START is refused while STATUS.FLUSHING is high.

10 Registers
============

10.1 Access rules
-----------------

Registers are 32 bits wide and are accessed with zero wait states, except for
a transfer that meets a reset (section 3). Reads return the value held before
the edge at which the access completes. A write with ``pstrb_i`` other than
4'b1111, a write to a read-only register, an access to an unmapped address and
a write of a value outside a field's range complete with PSLVERR and change
nothing. Unused bits read as zero and are ignored on write.

The configuration registers (marked "locked") refuse writes with PSLVERR
while STATUS.BUSY is high. STATUS.BUSY is high while the controller runs,
while the partition is not free and while the stream flushes. CMD, SNAP_POP,
IRQ_STATUS and IRQ_ENABLE are never locked, so an abort is always accepted.

10.2 Map
--------

The register map is given below. The register header
``sw/include/cist_lbist_regs.h`` follows it.

.. table:: Register map

   ========  ===================  ======  =========  ====================================================
   Offset    Register             Access  Reset      Fields
   ========  ===================  ======  =========  ====================================================
   0x000     ID                   RO      0x4C424953 identification
   0x004     VERSION              RO      0x00000100 [15:8] major, [7:0] minor
   0x008     CMD                  WO      0          [0] START, [1] ABORT
   0x00C     STATUS               RO      0x200      see below
   0x010     MODE                 RW, L   0          [1:0] 0 LBIST, 1 compression, 2 bypass (3 refused)
   0x014     CHAIN_LEN            RW, L   0          [CHAIN_LEN_W-1:0] ``L``, cells of the longest chain
   0x018     PATTERN_COUNT        RW, L   0          [23:0] ``P``
   0x01C     SHIFT_DIV            RW, L   0          [3:0] ``D`` minus one
   0x020     SETTLE               RW, L   2          [3:0] ``S``, 1 to 15
   0x024     RESET_WIDTH          RW, L   8          [4:0] ``W``, 4 to 16
   0x028     CAPTURE              RW, L   see below  [1:0] TRAIN, ``N`` minus one; [15:8] DOMAINS
   0x02C     INIT_BEATS           RW, L   0          [3:0] ``I``
   0x030     TEST_POINT           RW, L   0          [0] EN
   0x034     SNAP_CFG             RW, L   0          [3:0] interval ``k``; [8] EN
   0x038     SNAP_POP             WO      0          [0] POP
   0x03C     IRQ_STATUS           RW1C    0          [0] RUN_END
   0x040     IRQ_ENABLE           RW      0          [0] RUN_END
   0x048     SNAP_LO              RO      0          oldest snapshot, bits 31:0
   0x04C     SNAP_HI              RO      0          oldest snapshot, bits 63:32
   0x050     SIG_LO               RO      0          MISR, bits 31:0
   0x054     SIG_HI               RO      0          MISR, bits 63:32
   0x060     PRPG_SEED_LO         RW, L   0          ring generator seed, bits 31:0
   0x064     PRPG_SEED_HI         RW, L   0          ring generator seed, bits 63:32
   0x068     MISR_SEED_LO         RW, L   0          MISR seed, bits 31:0
   0x06C     MISR_SEED_HI         RW, L   0          MISR seed, bits 63:32
   0x070     GOLDEN_LO            RW, L   0          golden signature, bits 31:0
   0x074     GOLDEN_HI            RW, L   0          golden signature, bits 63:32
   0x080+4i  CHAIN_MASK[i]        RW, L   0          bit ``b`` masks chain ``32 * i + b``
   ========  ===================  ======  =========  ====================================================

CAPTURE.DOMAINS has ``NUM_DOMAINS`` bits and resets to all ones, and
CAPTURE.TRAIN resets to 1 (two pulses), so CAPTURE reads 0x301 after reset at
the default size. There are
``ceil(NUM_CHAINS / 32)`` CHAIN_MASK words, and bits for chains beyond
``NUM_CHAINS`` read as zero.

The STATUS fields are listed below.

.. table:: STATUS

   =======  ===========  =======================================================================
   Bits     Field        Meaning
   =======  ===========  =======================================================================
   0        BUSY         a run, a release or a flush is in progress
   3:1      PHASE        0 idle, 1 request, 2 setup, 3 load, 4 capture, 5 unload pass, 6 finish
   4        DONE         the last run completed
   5        PASS         the last LBIST run's signature equalled GOLDEN
   6        FAIL         the last LBIST run's signature differed from GOLDEN
   7        ABORTED      the last run was aborted
   8        REVOKED      the last run lost its grant
   9        PART_FREE    the partition is free (section 4.3)
   10       FLUSHING     the stream port is flushing
   19:16    SNAP_COUNT   snapshot FIFO entries
   20       SNAP_OVF     a snapshot was dropped
   =======  ===========  =======================================================================

DONE, PASS, FAIL, ABORTED, REVOKED and SNAP_OVF are cleared by START. PHASE
shows the controller, which returns to idle when the run ends while BUSY
stays high until the partition is free. ``irq_o`` is IRQ_STATUS AND
IRQ_ENABLE and rises at the edge at which RUN_END is set. RUN_END is set when
DONE, ABORTED or REVOKED rises. A write of one to RUN_END at the edge at which
it is set leaves it set.

10.3 Commands
-------------

A write of CMD with START set starts a run in the mode of MODE. It completes
with PSLVERR and starts nothing when STATUS.BUSY is high, or when CHAIN_LEN,
PATTERN_COUNT or CAPTURE.DOMAINS is zero. A write with ABORT set ends the run
in progress (section 11). A write with both bits set is an abort only.

11 Errors and requests that meet
================================

The error cases below have fixed outcomes.

.. table:: Errors

   ================================================  ======================================================================
   Case                                              Outcome
   ================================================  ======================================================================
   Write to a locked register while busy             PSLVERR, no change
   START while busy, partition not free or flushing  PSLVERR, no run
   START with a zero length, count or domain mask    PSLVERR, no run
   Abort while waiting for grant                     request falls at ``t0``, no test pulse, ABORTED and RUN_END set. A
                                                     grant sampled at ``t0`` or later is ignored and awaited low
   Abort or revoke before the first test pulse       request falls at ``t0`` without a reset, isolation drops once grant
                                                     is low, ABORTED or REVOKED and RUN_END set
   Abort or revoke after the first test pulse        release of section 4.4, stream flushed, no compare, ABORTED or
                                                     REVOKED and RUN_END set
   ``rst_ni`` while requesting or owning             release of section 4.4 with the run's ``S`` and ``W``, registers
                                                     and stream lost
   Input stream stalls mid-pattern                   no pulse until the next beat, no time-out
   Output stream stalls                              input beats wait once 6 are outstanding, nothing is lost
   Stream beats outside a compression or bypass run  not accepted
   ================================================  ======================================================================

The outcome is fixed wherever two requests meet on one resource, as listed
below.

.. table:: Requests that meet

   ================================================  ======================================================================
   Requests                                          Outcome
   ================================================  ======================================================================
   Abort and grant sampled at the same edge ``t0``   the abort wins. Request falls, the grant is ignored and awaited low
   Abort and START in one write                      abort only
   START write while a release runs                  refused, BUSY is high until the partition is free
   Revoke during a capture train                     no pulse after ``t0``, the train is cut short, release with reset
   Abort during a capture train                      as revoke, with ``t0`` one edge after the write
   Abort with ``t0`` at the last shift pulse, LBIST  either DONE (with PASS or FAIL) or ABORTED, RUN_END set
   Abort after the last shift pulse, LBIST           ignored, the compare completes
   Abort after the last shift pulse, compression     the release continues unchanged, the stream is flushed and the run
   or bypass (output beats still outstanding)        ends with ABORTED and RUN_END instead of DONE
   Abort write completing at the edge that takes     either DONE or ABORTED, RUN_END set
   the last output beat
   Grant falls after the last shift pulse,           no revoke, the release continues and the outstanding output beats
   compression or bypass                             are delivered, the run ends with DONE
   ``rst_ni`` during a release                       the release continues unchanged
   Revoke, abort or ``rst_ni`` during a release      ignored, the release in progress continues
   Register write in the cycle the run ends          judged by BUSY before the completing edge
   STATUS read in the cycle the run ends             returns the value before the completing edge
   SNAP_POP taking effect as a snapshot is pushed    both take effect on a FIFO that is not empty, the pop removes the
                                                     oldest entry. On a full FIFO the push is not dropped
   SNAP_POP taking effect as a snapshot is pushed,   the pushed entry stays, the pop has no effect
   FIFO empty
   SNAP_POP on an empty FIFO                         no effect
   ================================================  ======================================================================

12 Budgets
==========

The figures below follow from the rules above. Section 6.7 gives the pattern
time and section 9.2 the stream latency.

.. table:: Cycle budgets

   =========================================  ===============================================
   Item                                       Cycles
   =========================================  ===============================================
   Release, revoke or ``rst_ni`` to request   ``S + W`` after a test pulse, 0 before, 31 at most
   Release, abort write to request low        ``S + W + 1`` after a test pulse, 1 before, 32 at most
   LBIST pattern at ``D`` = 1                 ``L + 2 * S + N``
   Stream latency, output ready, no wait      3
   Compression throughput at ``D`` = 1        one beat per cycle in and out
   =========================================  ===============================================

Appendix A Phase shifter taps
=============================

Chain ``c`` takes ``R[tap0] ^ R[tap1] ^ R[tap2]`` from the row ``c`` below.

.. include:: lbist_taps.rst
