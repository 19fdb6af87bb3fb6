==========================================================
Caloocan-IST logic BIST subsystem test plan
==========================================================

1 Verification approach
=======================

The logic BIST and scan-compression subsystem (``cist_lbist_top``) is tested
at its ports. The harness connects it to a partition model, a system model,
an APB host and a tester, and every expected value comes from the
transaction-level reference model, which is written from the interface
specification alone. Golden signatures are the model's, never the design's.

Every test is self-checking and runs in the simulator and in Verilator on a
fixed seed, with the unit checkers of the design and the port checker of
section 2.5 bound. A test ends with the line ``PASS <name>`` or
``FAIL <name>``, and a failed assertion fails the run. Verilator builds start
every flop from a random value (``--x-initial unique`` with
``+verilator+rand+reset+2``). The simulator starts the design from unknown
values, and the reset test also from a random two-state start.

2 Testbench
===========

2.1 Harness
-----------

The harness ``cist_lbist_tb_top`` holds the design, a 3.0 ns clock, both
resets, the models below and the port checker. Each test is a top module
``t_lbist_<name>`` that instantiates the harness as ``tb`` (with other
parameters where it needs them), calls ``tb.begin_test`` and drives the run
through the environment ``tb.env``. The compression and bypass tests follow
the same scheme.

Every input driven by the testbench changes at the falling edge of
``clk_i``. Outputs are sampled a quarter period later, so the values seen
are the ones that the next rising edge samples. The port trace keeps one
record per rising edge with the sampled ownership outputs, grant, clock
enables, ``irq_o`` and the partition clock pulses that coincide with that
edge. Timing checks compare this trace with the cycle formulas of the
specification.

The environment classes are listed below.

.. table:: Environment classes

   =========================  ================================================================
   Class                      Job
   =========================  ================================================================
   ``cist_lbist_tb_apb``      APB4 host, checks PSLVERR of every access and zero wait states
                              outside a reset
   ``cist_lbist_tb_run_cfg``  settings of one run, chain lengths and faults
   ``cist_lbist_tb_trace``    one record per clock edge of the ownership ports and pulses
   ``cist_lbist_tb_env``      programs, starts, aborts and checks runs against the model
   ``cist_lbist_tb_tester``   stream port tester (compression and bypass)
   =========================  ================================================================

2.2 Partition model
-------------------

The partition has ``NUM_CHAINS`` chains, and chain ``c`` belongs to domain
``c mod NUM_DOMAINS``. Each chain has its own length ``len[c]`` of at most
``L``, set by the test, and at least chain 1 is shorter than ``L`` in every
run with ``L`` above 1. Cell 0 sits next to ``scan_in_o[c]`` and cell
``len[c] - 1`` drives ``scan_out_i[c]``. A chain is a circular buffer with a
head index, so a shift costs one write per chain and the bypass loads of
65,552 pulses stay fast.

A domain acts on every rising edge of its ``part_clk_o[d]``. With
``part_rst_no`` or ``sys_rst_ni`` low in the cycle before the edge, every
cell of the domain takes its reset value. Otherwise, with ``scan_en_o`` high
in the cycle before, the chains of the domain shift (cell 0 takes
``scan_in_o[c]``, cell ``i`` takes cell ``i - 1``). Otherwise the cells of
the domain capture. Domains that pulse at the same edge act together, so a
cell always reads the values from before the edge.

Every cell (c, i) of a capturing domain takes the value below, where ``n``
is ``NUM_CHAINS``, ``in`` is the partition's 16-bit input vector and
``TP`` is ``test_point_en_o``, all from before the edge:

.. code-block:: text

   v = cell(c, (i + 1) mod len[c])
     ^ (cell(c, i) & cell((c + 1) mod n, i mod len[(c + 1) mod n]))
     ^ in[(c + 3 * i) mod 16]
     ^ ((c + i) mod 2)
     ^ (TP & ((c + i) mod 5 == 0))

Chain ``c + 1`` lies in the next domain whenever there are two or more, so
every capture reads the other domain's current values. The reset value of
cell (c, i) is 1 when ``(c + i) mod 3`` is 0 and 0 otherwise.

Faults act on the captured value only, as listed below. A capture is at
speed when the domain's previous pulse came at the ``clk_i`` edge right
before it, so in a train the second and later pulses are at speed, and the
first one only with a settle time of 1.

.. table:: Faults of the partition model

   ==================  =======================================================================
   Fault               Captured value
   ==================  =======================================================================
   stuck-at 0 or 1     0 or 1 at every capture
   slow to rise        ``cell & v`` at an at-speed capture, ``v`` otherwise
   slow to fall        ``cell | v`` at an at-speed capture, ``v`` otherwise
   X                   ``'x`` in the simulator, a fresh random bit in Verilator
   ==================  =======================================================================

The cells start from random values. Tests and the compression cube test read
every cell with ``tb.partition.cells.get(c, i)``.

2.3 System model
----------------

The system model drives the partition's 16 inputs with random traffic every
cycle and clamps them to 0xF000 while ``part_iso_o`` is high (bits 15 to 12
are active-low controls held inactive, every other input is 0). It toggles
each ``part_clk_en_i`` bit at random. It raises grant a random or fixed
number of cycles after it samples request high, may raise it in the cycle in
which request falls, drops a grant that it sees unrequested, and drops grant
a random time after request falls. On command it revokes the grant at a set
number of cycles after granting or at a given edge, holds grant high after
request falls, or raises grant in the cycle in which request falls, on the
request that it sampled high at the edge before.

It flags the following protocol errors of the subsystem:

- a partition clock edge while isolation is low that ``part_clk_en_i`` did
  not enable,
- ``part_rst_no`` low while ``part_iso_o`` is low,
- isolation rising without request and grant sampled high,
- request rising while grant is sampled high.

2.4 Reference model
-------------------

The model (``cist_lbist_ref_pkg``) holds the scan structure of the
specification (``SI``, the partition cells and ``SO`` of every chain), the
ring generator, the phase shifter of Appendix A, the mask, the fold and the
MISR. It applies each LBIST load pulse by pulse and each capture train with
the capture function and faults of section 2.2, the isolation constants as
inputs and the first pulse at speed only for a settle time of 1. It tracks
which bits are unknown, starting from unknown cells before the run, so it
reports when a signature depends on an X or on the state before the run. It
gives the final signature, the snapshots with overflow, PASS or FAIL, the
expected STATUS and the pulse schedule of sections 5 and 6.7. The
compression and bypass part (``cist_lbist_ref_stream``) uses the same
classes.

2.5 Port checker
----------------

``cist_lbist_top_chk`` is bound to ``cist_lbist_top`` and checks the ports
with concurrent assertions. It takes the settle time, divider, train length,
domain mask and mode from the APB writes and copies them at each accepted
START. Its properties are listed below.

.. table:: Port checker properties

   ==========================  ======================================================================
   Property                    Rule
   ==========================  ======================================================================
   a_sys_reset_outputs         one edge into ``sys_rst_ni``, request, isolation, scan and test point
                               enables low, partition reset high
   a_reset_no_ready            ``pready_o`` low while either reset is low
   a_reset_stream_quiet        ``sin_ready_o`` and ``sout_valid_o`` low one edge into either reset
   a_known_outputs             ownership outputs never unknown
   a_gate_follows_enable       without isolation, each pulse is exactly ``part_clk_en_i``
   a_pulse_owned               no test pulse without isolation and grant
   a_release_clocks            every domain pulses while the partition is held in reset
   a_train_length              every capture train has the programmed length unless a release cuts
                               it (LBIST and bypass)
   a_train_length_stream       no train longer than four pulses
   a_train_domains             capture pulses on the programmed domains only (LBIST and bypass)
   a_train_same_domains        one domain set through a train
   a_settle                    scan enable stable for ``S`` cycles before every test pulse
   a_shift_spacing             shift pulses at least ``D`` cycles after the last test pulse
   a_test_point_owned          test point enable only while owned, out of reset and not releasing
   a_test_point_after_iso      test point enable rises after isolation
   a_scan_en_owned             scan enable only while owned, out of reset and not releasing
   a_request_after_grant_low   request rises only after grant is sampled low
   a_iso_rise, a_iso_fall      isolation rises with request and grant, falls with grant low and the
                               partition out of reset
   a_reset_isolated            partition reset only under isolation
   a_release_bound             request low within 48 cycles of an abort, a revoke or ``rst_ni``
   a_stream_closed             ``sin_ready_o`` low outside compression and bypass runs
   ==========================  ======================================================================

3 Tests
=======

The logic BIST top-level tests are listed below. Each runs as the check
``lbist-<name>`` in the simulator and ``lbist-<name>-vl`` in Verilator, and
``make lbist-tests`` runs them all.

.. table:: Logic BIST top-level tests

   =======================  ==================================================================================
   Test                     Checks
   =======================  ==================================================================================
   ``t_lbist_signature``    signatures equal to the model's over twelve settings (``L`` 1 to 255, SHIFT_DIV 0,
                            2 and 15, ``S`` 1 to 15, ``N`` 1 to 4, every domain mask, chain masks, test
                            points, random seeds and chain lengths), every pulse at its edge of section 6.7,
                            pattern time measured on the ports, release after the run, STATUS, ``irq_o`` at
                            ``a_end + 2``, and a repeated run. Also run at the smallest size
   ``t_lbist_faults``       each fault kind in each domain fails with the model's faulty signature, a
                            transition fault passes with a one-pulse train and ``S`` = 2, a fault in a domain
                            left out of the capture passes
   ``t_lbist_xcells``       masked X cells in every domain give the exact signature and PASS, an unmasked X
                            cell gives DONE without PASS and a signature unlike the X-free one, an X cell in
                            an uncaptured domain stays out
   ``t_lbist_snapshots``    intervals 0 to 3, the final snapshot, overflow, pop on empty, START empties the
                            FIFO, pops during a run give every push in order, a pop taking effect one edge
                            before and one edge after a push on a FIFO with one entry, on a full FIFO and on
                            an empty one. Also run at the smallest size, where the pops during a run come at
                            SHIFT_DIV 3 so that they keep up with the pushes
   ``t_lbist_registers``    reset values, unmapped and read-only addresses, partial strobes, out-of-range
                            values, field widths, locking during a run, never-locked registers, every refused
                            START, ignored ABORT, START with ABORT, ``irq_o``, START while the old grant is
                            held. Every CHAIN_MASK word of the size is checked. Also run at the smallest size
   ``t_lbist_abort``        abort waiting for grant, at the grant edge and in every phase, revoke in every
                            phase and mid-train, abort, revoke and ``rst_ni`` during a release, an abort
                            after the last shift pulse before the compare and at it, and a revoke right
                            after that pulse, each leaving DONE and PASS
   ``t_lbist_resets``       ``rst_ni`` alone mid-shift and mid-train with ``S`` = 15 and ``W`` = 16, while
                            waiting, at the grant edge and in setup, ``rst_ni`` of one cycle during a run,
                            ``sys_rst_ni`` alone mid-run, ``sys_rst_ni`` of one cycle from either clock edge
                            in a shift, at the first capture pulse and in the partition reset, and an APB
                            access starting in the first cycle after each reset. Transfers held in their
                            access phase across ``rst_ni`` of 1 to 3 cycles, or set up in its last cycle,
                            complete at the second edge after the reset: a write of RESET_WIDTH during a run
                            refused while BUSY is high, a write of IRQ_ENABLE performed, VERSION and STATUS
                            read with their reset values. ``L`` is 20, or the largest length that
                            ``CHAIN_LEN_W`` holds. Also run at the smallest size
   ``t_lbist_release``      every cause in every phase at ``S`` 15, ``W`` 16 and ``S`` 1, ``W`` 4, exact
                            release timing, the worst release time (``MEASURE release_worst``)
   ``t_lbist_pops``         a pop taking effect at the edge of a push and a SNAP_POP write completing at that
                            edge, each on a FIFO with one entry, on a full FIFO and on an empty one:
                            SNAP_COUNT, SNAP_OVF and every entry against the specification's table of
                            requests that meet, applied to the model's pushes
   =======================  ==================================================================================

The smallest size (``NUM_CHAINS`` 16, ``NUM_CHANNELS`` 4, ``NUM_DOMAINS`` 1,
``CHAIN_LEN_W`` 4, ``SNAP_DEPTH`` 2) runs ``t_lbist_signature``,
``t_lbist_registers``, ``t_lbist_resets`` and ``t_lbist_snapshots`` as the
checks ``lbist-<name>-small`` and ``lbist-<name>-small-vl``.

A snapshot is pushed at the edge after the last shift pulse of its load.
``t_lbist_pops`` and ``t_lbist_snapshots`` measure that edge from SNAP_COUNT
in nine runs without pops, each with one STATUS read completing one edge
later than in the run before, check it after load 2, and take the push after
every later load to come at the same distance from its last shift pulse. A SNAP_POP write that
completes at edge ``w`` takes effect at ``w + 1``, so a pop that is to take
effect at the push edge is written to complete one edge before it.

The expected FIFO is derived from the model's pushes. A pop taking effect with
a push removes the oldest entry and keeps the push, and has no effect on an
empty FIFO. A pop taking effect one edge after a push removes the oldest entry
of a FIFO that already holds the pushed entry, or that dropped it when full.
In ``t_lbist_pops`` the full FIFO meets the last push of the run, so SNAP_OVF
alone shows whether that push was kept. On a FIFO with one entry both edges
leave the same contents, and only the full and empty cases tell them apart.

Every interrupted run (``interrupt_run`` of the environment) compares the
pulses up to ``t0`` with the model's schedule, checks the release of section
4.4 edge by edge (settle time without pulses, reset at ``t0 + S``, release
clocks on every domain, request low at ``t0 + S + W``, hand-back at the
first edge with grant low), the request fall of section 12 to the cycle, the
final STATUS and IRQ_STATUS, and for ``rst_ni`` that the registers are back
at their reset values.

4 Corner cases
==============

The corner cases below come from the ownership handshake, the reset rules
and the table of requests that meet, and are tested as listed.

.. table:: Handshake corner cases

   =======================================================  ==================================================
   Case                                                     Test and check
   =======================================================  ==================================================
   abort sampled at the edge of a rising grant              ``t_lbist_abort``, abort at the grant edge: no
                                                            isolation, request low at ``t0``, grant awaited
                                                            low, ABORTED
   START while the old grant is still high after a release  ``t_lbist_registers``: PSLVERR, BUSY high,
                                                            PART_FREE low, no request until grant low
   system holds grant high after request falls              ``t_lbist_registers``: isolation and reset held
                                                            until grant is sampled low, then PART_FREE
   ``rst_ni`` sampled at the grant edge                     ``t_lbist_resets``: no isolation
   ``sys_rst_ni`` of one cycle during a run, from either    ``t_lbist_resets``: the pulse at the reset edge
   clock edge                                               is the run's and is checked as such, outputs
                                                            safe and gates following their enables from the
                                                            next edge
   revoke on the last pulse of a train                      ``t_lbist_abort``
   first capture at speed with ``S`` = 1 and ``D`` = 1      ``t_lbist_signature``, setting 3
   grant raised in the cycle in which request falls         ``t_cmp_abort_phases``: grant ignored, no
                                                            isolation, BUSY without PART_FREE and START
                                                            refused while it is held, no request until it is
                                                            low, ABORTED
   grant falling after the last shift pulse of a stream     ``t_cmp_late_revoke``: owed beats delivered in
   run                                                      order, DONE and RUN_END, release from the last
                                                            pulse
   grant falling the edge before the last shift pulse       ``t_cmp_late_revoke``: revoke, no last pulse, owed
                                                            beats flushed, REVOKED
   abort during the flush of a revoke                       ``t_cmp_abort_phases``: REVOKED only, the revoke's
                                                            release
   SNAP_POP taking effect as a snapshot is pushed           ``t_lbist_pops``, written one edge before the
                                                            push and at it. ``t_lbist_snapshots``, taking
                                                            effect one edge before and after the push
   abort after the last shift pulse of an LBIST run         ``t_lbist_abort``: ignored, DONE and PASS, the
                                                            release from the last pulse
   APB transfer held in its setup or access phase across    ``t_lbist_resets`` and ``unit-lbist-regfile``
   ``rst_ni``                                               (``test_reset_held_access``): completed at
                                                            the second edge after the reset by the access
                                                            rules on the state then, a locked write refused
                                                            during the release. The register file checker
                                                            requires a setup phase or a waited access phase
                                                            before every access phase, in reset as well
   =======================================================  ==================================================

5 Cover points
==============

The cover points are counted by ``make coverage``, which builds in Verilator
with coverage every test of sections 3 and 7.5 at the default size, and the
unit tests of the partition domain and the register file, each with the flags
and seeds of its own Verilator check. Every cover point must be hit. Four of
them are in the port checker of section 2.5. The others are in the cover
modules of the coverage build, which are bound to the boundary, the
controller, the response path and the stream port, and follow the interface
specification's table of requests that meet (section 11).

The ownership and LBIST cover points are listed below with the tests that hit
them. The stream cover points are in section 7.6.

.. table:: Ownership and LBIST cover points

   ============================  ===========================================================  ===================================
   Cover point                   Case                                                         Hit by
   ============================  ===========================================================  ===================================
   ``c_train_two``               capture train of two pulses                                  ``t_lbist_signature``,
                                                                                              ``t_lbist_faults``
   ``c_train_four``              capture train of four pulses                                 ``t_lbist_signature``,
                                                                                              ``t_lbist_release``
   ``c_release``                 partition reset in a release                                 every test that ends a run
   ``c_revoke``                  grant low while request and isolation are high               ``t_lbist_abort``,
                                                                                              ``t_lbist_release``
   ``c_grant_meets_abort``       abort and grant sampled at the same edge                     ``t_lbist_abort``,
                                                                                              ``t_cmp_abort_phases``
   ``c_grant_as_request_falls``  grant raised in the cycle in which request falls             ``t_cmp_abort_phases``,
                                                                                              ``unit-lbist-own``
   ``c_abort_waiting``           abort while waiting for grant                                ``t_lbist_abort``,
                                                                                              ``t_lbist_release``
   ``c_abort_unpulsed``          abort while owned, before the first test pulse               ``t_lbist_abort``, ``t_cmp_abort``
   ``c_revoke_unpulsed``         revoke before the first test pulse                           ``t_lbist_abort``,
                                                                                              ``t_lbist_release``
   ``c_abort_shift``             abort in a load                                              ``t_lbist_abort``, ``t_cmp_abort``
   ``c_abort_capture``           abort during a capture train                                 ``t_lbist_abort``,
                                                                                              ``t_lbist_release``
   ``c_abort_unload``            abort in the unload pass                                     ``t_lbist_abort``,
                                                                                              ``t_cmp_abort_phases``
   ``c_abort_lbist_end``         abort after the last shift pulse of an LBIST run             ``t_lbist_abort``
   ``c_release_end``             release at the end of a run                                  every test that completes a run
   ``c_release_abort``           release on an abort after a test pulse                       ``t_lbist_abort``,
                                                                                              ``t_lbist_release``
   ``c_release_revoke``          release on a revoke after a test pulse                       ``t_lbist_abort``,
                                                                                              ``t_cmp_late_revoke``
   ``c_release_reset``           release on ``rst_ni`` while requesting or owning             ``t_lbist_resets``, ``t_cmp_reset``
   ``c_release_meets_abort``     abort during the settle time or reset of a release           ``t_lbist_abort``, ``t_cmp_abort``
   ``c_release_meets_revoke``    grant falling during the settle time or reset of a release   ``t_lbist_abort``,
                                                                                              ``t_cmp_late_revoke``
   ``c_release_meets_reset``     ``rst_ni`` falling during the settle time or reset           ``t_lbist_abort``,
                                                                                              ``unit-lbist-own``
   ``c_pop_meets_push``          SNAP_POP while a snapshot is pushed, FIFO neither empty      ``t_lbist_pops``
                                 nor full
   ``c_pop_meets_push_full``     the same on a full FIFO                                      ``t_lbist_pops``
   ``c_pop_meets_push_empty``    the same on an empty FIFO                                    ``t_lbist_pops``
   ============================  ===========================================================  ===================================

5.1 Line and branch coverage
----------------------------

Line and branch coverage of the subsystem is measured by ``make coverage`` on
every file of its file list, from the subsystem's runs alone, and is judged
apart from the manager's. Lines and branches must each reach 90%. The default
arms of the controller's and the clock controller's state decodes are
excluded, because their named states fill every encoding of the state
register. The clock gate holds only the cell instance and has no coverage
points. The measured figures are given below.

.. table:: Subsystem coverage

   ================  =======================  ==================
   Figure            Value                    Check
   ================  =======================  ==================
   lines             702 of 702 (100.0%)      ``make coverage``
   branches          307 of 307 (100.0%)      ``make coverage``
   cover points      35 of 35                 ``make coverage``
   ================  =======================  ==================

6 Results
=========

The results of ``make lbist-tests`` are listed below, with the unit checkers
of the design and both port checkers bound.

.. table:: Test results

   =============================  =========  =========
   Test                           Simulator  Verilator
   =============================  =========  =========
   ``t_lbist_signature``          pass       pass
   ``t_lbist_signature``, small   pass       pass
   ``t_lbist_registers``, small   pass       pass
   ``t_lbist_resets``, small      pass       pass
   ``t_lbist_snapshots``, small   pass       pass
   ``t_lbist_faults``             pass       pass
   ``t_lbist_xcells``             pass       pass
   ``t_lbist_snapshots``          pass       pass
   ``t_lbist_registers``          pass       pass
   ``t_lbist_abort``              pass       pass
   ``t_lbist_resets``             pass       pass
   ``t_lbist_release``            pass       pass
   ``t_lbist_pops``               pass       pass
   =============================  =========  =========

The measured figures are given below.

.. table:: Measured figures

   ===================================================  ==========  =======================
   Figure                                               Value       Check
   ===================================================  ==========  =======================
   worst release, abort write to request low            32 cycles   ``lbist-release-worst``
   worst release, revoke or ``rst_ni`` to request low   31 cycles   ``lbist-release``
   LBIST pattern, ``D`` 1, ``L`` 100, ``S`` 4, ``N`` 2  110 cycles  ``lbist-signature``
   LBIST pattern, ``D`` 3, ``L`` 20, ``S`` 3, ``N`` 2   70 cycles   ``lbist-signature``
   snapshot push after its load's last shift pulse      1 edge      ``lbist-pops``
   ===================================================  ==========  =======================

7 Compression and bypass
========================

7.1 Stream model
----------------

The stream model (``cist_lbist_ref_stream`` in the reference model package)
predicts every output beat of a compression or bypass run from the run's
input beats. It shares the cells, the capture function and the faults of the
LBIST model, and it starts from a copy of the partition's cells taken at the
grant edge, because the system clocks the partition until then and the first
pattern's unload carries that state.

In compression mode each pattern's header beats are decoded into the chain
mask, the train length and the domain mask, and every header beat clears the
ring generator. Initialisation beats step the ring generator with the beat
injected. A shift beat first gives the masked XOR of ``SO`` over the chains of
each channel, then applies one shift pulse (``SI``, cells and ``SO`` from the
values before the pulse, ``SI`` from the phase shifter) and steps the ring
generator with the beat injected. The capture after each pattern uses that
pattern's header, and the unload pass has none. In bypass mode channel ``k``
drives chain ``k``, ``SO[c]`` drives chain ``c + NUM_CHANNELS``, the output of
channel ``k`` is ``SO`` of the last chain of its group, and every capture uses
CAPTURE.TRAIN and CAPTURE.DOMAINS.

``SI`` and ``SO`` carry a known flag, so a bypass load passes unknown values
on from chain to chain. An output bit that depends on an unknown unmasked
``SO`` is flagged unknown. The simulator, which has four states, must show
such a bit as X. Verilator, which has two, is not compared on it.

7.2 Test cube encoder
---------------------

The encoder (``cist_lbist_cube_encoder``) finds the initialisation and shift
beats that load a test cube. Its variables are the channel bits of the ``I``
initialisation beats and the ``L + 2`` shift beats. Cell ``i`` of chain ``c``
is loaded by shift pulse ``L - i``, so its care bit gives one equation over
GF(2): the three phase shifter taps of the ring generator before that pulse,
tracked as linear forms of the variables. The equations are reduced one by one
against the pivots found so far (Gaussian elimination over bit vectors), free
variables are drawn at random, and the pivots are solved in reverse order.
Each solution is replayed through the ring generator and must load every care
bit. A cube whose system is inconsistent is counted as not encoded, and its
pattern is sent with random beats. The encoder takes up to 1,024 variables.

7.3 Tester
----------

The tester (``cist_lbist_tb_tester``) drives the stream interface at the
falling edge of ``clk_i`` and samples the design a quarter period later,
because the stream outputs are formed in the cycle (ready also from the
grant). A transfer is booked against the next rising edge when both sides
are high, so every beat carries the edge at which it moved. Its modes are
listed below.

.. table:: Tester modes

   ==============  ========================================================================
   Mode            Behaviour
   ==============  ========================================================================
   ``run``         random gaps on both sides, valid held until a beat is accepted, random
                   data while valid is low, then 16 cycles with ready high in which any
                   further output beat is an error. A take limit stops taking output
                   beats after a given count, and a send limit stops sending input beats
   ``run_fixed``   no flow control: the first beat at ``g + 3``, each pattern's beats on
                   consecutive cycles, then ``S + N + 1`` idle cycles, ready checked high on
                   every send cycle and low on every idle one, output always ready
   ``fill``        beats offered with the output held not ready, for the abort test
   ``drain``       output ready and input idle for a given number of cycles
   ==============  ========================================================================

Every output beat is compared with the prediction in order. No output beat
may be taken before the edge four after its input beat was accepted (offered
three edges after the beat moved on, taken at the next edge), and in
``run_fixed`` and the throughput test it must be taken exactly then.

7.4 Stream port checker
-----------------------

The stream port checker (``cist_lbist_stream_port_chk``) is bound to
``cist_lbist_top``. It follows MODE, CHAIN_LEN, PATTERN_COUNT, INIT_BEATS and
CAPTURE from the APB writes that complete without PSLVERR, takes the run's
settings when request rises, and counts input beats, output beats and shift
pulses from there. An abort or ``rst_ni`` flushes the count. A revoke flushes
it only before the run's last shift pulse. A revoke after that pulse falls
within the release, the owed beats must still come out, and the run's count is
checked. A revoke one pulse before the end is judged at the next edge, once the
pulse at the revoke edge is known, and if that pulse was the last one the
run's count is not checked. A STATUS read returns FLUSHING as it stood in the
cycle before the read's completing edge, so the read is judged together with
the ports sampled at that edge.

The checker also checks every capture train of every mode. A capture window
opens with the shift pulse at which scan enable falls and closes when scan
enable rises. After the last shift pulse of load ``p`` (``p < P``) the window
holds that pattern's train: ``N`` pulses on consecutive edges on exactly the
selected domains, or no pulse for a zero domain mask. In compression mode
``N`` and the domain mask are decoded from the header beats that the tester
sent for the pattern. In LBIST and bypass mode they are CAPTURE as it stood at
the start of the run. Every other window, and every window after an abort, a
revoke or ``rst_ni``, holds no capture pulse, except the one at the cause's
own edge, and a train cut short is not counted. Each log gives the number of
trains checked in full (``stream trains``). Its properties are listed below.

.. table:: Stream port properties

   ======================  ======================================================================
   Property                Rule
   ======================  ======================================================================
   a_reset_quiet           ready and valid low after either reset is sampled
   a_ready_in_run          ready high only in a compression or bypass run, owned, once scan
                           enable has risen
   a_quiet_after_flush     ready and valid low after an abort, a revoke or ``rst_ni``
   a_abort_input_closed    ready low at ``w + 1`` for an abort that completes at edge ``w``
   a_abort_output_last     an output beat held at ``w`` still offered at ``t0 = w + 1`` when
                           no revoke came first
   a_flushing_quiet        ready and valid low at the edge of a STATUS read with FLUSHING high
   a_flushing_bound        FLUSHING read high no later than ``t0 + 4`` of the last flush or revoke
   a_outstanding           an input beat accepted only with fewer than 6 beats outstanding
   a_no_stale_output       valid only while an input beat is outstanding
   a_output_latency        an output beat taken no earlier than its input edge plus 4
   a_run_length            ready low once the run's last input beat has been accepted
   a_capture_gap           ready low from a pattern's last beat until scan enable rises again
   a_run_complete          a finished run gave one output beat for every input beat
   a_capture_in_window     capture pulses only in a pattern's own capture window, before any
                           release cause
   a_train_header_seen     a compression pattern's capture only after its header was sent
   a_train_domains_exact   every capture pulse on exactly the pattern's domains, no more than
                           ``N`` of them
   a_train_pulses_exact    a train that is not cut short has exactly ``N`` pulses, none for a
                           zero domain mask
   a_train_consecutive     the pulses of a train on consecutive edges
   ======================  ======================================================================

7.5 Tests
---------

Every run of these tests ends with the checks below, besides its own:

- every output beat equal to the model, and no further beat after the last,
- STATUS with DONE and PART_FREE only, IRQ_STATUS.RUN_END set, and ``irq_o``
  high from the edge after the last output beat was taken,
- on the port trace, every shift pulse at least ``D`` cycles after the
  previous pulse and ``S`` cycles after scan enable rose, and as many shift
  and capture pulses as in the model.

A run cut short by an abort, a revoke or ``rst_ni`` ends with the checks of
its own test instead.

The compression and bypass tests are listed below. Each runs as the check
``lbist-<name>`` in the simulator and ``lbist-<name>-vl`` in Verilator, where
``<name>`` is the module name without ``t_`` and with dashes, and
``make lbist-stream-tests`` runs them all.

.. table:: Compression and bypass tests

   ======================  ==================================================================================
   Test                    Checks
   ======================  ==================================================================================
   ``t_cmp_model``         the stream model and the encoder alone on worked cases: ring step, injection at 3,
                           4 and 8 channels, header packing, a one-cell compression load whose unload shows
                           chains 13 to 15 (one of them masked), bypass pass-through and an unknown cell's
                           single unknown output bit, encoder solutions for single care bits and a refused
                           inconsistent one, replay of random solutions
   ``t_cmp_stalls``        eleven runs (seven compression, four bypass) under random valid and ready gaps of
                           up to 20 cycles, ``L`` 1 to 33, ``I`` 0 to 15, ``S`` 1 to 15, SHIFT_DIV 0, 2, 3 and
                           15, random headers and chain lengths, every output beat equal to the model. Also
                           run at the smallest size
   ``t_cmp_cube``          22 random cubes of an eighth up to half of the injected channel bits with 8 to 15
                           initialisation beats, encoded and streamed, every care bit read from the partition
                           after its load, the encoding rate (``MEASURE cube_encoded``), at least nine in ten
                           must encode. A run without initialisation beats is counted apart
                           (``MEASURE cube_encoded_no_init``)
   ``t_cmp_xmask``         one X cell hidden by its pattern's mask and shown in others, a second X cell
                           always masked: the model predicts exactly one unknown bit in each shown pattern and
                           none in the hidden ones, and the simulator shows it as X
   ``t_cmp_capture``       ten patterns with trains of 1 to 4 pulses and domain masks including zero, at
                           ``S`` 1 and 3: pulses per pattern on the port trace, first capture at ``S`` after
                           the last shift pulse, scan enable low through the train, outputs equal to the model
   ``t_byp_stuck``         a stuck-at-0 or stuck-at-1 cell in one chain: the bypass unloads differ from the
                           fault-free model only at the cell's own beat and channel, computed independently
                           from the chain lengths. Also run at the smallest size
   ``t_cmp_abort_phases``  an abort in every phase of a compression run (waiting for grant, at the grant
                           edge, owned before any beat, in the first pattern's header before any pulse, in a
                           later header, in the initialisation beats, in the shift beats, in a capture train,
                           in the unload pass) and in bypass (owned, shift, train, unload): ready and valid
                           low from ``t0`` until the partition is free, the release of section 4.4 with or
                           without reset as a pulse came before ``t0``, the request fall to the cycle, a
                           train cut short, ABORTED, RUN_END and ``irq_o``, the beats taken before ``t0``
                           equal to the model, and a new run equal to the model. Also a grant raised in the
                           cycle in which request falls after an abort (ignored, no isolation, BUSY and a
                           refused START while it is held), and an abort whose ``t0`` falls in the flush of a
                           revoke (REVOKED only), in both modes
   ``t_cmp_late_revoke``   the output held so that four beats are owed after the last shift pulse, and grant
                           sampled low at the edge after that pulse, mid-release, and at the edge at which
                           request falls: every owed beat delivered with the model's data in order, STATUS
                           with DONE and PART_FREE only, RUN_END and ``irq_o`` from the edge after the last
                           beat was taken and not before, and the release of section 4.4 from the last
                           pulse. Grant sampled low at the edge before the last shift pulse: no last pulse,
                           ready and valid low, the owed beats flushed, REVOKED, and a new run equal to the
                           model. All in compression and in bypass mode
   ``t_cmp_abort``         six beats in with the output held not ready, no seventh accepted, abort, ready and
                           valid low until the partition is free, ABORTED, then a new run equal to the model
                           from its first beat. Then an abort after the last shift pulse with four output
                           beats owed: none of them offered, ABORTED without DONE, and again a new run. Then
                           a revoke mid-stream: ready and valid low from the edge after it, the beats taken
                           before it equal to the model, REVOKED, and a new run. Then an abort at edge ``w``
                           with an input beat accepted and an output beat offered at ``w``, the output held
                           ready or not ready through ``t0``: ready low from ``w + 1``, valid high at
                           ``w + 1`` and low from ``w + 2``, a beat taken at ``t0`` equal to the model, and
                           STATUS read on alternate edges from ``w + 2`` or ``w + 3`` with FLUSHING high up
                           to ``w + 3`` (``MEASURE abort_edges``). All in compression and in bypass mode
   ``t_cmp_reset``         ``rst_ni`` alone mid-stream, ready and valid low in and after the reset, registers
                           lost, then a new run equal to the model, in compression and in bypass mode
   ``t_cmp_modes``         LBIST, compression, bypass, compression, LBIST with a wrong golden and LBIST, each
                           against its model, no stream beat accepted in LBIST mode
   ``t_cmp_nofc``          the fixed schedule of section 7.3 at ``S`` 1, 2 and 15, ready exactly as scheduled,
                           output beats taken exactly four edges after their input beats
   ``t_cmp_throughput``    one beat per cycle in and out within every load at SHIFT_DIV 1 with the output
                           ready, in compression and bypass mode (``MEASURE throughput``)
   ``t_byp_long``          bypass at the largest ``L`` (4,095 at the default size, 65,552 pulses per load),
                           ``P`` = 1, every output beat and the shift pulse count at the partition
   ======================  ==================================================================================

The flush with the output FIFO full is reached by the first case of
``t_cmp_abort``, and the abort after the last shift pulse with beats owed by
its second case. Every release cause comes in both modes: the end of every
completed run, the aborts of ``t_cmp_abort`` and ``t_cmp_abort_phases``, the
revokes of ``t_cmp_abort`` and ``t_cmp_late_revoke``, and ``rst_ni`` in
``t_cmp_reset``.

7.6 Cover points
----------------

The stream port checker counts the cycles with a full output FIFO and valid
high, with ready high and no beat offered, with an output beat held by the
tester, the flushes with beats outstanding, and the aborts that find the input
open, an output beat taken at ``t0`` or an output beat held. It prints the
counts at the end of every run (``stream cover``), because only the coverage
build counts cover properties. The stream cover points of the checker and of
the cover modules of section 5 are listed below with the tests that hit them in
``make coverage``. The hits of ``c_abort_open``, ``c_abort_taken`` and
``c_abort_held`` are taken from the ``stream cover`` lines of the simulator.

.. table:: Stream cover points

   =========================  ========================================================  ===============================
   Cover point                Case                                                      Hit by
   =========================  ========================================================  ===============================
   ``c_fifo_full``            input beat offered with six beats outstanding             ``t_cmp_stalls``, ``t_byp_long``
   ``c_input_gap``            input ready with no beat offered                          ``t_cmp_stalls``, ``t_cmp_cube``
   ``c_output_stall``         output beat held by the tester                            ``t_cmp_stalls``, ``t_byp_stuck``
   ``c_flush_outstanding``    flush with beats outstanding                              ``t_cmp_abort``, ``t_cmp_reset``
   ``c_abort_header``         abort during a pattern's header beats                     ``t_cmp_abort``,
                                                                                        ``t_cmp_abort_phases``
   ``c_abort_init``           abort during the initialisation beats                     ``t_cmp_abort_phases``
   ``c_abort_drain``          abort after the last shift pulse with output beats owed   ``t_cmp_abort``
   ``c_abort_flush``          abort during a flush                                      ``t_cmp_abort_phases``
   ``c_flush_full``           flush with the output FIFO full                           ``t_cmp_abort``
   ``c_abort_open``           input ready at the edge an abort completes                ``t_cmp_abort``,
                                                                                        ``t_cmp_abort_phases``
   ``c_abort_taken``          output beat taken at ``t0`` of an abort                   ``t_cmp_abort``,
                                                                                        ``t_cmp_abort_phases``
   ``c_abort_held``           output beat held through ``t0`` of an abort               ``t_cmp_abort``
   =========================  ========================================================  ===============================

7.7 Results
-----------

The results of ``make lbist-stream-tests`` are listed below. Every check
passes in both simulators, with the unit checkers and both port checkers
bound, and the stream port checker checks every capture train of every run.

.. table:: Compression and bypass results

   ==========================  =========  =========
   Test                        Simulator  Verilator
   ==========================  =========  =========
   ``t_cmp_model``             pass       pass
   ``t_cmp_stalls``            pass       pass
   ``t_cmp_stalls``, small     pass       pass
   ``t_cmp_cube``              pass       pass
   ``t_cmp_xmask``             pass       pass
   ``t_cmp_capture``           pass       pass
   ``t_cmp_abort``             pass       pass
   ``t_cmp_abort_phases``      pass       pass
   ``t_cmp_late_revoke``       pass       pass
   ``t_cmp_reset``             pass       pass
   ``t_cmp_modes``             pass       pass
   ``t_cmp_nofc``              pass       pass
   ``t_cmp_throughput``        pass       pass
   ``t_byp_stuck``             pass       pass
   ``t_byp_stuck``, small      pass       pass
   ``t_byp_long``              pass       pass
   ==========================  =========  =========

The measured figures are given below. The encoder draws its cubes and free
variables from its own generator, so both simulators give the same counts.

.. table:: Measured stream figures

   ==============================================  ===================================  =====================
   Figure                                          Value                                Check
   ==============================================  ===================================  =====================
   throughput at SHIFT_DIV 1, output ready         1.000 beats per cycle in and out     ``lbist-throughput``
   cubes encoded, 8 to 15 initialisation beats     21 of 22, 1,651 care bits confirmed  ``lbist-cmp-cube``
   cubes encoded, no initialisation beats          0 of 8                               ``lbist-cmp-cube``
   longest bypass load, default size               65,552 shift pulses                  ``lbist-byp-long``
   ==============================================  ===================================  =====================
