=========================
Nekkar-MIMO Known Issues
=========================

1. Scope
========

This list holds every failing test, missed or unmeasured target, missing
feature and known weakness of this release, one line and a reason each. A
run listed in ``dv/tests/known_failures.txt`` runs in ``make test`` and is
reported as XFAIL instead of failing the run.

2. Missing features
===================

The features below are not built or not yet shown at the top level.

==========================================  ==========================================
feature                                     state
==========================================  ==========================================
use case 2 leakage on four full-size chips  ``tree_dl_leakage_full`` (accept suite)
                                            is written but has not been run, because
                                            its build (a64_l16_c4) did not finish in
                                            the time available; leakage is measured
                                            on one 64-antenna chip and on two and
                                            four 16-antenna chips (README)
make synth on the full design               run unit by unit; mac and gram only at
                                            reduced layer counts, link and dl not
                                            synthesized, and che and inv as listed
                                            in section 3
make pnr                                    laid out for seq only, from the previous
                                            release's RTL; the layout of the current
                                            seq did not finish (README)
==========================================  ==========================================

3. Failing tests and unmet targets
==================================

The failing runs and missed or unmeasured targets are listed below.

========================================  ==========================================
test or target                            reason
========================================  ==========================================
tree_quad_full (accept suite), weights    weights of four 64-antenna chips at full
within 2 us on four full-size chips       carrier were ready up to 1,112 cycles
                                          after the last pilot RE on the deepest
                                          leaf against 983 (``make
                                          test-tree_quad_full``), so that leaf
                                          times bundles out under CFG_BTO 983;
                                          inverse and Gram frames are 55 and 56
                                          beats against the 23 and 51 of the
                                          architecture budget (section 7), and
                                          every hop stores a frame before
                                          forwarding it; Gram frames are now
                                          streamed through the merge (about 56
                                          cycles a merge), but the run has not
                                          been repeated since, and an estimate puts
                                          the deepest leaf near 990 cycles;
                                          shorter inverse frames (the upper
                                          triangle of mu) and forwarding the
                                          inverse without waiting for the local
                                          weight generation would close the rest
dl_leakage_full (accept suite)            -45.3 dB on the RTL before the second
                                          downlink weight set and the clamp rule;
                                          not run since
timing of che at 2,035 ps                 ``make synth-che`` failed by up to 284 ps
                                          at 3,925 end points before the estimate,
                                          residual and accumulator stages were
                                          split into smaller multiplies and single
                                          carry chains, and it has not been run
                                          since; the failing stages hold one
                                          multiply or one add, and the cause is not
                                          found (the flow maps carry chains with
                                          Kogge-Stone adders)
timing of inv                             ``make synth-inv`` gets through Yosys once
                                          each elimination step is kept as its own
                                          module (65 minutes to ABC), but ABC had
                                          mapped 15 of the 17 modules when the run
                                          ended, so no figure is given
timing of mac at 16 layers                not run (past 12 GB at 4 layers); at 2
                                          layers the registers met 2,035 ps with
                                          100 ps to spare and two handshake ports
                                          that passed through one gate failed the
                                          half-period port budget by 39 ps; the
                                          downlink load request is now registered,
                                          which removes that path, and mac has not
                                          been synthesized since
timing of gram at 16 layers               not run; 8 layers met 2,035 ps with
                                          634 ps to spare, before Gram frames were
                                          streamed through the merge
timing of link and dl                     not synthesized
coverage floors                           below the floors on this release's RTL
                                          (runs of a16_l4_c1 and one of
                                          a16_l4_c2): seq branch 89.0 %, common
                                          line 86.3 % and branch 84.0 %, and the
                                          cover points of ing, che, seq, wst, gram,
                                          post and link; each is listed in
                                          ``dv/tests/known_failures.txt`` and
                                          reported as XFAIL by ``make coverage``
CI time                                   above the ten-minute aim; ``.ci/run``
                                          builds ten top-level configurations
                                          (eight for the tests, two for coverage)
                                          and runs 150 tests, 30 mutants, 28
                                          coverage runs and two proofs
========================================  ==========================================

4. Weaknesses
=============

These weaknesses were found by the tests, by reasoning or by the models, and
are not fixed in this release.

* A child's Gram frame that is cut while gram streams it upward makes the
  frame being sent end short, so the parent drops it as a bad frame and its
  timer then closes the bundle INCOMPLETE (inv marks it invalid at the root).
  Before streaming, the middle chip sent such a bundle INCOMPLETE at once. The
  gram unit test covers both cases (scenarios B9 and B11), no top-level test
  does.
* At 128 antennas the corners scenario (136 one-PRB bundles at K = 12) ends
  with bundles 101 to 135 invalid under the default bundle timeout, because
  gram and wgen take twice as long a bundle. Software must raise CFG_BTO for
  one-PRB bundles at 128 antennas, as at 64 (below).
* The reset value of the bundle timeout (4,096 cycles from the last pilot RE)
  is shorter than the backlog of 136 one-PRB bundles (the last is ready
  3,921 cycles after its last pilot RE at 64 antennas in ``bundles_1prb``,
  with the timeout raised), so software must raise CFG_BTO for one-PRB
  bundles.
* The MMSE near-singularity flag cannot be raised when K = 12 P, because the
  noise then has no degrees of freedom and sigma^2 falls to the floor.
* The design's D (Hermitian, G D bound) is checked in the model on every
  bundle. The ports do not expose it, so the top-level tests check it only
  through the bit-exact outputs.
* STALE_EPOCH (ERR bit 24, counter 16) stays zero on one chip, and no
  top-level test raises it.
* The inv, wgen, mac and dl checkers hold no cover points, and the corner
  cases of the requirements (odd final bundle, layer change during a downlink
  slot, replay across a slot boundary, all-zero antenna, pilot at the end of a
  slot) are reached by tests but have no cover property.
* Mutant M31 (dl) is killed only at the end of its unit test run, after the
  failed drain is logged, so on a loaded machine it comes close to the
  mutant time limit of 600 s.
* The four-chip tree runs of ``tree_drop`` and ``tree_child_reset`` took
  close to or above the 900 s run limit on a machine loaded about 3.5 times
  over its cores; unloaded they take 90 to 315 s of CPU time.
* che's 16-antenna tests do not cover saturation, NO_SLOT or table access
  during traffic, and its path that drops a bundle for lack of a free context
  is never exercised.
* mac drops ``mac_dat_ready`` whenever its 16-RE look-ahead buffer is full.
  This stalls the input only if the store does not grant weight loads in
  time, or for runs shorter than one load (framing-error fragments, backlogs
  draining above line rate at 16 or 32 antennas).
* Weight generation costs 80 array cycles a bundle at 64 antennas, the same as
  inv's acceptance rate, because loading mu does not overlap the rows.
* The weight-store proof is bounded at depth 16 with 10 slots, fewer than 8
  generations, bundle numbers below 4 and timeouts below 8 cycles. Deeper runs
  did not finish.
* The weight-store Murphi model frees superseded slots one at a time and
  answers MISMATCH for a bundle outside a generation, while the RTL frees
  every releasable slot at once and answers INVALID.
* The link's Murphi model needs more than the five-minute limit of
  ``make model`` on a loaded machine. Without the limit it finished with no
  error (714,734 states in 418 s).
* ``rtl/include/nkr_defs.vh`` and ``nkr_build.vh`` keep hand-aligned columns
  and do not pass ``make format-check``.
* Two mutants are waived as equivalent by reasoning, not by an equivalence
  proof (``dv/mutants/mutants.tsv``).
