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
downlink tests at the top level             nkr_dl is built, unit-tested and wired in
                                            ``nkr_top``, and a four-chip run gives one
                                            DL beat per 16 antennas for every layer
                                            RE, but no top-level test compares DL
                                            outputs with a model, so the use case 2
                                            leakage figure is not measured
DL bit identity, DL leakage on 2 and 4      not written, for the same reason
chips, DL overlap with UL bursts, layer
count change during a DL slot
four-chip full-size acceptance run          ``tree_quad_full`` stops at its start,
(``tree_quad_full``)                        because the model holds at most 128
                                            antennas
core reset of one non-root chip in          not written
mid-traffic (tree)
coverage and formal in CI                   not added; ``make formal`` runs outside CI
                                            (about 40 minutes for the link and the
                                            weight store)
make pnr                                    not written
make synth on the full design               run unit by unit; mac not synthesized,
                                            gram only at reduced layer counts, and
                                            che, wst and inv as listed in section 3
per-antenna DL saturation counters          nkr_dl produces them, seq has no registers
                                            for them; only the per-beat flag and the
                                            DL_SAT counter are visible
stale-epoch error bit                       the link reports frames of another
                                            session, seq has no error bit or counter
                                            for them
==========================================  ==========================================

3. Failing tests and unmet targets
==================================

The failing runs and missed or unmeasured targets are listed below.

========================================  ==========================================
test or target                            reason
========================================  ==========================================
tree_drop (a16_l4_c2, seeds 1 and 2)      after a child misses a pilot symbol, the
                                          slot's REs leave the root zeroed with
                                          NO_WEIGHTS as well as INVALID, while the
                                          interface datasheet (section 5.1) names
                                          INVALID alone, and the child counts no bad
                                          bundle
tree_quad_full (accept suite)             the model holds at most 128 antennas, so
                                          the four-chip run of 64-antenna chips
                                          stops at its start
use case 1 figures on four chips          measured on 16-antenna chips only
                                          (tree_quad); the full-size four-chip run
                                          is the one above
use case 2 leakage below -40 dB           not measured (no downlink model)
timing of che at 2,035 ps                 the first synthesis (``make synth-che``)
                                          failed by up to 412 ps at 4,774 end points
                                          (multi-operand adds, 26 x 26 squares, the
                                          estimate multiply); the adds and the pilot
                                          read are now split over more stages, but
                                          che has not been synthesized again; a
                                          second run at 16 antennas did not finish
timing of the weight-store grant ports    the grants are combinational from the
                                          requests, so under the half-period port
                                          budget of ``syn/nkr.sdc`` they fail by up
                                          to 343 ps; the whole request-to-grant loop
                                          through wgen and wst measures 812 ps
timing of inv                             two synthesis runs did not finish (one
                                          stopped after 29 minutes, one still in
                                          Yosys' optimization after an hour)
timing of mac                             not synthesized; at 4 layers the run went
                                          past 12 GB of memory
timing of gram at 16 layers               not run; 8 layers meets 2,035 ps with
                                          634 ps to spare
timing of link and dl                     not synthesized
DL throughput                             5.0 to 5.2 cycles an RE at 64 antennas
                                          with the array free (dl unit test), above
                                          the 4-cycle line rate; the DL share during
                                          uplink bursts is stated, not measured
CI time                                   ``.ci/run`` took about 18 minutes on 8
                                          cores with other jobs beside it (lint
                                          33 s, test 835 s, elab 40 s, mutants
                                          134 s), above the ten-minute aim; the
                                          builds of eight top-level
                                          configurations take most of it
========================================  ==========================================

4. Weaknesses
=============

These weaknesses were found by the tests, by reasoning or by the models, and
are not fixed in this release.

* A detector frame that a link session flush cuts short, followed by the next
  frame, is taken by post as one frame. The REs of the cut frame still due are
  filled from the next frame's tag and body beats and leave unflagged under
  the cut frame's tags, and the next frame's own REs time out with MERGE_TO.
  Closing this needs the link to end a cut packet with its last flag, so that
  post applies its short-frame rule and the missing REs time out.
* wgen does not check the length of an inverse frame. Off the root, after a
  link session flush, the cut head of one frame joins the next frame, and the
  first bundle's slot can become valid with wrong weights and no flag.
  Counting the body beats and marking the context invalid on an overrun or a
  short frame would close it.
* A downlink layer frame cut by a session flush can give one malformed DL RE
  (architecture document, section 4.7.1).
* An enabled child port whose link is down stops the parent's inverse stream,
  and with it the parent's own weight generation, once its 32-beat transmit
  queue is full (interface datasheet, section 5.2).
* After a child drops a pilot symbol, the REs of that slot leave the root with
  NO_WEIGHTS as well as INVALID, while the interface datasheet (section 5.1)
  names INVALID alone, and the child counts no bad bundle (``tree_drop``).
* Off the root, UL_RE_OUT counts the REs whose partials go up, although only
  the root drives ``ul_out``. The datasheet does not say which is meant.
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
* The bound checkers of ``dv/checkers`` run in the unit tests only. The
  top-level testbench does not bind them, so their assertions are not active
  in the top-level runs.
* The design's D (Hermitian, G D bound) is checked in the model on every
  bundle. The ports do not expose it, so the top-level tests check it only
  through the bit-exact outputs.
* The case of a COMMIT write whose APB transfer overlaps the first beat of its
  target slot (either outcome is legal) is not tested.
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
