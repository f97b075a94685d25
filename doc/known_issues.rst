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
tree_quad_full (accept suite), weights    the weights of four 64-antenna chips at
within 2 us on four full-size chips       full carrier were ready up to 996 cycles
                                          after the last pilot RE on the deepest
                                          leaf against 983 (``make
                                          test-tree_quad_full``), with every
                                          output exact and no BUNDLE_TO; the
                                          figure is high by up to the poll
                                          interval of 49 cycles, and the test
                                          fails on it; three changes were tried
                                          (streaming Gram frames through the
                                          merge brought 1,112 cycles to 996, a
                                          frame buffer in front of wgen gained
                                          nothing and was not kept); inverse
                                          frames are 55 beats against the 23 of
                                          the architecture budget (section 7)
                                          and every hop stores a frame before
                                          forwarding it; sending only the upper
                                          triangle of mu is not a packing
                                          change, because mu carries row and
                                          column exponents and is not Hermitian
tree_sweep (accept suite)                 the point a64_l16_c4 has not been run,
                                          because its build did not finish in the
                                          time available; tree_quad_full runs
                                          that build over the full carrier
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
timing of dl                              ``make synth SYNTH_UNITS=dl`` failed by
                                          459 ps at 771 end points, in the
                                          calibration multiply and the rounded
                                          complex sum of its output stage, each
                                          alone in its stage and mapped with
                                          rippled carries as in che; its event
                                          outputs have since been registered,
                                          and dl has not been synthesized since
coverage floors                           ``make coverage`` on this release: common
                                          line 86.3 % and branch 84.0 %, and the
                                          cover points of ing, wst, gram, inv,
                                          wgen, mac, post and dl; each is listed
                                          with its reason in
                                          ``dv/tests/known_failures.txt`` and
                                          reported as XFAIL
CI time                                   above the ten-minute aim; ``make ci``
                                          took 2,666 s on this 8-core machine
                                          (296 CPU minutes) for ten top-level
                                          builds (eight for the tests, two for
                                          coverage), 160 test runs, 30 mutants,
                                          30 coverage runs and two proofs
========================================  ==========================================

4. Weaknesses
=============

These weaknesses were found by the tests, by reasoning or by the models, and
are not fixed in this release.

* A child's Gram frame that is cut while gram streams it upward makes the
  frame being sent end short, so the parent drops it as a bad frame and its
  timer then closes the bundle INCOMPLETE (inv marks it invalid at the root).
  Before streaming, the middle chip sent such a bundle INCOMPLETE at once. The
  gram unit test covers both cases (scenarios B9 and B11). ``tree_cut_gram``
  reaches the path at the top level on a16_l8_c4 only, because at four layers
  a Gram packet is one link frame, and it checks the outcome at the ports
  without seeing the cut itself. A line cut of 300 cycles delays those
  weights to about 1,200 cycles through the 512-cycle replay timer.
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
* Coverage shortfalls remain in the cover points of ing and mac (no
  coverage run fills mac's look-ahead buffer), wst (no NO_SLOT, MISMATCH or
  five-way wait), gram (no short or stale child Gram frame in a coverage
  build), post (no alignment buffer overflow) and dl (no short layer frame
  off the root), and in the lines and branches of common (macro-selection
  functions that run at elaboration only).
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
* Two mutants are waived as equivalent by reasoning, not by an equivalence
  proof (``dv/mutants/mutants.tsv``).
