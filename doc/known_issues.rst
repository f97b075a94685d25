=========================
Nekkar-MIMO Known Issues
=========================

1. Scope
========

This list holds every failing test, missed or unmeasured target, missing
feature and known weakness of this release, one line and a reason each. A
test listed in ``dv/tests/known_failures.txt`` runs in ``make test`` and is
reported as XFAIL instead of failing the run.

2. Missing features
===================

The features below are not built.

========================================  =========================================
feature                                   state
========================================  =========================================
tree port unit (link)                     protocol specified and model-checked
                                          (doc/tree_port.rst), no RTL, so the tree
                                          ports are idle and a chip works only as a
                                          single root
downlink unit (dl)                        not built, the downlink ports are idle,
                                          the calibration table answers PSLVERR;
                                          mac's precoding mode is built and unit
                                          tested
multi-chip, downlink and reconfiguration  not written, because the units they need
acceptance tests                          do not exist
coverage, formal and mutant CI targets    not added, because not every unit runs at
                                          the top level
make pnr                                  not written
make synth on the full design             not run; the design holds about 3.5
                                          million cells (doc/architecture.rst,
                                          section 8)
========================================  =========================================

3. Failing tests and unmet targets
==================================

The failing top-level tests and their reasons are listed below.

========================  ====================================================
test                      reason
========================  ====================================================
smoke and backpressure,   a pilot table write right after a core reset waits
seed 2                    for che's 4,096-cycle table clear, longer than the
                          testbench's APB wait at the fastest pclk; the
                          interface datasheet (section 7) says the first
                          transfer after a reset is served normally
corners                   seed 1 missed the NO_WEIGHTS error bit, which ing
                          now raises (not rerun); seed 2 meets the pilot
                          table wait above
resets, sweep_a32_l8,     ul_out_tvalid is high at the first clock edge
sweep_a64_l8              while rst_n is low (below); resets seed 2 also
                          meets the pilot table wait
regs                      missed the NO_WEIGHTS error bit and the irq that
                          follows from it (ing now raises it, not rerun), and
                          output RE mismatches after the register sequence
uc1_full                  the full acceptance run (``make accept``) has not
                          been run on this release, so its figures are not
                          given
========================  ====================================================

The first-edge failure comes from the start of simulation from a random state.
When the core reset synchronizer starts low, its output never falls, so the
units, whose asynchronous resets act on a falling edge in simulation, reset
only at the first clock edge instead of before it, and the testbench samples
their random outputs at that edge. Silicon flops reset on the level. The fix
(a reset that the synchronizer always drives low at time zero, or a testbench
check that starts after the first edge) is not made in this release.

The shorter acceptance run ``uc1_short`` passes in ``make test``. On seed 1 it
measured a bias-free output error of -61.1 dB (target below -45 dB), a SINR
error of 0.002 dB (target 0.2 dB), weights ready within 492 cycles of ``che_done``,
about 530 cycles after the last pilot RE (target 983) and an RE latency of at most 63 cycles (target 737),
with no input stall.

The estimate scale F is limited to 2 to 6 by the legality check, while the
numerics study's rule asks for F = 1 above -12 dBFS. With F held at 2 a single
layer's estimates saturate at -6 dBFS and the error rises to about -31 dB, so
the top of the input range misses the accuracy target.

The MMSE near-singularity threshold's reset value of 2.0 flags only 16 to 32
of 40 bundles with two identical users at K = 4 and 8 in the numerics study;
3.0 flags all of them, and false flags at 3.0 were not measured.

4. Weaknesses
=============

These weaknesses were found by the unit tests, by reasoning or by the models,
and are not fixed in this release.

* No unit has been synthesized, so the 2.035 ns pipelining holds by
  construction only. The expected long paths are che's 72-bit residual add and
  52-bit rounding add, the weight-store slot lookup with the load decision,
  post's merge decision that fans out to about 3,000 enables, and wgen's
  pre-shift stage.
* che's residual energy R can wrap its 48 bits for a full-scale last bundle of
  seven PRBs with P = 4.
* che clears the pilot table for 4,096 cycles after a core reset. A pilot
  symbol in that window gives zero estimates that are not flagged invalid.
* che's 16-antenna tests do not cover saturation, NO_SLOT or table access
  during traffic, and its path that drops a bundle for lack of a free context
  is never exercised.
* mac drops ``mac_dat_ready`` whenever its 16-RE look-ahead buffer is full.
  This stalls the input only if the store does not grant weight loads in
  time, or for runs shorter than one load (framing-error fragments, backlogs
  draining above line rate at 16 or 32 antennas).
* Weight generation costs 80 array cycles a bundle at 64 antennas, the same as
  inv's acceptance rate, because loading mu does not overlap the rows.
* How downlink weights are loaded into the array and share its two weight sets
  with uplink runs is not settled.
* The reset value of the bundle timeout (4,096 cycles, counted from
  ``che_done``) is shorter than the backlog of 136 one-PRB bundles (about
  13,400 cycles in the weight-store unit test), so software must raise
  CFG_BTO for one-PRB bundles.
* The weight-store proof is bounded at depth 16 with 10 slots, fewer than 8
  generations, bundle numbers below 4 and timeouts below 8 cycles. Deeper runs
  did not finish.
* The weight-store Murphi model frees superseded slots one at a time and
  answers MISMATCH for a bundle outside a generation, while the RTL frees
  every releasable slot at once and answers WAIT, then INVALID.
* post keeps bias, SINR and noise per RE in its 256-RE alignment buffer
  (1,494 bits an entry) instead of per bundle.
* The RAM wrappers have no reset, so the control flops of the macro path start
  unknown and read data is undefined until the first read.
* ``.ci/run`` took 23 minutes on an 8-core machine (``make test`` 22 of
  them, mostly Verilator builds of the full design), above the ten-minute aim.
