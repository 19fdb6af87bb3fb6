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

.. table:: First review findings

   ====  ======================================================  ========  ======================================================  ==========================================
   Id    Failing case                                            Severity  Fix                                                     Covered by
   ====  ======================================================  ========  ======================================================  ==========================================
   R1    A core is granted and still draining or initialising    high      The run binds to the active buffer in its grant cycle   ``make model`` (cist_buffer),
         when the window rotates. The old buffer does not count            and stays counted until release or abort. Header,       ``unit-cluster`` (retiring buffer kept
         it, reports free and is refilled, or the run takes                code and template come from the bound buffer.           until unbind)
         code, header and template from different snippets.
   R2    The last AW or AR of a job is presented but not         high      Requests presented in the grant cycle are drain          ``make model`` (cist_claim,
         accepted when grant rises. Holding it withdraws VALID             traffic and are forwarded. So are W beats presented      DRAIN_PRESENTED, W_IN_GRANT_CYCLE,
         and the core reset loses the job's store.                         then and an AW whose W the network already took.        AW_FOR_TAKEN_W), ``unit-core-slice``
   R3    At the end of a run the core leaves reset in             medium    Request falls first. The core stays in reset with its   ``make model`` (GATE_TO_GRANT),
         pass-through while grant is still high, and its boot              ports gated until grant is sampled low.                ``unit-core-slice``
         fetch reaches the network.
   R4    At the second swap the current bitmap still holds an    high      Opening an epoch clears the new current map before any  ``unit-seq-fm`` (open clears the map,
         older epoch's passes, every need mask is empty and                need mask is read. Verdicts wait in the intake.         reset clear)
         the epoch closes with no runs.
   R5    After an automatic reopen the clusters still hold the   medium    Runs start only on an image whose tag is the open       ``unit-seq-fm`` (first image rotates at
         old epoch's image, and its verdicts arrive for a                  epoch's. Opening streams a fresh image and rotates      once), ``unit-cluster`` (want needs the
         closed epoch.                                                     without waiting for the window timer. A ready image     tag)
                                                                           left at the close is freed.
   R6    A retry whose image has gone bad or been disabled is    high      The retry head gets the enabled-and-good check. A       ``unit-seq-fm`` (retry dropped with
         fetched forever and no rotation happens again.                    failing retry, or one whose image ends bad, is          RETRY_DROP)
                                                                           dropped.
   R7    WRSTN pulses mid-image and resets only the write        medium    Each reset is synchronised to the other side, both      ``unit-wrapper`` (each reset alone
         pointer of the image FIFO, so the reader takes stale              sides stay in reset until both have ended, refused      mid-image, power-up)
         words. A manager reset alone replays consumed words.              pushes set a sticky bit, wrapper images carry a start
                                                                           marker and a cut image ends bad.
   R8    A verdict needs 143 bits or more and does not fit two   medium    One flit carries the signature, the other the           ``unit-cluster``, ``unit-ring-head``,
         64-bit flits.                                                     metadata with counts saturated to 20 and 22 bits.       ``ref-selftest`` (metadata packing)
   R9    Four 64-bit banks give four words a cycle, equal to     medium    Two 64 x 256 banks per buffer and a 32-byte line        ``unit-cluster`` (grant within 8
         the fetch demand of four dual-retire cores, so                    buffer per port give eight words a cycle.               cycles). The stretch measurement is not
         contended runs stretch and trip a tight cycle limit.                                                                      built yet.
   ====  ======================================================  ========  ======================================================  ==========================================

3 Second review
===============

The cases of the second review are listed below.

.. table:: Second review cases

   ====  ======================================================  ========  ======================================================  ==========================================
   Id    Failing case                                            Severity  Fix                                                     Covered by
   ====  ======================================================  ========  ======================================================  ==========================================
   S1    A 1,040-byte image without template. A healthy core     high      Reads outside the image and scratch windows return      ``unit-core-slice``, snippet
         prefetches the line past the image end, the read is               zeros with OKAY and do not end the run. Only writes     ``image_end``
         taken as errant and the core is quarantined.                      outside scratch are errant.
   S2    A manager reset with four bursts outstanding clears     high      The AR holding register and the count of owed beats     ``unit-lib-fetch`` (manager reset with
         the fetch's count. Old beats are taken as the next                sit in the core domain. Old beats are discarded and a   beats owed and an AR held)
         image and a good descriptor is marked bad, and a                  presented AR completes before a new one.
         presented AR is withdrawn.
   S3    After a rotate, a cluster that has not seen it yet      high      Free reports are ignored until the rotate is back at    ``make model`` (cist_buffer,
         still reports the old ready buffer free, and the next             the head and every report has been refreshed. A         REFRESH_CYCLES), ``unit-seq-fm``
         image overwrites the buffer of a running core.                    standby is reported free only when empty.               (late report)
   S4    An abort during drain waits for the forwarded traffic,  high      An abort in the grant cycle or in drain lowers request  ``make model`` (RELEASE_ON_ABORT),
         which the network may hold for 80 cycles, breaking                at once without a reset. The traffic completes on its   ``unit-core-slice`` (worst abort)
         the 48-cycle bound.                                               normal path and new requests wait for grant low.
   S5    At power-up with wrck stopped the wrapper is never      medium    The clock side ignores wrapper register requests while  ``unit-wrapper`` (power-up from a random
         reset, and a request flop that powers up high                     the synchronised WRSTN is low. WRSTN stays low in       state)
         performs a random register write.                                 service.
   S6    A wrapper reset clears the write pointer while the      medium    The write pointer is cleared only after the manager     ``unit-wrapper`` (fast wrck, each reset
         manager side is reading, and the reader replays an                side confirms that it holds its read pointer.           alone mid-image)
         old word. Found while testing the R7 fix.
   S7    A drain that reaches DRAIN_LIMIT ends in RELEASE with   high      A drain that reaches the limit ends as an abort in      ``make model`` (LIMIT_KEEPS_CORE),
         the core in reset, withdrawing a presented VALID.                 drain does, without a reset. Found by the claim model.  ``unit-core-slice`` (drain limit)
   ====  ======================================================  ========  ======================================================  ==========================================
