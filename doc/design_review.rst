==============================================
Caloocan-IST design review record
==============================================

1 Scope
=======

The architecture was reviewed twice before design work, each time by readers
who had no part in it and got only the requirements and the plan. They worked
concrete cases through the plan (operations that meet on the same state, full
queues, errors and resets in mid-operation) and recomputed its budgets. Each
finding below gives the failing case, its severity, the fix now in the design
and the test or run that covers it. A finding whose cover is not yet built
says so.

The budget check recomputed and confirmed these figures: the 48-cycle return,
about 531 cycles for a 4 KiB image to reach every cluster, four outstanding
bursts against 50 cycles of DRAM latency, the CRC-32C and MISR folds within
one 3.0 ns stage, and job loss at 70% load below 0.26% even if every job
waited 48 cycles.

2 First review
==============

The findings of the first review are listed below.

.. list-table:: First review findings
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A core is granted and still draining or initialising when the window rotates. The old buffer does not count it, reports free and is refilled, or the run takes code, header and template from different snippets.
     - high
     - The run binds to the active buffer in its grant cycle and stays counted until release or abort. Header, code and template come from the bound buffer.
     - ``make model`` (cist_buffer), ``unit-cluster``, ``t_rotation`` (a core draining and one in INIT at the rotation), ``t_rotate_bind`` (grant first sampled in the cycle the rotate command reaches the cluster, and one cycle before and after it)
   * - R2
     - The last AW or AR of a job is presented but not accepted when grant rises. Holding it withdraws VALID and the core reset loses the job's store.
     - high
     - Requests presented in the grant cycle are drain traffic and are forwarded. So are W beats presented then and an AW whose W the network already took.
     - ``make model`` (cist_claim), ``unit-core-slice``, ``t_abort_corners`` (claim_drain_presented_ar, claim_w_before_aw, claim_w_taken_ahead), formal ``core-iso``
   * - R3
     - At the end of a run the core leaves reset in pass-through while grant is still high, and its boot fetch reaches the network.
     - medium
     - Request falls first. The core stays in reset with its ports gated until grant is sampled low.
     - ``make model`` (GATE_TO_GRANT), ``unit-core-slice``, ``t_abort_corners`` (claim_release_grant_high)
   * - R4
     - At the second swap the current bitmap still holds an older epoch's passes, every need mask is empty and the epoch closes with no runs.
     - high
     - Opening an epoch clears the new current map before any need mask is read. Verdicts wait in the intake.
     - ``unit-seq-fm``, ``t_epochs`` (map reads zero at every open, three swaps)
   * - R5
     - After an automatic reopen the clusters still hold the old epoch's image, and its verdicts arrive for a closed epoch.
     - medium
     - Runs start only on an image whose tag is the open epoch's. Opening streams a fresh image and rotates without waiting for the window timer. A ready image of an old epoch is freed at the close or the next open.
     - ``unit-seq-fm``, ``unit-cluster``, ``t_epochs`` (every run's image fetched after its epoch began)
   * - R6
     - A retry whose image has gone bad or been disabled is fetched forever and no rotation happens again.
     - high
     - The retry head gets the enabled-and-good check. A failing retry, or one whose image ends bad, is dropped.
     - ``unit-seq-fm``, ``t_retry_bad``
   * - R7
     - WRSTN pulses mid-image and resets only the write pointer of the image FIFO, so the reader takes stale words. A manager reset alone replays consumed words.
     - medium
     - Each reset is synchronised to the other side, both sides stay in reset until both have ended, refused pushes set a sticky bit, wrapper images carry a start marker and a cut image ends bad.
     - ``unit-wrapper``, ``t_wrapper_resets``, formal ``async-fifo``
   * - R8
     - A verdict needs 143 bits or more and does not fit two 64-bit flits.
     - medium
     - One flit carries the signature, the other the metadata with counts saturated to 20 and 22 bits.
     - ``unit-cluster``, ``unit-ring-head``, ``ref-selftest``, formal ``ring-head``
   * - R9
     - Four 64-bit banks give four words a cycle, equal to the fetch demand of four dual-retire cores, so contended runs stretch and trip a tight cycle limit.
     - medium
     - Two 64 x 256 banks per buffer and a 32-byte line buffer per port give eight words a cycle.
     - ``unit-cluster`` (grant within 8 cycles), ``make stretch`` (1.004 overall, 1.010 worst snippet)

3 Second review
===============

The cases of the second review, and the faults that the models, the formal
proofs and the tests found later, are listed below.

.. list-table:: Second review and later findings
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A 1,040-byte image without template. A healthy core fetches the line past the image end, the read is taken as errant and the core is quarantined.
     - high
     - Reads outside the image and scratch windows return zeros with OKAY and do not end the run. Only writes outside scratch are errant.
     - every top-level test: snippet ``image_end`` is 1,040 bytes and the core model fetches 32-byte lines, so its last line reads past the end, and it passes
   * - S2
     - A manager reset with four bursts outstanding clears the fetch's count. Old beats are taken as the next image, a good descriptor is marked bad, and a presented AR is withdrawn.
     - high
     - The AR holding register and the count of owed beats sit in the core domain. Old beats are discarded and a presented AR completes before a new one.
     - ``unit-lib-fetch`` (manager resets with beats owed and an AR held)
   * - S3
     - After a rotate, a cluster that has not seen it yet still reports the old ready buffer free, and the next image overwrites the buffer of a running core.
     - high
     - Free reports are ignored until the rotate is back at the head and every report has been refreshed. A standby is reported free only when empty.
     - ``make model`` (cist_buffer), ``unit-seq-fm``, ``t_rotation`` (buf_stale_report)
   * - S4
     - An abort during drain waits for the forwarded traffic, which the network may hold for 80 cycles, breaking the 48-cycle bound.
     - high
     - An abort in the grant cycle or in drain lowers request at once without a reset. The traffic completes on its normal path and new requests wait for grant low.
     - ``make model``, ``t_abort_corners`` (claim_abort_grant_ar), formal ``core-iso``
   * - S5
     - At power-up with wrck stopped the wrapper is never reset, and a request flop that powers up high performs a random register write.
     - medium
     - The clock side ignores wrapper register requests while the synchronised WRSTN is low. WRSTN stays low in service.
     - ``unit-wrapper`` (power-up from a random state)
   * - S6
     - A wrapper reset clears the write pointer while the manager side is reading, and the reader replays an old word. Found while testing the R7 fix.
     - medium
     - The write pointer is cleared only after the manager side confirms that it holds its read pointer.
     - ``unit-wrapper`` (fast wrck, each reset alone mid-image)
   * - S7
     - A drain that reaches DRAIN_LIMIT ends in RELEASE with the core in reset, withdrawing a presented VALID. Found by the claim model.
     - high
     - A drain that reaches the limit ends as an abort in drain does, without a reset.
     - ``make model`` (LIMIT_KEEPS_CORE), ``t_abort_corners`` (claim_drain_limit)
   * - S8
     - A deadline or software close that comes while an image streams is held until the stream ends, so cores are claimed for about 280 cycles after the close. Found by ``t_epochs``.
     - medium
     - The close is broadcast at once, and the deadline counts from the open request.
     - ``t_epochs``, ``unit-seq-fm``
   * - S9
     - With RST_PULSE of 1, an abort in END waits for the verdict to be classified and lowers request one cycle later than RST_PULSE + 1. Found by the formal proof.
     - low
     - The bound for an abort in END is max(RST_PULSE, 2) + 1 cycles, well inside 48.
     - formal ``core-iso-pulse1``
   * - S10
     - Late in an epoch one snippet is in both buffers of a cluster. A core passes it on the retiring buffer after the need mask of the active one was read, or its pass is still on the ring when the mask is read, and it runs the snippet again. The run adds no coverage and holds its buffer, which delays the next image. Found by comparing ``make coverage-target`` with the stochastic model. At 16 clusters the run gave 1,026 pass verdicts for 1,024 pairs, one repeat each way.
     - low
     - A PASS or TRANSIENT verdict clears the core's need bit in any buffer with the same snippet and tag. The cluster holds each core's last such verdict until the next epoch open, and clears the bit in a need mask that arrives later.
     - ``unit-cluster`` (a pass during the next window of its snippet, a pass before the need flit, a failure that keeps the bit, an epoch open), assertion ``a_want_passed``, ``c_pass_drops_need``, ``c_need_masked``, ``make coverage-target``
   * - S11
     - A manager reset comes just after a clear of the wrapper crossing and is released by the confirmation of that clear. The wrapper side misses the short reset, pushes, and then clears its write pointer for the reset while the reader runs. The reader sees the pointer step back and hands the library fetch a slot that was never written. Found by a formal check of token order on free clocks.
     - high
     - The handshake no longer moves a FIFO pointer. Only a wrapper reset returns the pointers to zero. The reader samples ``wrst_ni`` on the same edges as the write pointer, holds its pointer at zero and takes no word while that sample is low, and the reset must span four ``clk_i`` edges. A manager reset stops the reader and keeps the words in the FIFO. Token order is proved by k-induction.
     - formal ``wrapper-cdc-pointer`` (proved), ``wrapper-cdc-order`` (proved), ``formal-sva-wrapper`` (``a_token_pushed``, ``a_release_safe`` and the invariants of the order proof on ``unit-wrapper``), ``unit-wrapper``

4 Logic BIST and scan-compression subsystem
===========================================

The plan of the subsystem was reviewed before design work by a reader who
had no part in it and got only the requirements and the plan. The reader
worked operations that meet on the same state, limits, errors, mode changes
and resets through the plan and recomputed its budgets. The budgets held:
about 35 cycles for the release against 48, the pattern time at a shift
divider of one, 17 header beats at the default size, one beat per cycle with
an output FIFO of about six entries, and every datapath stage within 3.0 ns.
The findings are listed below with the fix now in the design and what covers
each.

.. list-table:: Subsystem review findings
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - An abort is sampled in the cycle the system raises grant. Request falls and the system resumes work, but the subsystem has taken the grant and isolates, stops and resets the partition under live traffic.
     - high
     - Request may fall before grant. A grant sampled as request falls, or later while request is low, is ignored and awaited low. A release before the first test pulse skips the settle time and the reset.
     - ``make model`` (cist_lbist_own, variant late-grant), ``unit-lbist-own``, ``t_lbist_abort`` (abort at the grant edge), ``t_lbist_resets`` (``rst_ni`` at the grant edge), ``t_cmp_abort_phases`` (grant raised as request falls), formal ``lbist-own-c1d1``, ``-c4d1``, ``-c4d2`` (proved) and ``lbist-own-cover`` (grant ignored at an abort reached)
   * - L2
     - LBIST runs on one core while its neighbours run jobs. Inputs change between runs, capture pulses load cells fed by them, and a fault-free partition fails with a different signature each run.
     - high
     - Isolation clamps the partition's inputs as well as its outputs, to constants that the specification lists.
     - every top-level test: the system model drives live inputs whenever isolation is low and the capture function reads them, so a capture without isolation changes the signature. ``make model`` (no live traffic on an isolated partition), formal ``lbist-own-c1d1``, ``-c4d1``, ``-c4d2`` (no test pulse unless granted and isolated, proved)
   * - L3
     - Test points are enabled from a register while the partition still runs jobs, or stay enabled after the release.
     - high
     - The enable is the register bit only while the partition is owned and no release is in progress. It rises after isolation and before scan enable and falls with scan enable.
     - port checker ``cist_lbist_top_chk`` in every top-level test, ``unit-lbist-own``, ``t_lbist_release``, formal ``lbist-own-c1d1``, ``-c4d1``, ``-c4d2`` (test point enable only while owned, proved) and ``formal-sva-lbist-own-*`` on five top-level tests
   * - L4
     - ``rst_ni`` during a shift clears the settle time and reset width, so the release clocks arrive while scan enable settles. A START just after the release runs while the old grant is still high.
     - high
     - Settle time and reset width are copied into the partition domain at START. The partition is reported free only after grant has been sampled low, and START is refused until then.
     - ``t_lbist_resets`` (``rst_ni`` mid-shift and mid-train at settle 15 and width 16), ``t_lbist_registers`` (START with the old grant high), ``make model`` (variants old-grant and early-free), ``unit-lbist-own``, formal ``lbist-own-c1d1``, ``-c4d1``, ``-c4d2`` (release within 48 cycles at every settle time and reset width, proved)
   * - L5
     - A compression run is aborted with the output FIFO full. The tester restarts, but its first output beats belong to the old run and its first input beats are taken as the new header, so every pattern miscompares.
     - medium
     - An abort or revoke flushes the pipeline and the output FIFO with ready and valid low meanwhile, and START is refused until the flush is done.
     - ``t_cmp_abort`` (abort with the output FIFO full, then an aligned run), ``t_cmp_abort_phases`` (abort in every phase), stream port checker, formal ``lbist-stream-flush``, ``-order`` and ``-reserve`` (proved) and ``formal-sva-lbist-stream`` on four stream tests
   * - L6
     - A 4,095-cell chain with its boundary cells needs 4,097 pulses, and a bypass chain of 16 such chains 65,552, more than a 12-bit counter holds.
     - medium
     - Counters are sized for the longest bypass chain.
     - ``t_byp_long`` (CHAIN_LEN 4,095, 65,552 pulses a load)
   * - L7
     - The abort bit sits in the register that holds the mode, which is locked while busy, so an abort of a stalled compression run is refused.
     - low
     - START and ABORT are in the command register, which is never locked.
     - ``t_lbist_registers``, ``unit-lbist-regfile``, ``t_cmp_abort``
