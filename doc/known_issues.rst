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
make synth on the full design               seq, ing, dl, wst and link have
                                            full-size rows on this release's RTL,
                                            post a setup figure and wgen a cell
                                            count; che, inv, gram and mac were not
                                            synthesized on this release (README,
                                            Synthesis)
make pnr                                    five layouts finished on this release
                                            with no negative slack and no route DRC,
                                            seq whole at full size, a complex MAC
                                            of mac (mac_cmac) and an estimate
                                            component, a residual term and a
                                            despread lane of che; a complex MAC of
                                            gram (gram_cmac) had not finished
                                            detailed routing, with no negative
                                            slack after global routing; wst at
                                            16_4_2 stopped in global placement,
                                            wgen, ing, post, link's tree port and
                                            inv's elimination step exceed the
                                            layout size, and the rest of mac, gram
                                            and che was not laid out (README,
                                            Layout)
gate-level simulation of the whole netlist  nkr_top is synthesized whole, with each
                                            unit kept as a level of hierarchy, but no
                                            run holds every unit as gates. In
                                            ``make gate-sim`` seven units passed as
                                            gates, Verilator stopped at 10.3 GB on
                                            che's own module of 302,329 cells and at
                                            11.9 GB on mac's of 113,683, and inv and
                                            link were not run as gates. In ``make
                                            gate-x`` every unit but mac passed as
                                            gates, and mac's 793,163 cells need more
                                            than 7 GB in Icarus (README, Gate-level
                                            checks)
==========================================  ==========================================

3. Failing tests and unmet targets
==================================

The failing runs and missed or unmeasured targets are listed below.

========================================  ==========================================
test or target                            reason
========================================  ==========================================
timing of che, inv, gram, mac and wgen    ``make synth-<unit>`` was not run on
at full size                              this release's RTL, or ended before its
                                          timing report; the earlier che figure
                                          (-284 ps) came from mapping every copy
                                          of its lanes flat, which the merged
                                          lane modules of this release replace
grant loop segments in wgen and gram      the launch and capture segments are not
                                          measured, because wgen and gram did not
                                          finish their timing; the grant segment
                                          of wst uses at most 282 ps of its
                                          500 ps (``make synth-wst``)
hold at the fast corner before repair     seq -6 ps at the ``irq`` output and
                                          link -6 ps at its ``tx_ctrl`` and
                                          ``tx_valid`` outputs against the -50 ps
                                          minimum budget of chip ports, and
                                          link, ing and dl -2 ps at RAM and
                                          register-file write data
                                          (``make synth``), all before clock
                                          tree synthesis and hold repair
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
* One-PRB bundles queue for the array, because weight generation needs more
  array time a bundle than the bundle's pilot REs take. With a data symbol
  right after the pilot, only the PRB counts of the interface datasheet
  (section 6.8) have every bundle valid, for example at most 97 one-PRB
  bundles at 128 antennas, and with CFG_BTO at 983 cycles only 10 at 64
  antennas. Outside that rule late bundles time out and their REs leave as
  zeros with INVALID, or, under a CFG_BTO longer than the symbol, wait and can
  be dropped with FIFO_OVF.
* A bundle that truly stalls holds the head of the input FIFO until the bundle
  timeout of 32,768 cycles at reset, so up to that much input can be dropped
  with FIFO_OVF. Software can lower CFG_BTO when every bundle has two or more
  PRBs (interface datasheet, section 6.7).
* The inv checker's bound on a held inverse output (``a_stall_ends``, 18,545
  cycles at 16 layers) is derived from a full data burst, two queued bundles,
  one inverse packet and one outage of a link's down line with its replay. A
  one-way outage longer than NKR_LINK_DOWN_CYC would exceed it without a
  design fault, and the allowance of two queued bundles in wgen is an
  estimate (the longest run measured 93 cycles past the burst).
* When a pilot follows the previous one within the weight latency, the store
  can free a slot of the superseded generation between gram's take and wgen's
  lookup, because nothing holds it then. The bundle's weights are then
  dropped, BUNDLE_OK does not count it, and data REs queued behind it leave
  as zeros with GEN_MISM, where the reference model detects them. This was
  seen only with compressed symbol timing on one chip while building the
  test wst_unopened, and is not in any test. On a tree a stall longer than a
  symbol period could reach it.
* The outputs ``cmac_*_next`` of nkr_gram_cmac and ``out_valid`` of
  nkr_inv_stage are driven through logic after their last register, but
  ``syn/nkr.sdc`` gives them the register budgets of unit ports, which is
  optimistic for a layout of those modules alone.
* The interface datasheet (section 4.6) does not say how soon after a
  pilot's last beat a downlink symbol binds that pilot's generation. A
  downlink symbol taken within about 30 cycles of the last pilot beat was
  answered NO_WEIGHTS on every beat on both chips of a16_l4_c2, where the
  reference model bound it to the pilot. With a gap of 64 cycles it binds
  the pilot. This was seen while writing cover_all_wait and is not in a test.
* The MMSE near-singularity flag cannot be raised when K = 12 P, because the
  noise then has no degrees of freedom and sigma^2 falls to the floor.
* Every cover point is reached and every unit meets the line and branch
  floors, but with thin margins in places: mac's lines at 91.5 % (43 of 47)
  and seq's at 92.1 % (``make coverage`` in the ``.ci/run`` of commit
  e72cf8c). Dropping one more of their runs from the coverage builds could
  fail a floor.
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
* The weight-store proofs are bounded, at 16 cycles from reset (``make
  formal``) and 14 (``make formal-ci``), with 10 slots, fewer than 8
  generations, bundle numbers below 4 and timeouts below 8 cycles, so neither
  reaches a bundle's whole life (written, read, superseded, freed). Each cycle
  past 12 costs about five times the one before, and abc pdr proved one of
  the nine properties in 70 minutes and decided no other.
* The link delivery proof (``formal/link/nkr_link_e2e.sby``, ``make
  formal``) is bounded at 89 cycles from reset with small sizes and timers,
  parity in place of the CRC and one flipped bit a unit. It covers the first
  frames of one session with line faults and clears, but no completed replay
  and no second session. Its tracked-beat properties are not in a bound
  checker, because they need both ends of a link.
* The link's Murphi model runs with channels that hold one unit, and its
  channel run with one credit a channel, because the larger sizes ran past
  the five-minute limit of ``make model`` (tree port document, section 10.4).
* Two mutants are waived as equivalent by reasoning, not by an equivalence
  proof (``dv/mutants/mutants.tsv``).
