==============================================
Caloocan-IST in-system self-test manager
==============================================

--------------------------------
Interface specification
--------------------------------

.. contents::
   :depth: 2

1 Design
========

Caloocan-IST screens the worker cores of a many-core RV64 chip for permanent
faults while they stay in service. A library of up to 256 snippet images lives
in DRAM. The global controller fetches one image at a time over a 128-bit AXI4
read port, checks its CRC-32C and broadcasts it on a 64-bit ring to every
cluster tester. A cluster tester keeps two snippet buffers. One is active and
serves the cores, and the other is filled by the ring. When the window of the
active image ends and the next image is complete everywhere, a rotate command
swaps the buffers.

A cluster tester asks the job dispatcher for an idle core, drains and isolates
it, resets it into the snippet and compacts its retire trace and stores into a
64-bit signature. The core is then handed back. A job request for a claimed
core aborts the snippet and returns the core within 48 cycles. Every verdict
travels back to the global fault manager, which records passes in a bitmap,
reruns first failures in a later window and logs failures. A core that fails
twice is quarantined and is never dispatched again.

The block runs on one clock, ``clk_i``, at 333 MHz. The parameters below set
its size.

.. table:: Parameters

   =================  =========  ==============================================
   Parameter          Default    Meaning
   =================  =========  ==============================================
   ``NUM_CLUSTERS``   16         cluster testers on the ring, 1 to 16
   ``WRAPPER_EN``     1          build the test-access wrapper
   =================  =========  ==============================================

Every cluster serves four cores. Core ``c`` belongs to cluster ``c / 4``. The
number of cores is ``NUM_CORES = 4 * NUM_CLUSTERS``.

2 Ports
=======

All ports are synchronous to ``clk_i`` except the wrapper ports, which are
synchronous to ``wrck_i``. Per-core ports are packed arrays indexed by core
number. The table below lists the ports other than the core AXI ports.

.. table:: Global ports

   =========================  =====  ======================  ===================================================
   Port                       Dir    Width                   Description
   =========================  =====  ======================  ===================================================
   ``clk_i``                  in     1                       clock
   ``sys_rst_ni``             in     1                       chip reset, synchronous, active low
   ``mgr_rst_ni``             in     1                       manager reset, synchronous, active low
   ``apb_*``                  \-     \-                      APB4 completer (section 4)
   ``irq_o``                  out    1                       level interrupt
   ``lib_ar_*``, ``lib_r_*``  \-     \-                      AXI4 read manager, 128-bit data, 40-bit address,
                                                             4-bit ID, ARID always 0
   ``disp_claim_req_o``       out    NUM_CORES               claim request per core
   ``disp_claim_gnt_i``       in     NUM_CORES               claim grant per core
   ``disp_job_req_i``         in     NUM_CORES               dispatcher wants the core back
   ``disp_eligible_o``        out    NUM_CORES               core may be dispatched
   ``core_rst_no``            out    NUM_CORES               core reset, active low
   ``core_test_boot_o``       out    NUM_CORES               core boots at ``core_boot_addr_o``
   ``core_boot_addr_o``       out    NUM_CORES x 40          test boot address
   ``core_ret_valid_i``       in     NUM_CORES x 2           retire lane valid
   ``core_ret_pc_i``          in     NUM_CORES x 2 x 64      retired PC
   ``core_ret_rd_i``          in     NUM_CORES x 2 x 5       destination register
   ``core_ret_wen_i``         in     NUM_CORES x 2           write-back enable
   ``core_ret_data_i``        in     NUM_CORES x 2 x 64      write-back data
   ``wrck_i``                 in     1                       wrapper clock
   ``wrst_ni``                in     1                       wrapper reset, synchronous to ``wrck_i``
   ``wsi_i``                  in     1                       wrapper serial input
   ``wso_o``                  out    1                       wrapper serial output
   ``wr_select_wir_i``        in     1                       SelectWIR
   ``wr_capture_i``           in     1                       CaptureWR
   ``wr_shift_i``             in     1                       ShiftWR
   ``wr_update_i``            in     1                       UpdateWR
   =========================  =====  ======================  ===================================================

Every core has four AXI4 ports, listed in the next table. All have 40-bit
addresses, 64-bit data and 4-bit IDs. The instruction ports carry only the read
channels. Signal names follow the pattern ``<port>_<channel>_<field>``, for
example ``core_d_aw_addr_i`` or ``net_i_r_valid_i``, with the fields ``id``,
``addr``, ``len``, ``size``, ``burst``, ``lock``, ``cache``, ``prot``,
``valid`` and ``ready`` on AR and AW, ``id``, ``data``, ``resp``, ``last``,
``valid`` and ``ready`` on R, ``data``, ``strb``, ``last``, ``valid`` and
``ready`` on W, and ``id``, ``resp``, ``valid`` and ``ready`` on B.

.. table:: Core AXI ports

   ==========  ========================  ========================================
   Prefix      Block role                Channels
   ==========  ========================  ========================================
   ``core_i``  subordinate to the core   AR, R
   ``core_d``  subordinate to the core   AR, R, AW, W, B
   ``net_i``   manager to the network    AR, R
   ``net_d``   manager to the network    AR, R, AW, W, B
   ==========  ========================  ========================================

3 Clocks and resets
===================

There are three reset domains. Each reset is synchronous to its clock and
active low.

.. table:: Reset domains

   ========  =========  ====================================  =====================================================
   Domain    Clock      Reset                                 Contents
   ========  =========  ====================================  =====================================================
   core      clk_i      ``sys_rst_ni``                        port gating, outstanding counters, claim state,
                                                              core reset control, quarantine and suspect state,
                                                              library fetch AR register and beat counter
   manager   clk_i      ``sys_rst_ni`` and ``mgr_rst_ni``     everything else on ``clk_i``
   wrapper   wrck_i     ``wrst_ni``                           WIR, WBY, data register, wrapper side of the CDC
   ========  =========  ====================================  =====================================================

``sys_rst_ni`` is asserted together with the cores, the dispatcher and the
network. After it every core is in pass-through, no core is claimed or
quarantined, ``disp_claim_req_o`` is low, ``disp_eligible_o`` is all ones,
``core_rst_no`` is high and ``core_test_boot_o`` is low.

``mgr_rst_ni`` alone resets the manager while jobs keep running. Its effects
are listed below.

* APB holds ``apb_pready_o`` low while the manager is in reset. A transfer
  that was in its access phase completes after the reset with the reset
  values. A write is then performed on the reset values.
* Every claimed core is aborted exactly as by a job request (section 6.4),
  with the ``RST_PULSE`` value held before the reset. Its claim request falls
  within 48 cycles of the first reset cycle. No new claim request is raised
  until the manager reset has ended.
* Quarantine and suspect state survive. ``disp_eligible_o`` does not change,
  except where a QUAR_CLR held for a claim (section 6.5) acts as the aborted
  claim ends.
* Cores in pass-through are not affected. Their traffic continues.
* The library fetch completes an AR that was presented before the reset and
  accepts and discards every read beat still owed by the network. It issues
  no new AR until all old beats have arrived.
* Images in flight on the ring are lost. All buffers are free after the reset,
  and no epoch is open. Registers return to their reset values. The syndrome
  log and the pass bitmaps are emptied.

The wrapper reset is described in section 12.

4 Registers
===========

4.1 Access rules
----------------

The APB4 completer has a 16-bit byte address and 32-bit data. ``pstrb`` must
be all ones on writes and ``pprot`` is ignored. Registers answer with
``pready`` high in the access phase (no wait state). The descriptor table, the
pass bitmap and the command registers insert wait states, as listed.
``pslverr`` is raised and the write has no effect in these cases:

* an address that is not mapped,
* a write to a read-only register,
* a write with ``pstrb`` other than ``4'hF``,
* a value outside the legal range of its field, where the table gives one.

Reads of an unmapped address return zero with ``pslverr``. Reserved bits read
as zero. Bits outside a register's fields are ignored on write.

4.2 Map
-------

The register map is listed below. Access types are RW (read and write), RO
(read only), W1C (write one to clear), WO (write only, reads as zero) and W1P
(write one for a pulse, reads as zero).

.. table:: Register map

   ==========  ====================  ======  ============  ==========================================================
   Offset      Name                  Access  Reset         Fields
   ==========  ====================  ======  ============  ==========================================================
   0x0000      ID                    RO      0x43495354    identifier
   0x0004      PARAMS                RO      \-            [7:0] NUM_CLUSTERS, [15:8] cores per cluster (4),
                                                           [16] WRAPPER_EN
   0x0008      CTRL                  RW      0             [0] TEST_EN, [1] EPOCH_AUTO, [2] EPOCH_OPEN (W1P),
                                                           [3] EPOCH_CLOSE (W1P), [4] IMG_SRC (images from
                                                           the wrapper, read when a fetch starts, reads 0
                                                           without it)
   0x000C      STATUS                RO      0             [0] epoch open, [1] sequencer busy, [7:4] epoch tag,
                                                           [15:8] snippet of the active window, [16] window valid
   0x0010      WINDOW_LEN            RW      8000          [31:0] window length in cycles, at least 1
   0x0014      EPOCH_DEADLINE        RW      0             [31:0] epoch deadline in cycles, 0 disables
   0x0018      TEST_BASE_LO          RW      0             [31:12] test window base, bits [11:0] read as zero
   0x001C      TEST_BASE_HI          RW      0             [7:0] test window base bits [39:32]
   0x0020      SCR_BASE_LO           RW      0x00001000    [31:10] scratch window base, bits [9:0] read as zero
   0x0024      SCR_BASE_HI           RW      0             [7:0] scratch window base bits [39:32]
   0x0028      RST_PULSE             RW      16            [5:0] abort reset pulse in cycles, 1 to 32
   0x002C      DRAIN_LIMIT           RW      1024          [15:0] drain limit in cycles, at least 1
   0x0030      IRQ_STATUS            W1C     0             interrupt causes (table below)
   0x0034      IRQ_ENABLE            RW      0             interrupt enables, same bits
   0x0040      ROT_LEN               RW      1             [8:0] rotation table length, 1 to 256
   0x0044      EPOCH_COUNT           RO      0             [31:0] epochs opened since reset
   0x0048      VERSION               RO      0x00000100    [7:0] MINOR, [15:8] MAJOR (table below)
   0x0050      QUAR_LO               RO      0             quarantined cores 31 to 0
   0x0054      QUAR_HI               RO      0             quarantined cores 63 to 32
   0x0058      QUAR_SET              WO      \-            [5:0] core to quarantine, below NUM_CORES, wait states
   0x005C      QUAR_CLR              WO      \-            [5:0] core to release, below NUM_CORES, wait states
   0x0060      SUSPECT_CLR           WO      \-            [5:0] core whose suspect state is cleared, wait states
   0x0070      LOG_STATUS            RO      0             [7:0] entries, [31:16] entries lost to overflow
   0x0074      LOG_META              RO      0             head entry: [5:0] core, [13:6] snippet, [17:14] epoch,
                                                           [19:18] cause, [21:20] class
   0x0078      LOG_COUNTS            RO      0             head entry: [19:0] retired, saturated
   0x007C      LOG_SIG_LO            RO      0             head entry: observed signature [31:0]
   0x0080      LOG_SIG_HI            RO      0             head entry: observed signature [63:32]
   0x0084      LOG_POP               W1P     \-            [0] removes the head entry
   0x0088      LOG_CYCLES            RO      0             head entry: [21:0] cycles, saturated
   0x0090      PASS_SEL              RW      0             [7:0] snippet, [8] previous epoch's map
   0x0094      PASS_LO               RO      \-            passed cores 31 to 0 of the selected row, wait states
   0x0098      PASS_HI               RO      \-            passed cores 63 to 32 of the selected row, wait states
   0x0400      ROT_TABLE[256]        RW      0             [7:0] snippet index, one entry every 4 bytes
   0x1000      DESC[256]             RW      0             descriptor, 16 bytes an entry (section 4.3), wait states
   ==========  ====================  ======  ============  ==========================================================

The LOG registers show the head of the syndrome log and read as zero when it
is empty. QUAR_SET, QUAR_CLR and SUSPECT_CLR act on the core's cluster after
the write completes (section 6.5).

VERSION holds the release of the block. Its fields are listed below.

.. table:: VERSION fields

   =====  ======  =====  ==============================================================
   Bits   Name    Value  Meaning
   =====  ======  =====  ==============================================================
   7:0    MINOR   0      minor release, raised for additions older software can ignore
   15:8   MAJOR   1      major release, raised for changes older software must follow
   =====  ======  =====  ==============================================================

The interrupt bits are listed below. ``irq_o`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``. A cause sets its bit when the event happens,
whatever the enable. A write of one to a bit at the edge at which its cause
sets it leaves the bit set.

.. table:: Interrupt causes

   =====  ================  ==============================================================
   Bit    Name              Set when
   =====  ================  ==============================================================
   0      EPOCH_DONE        an epoch closes complete
   1      EPOCH_MISSED      an epoch closes at its deadline
   2      IMAGE_BAD         an image ends with a CRC error, an AXI error or a bad descriptor
   3      QUARANTINE        a core is quarantined by a verdict
   4      LOG               an entry is written to the syndrome log
   5      LOG_OVERFLOW      an entry is lost because the log is full
   6      RETRY_DROP        a queued retry is dropped
   =====  ================  ==============================================================

4.3 Descriptor table
--------------------

Each descriptor takes 16 bytes at ``0x1000 + 16 * index``. The words are listed
below. Every access to the table takes at least two wait states, because the
table is a single-port RAM shared with the sequencer. A write is a
read-modify-write of the whole entry and sets its status to NEW.

.. table:: Descriptor words

   ======  ============================================================================
   Word    Fields
   ======  ============================================================================
   0       image address [31:0], bits [7:0] must be zero
   1       [7:0] image address [39:32], [28:16] image length in bytes
   2       [31:0] expected CRC-32C of the image
   3       [0] enable, [6:4] status (read only): 0 NEW, 1 GOOD, 2 CRC_ERR, 3 AXI_ERR,
           4 BAD_DESC
   ======  ============================================================================

A descriptor is legal when its address is 256-byte aligned and its length is a
multiple of 16 between 32 and 4096. An illegal descriptor is marked BAD_DESC
when it is chosen, without any AXI traffic. A snippet may be chosen only while
it is enabled and its status is NEW or GOOD.

5 Images
========

5.1 Format
----------

An image is a header of four 64-bit words followed by code and a scratch
template, stored little-endian. The header layout is listed below.

.. table:: Image header

   ======  ==========  ======================================================
   Word    Bits        Field
   ======  ==========  ======================================================
   0       [7:0]       snippet number (informational)
   0       [31:16]     entry offset in bytes, a multiple of 4, below the length
   0       [47:32]     template offset in bytes, a multiple of 32
   0       [63:48]     template length in bytes, a multiple of 8, at most 1024
   1       [19:0]      expected retire count, at least 1
   1       [53:32]     cycle limit, at least 1
   2       [63:0]      golden signature
   3       [63:0]      reserved, zero
   ======  ==========  ======================================================

The template must lie inside the image. All reserved bits are zero.

5.2 CRC
-------

The CRC is CRC-32C (Castagnoli, reflected polynomial 0x82F63B78, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF) over all bytes of the image in address order.
The CRC of the ASCII string ``123456789`` is 0xE3069283.

5.3 Fetch
---------

The library fetch reads an image with INCR bursts of 16 beats of 16 bytes and
ARID 0. Every burst starts on a 256-byte boundary and the last one is shortened
to the image length. Up to four bursts are outstanding. ``lib_r_ready_o`` is
high whenever a burst is outstanding, so R is never stalled. The outcome of a
fetch is listed below.

.. table:: Fetch outcomes

   ======================================  =============  ===================================
   Event                                   New status     Image on the ring
   ======================================  =============  ===================================
   all beats OKAY, CRC matches             GOOD           ends good, can be run
   all beats OKAY, CRC differs             CRC_ERR        ends bad, never run
   any beat with RRESP other than OKAY     AXI_ERR        ends bad, never run
   illegal descriptor                      BAD_DESC       ends bad, never run, no AXI traffic
   wrapper image cut by a reset or sof     AXI_ERR        ends bad, never run
   wrapper image with a CRC mismatch       CRC_ERR        ends bad, never run
   wrapper image abandoned by a close      unchanged      ends bad, never run
   ======================================  =============  ===================================

With CTRL.IMG_SRC set the library fetch takes the image words from the
test-access wrapper instead of the AXI port, with the same length and CRC
checks (section 12.5). The descriptor address is then not used, but it must
still be legal.

After a read error the remaining beats of issued bursts are accepted and
dropped and no further burst is issued. An image that ends bad is never
blamed on a core, and ``IRQ_STATUS.IMAGE_BAD`` is set unless the image was
abandoned by a close (section 9.1).

6 Dispatcher handshake and ownership
====================================

6.1 Ownership
-------------

The tester owns core ``c`` exactly while ``disp_claim_gnt_i[c]`` is high. The
handshake is four-phase. Request rises, grant rises, request falls, grant
falls. The dispatcher raises grant only while request is high and the core is
idle with no job queued for it, and never dispatches to a granted core. Grant
rises at the earliest in the cycle after request was sampled high. The
block raises request only when it has a snippet for the core or must fence it,
lowers it only after grant, and does not raise it again until grant has been
sampled low.

6.2 Claim and run
-----------------

The run of core ``c`` goes through the states below.

.. table:: Claim states

   ===============  =======  ==========  =====================================================
   State            Request  Core reset  Ports
   ===============  =======  ==========  =====================================================
   IDLE             low      released    pass-through
   REQUEST          high     released    pass-through, waiting for grant
   DRAIN            high     released    drain traffic forwarded, other requests held
   INIT             high     asserted    local, scratch initialised
   RUN              high     released    local, core starts at ``core_boot_addr_o``
   END              high     asserted    local, reads flushed, verdict handed to the cluster
   ABORT            high     asserted    local, reads flushed, reset pulse running
   RELEASE          low      asserted    gated, waiting for grant low
   HOLD             low      released    drain traffic forwarded, other requests held
   FENCE            low      asserted    gated, core quarantined
   ===============  =======  ==========  =====================================================

In the first cycle in which grant is sampled high the run is bound to the
cluster's active buffer. If the cluster no longer wants the core to run that
buffer (the snippet is no longer needed, the window has rotated or the epoch
has closed), the claim goes to HOLD and the core is not touched. Request is
never withdrawn before grant, even when the reason for it has gone.

Drain traffic is recorded per channel in the grant cycle. It is an AR, AW or
W whose VALID is high in that cycle without a handshake, because AXI forbids
withdrawing it. An AW whose W beats the network has already accepted is drain
traffic too, and so are the W beats owed to an accepted or forwarded AW. In
DRAIN and HOLD drain traffic is forwarded to the network until it is accepted,
responses flow back to the core, and every other request is held (VALID not
forwarded, READY low). The outstanding counters count in every state. A read
counts from its AR handshake to its last R beat, a write from the first of its
AW or W handshakes to its B. When the counters are zero and no drain traffic
is left, the core reset is asserted and INIT starts. A drain that has not
finished after ``DRAIN_LIMIT`` cycles ends as an abort in DRAIN does (section
6.4), without a run. Request then falls ``DRAIN_LIMIT + 1`` cycles after the
grant cycle. A drain in progress is judged in each cycle against the
DRAIN_LIMIT value then in force, so a drain that has already run as long as a
newly written value ends in the first cycle after that write completes.

In INIT the scratch RAM is filled, the template first and zeros after it, and
the compactor is cleared. INIT lasts at least 130 cycles. In RUN the core
executes the snippet from ``TEST_BASE + entry offset``. ``core_test_boot_o``
is high from the first cycle of INIT until the claim leaves RELEASE or ABORT
(it falls when the core reset is released, or on entry to FENCE).
``core_boot_addr_o`` holds that address from the second cycle of INIT for as
long, except that a manager reset clears it, with TEST_BASE and the header it
is formed from, while the aborted core is held in reset.

RUN ends with a verdict as listed in section 8.4. In END the core reset is
asserted, local read responses still owed are dropped and the verdict is
classified by the cluster. If the verdict quarantines the core,
``disp_eligible_o[c]`` falls before request falls. Request then falls.

In RELEASE the core stays in reset with its ports gated until grant is sampled
low. On that clock edge the claim returns to IDLE, so the ports are in
pass-through and the core reset is released in the next cycle, and
``core_test_boot_o`` falls. A quarantined core goes to FENCE instead. In HOLD
the core is not in reset, and it returns to IDLE in the same way.

6.3 Local traffic and the network
---------------------------------

While grant is high no AR, AW or W of the core reaches the network except the
drain traffic of section 6.2. Network responses that arrive while the core's
ports are steered locally are accepted and dropped. In pass-through every
channel passes combinationally in both directions, with no added cycle.

6.4 Abort
---------

A job request for a claimed core aborts the claim from any state from the
grant cycle to END. An abort is the first cycle in which
``disp_job_req_i[c]`` and ``disp_claim_gnt_i[c]`` are both sampled high while
the request is high.

* Abort in the grant cycle or in DRAIN: the claim goes to HOLD and request
  falls in the next cycle. The core is not reset. Drain traffic completes on
  its normal path, and every other request is held until grant is sampled
  low. An abort in the grant cycle gives no bind.
* Abort in INIT or RUN, including the last cycle of RUN: the claim goes to
  ABORT. The core reset is asserted for ``RST_PULSE`` cycles counted from the
  abort, local read responses are flushed within the pulse, and request falls
  when the pulse ends. No verdict is produced, and the core may be claimed
  again in the same window.
* Abort in END: the verdict already handed over stands, and the claim goes to
  ABORT as above.

A job request before the grant is not an abort. The dispatcher does not grant
while a job is queued, so request stays high.

From the abort cycle to the first cycle in which ``disp_claim_req_o[c]`` is
low, at most 48 cycles pass, whatever the state and the traffic. The design
lowers request ``RST_PULSE + 1`` cycles after an abort in INIT or RUN (33
cycles at the largest pulse), at most ``max(RST_PULSE, 2) + 1`` cycles after an
abort in END, because the verdict handed over must be classified first, and
one cycle after an abort in the grant cycle or in DRAIN. The
dispatcher's own delay in lowering grant is outside this bound. A manager
reset aborts every claimed core in the same way, counted from its first cycle.

6.5 Quarantine
--------------

A quarantined core has ``disp_eligible_o[c]`` low. A core quarantined by a
verdict stays in reset with its ports gated (FENCE) after grant falls. A core
quarantined by ``QUAR_SET`` while it is not claimed raises a claim request at
once (a fence claim), is drained when granted, is then held in reset with its
ports gated, and its request falls. A fence claim can be aborted like any
claim and is then raised again. A job dispatched in the cycle in which
``disp_eligible_o[c]`` falls runs, and the core is fenced after it. A core quarantined by ``QUAR_SET`` while claimed
finishes or aborts its run as usual and is fenced at its release.
``QUAR_CLR`` clears quarantine and suspect state. It takes effect at once for
a core that is not claimed. For a claimed core, from the first cycle in which
``disp_claim_req_o[c]`` is high until grant is sampled low at the end of the
claim (a fence claim included), the clear is held, so a verdict of that claim
is classified with the state in force. Both are cleared on the edge that ends
the claim, and ``disp_eligible_o[c]`` rises then, never while grant is high.
The claim passes that cycle in FENCE, so the core leaves reset in pass-through
one cycle later than at the end of other claims. ``SUSPECT_CLR``
takes effect at once, claimed or not. Quarantine survives a manager reset.

QUAR_SET, QUAR_CLR and SUSPECT_CLR act when their ring command reaches the
core's cluster, at most ``NUM_CLUSTERS + 8`` cycles after the write completes.
QUAR_LO, QUAR_HI and ``disp_eligible_o`` change then, or for a held QUAR_CLR
at the end of the claim.

7 Core ports under test
=======================

7.1 Windows
-----------

While a core is steered locally its two ports are served by the block. Three
address ranges are defined, listed below. ``L`` is the image length of the
bound buffer.

.. table:: Local windows

   ===========================================  ===========  ==============================================
   Range                                        Reads        Writes
   ===========================================  ===========  ==============================================
   ``TEST_BASE`` to ``TEST_BASE + L - 1``       image data   blocked, errant access
   ``SCR_BASE`` to ``SCR_BASE + 1023``          scratch      scratch
   anything else                                zeros, OKAY  blocked, errant access
   ===========================================  ===========  ==============================================

Reads and writes that are served answer OKAY. A blocked write is answered
DECERR and its W beats are taken. An errant access ends the run at once with
cause ERRANT. A burst is judged by the address of each beat. A write is
judged as each W beat is accepted, and the first errant beat decides the run
in that cycle. Where the test and scratch windows overlap, the scratch serves
the address.

Both ports accept FIXED, INCR and WRAP bursts of up to 256 beats (WRAP of 2,
4, 8 or 16) with ``size`` up to 8 bytes. Responses are returned in order with
the request's ID. Each port holds one read burst at a time, and the data port
one write burst at a time.

7.2 Snippet buffer
------------------

A buffer holds one image of up to 4096 bytes as 128 rows of 32 bytes in two
single-port banks, even rows in bank 0 and odd rows in bank 1. Each core port
has a one-row line buffer. A bank serves one row read a cycle and arbitrates
round robin among the eight ports of the cluster, so every port is served
within eight cycles of asking.

7.3 Scratch
-----------

The scratch is 1 KiB per core. In INIT the template (``template length``
bytes from ``template offset`` of the bound image) is copied to scratch offset
0 and the rest is zeroed.

8 Response compactor and verdict
================================

8.1 Fold function
-----------------

Both compactor registers use one step function, with ``S`` the 64-bit state
and ``x`` a 64-bit input word::

   M(S, x) = {S[62:0], 1'b0} ^ (S[63] ? 64'h1B : 64'h0) ^ x

8.2 Retire register
-------------------

``R`` is zero at the start of RUN. Each counted retired instruction folds two
words, in program order, lane 0 before lane 1. A write-back counts only when
``wen`` is set and ``rd`` is not zero, so a write to x0 and the ``rd`` field of
an instruction that writes nothing do not change the signature::

   w = wen & (rd != 0)
   a = pc ^ {w, (w ? rd[4:0] : 5'd0), 58'b0}
   b = w ? data : 64'h0
   R = M(M(R, a), b)

Retires are counted while the core is in RUN. A lane 1 retire is taken only
with a lane 0 retire in the same cycle. Counting stops exactly at the expected
retire count, so a lane 1 retire in the same cycle as the last counted one is
not folded.

8.3 Store register
------------------

``T`` is zero at the start of RUN. Each write beat accepted into scratch folds
two words, in the order the core issues them. ``addr`` is the beat address as
AXI defines it for the burst, and ``mask`` has each byte set where its strobe
bit is set::

   a = {8'h0, addr[39:0], 8'h0, strb[7:0]}
   b = data & mask
   T = M(M(T, a), b)

Beats accepted up to and including the cycle in which the expected retire
count is reached are folded.

8.4 Run end
-----------

The cycle count is 1 in the first cycle of RUN and counts every cycle after
it. The outcome is decided in the first of the cycles below. The compactor
registers the retire lanes and then its outcome, so the claim leaves RUN for
END three cycles after that cycle, and a job request until then is an abort in
RUN without a verdict.

.. table:: Run outcomes

   ==========================================================  ==========  ==========================
   Event                                                       Cause       Signature
   ==========================================================  ==========  ==========================
   retire count reaches the expected count, signature equal    PASS        ``R ^ {T[31:0], T[63:32]}``
   retire count reaches the expected count, signature differs  MISMATCH    ``R ^ {T[31:0], T[63:32]}``
   cycle count reaches the cycle limit first                   HANG        value at that cycle
   errant access                                               ERRANT      value at that cycle
   ==========================================================  ==========  ==========================

A verdict reports the retire count (saturated at 2^20 - 1) and the cycle count
(saturated at 2^22 - 1) at its end.

8.5 Classification
------------------

Each core has a suspect register (valid, snippet) and a quarantine bit, both in
the core domain. A verdict is classified as listed below. Failure while
suspect means suspect of any snippet.

.. table:: Verdict classes

   =======================================  =========================  =============================
   Verdict                                  Class (code)               Effect
   =======================================  =========================  =============================
   pass, otherwise                          PASS (0)                   none
   failure, not suspect                     FIRST (1)                  suspect set to this snippet
   pass, suspect of this snippet            TRANSIENT (2)              suspect cleared
   failure, suspect                         PERMANENT (3)              core quarantined, suspect kept
   =======================================  =========================  =============================

The cause codes are PASS (0), MISMATCH (1), HANG (2) and ERRANT (3).

9 Windows, epochs and the fault manager
=======================================

9.1 Epochs
----------

An epoch opens when ``CTRL.EPOCH_OPEN`` is written with TEST_EN set and no
epoch open, or by itself while TEST_EN and EPOCH_AUTO are set and no epoch is
open. Opening increments the 4-bit epoch tag and EPOCH_COUNT, clears the
current pass bitmap and broadcasts the open command. The first image of the
epoch is rotated in as soon as it is ready everywhere, without waiting for a
window to expire. Runs start only on an image streamed in the open epoch. An
image still held by a cluster when its epoch closes is never run again, even
when a later epoch has the same 4-bit tag.

An epoch closes on the first of these events:

* complete: a full pass of the rotation table, with the retry queue empty,
  finds no enabled good snippet with a non-empty need mask,
* deadline: EPOCH_DEADLINE is not zero and that many cycles have passed since
  the open was requested (the CTRL write or the automatic open),
* software: ``CTRL.EPOCH_CLOSE`` is written, or TEST_EN is cleared.

Closing broadcasts the close command, so no new run starts, waits until no
core is bound and every verdict has reached the fault manager, and then swaps
the pass bitmaps. EPOCH_DONE or EPOCH_MISSED is set for the first two cases.

A close never waits for the tester. It abandons a library fetch that waits
for wrapper words, before or after the image's ``sof`` (section 12.5). The
abandoned image ends bad at every cluster and is never run. Its descriptor
keeps the status it had, IMAGE_BAD is not set, and a retry of its snippet
stays queued.

9.2 Windows
-----------

The sequencer picks the next image, which is the head of the retry queue if
there is one and otherwise the next rotation table entry. The snippet must be
enabled, its status NEW or GOOD, and its need mask not empty. The need mask is
the set of cores below NUM_CORES that have not passed the snippet in this
epoch and are not quarantined. A retry that fails this check is dropped and
sets RETRY_DROP.

An image is streamed only when every cluster reports its standby buffer free.
After a rotate command, free reports are ignored until that command has come
back to the ring head and the reports of all clusters have been refreshed. A
rotation happens when the window timer has expired and the next image has
ended good at every cluster. The window timer is loaded with WINDOW_LEN at
each rotation.

A core runs the active image when the image was streamed in the open epoch,
the core's need bit is set, it has not given a verdict in this window and it
is not quarantined. Each core gives at most one verdict per window. An
aborted run gives none.

A core's need bit for an image is taken from the image's need mask and is
cleared by the cluster when the core gives a PASS or TRANSIENT verdict with
the image's snippet and tag, whichever buffer the run was bound to. The need
mask is read while verdicts can still be on the ring, and this keeps a core
from running a snippet whose pass is already on its way to the fault manager.
The cluster also holds the snippet and tag of each core's last PASS or
TRANSIENT verdict until the next EPOCH_OPEN command or manager reset, and a
need mask for that snippet and tag that arrives later has the core's bit
cleared. Only the last such verdict is held, so a core that passes another
snippet before a stale need mask of the first arrives can run the first
again. The fault manager does not record that pass a second time (section
9.3).

9.3 Fault manager
-----------------

Every verdict of the open epoch is handled as listed below. Verdicts of
another epoch are dropped.

.. table:: Verdict handling

   ==========  ================================================================
   Class       Action
   ==========  ================================================================
   PASS        set the core's bit of the snippet in the current bitmap
   TRANSIENT   set the bit, write a log entry
   FIRST       queue the snippet for retry unless already queued, write a log entry
   PERMANENT   write a log entry, set IRQ QUARANTINE
   ==========  ================================================================

A bit is set only if it is clear, so each core, snippet and epoch verdict is
recorded exactly once.

The retry queue holds 16 snippets and hands them to the sequencer oldest
first. Retries still queued at a close stay queued and are picked first in
the next epoch. A first failure is not queued when its snippet is already
queued or the queue already holds 16 snippets. It is otherwise handled like
any other FIRST verdict. Its log entry is written with class FIRST, the core
becomes suspect of the snippet (section 8.5) and its bit stays clear. It does
not set RETRY_DROP, which reports only retries that were queued, and the
snippet is not queued later when an entry frees. The snippet stays in the
core's need mask and runs on that core again when the rotation table next
selects it, in this epoch or a later one. That run is a pass classified TRANSIENT or a
failure classified PERMANENT. A dropped retry sets RETRY_DROP and writes no
log entry.

The syndrome log holds 16 entries. An entry written to a full log is lost and
counted in LOG_STATUS, which saturates at 0xFFFF.

The epoch tag is zero after reset, so the first epoch has tag 1. The close
swaps the maps, so from then on the previous map (PASS_SEL[8] set) holds the
closed epoch. The current map holds an older epoch until the next open clears
it.

10 Distribution ring
====================

The ring carries a flit of a 4-bit kind and 64 bits of data each cycle, from
the head through cluster 0 to cluster NUM_CLUSTERS - 1 and back. Each stop is
one register stage. The kinds are listed below.

.. table:: Flit kinds

   ====  ===========  ========================================================
   Kind  Name         Data
   ====  ===========  ========================================================
   0     IDLE         none
   1     IMG_START    [7:0] snippet, [11:8] epoch tag, [28:16] image length
   2     IMG_NEED     need mask, bit per core
   3     IMG_DATA     one image word, in address order
   4     IMG_END      [0] image good
   5     CMD          [3:0] opcode, [9:4] core, [15:12] epoch tag
   6     SLOT0        free verdict slot, first flit
   7     SLOT1        free verdict slot, second flit
   8     VSIG         verdict signature
   9     VMETA        verdict metadata, fields as LOG_META with retired [41:22]
                      and cycles [63:42]
   ====  ===========  ========================================================

The commands are ROTATE (1), EPOCH_OPEN (2), EPOCH_CLOSE (3), QUAR_SET (4),
QUAR_CLR (5) and SUSPECT_CLR (6). A cluster replaces a SLOT0 and SLOT1 pair
with a VSIG and VMETA pair of one pending verdict. The head issues a slot pair
only while its verdict intake has a free entry reserved for it, so no verdict
is ever lost. A 4 KiB image takes 515 flits and reaches every cluster about
530 cycles after its first flit.

11 Requests that meet
=====================

The outcome of requests that meet on one resource is listed below.

.. table:: Collisions

   ==============================================  ===================================================
   Case                                            Outcome
   ==============================================  ===================================================
   job request in the grant cycle                  abort in the grant cycle (section 6.4)
   job request in the last cycle of RUN            abort, no verdict
   APB and sequencer on the descriptor RAM         sequencer first, APB waits
   APB write to a descriptor during its fetch      fetch uses the old value, last status write wins
   software and verdict quarantine of one core     both set the bit, one QUARANTINE interrupt
   QUAR_CLR while the core is claimed              takes effect at its release
   QUAR_SET while a QUAR_CLR is held               the later command wins, the core stays quarantined
   SUSPECT_CLR while the core is claimed           takes effect at once, later verdicts not suspect
   verdict and command for one core in one cycle   verdict judged on the old state, its update wins
   verdict and APB read of one pass bitmap row     order free, the read returns either value
   grant in the cycle of the close command         the run starts on the closing image, the close waits
   two verdicts for one bitmap row                 applied in arrival order, both recorded
   first failure in the cycle of a retry pop       order free, queue judged before or after the pop
   grant sampled in the cycle of a rotate command  the run binds to the buffer active before the rotate
   pass and need flit of one snippet in one cycle  the need bit is cleared
   pass verdict and EPOCH_OPEN in one cycle        the pass is not held for later need masks
   ==============================================  ===================================================

12 Test-access wrapper
======================

The wrapper gives production test access to the block without the host. It
is an IEEE 1500-style serial port on its own clock, ``wrck_i``, with our own
instruction encodings. A 4-bit WIR selects one of four data registers or the
1-bit WBY. Register accesses cross to ``clk_i`` by a four-phase request and
acknowledge and are performed as APB transfers on the register file's second
port. Image words cross through a 4-entry asynchronous FIFO into the library
fetch. The wrapper ports are listed in section 2. With ``WRAPPER_EN = 0`` the
wrapper is absent, ``wso_o`` is tied low and the other wrapper inputs are
unused.

12.1 Serial protocol
--------------------

Every wrapper input is sampled on the rising edge of ``wrck_i``. With
``wr_select_wir_i`` high, capture, shift and update act on the WIR. Otherwise
they act on the data register selected by the current instruction. At most one
of ``wr_capture_i``, ``wr_shift_i`` and ``wr_update_i`` may be high in a
cycle.

* Capture loads the register's capture value into its shift stage.
* Shift moves the shift stage one bit towards ``wso_o``. Bit 0 leaves first and
  ``wsi_i`` enters at the top bit, so a register of N bits takes N shift
  cycles.
* Update acts on the value shifted in, as listed for each instruction.

``wso_o`` shows bit 0 of the selected shift stage. It changes after the rising
edge of ``wrck_i`` and is sampled by the tester before the next rising edge,
normally on the falling edge. All registers share one shift stage, so every
update must be preceded by a capture and a full shift of the same register.

12.2 Instructions
-----------------

The instructions are listed below. Every other code selects WBY and acts as
BYPASS. The WIR captures the current instruction and WBY captures zero.

.. table:: Wrapper instructions

   ====  =========  ===========  ======  ==================================================
   WIR   Name       Register     Bits    Update
   ====  =========  ===========  ======  ==================================================
   0x1   REG_WRITE  REG_ACCESS   52      starts a register write when START is set
   0x2   REG_READ   REG_ACCESS   52      starts a register read when START is set
   0x3   IMG_PUSH   IMG_WORD     66      pushes a word or a start of image, as CMD says
   0x4   STATUS     STATUS       16      clears each sticky bit shifted in as one
   0xF   BYPASS     WBY          1       none, reset value of the WIR
   ====  =========  ===========  ======  ==================================================

12.3 Data registers
-------------------

REG_ACCESS is shifted in and captured with the fields below.

.. table:: REG_ACCESS

   =======  ==============================  ==================================================
   Bits     Shifted in                      Captured
   =======  ==============================  ==================================================
   [31:0]   write data                      read data of the last completed REG_READ
   [47:32]  APB address                     address of the last accepted access
   [48]     START                           DONE, the last access has completed
   [49]     ignored                         ERROR, the last access ended with an error
   [50]     ignored                         BUSY, an access is waiting or in progress
   [51]     ignored                         REFUSED, sticky, an access was refused
   =======  ==============================  ==================================================

IMG_WORD is shifted in and captured with the fields below. Captured bits 65 to 5
read as zero.

.. table:: IMG_WORD

   =======  ==============================  ==================================================
   Bits     Shifted in                      Captured
   =======  ==============================  ==================================================
   [63:0]   image word                      [0] ACCEPTED, the last push was accepted
                                            [1] REFUSED, sticky, a push was refused
                                            [2] FULL, the FIFO is full
                                            [3] LINK_UP, the crossing is up
                                            [4] MGR_RESET, sticky, as in STATUS
   [65:64]  CMD: 0 none, 1 push the word,   zero
            2 push a start of image,
            3 none
   =======  ==============================  ==================================================

STATUS captures the bits below. Bits 0, 1 and 9 are sticky and are cleared by
an update that shifts in a one at their position. The other bits shifted in are
ignored and bits 15 to 10 read as zero.

.. table:: STATUS

   =====  ============  ===============================================================
   Bit    Name          Meaning
   =====  ============  ===============================================================
   0      PUSH_REF      sticky, an image push was refused
   1      ACC_REF       sticky, a register access was refused
   2      FULL          the FIFO is full, as seen from ``wrck_i``
   3      DRAINED       no image word is waiting in the crossing, synchronised
   4      BUSY          a register access is waiting or in progress
   5      DONE          the last register access has completed
   6      ERROR         the last register access ended with an error
   7      MGR_UP        the manager is out of reset, synchronised
   8      LINK_UP       the crossing is up (section 12.6)
   9      MGR_RESET     sticky, a manager reset has been seen since the bit was cleared
   =====  ============  ===============================================================

12.4 Register access
--------------------

An update of REG_ACCESS with START set starts an access, a write under
REG_WRITE and a read under REG_READ. The address and write data are held
stable in the ``wrck_i`` domain until the access ends. DONE and ERROR are
cleared when the access is accepted, and BUSY is set. If the crossing is down
the access waits, with BUSY set, until it comes up. The request then crosses to
``clk_i``, where the wrapper performs one APB4 transfer on the register file's
second port, with ``pstrb`` all ones and ``pprot`` zero. It waits for
``pready``, holds ``prdata`` and ``pslverr`` and acknowledges. The wrapper side
takes the result, sets DONE, sets ERROR from ``pslverr`` and lowers the
request. BUSY falls once the acknowledge has been seen low.

An update with START set while BUSY is set is refused. It has no effect other
than setting REFUSED. The tester polls REG_ACCESS with START clear until DONE
is set and BUSY is clear. Only one wrapper access is in progress at a time.

12.5 Image words
----------------

An update of IMG_WORD with CMD 1 pushes the shifted-in word and an update with
CMD 2 pushes a start of image (``sof``). A push is accepted when the crossing
is up and the FIFO is not full. Otherwise it is refused and sets REFUSED.
ACCEPTED reports the outcome of the last push, so the capture of the next
IMG_WORD scan tells whether a push went through. The crossing holds five
tokens, four in the FIFO and one in the output stage, so with the library fetch
stalled the sixth push is refused.

Tokens leave on the ``clk_i`` side in the order of their pushes. Each token
stays valid with its data until the library fetch takes it. A ``sof`` and a
``cut`` carry no data word and ``data`` is zero with them. A wrapper image is a
``sof`` followed by exactly the image length in words, and the library fetch
takes these rules as its own:

* while it waits for a wrapper image it takes and drops every data word and
  every ``cut`` until a ``sof``,
* after the ``sof`` it takes exactly the descriptor's length in words,
* a ``cut`` before the last word ends the image bad (AXI_ERR),
* so does a ``sof`` before the last word, which is left for the next fetch.

The library fetch awaits one wrapper image for every pick of section 9.2, in
the order of the picks: retries first and then the rotation table in order,
including a snippet picked again while its passes are still on their way. No
port or register names the descriptor awaited. An image pushed for another
descriptor marks the awaited descriptor CRC_ERR, or AXI_ERR if it is shorter
and a ``sof`` follows it. A tester that cannot predict the picks uses a
one-entry rotation table and pushes its image again after each one taken,
until the epoch closes.

An epoch close abandons a fetch that waits for wrapper words (section 9.1).
Within three ``clk_i`` cycles of the close the fetch stops taking tokens, once
the ring has taken any word already offered to it. The image ends bad with the
words already taken, and the descriptor status is left as it was. Tokens that
the tester pushes after the close stay in the crossing, up to its five, and
further pushes are refused until the next fetch starts. That fetch drops the
rest of the abandoned image before its ``sof``. The next epoch's image is
therefore pushed once the close has completed.

12.6 Resets and the crossing
----------------------------

``wrst_ni`` is held low whenever the wrapper is not in use, and ``wrck_i`` may
then be stopped. While ``wrst_ni`` is low the wrapper ignores its serial inputs
and ``wso_o`` is low. ``wrst_ni`` may rise only after at least four rising
edges of ``wrck_i`` and four rising edges of ``clk_i`` with ``wrst_ni`` low.
The wrapper flops are reset only by the ``wrck_i`` edges and may hold any
value before, and the manager side must see the reset before it ends. The
manager side synchronises the ``wrst_ni`` pin itself. While it reads low, no
APB transfer is started and no word is taken from the FIFO.

The FIFO pointers return to zero only in a wrapper reset. The write pointer is
reset by ``wrst_ni``. The read side samples ``wrst_ni`` on the same ``clk_i``
edges as the write pointer, holds its read pointer at zero while the sample
is low, and takes no word on a sample taken with ``wrst_ni`` low. The reader
therefore never sees the write pointer step back, and both pointers are zero
when the wrapper side leaves reset. A manager reset stops the reader and
leaves the pointers and the words in the FIFO as they are.

The register port and LINK_UP follow a handshake in which both sides take
part, so a reset of a single cycle on either side is never missed. It runs in
the order below and moves no FIFO pointer.

1. The wrapper side raises its down flag after its own reset, or after it has
   seen a manager reset, and refuses pushes from then on.
2. The manager side holds the reader and the register port and confirms the
   hold.
3. The wrapper side lowers its down flag.
4. The manager side releases the reader and the register port once it sees
   the down flag low. After a manager reset it does so only for a down flag
   that it has seen low and then high since that reset.
5. The wrapper side brings the crossing up once it sees the confirmation
   withdrawn and no manager reset pending.

LINK_UP rises at most 16 ``wrck_i`` cycles plus 12 ``clk_i`` cycles after the
later of the two resets ends, because a request still in flight at a manager
reset is finished and then repeated. After a wrapper reset it also waits for
the end of an APB transfer still in progress. Pushes are refused while the
crossing is down. A register access accepted meanwhile waits and is then
performed.

The effects of a reset of one side alone are listed below. A result not yet
taken is one whose APB transfer has completed but whose acknowledge the wrapper
side has not yet seen.

.. table:: Reset of one side

   ========================  ===============================================  ==================================================
   Case                      Wrapper reset (``wrst_ni``)                      Manager reset (``rst_ni``)
   ========================  ===============================================  ==================================================
   access waiting            lost with the wrapper state                      waits, then performed once the crossing is up
   APB transfer in progress  completed on the APB port, result dropped        abandoned, DONE and ERROR set
   result not yet taken      dropped                                          DONE with the real result, or DONE and ERROR
                                                                              when the reset is seen first
   words in the FIFO         dropped                                          kept, delivered once the crossing is up
   token being presented     delivered, not withdrawn                         dropped with the library fetch state
   image in progress         ``cut`` delivered after the presented token      no ``cut``, the library fetch is reset as well
   wrapper registers         WIR, sticky bits and results reset               kept, MGR_RESET set
   ========================  ===============================================  ==================================================

A ``cut`` is delivered after a wrapper reset when a ``sof`` has been presented
since the last ``cut`` or manager reset. A ``cut`` still waiting for the library
fetch is dropped by a manager reset. An image that ended complete before a
wrapper reset is therefore followed by a ``cut`` that the library fetch drops.

A manager reset loses at most the token being presented. The words behind it
are delivered after the reset, and the library fetch drops them until the
next ``sof``. MGR_RESET records the event, so a wrapper image is checked for
MGR_RESET and restarted with a ``sof`` when it is set.

12.7 Requests that meet
-----------------------

The outcome of wrapper requests that meet is listed below.

.. table:: Wrapper collisions

   =============================================  ==================================================
   Case                                           Outcome
   =============================================  ==================================================
   REG_ACCESS update with START while BUSY        refused, REFUSED set, the first access continues
   push while the FIFO is full                    refused, REFUSED set
   push while the crossing is down                refused, REFUSED set
   access while the crossing is down              waits with BUSY set, then performed
   wrapper and host APB requests                  arbitrated by the register file (section 4)
   STATUS clear and a new refusal                 never in one cycle, both are updates
   =============================================  ==================================================

13 Protocol models
==================

Two Murphi models check the claim protocol and the buffer handoff at the
smallest sizes at which requests collide (``make model``). Their results
are listed below.

.. table:: Protocol models

   ===============  ====================================================  ========  =======
   Model            Checks                                                States    Time
   ===============  ====================================================  ========  =======
   ``cist_claim``   one owner, no leak while granted, no withdrawn        268,974   4 s
                    VALID, no core reset with traffic owed, abort bound,
                    no deadlock, every abort ends
   ``cist_buffer``  no write to a bound buffer, one image per run,        349,006   7 s
                    counts exact, no deadlock
   ===============  ====================================================  ========  =======

Each rule of section 6.2 that goes beyond the first plan is switched off in
turn by a constant of the model, and ``make model`` checks that the model then
fails. The claim model has single-beat W bursts, one transaction per channel,
``RST_PULSE`` = 2, ``DRAIN_LIMIT`` = 3 and one INIT cycle, and leaves out error
responses and a chip reset during operation. The buffer model has two
clusters of two cores, three data flits an image and no epochs, need masks,
verdicts or retry queue. It shows that the free reports must be ignored until
one cycle after the rotate has come back to the head, plus one cycle for each
register on the report path.
