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
make pnr                                    eleven layouts finished with no
                                            negative slack and no route DRC, seq
                                            whole at full size, a complex MAC each
                                            of mac and gram, the rounding stage of
                                            mac at 16_4_2, an estimate component,
                                            a residual term and a despread lane of
                                            che, an antenna lane of dl, the
                                            framing stage of ing, the detector
                                            frame packing of post and one update
                                            of an inv elimination step. No unit
                                            other than seq is laid out whole, and
                                            the stages that are not are listed in
                                            the README (README, Layout). Only seq,
                                            the framing stage of ing and the
                                            complex MAC of mac were laid out with
                                            this release's SDC. The other eight
                                            were made with the SDC before it
                                            (2,035.0 ps, the reset release of
                                            post_pack untimed) and the inv update
                                            on RTL that has changed since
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
cover point ``c_ld_mismatch`` of wst      no top-level coverage run has a load
(``make coverage``)                       answered MISMATCH since queued uplink
                                          data hold their generation, so wst's
                                          cover points are at 2 of 3. The wst
                                          unit test checks MISMATCH answers of
                                          both load ports, but ``make
                                          coverage`` collects the top-level
                                          coverage builds only. A top-level
                                          case would need data queued past
                                          CFG_BTO after the next pilot (listed
                                          in ``dv/tests/known_failures.txt``)
``.ci/run`` on two cores                  misses the 90-minute limit. Under
                                          ``taskset -c 0,1`` with an empty HOME,
                                          the run of commit ab4fe0f had given 79
                                          of its 168 test, mutant and proof
                                          results after 90 minutes, all passing.
                                          On eight cores it took 38 min 47 s
                                          and 261 CPU minutes, against 120 for
                                          the previous release. The new tests
                                          add about 18 CPU minutes and the smoke
                                          run of a64_l16_c1 takes 32 s of CPU
                                          against 27 s on 9a9350f, but the cause
                                          of the rest was not found, and no run
                                          was moved out of CI
recovery and removal in synthesis         not timed by ``make synth``, because
                                          the reset nets are not buffered before
                                          placement. The layouts time them
hold at the fast corner before repair     seq -6 ps at the ``irq`` output and
                                          link -6 ps at its ``tx_ctrl`` and
                                          ``tx_valid`` outputs against the -50 ps
                                          minimum budget of chip ports, che
                                          -22 ps from the pilot write data port
                                          into its table macro, and -2 ps at RAM
                                          and register-file write data in ing,
                                          che, inv, wgen, mac, post, link and dl
                                          (``make synth``), all before clock
                                          tree synthesis and hold repair
layout of wst at 16_4_2                   not finished. The first attempt
                                          stopped in global placement and the
                                          second in the clock tree stage, where
                                          hold repair at 1,162 endpoints
                                          (-373 ps) left no room to place. A
                                          third, with the unit-port delays
                                          against the clock tree (design review
                                          C-29) on the RTL of 3a4edd1, before
                                          the uplink hold, passed the clock tree
                                          stage (109 endpoints, -18.0 ps,
                                          repaired with 128 hold buffers) and
                                          global routing (+20.8 ps setup), and
                                          was stopped in detailed routing at
                                          10,466 violations after its first
                                          iteration and 13.9 GB, to free the
                                          machine's memory. No layout of the
                                          present wst RTL was started
layouts of link and wgen                  missed after two attempts each, the
                                          transmit side and the receive pipeline
                                          of a tree port at the flow's limit of
                                          hold buffers, wgen_in when a clock
                                          tree dummy load could not be placed
                                          and wgen_ld in pin placement with
                                          7,020 port bits (README, Layout)
layout of the estimate reads of gram      stopped in pin placement, 2,989 port
                                          bits against 2,860 positions on a die
                                          sized by the utilization of
                                          ``syn/config.mk``
layout of the gain alignment of ing       stopped at the flow's limit of hold
                                          buffers with -128.6 ps left, and the
                                          framing stage of ing was laid out as
                                          the second attempt
stages not laid out                       ing's power meter (58,537 cells at
                                          every build) and input FIFO, post's
                                          scale stage (37,812 at 16_4_2), merge
                                          and unpacking, wgen's row issue and
                                          write-back, link's receive buffers,
                                          transmit staging and port control,
                                          and the rest of mac, gram, che, inv
                                          and dl, for lack of time (README,
                                          Layout)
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
  one-way outage longer than NKR_LINK_DOWN_CYC can exceed it without a
  design fault once the port's replay window is full, so a test that injects
  such a cut adds its length to the bound of the root's checker while the cut
  can hold the stream. Only ``tree_hold_slots`` does so. Its root stalled for
  35,744 cycles against the derived 18,481 at 4 layers (the binary of ``make
  test-tree_hold_slots`` run with ``+inv_stall_figure``). The allowance of two
  queued bundles in wgen is an estimate (the longest run measured 93 cycles
  past the burst).
* The uplink hold keeps every slot of a generation while any data RE of it
  is queued, not only the slots of the queued REs' bundles. A pilot that
  comes while a chip's data still wait for the previous generation, which on
  a tree a stalled downward line causes with legal input, finds only the 8
  spare slots free, and its bundles past them that are allocated before the
  queued REs leave are invalid with NO_SLOT (interface datasheet, section
  6.9). In ``tree_hold_slots`` over 273 PRBs, 18 bundles of B were refused
  on each chip. A hold per bundle would free more slots but needs a count for
  every bundle. On one chip only symbols sent closer than their symbol period
  reach the case, which the input rules forbid.
* The hold counts data REs from the input FIFO to the array output, so it
  relies on every such RE leaving mac with the generation it entered with.
  A count that does not return to zero is cut off CFG_BTO cycles after the
  supersession, and a queued RE that outlives the hold leaves as zeros with
  GEN_MISM. No top-level test leaves a count above zero, and the wst unit
  test does so only at the store's ports (hold_expiry_step).
* A bundle whose inverse never comes, for example on a child after a reset
  of the root, keeps its slot until the bundle timeout even when a newer
  pilot supersedes its generation, where it was freed at once before. A pilot
  that follows within CFG_BTO of such a pilot can therefore find fewer than
  NKR_BUNDLES free slots, and its last bundles are refused with NO_SLOT, as
  the interface datasheet states (section 6.7). This needs no more than one
  pilot a slot, for example pilots on symbol 13 and on symbol 0 of the next
  slot. ``tree_slot_held`` reaches it on two chips, and a pilot of up to
  NKR_BUNDLES bundles then loses the bundles beyond the free slots for that
  slot.
* The outputs ``cmac_*_next`` of nkr_gram_cmac, the operands of nkr_inv_upd
  and the staged beats and descriptors of nkr_link_tx are driven through
  logic after their last register on the side of the unit that holds them.
  ``syn/nkr.sdc`` gives them the half-period budget by name (``module_ports``), so their layouts are no longer optimistic. These
  are ports of modules, not of units, so ``make synth-ports`` does not
  compare the list with the RTL, and a module port that changes class must
  be added or removed by hand.
* Unit-port delays are given against the clock tree only in a layout, where
  the clock tree stage names the register clock pin of median insertion
  delay as the reference pin of every unit-port delay (``syn/pnr_cts.tcl``).
  A unit port then meets its register with the skew of the tree between the
  two, where it had met it with the whole insertion delay. In wst at 16_4_2
  the register clock pins were reached 294 to 401 ps after the clock at WC
  and the reference at 359 ps, and the clock tree stage repaired hold at
  109 endpoints, worst -18.0 ps. The register at the far end of the
  port sits in another unit, whose depth in the chip's tree is not known
  from a layout of one unit, so the reference stands for it and is not a
  measurement of it.
* The bind gap of the interface datasheet (section 4.6) is checked on one
  chip and on trees of two and four 16-antenna chips whose chips all take
  the pilot's beats in the same cycles, and with input skew (section 5.5) on
  two and four chips, where on four every chip but the root has the same
  skew. A leaf behind its own parent on a tree of depth two is not run. While
  cover_all_wait was written, a downlink symbol taken about 30 cycles after
  the first pilot's last beat on a16_l4_c2 was answered NO_WEIGHTS on every
  beat. Neither ``dl_bind_gap`` (with the range, bundle size, dropped Gram
  frames and held outputs of that test) nor ``tree_skew_bind`` (chip 1 up to
  2,000 cycles behind the root, a probe 30 cycles after the root's last pilot
  beat) reproduced it on the present RTL. Skew gave the pilot's beats, or
  zeros with GEN_MISM on the late chip, never NO_WEIGHTS, so skew does not
  explain it, and its cause is not known. The downlink model binds a pilot at
  its last RE, so a test must keep its downlink symbols 16 cycles or more
  (``s + 16`` on a skewed tree) behind a pilot.
* The bundles of a pilot that a child missed close at the pace of gram and
  inv once their CFG_CTO has run out, not each exactly CFG_CTO after its own
  arrival. The last of 74 one-PRB bundles closed 5,417 cycles after the
  pilot's last beat on two 64-antenna chips, 1,321 cycles past CFG_CTO
  (``tree_child_miss``, a64_l16_c2). Only the cycles that an arrival waits
  for a merge entry held by a bundle that waits for a source not on its way
  count against its timeout, so a bundle delayed in another way waits for
  its children longer than CFG_CTO from its arrival.
* A child or local tag that arrives in the very cycle in which the timed-out
  entry of its bundle starts to leave opens a second entry for the same
  bundle, which is sent later, out of order, and dropped as stale by the
  parent, where the tag should be dropped as stale at once. This was found by
  reading the merge and predates this release. No test reaches it.
* gram's bundle queue registers its ready flag, so a che_done in the first
  cycle after a core reset would be lost with FIFO_OVF. che cannot finish a
  bundle that early, so no legal input reaches it (gram unit test only).
* After a core reset a chip drops every child Gram frame that arrives before
  its own first bundle. A child that takes its input earlier than its parent,
  outside the skew rule, can lose its frames of the first pilot after the
  parent's reset in this way. The frames that a child queued while its parent
  was in reset still reach the parent after the port is up, one frame in
  ``NKR_GB_BEATS + 1`` cycles or more, so a pilot that starts before they are
  through can time out bundles with CHILD_TO (interface datasheet, section
  5.1). ``tree_reset_drain`` starts the next pilot long after.
* A second core reset that starts within 3 pclk plus 3 clk cycles of the
  release of the first, before the APB bridge has seen the core up again,
  and spans no pclk edge can go unseen by the bridge, and a transfer that
  waits for the core is then served after it (interface datasheet, section
  7). No test applies two resets that close together.
* The APB tests sweep every ordering of the rst_n edge against the clk and
  pclk edges, but a simulator never leaves a synchronizer flop metastable,
  and the handshake of the bridge has no formal proof or protocol model.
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
* No test reaches che's drop of a bundle whose first RE finds both
  accumulators in use (interface datasheet, section 4.3), which pilot REs
  above the legal rate or with missing subcarriers can cause. The che unit
  test reaches the drop for lack of a free context, whose outcome is the
  same, but the release of an accumulator has no port event from which the
  testbench could predict the case.
* At the top level ``che_sat``, ``che_paths`` and ``tree_slot_held`` reach
  saturation, NO_SLOT and table writes during a pilot burst, but not a table
  write that meets the lookup of its own entry, which only the che unit test
  reaches.
* mac drops ``mac_dat_ready`` whenever its 16-RE look-ahead buffer is full.
  This stalls the input only if the store does not grant weight loads in
  time, or for runs shorter than one load (framing-error fragments, backlogs
  draining above line rate at 16 or 32 antennas).
* When an uplink load takes back a downlink set, the downlink beats that
  wait in mac for that set go to the array ahead of detection, up to two
  cycles each time. At 64 antennas detection at line rate has no spare
  cycle, so these cycles are made up only from the 16-RE look-ahead buffer
  and the gaps of the input.
* The lane coefficients of dl are chosen a cycle ahead for the next beat in
  turn. This relies on dl issuing the beats of every RE in order and mac
  returning them in order, which the dl checker asserts
  (``a_beats_in_turn``).
* Weight generation costs 80 array cycles a bundle at 64 antennas, the same as
  inv's acceptance rate, because loading mu does not overlap the rows.
* The weight-store proofs are bounded, at 16 cycles from reset (``make
  formal``) and 12 (``make formal-ci``), with 10 slots, fewer than 8
  generations, bundle numbers below 4, timeouts below 8 cycles and a hold on
  the watched generation only, so neither reaches a bundle's whole life
  (written, read, superseded, freed). The CI bound was 14 cycles before the
  uplink hold, whose inputs kept the 13th cycle unfinished after 6 minutes. The
  induction of ``a_free_unowned`` and the reader ordering is undecided after
  two attempts: k-induction at depth 10 failed its step at once without
  helper invariants, and abc pdr proved two of the 11 properties in 20
  minutes (``formal/wst/ind``, outside ``make formal``). ``make formal`` was
  not run on the harness with the hold.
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
