==============================================
Caloocan-IST test plan
==============================================

1 Verification approach
=======================

Caloocan-IST is verified at two levels. The hardest units have testbenches of
their own, and the whole block is tested as ``cist_top`` with one cluster.
Every test is self-checking. Expected values come from the transaction-level
reference model or from models written from the specification, and golden
signatures come from Spike commit logs compacted by the reference model. Every
test runs in the simulator and in Verilator on fixed seeds, with the bound
checkers of ``dv/chk`` enabled.

The checkers require PWDATA to stay stable through the wait states of a
write, and not of a read. The APB host of the top-level testbench drives a
new random PWDATA in the setup phase and in every wait state of a read, so
every read of every test covers this rule. The checkers also allow a reset of
one cycle. A check that looks one edge back starts only when that edge
sampled the reset high, and every multi-cycle check has the sampled reset in
its antecedent.

Line and branch coverage and the cover points of section 5 are measured in
Verilator, because the simulator counts no line or branch coverage. The cover
points are written in ``dv/cov/cist_cover.sv`` and bound to the units.

2 Tests
=======

The unit tests are listed below.

.. table:: Unit tests

   ===================  ========================================================================
   Test                 Checks
   ===================  ========================================================================
   ``unit-seq-fm``      sequencer and fault manager against stand-ins of the register file,
                        fetch and ring, with epochs, windows, retries, a full retry queue, the
                        log and the pass maps, and a close while a wrapper image is awaited
   ``unit-cluster``     ring stop, buffer states and bind counts, bank arbitration, scheduling,
                        verdict classes and quarantine, the active image retired at a close,
                        and QUAR_CLR held over a claim
   ``unit-core-slice``  isolation, drain, claim and abort, local steering, scratch and compactor
                        against a core model and a network model
   ``unit-regfile``     register map, access rules, wait states of the descriptor and pass map,
                        interrupt causes and the C register header
   ``unit-lib-fetch``   AXI bursts and credits, CRC-32C, read errors, illegal descriptors and a
                        manager reset with beats owed
   ``unit-ring-head``   image framing, need mask, commands and verdict intake
   ``unit-wrapper``     serial protocol, every instruction, the crossings, both resets and a
                        glitch on the register acknowledge
   ===================  ========================================================================

A full retry queue is tested in ``unit-seq-fm`` alone, in its phase
``retry_full`` (``+phase=retry_full`` runs it by itself). While both buffers
hold an image and the sequencer selects nothing, sixteen cores give first
failures on sixteen snippets. Software then clears two of the cores with
SUSPECT_CLR, and they fail two more snippets. The phase checks against the
reference model that these two are logged as FIRST and not queued, that no
RETRY_DROP is raised and that their pass bits stay clear. It then checks that
the sixteen retries are taken oldest first, that the two refused snippets are
fetched only when the rotation table reaches them, with the core still in the
need mask, and that a later pass and a later failure give TRANSIENT and
PERMANENT. The queue cannot fill at the top level, because the sequencer takes
a retry at every selection and so empties the queue as fast as the windows
fill it.

``unit-seq-fm`` also runs a second top, ``tb_seq_close``, in which the
sequencer and the fault manager work with the real library fetch, fed by a
stand-in of the wrapper crossing. Its thirteen cases reach a fetch that waits for
wrapper words, either as the first image of an epoch or as the snippet picked
again after a first image has run. The epoch is then closed by
CTRL.EPOCH_CLOSE, by a TEST_EN clear or by the deadline, before the ``sof``
or after a ``sof`` and five words. In three of the cases the ring head holds
ready low, so the close finds the first or the last word of the image offered,
and that word must stay offered until the ring takes it. The tester pushes the rest of the image
and the next epoch's image either when the close is requested or once it is
complete. Each case checks the items below.

- The close completes within 3000 cycles.
- The abandoned image ends bad with only the words taken before the close
  and the word offered at the close, and no token pushed after the close is
  taken.
- The descriptor keeps its status and is not written, IMAGE_BAD stays clear,
  and EPOCH_MISSED is set for the deadline alone.
- The previous pass map row holds the closed epoch's passes.
- The next epoch takes its image whole and ends it good.

The phase ``abandon`` of ``tb_seq_fm`` closes the epoch while the fetch of a
retried snippet is held. The retry must stay queued without RETRY_DROP or
IMAGE_BAD, and it must be the first image of the next epoch.

``unit-cluster`` leaves an image active over a close, with slot 0 still bound
and slot 1 never having run it, and then opens and closes fifteen empty
epochs. When the epoch with the closed image's tag opens, slot 1 must not
want or run that image, and the next image of the epoch must run. The steps
in ``cist_cluster_tb_quar.svh`` drive each slot's claim from its bind until
the agent is idle, and force a claim to stand for a fence claim. A check
fails whenever a slot's quarantine bit clears while it is claimed. The steps
are listed below.

- A suspect core that is quarantined by QUAR_SET and cleared during its run
  fails the run as PERMANENT, and is neither quarantined nor suspect after
  the release.
- A QUAR_CLR in the drain of a fence claim takes effect at its release.
- A QUAR_SET after a held QUAR_CLR wins.
- A SUSPECT_CLR during a run takes effect at once.

The acknowledge glitch step of ``unit-wrapper`` forces the manager state of
the register crossing to ACK across one wrck rising edge, between two clk
edges, while a read and a write refused with PSLVERR wait for their APB
transfers. A good read has left its result behind first. DONE must wait for
each transfer, and ERROR and the read data must be the access's own.

The top-level tests are listed below. All of them run with one cluster.

.. table:: Top-level tests

   =========================  ========================================================================
   Test                       Checks
   =========================  ========================================================================
   ``t_smoke``                one epoch end to end, reset values and access rules
   ``t_passthru``             job traffic through pass-through while testing runs
   ``t_axi_lat``              random library latency, R gaps and network latency
   ``t_img_errors``           CRC error, read error and illegal descriptors
   ``t_img_delivery``         a 4 KiB image from the library port to the cluster
   ``t_image_mid_epoch``      images that go bad in mid-epoch are never blamed on a core
   ``t_reset_first_cycle``    each reset alone in mid-traffic, and an access right after it
   ``t_resets``               manager reset in every claim state, and system reset
   ``t_abort``                job requests at every point of a claim, with two reset pulse widths
   ``t_abort_corners``        drain traffic, the drain limit and abort corner cases
   ``t_faults``               one permanent fault of each kind, release and retry
   ``t_fault_campaign``       permanent faults under job traffic
   ``t_transient``            a fault on one run passes on retry as TRANSIENT
   ``t_retry_bad``            a queued retry whose image goes bad is dropped
   ``t_log_full``             syndrome log overflow, with the oldest entries kept in order
   ``t_epochs``               epoch open, close, reopen and the pass maps
   ``t_rotation``             window rotation, buffer binding and need masks
   ``t_rotate_bind``          a grant first sampled in the cycle a rotate command reaches the
                              cluster, and one cycle before and after it
   ``t_wrapper_flow``         production test through the serial port alone
   ``t_wrapper_resets``       wrapper and manager resets alone, and their collisions, a wrapper
                              reset of four WRCK edges in an access, and a manager reset of one
                              cycle swept across a register write
   ``t_nowrapper``            the build with ``WRAPPER_EN = 0``
   ``t_close_wrapper_wait``   an epoch close while the library fetch waits for a wrapper image
   ``t_tag_wrap``             no run on an image of an earlier epoch when the epoch tag comes round
   ``t_quar_clr_claimed``     QUAR_CLR during a run, during the drain of a fence claim and held
                              across a manager reset
   ``t_cmd_latency``          latency of QUAR_SET, QUAR_CLR and SUSPECT_CLR
   ``t_short_resets``         chip and manager resets of one cycle with cores claimed, and chip
                              resets of one cycle under an APB write
   =========================  ========================================================================

The target measurements ``t_jobloss``, ``t_coverage`` and ``t_stretch`` run
for millions of cycles and are left out of the coverage run.
``t_cmd_latency`` also runs at 16 clusters (``make cmd-latency``), and so does
``t_short_resets`` (``make full-t_short_resets``).

``t_close_wrapper_wait`` takes its images from the wrapper with CTRL.IMG_SRC
set, one legal descriptor and a rotation of one entry. The first image of an
epoch is pushed and passed by every core, and the fetch then waits for the
next image. Four cases close the epoch: CTRL.EPOCH_CLOSE, a TEST_EN clear and
the deadline before the ``sof``, and CTRL.EPOCH_CLOSE after a ``sof`` and five
words. Each close must complete within 1000 cycles of its cause. The
descriptor must stay GOOD, IMAGE_BAD must stay clear, the deadline must set
EPOCH_MISSED, and no core may boot after the close. Words pushed after the
close must wait in the crossing, and the next epoch's fetch must drop them
before a fresh ``sof``. That image must end good and be passed by every core.

``t_tag_wrap`` streams a snippet in one epoch while the dispatcher holds off
one core's grant, so that core never runs it, and closes the epoch by
software. The snippet is then disabled, fifteen empty epochs follow, and the
epoch with the same tag rotates in another snippet. The held core is granted
and must run the new snippet but never the old one, whose row of the previous
pass map must stay empty. A second case brings the tag round twice under
EPOCH_AUTO with every descriptor disabled and the core free, and expects no
run and nothing logged. TEST_BASE and SCR_BASE are not moved between the
epochs, because the core model replays traces linked at the testbench's fixed
test base.

``t_quar_clr_claimed`` gives a core a stuck write-back bit, so it fails its
first snippet and is suspect. QUAR_SET and then QUAR_CLR are written while it
runs the next snippet. The failure must be logged as PERMANENT with the
QUARANTINE interrupt, eligibility must stay low while the core is granted, and
quarantine and suspect state must clear at the release. A second case writes
QUAR_CLR while a stalled network holds a fence claim in DRAIN, and the clear
must wait for that claim's release as well. Two more cases hold a QUAR_CLR for
a core in RUN and then reset the manager, for 200 cycles and for 4. The claim
must be aborted within 48 cycles, eligibility must rise only after grant has
been sampled low and no other core's eligibility may change in the reset.
The core must then read as not quarantined, and its next failure must be
logged FIRST.

``t_cmd_latency`` counts the edges from the completing edge of each QUAR_SET
and QUAR_CLR write to the change of ``disp_eligible_o``, for one core in each
of four clusters from the first to the last. The commands are written one at
a time and back to back on an idle ring, and again while a 4 KiB image with a
wrong CRC is streamed. Every latency must stay within ``NUM_CLUSTERS + 8``,
every read of QUAR_LO and QUAR_HI must agree with ``disp_eligible_o``, and
the fence claim of every QUAR_SET must run its course. The test prints the
worst latency of each command. SUSPECT_CLR is seen in the class it changes.
A core made suspect by a first failure is cleared, and it must be logged
FIRST again and then TRANSIENT, and never be quarantined.

``t_short_resets`` applies chip resets of one cycle with cores in RUN and in
INIT, with the dispatcher's grants falling within the reset cycle or at its
edge. Two more chip resets of one cycle meet an APB write to WINDOW_LEN in
its setup phase and in its access phase. The testbench's host is then reset
with the chip and drops the write. It also applies manager resets of one
cycle while a core is in INIT and a snippet buffer read port waits for its
grant. After each reset the outputs and registers must hold their reset
values and every claim must end. After a dropped write, VERSION and a
WINDOW_LEN written anew must read back as usual. The test ends with a full
epoch that every core passes.

``t_rotate_bind`` races the grant of two cores against a window rotation.
The dispatcher model holds every grant while the first window of an epoch is
open, so that cores 0 and 1 wait with their claim requests high. Two probes
are bound into the design. One sees the ring head take a rotate command, and
it is read on the falling clock edge before the head takes it. The other
records every rotation and every bind of the cluster, and counts the cycles
in which ``rotate`` and ``bind_any`` of ``cist_cluster_sched`` are both high,
the event of ``c_rotate_bind``. The first rotation of the epoch needs no
window timer and gives the latency from the head to the cluster (two cycles).
When the second rotate command is taken, the grants of both cores are driven
so that the block first samples them at that rotation plus an offset. Each
offset runs in an epoch of its own. The test fails when a grant, the last
bind or the count of binds in a rotate cycle is not where the offset puts it.

Core 0 runs fault-free and core 1 has a stuck write-back bit for this run
alone, so that the race gives one PASS and one FIRST verdict. The expected
outcome of each offset is listed below.

.. table:: Grant offsets of ``t_rotate_bind``

   ======  ============  ==================================  =============================================
   Offset  Bound buffer  Cover point                         Library port
   ======  ============  ==================================  =============================================
   -1      old           ``c_rotate_bound``                  next image read after both claims have ended
   0       old           ``c_rotate_bind``, counted once     next image read after both claims have ended
   +1      new           none                                not checked, the old buffer is free
   ======  ============  ==================================  =============================================

The core models check that code, boot address and template came from one
image, and a PASS on core 0 shows that the golden signature came from the
same image. Once both racers have released, and before any other core is
granted, the current pass rows of both snippets and the syndrome log are read
over APB and compared with the reference model. The row of the bound snippet
must hold core 0 alone, the other row must be empty, and the log must hold
exactly one FIRST entry, of core 1 on the bound snippet. The epoch is then
completed with every core released and checked as in the other tests. The
old buffer is observed at the library port, because the next image can only
be read once every standby buffer is free. On the fixed seed the first read
after the rotation came 11 cycles after the later of the two claim requests
fell at offsets -1 and 0, and 12 cycles after the rotation at offset +1.

The specification does not list a grant in the rotate cycle among the
collisions of its section 11. The outcome at offset 0 follows finding R1 of
the design review record, so the run is bound to the buffer that is active in
the grant cycle, which is still the old one.

3 Features
==========

Each feature of the specification is mapped below to the tests that check it
and to the cover points that show it was exercised. A feature without a cover
point is measured by line and branch coverage alone.

.. table:: Features

   ============================================  ============  ==================================  ====================================
   Feature                                       Section       Tests                               Cover points
   ============================================  ============  ==================================  ====================================
   register map and access rules                 4             ``unit-regfile``, ``t_smoke``       none
   descriptor check, fetch and CRC               4.3, 5        ``unit-lib-fetch``,                 ``cg_image.image_outcome``
                                                               ``t_img_errors``,
                                                               ``t_image_mid_epoch``
   bursts under DRAM latency                     5.3           ``unit-lib-fetch``, ``t_axi_lat``,  none
                                                               ``t_img_delivery``
   ring framing, commands and slots              10            ``unit-ring-head``,                 ``c_image_end_bad``
                                                               ``unit-cluster``,
                                                               ``t_img_delivery``
   claim handshake and run                       6.1, 6.2      ``unit-core-slice`` and every       ``c_claim_idle`` to
                                                               top-level test                      ``c_claim_fence``
   drain of presented traffic                    6.2           ``unit-core-slice``,                ``c_drain_traffic``,
                                                               ``t_abort_corners``,                ``c_drain_expired``,
                                                               ``t_passthru``                      ``c_grant_unwanted``
   abort and the 48-cycle return                 6.4           ``unit-core-slice``, ``t_abort``,   ``c_abort_grant`` to ``c_abort_end``
                                                               ``t_abort_corners``
   no transfer of a claimed core on the network  6.3           every top-level test, through the   none
                                                               network sink
   local windows and errant accesses             7.1           ``unit-core-slice``, ``t_faults``   ``cg_verdict.verdict_cause.errant``
   snippet buffer banks and scratch              7.2, 7.3      ``unit-cluster``,                   none
                                                               ``unit-core-slice``,
                                                               ``t_rotation``
   compactor and run end                         8.1 to 8.4    ``unit-core-slice``,                ``cg_verdict.verdict_cause``
                                                               ``ref-selftest``, ``t_smoke``
   classification and quarantine                 8.5, 6.5      ``unit-cluster``, ``t_faults``,     ``cg_verdict.verdict_class``,
                                                               ``t_fault_campaign``,               ``cg_failure``,
                                                               ``t_transient``,                    ``c_quar_by_verdict``,
                                                               ``t_quar_clr_claimed``,             ``c_quar_by_software``,
                                                               ``t_cmd_latency``                   ``c_quar_cleared``,
                                                                                                   ``c_grant_fence``
   epoch open and close                          9.1           ``unit-seq-fm``, ``t_epochs``,      ``c_close_complete``,
                                                               ``t_close_wrapper_wait``            ``c_close_deadline``,
                                                                                                   ``c_close_software``,
                                                                                                   ``c_ready_closed``
   windows, rotation and runnable images         9.1, 9.2      ``unit-seq-fm``, ``unit-cluster``,  ``c_rotate_unbound``,
                                                               ``t_rotation``, ``t_rotate_bind``,  ``c_rotate_bound``,
                                                               ``t_tag_wrap``                      ``c_rotate_bound3``,
                                                                                                   ``c_rotate_bind``, ``c_stale_guard``
   need bits cleared by the core's own passes    9.2           ``unit-cluster``,                   ``c_pass_drops_need``,
                                                               ``t_coverage``                      ``c_need_masked``
   retry queue                                   9.3           ``unit-seq-fm``, ``t_faults``,      ``c_retry_queued``,
                                                               ``t_retry_bad``, ``t_transient``    ``c_retry_full``, ``c_retry_drop``
   syndrome log                                  9.3           ``unit-seq-fm``, ``t_log_full``     ``c_log_write``, ``c_log_overflow``
   verdicts of another epoch dropped             9.3           ``unit-seq-fm``                     ``c_stale_verdict``
   chip reset                                    3             ``t_resets``,                       none
                                                               ``t_reset_first_cycle``,
                                                               ``t_short_resets``
   manager reset alone                           3             ``t_resets``,                       ``c_mgr_reset_claimed``,
                                                               ``t_reset_first_cycle``,            ``c_fetch_mgr_reset``
                                                               ``t_short_resets``,
                                                               ``unit-lib-fetch``
   wrapper register access                       12.1 to 12.4  ``unit-wrapper``,                   ``cg_wrapper.wrapper_instruction``,
                                                               ``t_wrapper_flow``,                 ``c_access_refused``
                                                               ``t_wrapper_resets``
   wrapper images and crossing resets            12.5, 12.6    ``unit-wrapper``,                   ``c_push_refused``, ``c_wrap_good``,
                                                               ``t_wrapper_flow``,                 ``c_wrap_crc_err``, ``c_wrap_cut``
                                                               ``t_wrapper_resets``,
                                                               ``t_close_wrapper_wait``
   build without the wrapper                     12            ``t_nowrapper`` and ``make lint``   none
   ============================================  ============  ==================================  ====================================

4 Corner cases
==============

The corner cases named in the requirements and the collisions of section 11
of the specification are mapped below to their tests and cover points.

.. table:: Corner cases

   ==============================================  ==================================  ========================================
   Case                                            Tests                               Cover point
   ==============================================  ==================================  ========================================
   a job arrives in the cycle a claim is granted   ``t_abort``, ``t_abort_corners``,   ``c_abort_grant``
                                                   ``unit-core-slice``
   a window rotates with three cores mid-snippet   ``t_rotation``, ``t_smoke``,        ``c_rotate_bound3``
                                                   ``unit-cluster``
   a CRC failure or AXI error on an image          ``t_img_errors``,                   ``cg_image.image_outcome.crc_err``,
                                                   ``t_image_mid_epoch``               ``cg_image.image_outcome.axi_err``
   a transient mismatch passes on retry            ``t_transient``, ``unit-cluster``   ``cg_verdict.verdict_class.transient``
   the manager is reset with cores claimed         ``t_resets``,                       ``c_mgr_reset_claimed``
                                                   ``t_reset_first_cycle``
   a job request in the last cycle of RUN          ``t_abort``, ``unit-core-slice``    ``c_abort_run_last``
   a job request in END                            ``t_abort_corners``, ``t_resets``   ``c_abort_end``
   a grant after the request lost its reason       ``t_epochs``, ``t_resets``          ``c_grant_unwanted``
   a bind in the cycle of the rotate command       ``t_rotate_bind``                   ``c_rotate_bind``
   a first failure finds the retry queue full      ``unit-seq-fm``                     ``c_retry_full``
   a queued retry whose image has gone bad         ``t_retry_bad``, ``t_faults``       ``c_retry_drop``
   free reports before a rotate comes back         every top-level test                ``c_stale_guard``
   a drain that outlasts DRAIN_LIMIT               ``t_abort_corners``                 ``c_drain_expired``
   software and verdict quarantine in one cycle    none yet                            none yet
   a grant in the cycle of the close command       none yet                            none yet
   QUAR_CLR while the core is claimed              ``t_quar_clr_claimed``,             none
                                                   ``unit-cluster``
   QUAR_SET while a QUAR_CLR is held               ``unit-cluster``                    none
   SUSPECT_CLR while the core is claimed           ``unit-cluster``                    none
   a close while the fetch waits for the wrapper   ``t_close_wrapper_wait``,           none
                                                   ``unit-seq-fm``
   the epoch tag comes round to an image left      ``t_tag_wrap``, ``unit-cluster``    none
   active over a close
   a chip or manager reset of one cycle            ``t_short_resets``,                 none
                                                   ``t_wrapper_resets``
   ==============================================  ==================================  ========================================

5 Cover points
==============

The cover points are listed below by unit. A cover property counts every
cycle in which it holds, summed over all instances, and every covergroup bin
and cross cell must be hit.

.. table:: Cover points

   ========================  ======================  ==============================================================
   Name                      Unit                    Event
   ========================  ======================  ==============================================================
   ``c_claim_request``       ``cist_core_iso``       REQUEST is entered, and likewise ``c_claim_drain``,
                                                     ``c_claim_init``, ``c_claim_run``, ``c_claim_end``,
                                                     ``c_claim_abort``, ``c_claim_release``, ``c_claim_hold`` and
                                                     ``c_claim_fence`` for their states
   ``c_claim_idle``          ``cist_core_iso``       IDLE is reached from RELEASE
   ``c_abort_grant``         ``cist_core_iso``       abort in the grant cycle
   ``c_abort_drain``         ``cist_core_iso``       abort in DRAIN, and likewise ``c_abort_init``, ``c_abort_run``
                                                     and ``c_abort_end``
   ``c_abort_run_last``      ``cist_core_iso``       abort in the cycle the run completes
   ``c_grant_unwanted``      ``cist_core_iso``       grant for a core that no longer needs the snippet
   ``c_grant_fence``         ``cist_core_iso``       grant of a fence claim
   ``c_drain_traffic``       ``cist_core_iso``       DRAIN with a request held from the grant cycle
   ``c_drain_expired``       ``cist_core_iso``       the drain limit ends DRAIN
   ``c_mgr_reset_claimed``   ``cist_core_iso``       a manager reset aborts a core in DRAIN, INIT or RUN
   ``c_rotate_unbound``      ``cist_cluster_sched``  rotation with no core bound to the active buffer
   ``c_rotate_bound``        ``cist_cluster_sched``  rotation with at least one core bound
   ``c_rotate_bound3``       ``cist_cluster_sched``  rotation with three or more cores bound
   ``c_rotate_bind``         ``cist_cluster_sched``  a bind in the rotate cycle
   ``c_ready_closed``        ``cist_cluster_sched``  an epoch close frees a ready buffer
   ``c_image_end_bad``       ``cist_cluster_sched``  a filling buffer receives a bad end marker
   ``c_pass_drops_need``     ``cist_cluster_sched``  a pass on the retiring buffer clears an active need bit
   ``c_need_masked``         ``cist_cluster_sched``  a need mask arrives after a pass and has a bit cleared
   ``cg_verdict``            ``cist_verdict``        one bin per verdict class and one per cause
   ``cg_failure``            ``cist_verdict``        FIRST and PERMANENT crossed with MISMATCH, HANG and ERRANT
   ``c_quar_by_verdict``     ``cist_verdict``        a PERMANENT verdict quarantines the core
   ``c_quar_by_software``    ``cist_verdict``        QUAR_SET quarantines the core
   ``c_quar_cleared``        ``cist_verdict``        QUAR_CLR releases a quarantined core
   ``c_stale_guard``         ``cist_sequencer``      every cluster reports free while a command is still tracked
   ``c_retry_drop``          ``cist_sequencer``      a queued retry is dropped
   ``c_close_complete``      ``cist_sequencer``      an epoch closes complete, and likewise ``c_close_deadline``
                                                     and ``c_close_software``
   ``c_log_write``           ``cist_fault_mgr``      an entry is written to the syndrome log
   ``c_log_overflow``        ``cist_fault_mgr``      an entry is lost to a full log
   ``c_retry_queued``        ``cist_fault_mgr``      a first failure is queued for retry
   ``c_retry_full``          ``cist_fault_mgr``      the retry queue is full
   ``c_stale_verdict``       ``cist_fault_mgr``      a verdict of another epoch is dropped
   ``cg_image``              ``cist_lib_fetch``      one bin per outcome, GOOD, CRC_ERR, AXI_ERR and BAD_DESC
   ``c_wrap_good``           ``cist_lib_fetch``      a wrapper image ends good, and ``c_wrap_crc_err`` and
                                                     ``c_wrap_cut`` for a CRC error and a cut
   ``c_fetch_mgr_reset``     ``cist_lib_fetch``      a manager reset during a library fetch
   ``cg_wrapper``            ``cist_wrapper_tap``    an update under each instruction and under an unused code
   ``c_access_refused``      ``cist_wrapper_tap``    a register access is refused while busy
   ``c_push_refused``        ``cist_wrapper_tap``    an image push is refused
   ========================  ======================  ==============================================================

6 Coverage measurement
======================

6.1 Goal and method
-------------------

The goal is 90% of the lines and 90% of the branches of ``rtl/``, every
exclusion with a reason, and every cover point of section 5 hit. Testbench,
checker and macro model code is not instrumented.

``make coverage`` builds the unit tests and the top-level tests of section 2
with ``--coverage-line --coverage-user`` into ``build/cov``, runs them, merges
the data with ``verilator_coverage`` and checks the figures with
``dv/cov/cov_report.py``. It fails through ``scripts/check.sh`` when a build or
a run fails, when either figure is below 90%, when an exclusion no longer
matches its source, or when a cover point is not hit. A failed run writes no
coverage data, so the figures then show what the other runs reached.

The figures are counted per source point and merged over instances,
parameter sets and runs. A line is covered when a point that spans it was hit,
as in the lcov view of ``verilator_coverage --write-info``. The branches are
the arms of every ``if``, every ``?:`` and every case item.

The outputs are listed below.

.. table:: Coverage outputs

   ==================  ============================================================
   File in build/cov   Contents
   ==================  ============================================================
   ``summary.txt``     figures per file and in total, missed cover points,
                       uncovered lines and branch arms
   ``holes.txt``       uncovered lines and branch arms alone
   ``merged.dat``      merged coverage data
   ``merged.info``     the same in lcov form
   ``annotated/``      annotated sources
   ``logs/``           build and run log of every test
   ==================  ============================================================

6.2 Exclusions
--------------

Exclusions are kept in ``dv/cov/exclusions.txt``, one record each with a
reason. A record gives the file and the text of its first line (``from``),
which can be searched after another line (``after``) and extended to a last
line (``to``). Every point that starts in that range is dropped, or with
``arm`` only the points of one kind (``cond_then``, ``cond_else``, ``if``,
``else`` or ``case``). Records are matched by text rather than line number, so
they follow the RTL as it changes, and a record whose text is gone fails the
check. The kinds of exclusion are listed below.

.. table:: Exclusion kinds

   ========================================  ========  ==================================================
   Kind                                      Records   Reason
   ========================================  ========  ==================================================
   elaboration-time functions                2         the CRC-32C matrix is built before time zero
   default arms of complete state decodes    7         the state registers hold only enum values
   counter saturation                        1         needs one epoch of 2^32 - 1 cycles
   inputs outside the interface rules        3         reserved header word, AXI size above the port
                                                       width, template over 1024 bytes
   ========================================  ========  ==================================================

7 Results
=========

The ``make coverage`` run of the release gave the figures below. Every file not listed
is at 100% of its lines and branches.

.. table:: Coverage figures

   ==================================  =====================  =====================
   File                                Lines                  Branches
   ==================================  =====================  =====================
   ``rtl/global/cist_sequencer.sv``    312 of 314 (99.4%)     111 of 114 (97.4%)
   ``rtl/core/cist_core_steer_wr.sv``  76 of 76 (100%)        41 of 42 (97.6%)
   ``rtl/core/cist_misr.sv``           62 of 62 (100%)        13 of 14 (92.9%)
   total of ``rtl/``                   2049 of 2051 (99.9%)   922 of 927 (99.5%)
   ==================================  =====================  =====================

The open holes are listed below with the test that would close each.

.. table:: Coverage holes

   ============================================  ==============================================================
   Hole                                          Test that would close it
   ============================================  ==============================================================
   sequencer waits for the command slot          a software QUAR_SET or SUSPECT_CLR written just before an
                                                 open, a rotation or a close, so that its command holds the
                                                 slot in OPEN_CMD, ROTATE or CLOSE_CMD
   close request seen in REFRESH                 ``CTRL.EPOCH_CLOSE`` written while the sequencer waits for
                                                 the need mask of the next image
   merged partial write denied the scratch RAM   a partial-strobe store to scratch while the same core loads
                                                 from scratch
   cycle count saturation in the compactor       a core slice run that hangs at the largest cycle limit of
                                                 4,194,303 cycles
   ============================================  ==============================================================

Every run passed, and all 77 cover points were hit.
