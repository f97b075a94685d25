============================
Nekkar-MIMO Design Review
============================

1. Method
=========

The architecture was reviewed against the requirements before design work by
reviewers who had no part in it. They worked concrete cases through it step by
step and reported only faults they could show with a failing case. A second
reading of the plan added the cases R-14 to R-19. Each row below gives the
failing case, its severity, the fix now in the architecture or the reason for
none, and the test or run that covers it. A coverage entry marked *not yet
written* names a test that does not exist in this release.

2. Findings
===========

The findings and their resolutions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R-01
     - Each chip normalized the downlink by its own column norms, so the sum
       over two 64-antenna chips was no longer diagonal (about -33 dB
       worst-layer leakage with ZF) and differed from a 128-antenna chip.
     - high
     - The root computes beta from n_l = (D G D)_ll and sends it with the
       inverse.
     - make test-tree_dl (every downlink beat of two 64-antenna chips and of
       one 128-antenna chip equal to the same model, and of four 16-antenna
       chips); make test-tree_dl_leakage (leakage of the whole array on two
       and four 16-antenna chips, -62.0 and -61.4 dB); tree_dl_leakage_full
       on four 64-antenna chips is written but not yet run.
   * - R-02
     - One array cannot run uplink detection and downlink precoding in the
       same symbol period. After a UL-to-DL switch the first DL symbol gets
       4,432 of the 13,104 cycles it needs.
     - high
     - None in RTL, because one array serves both directions and no DL
       deadline is set. The sharing rule and the DL share during UL bursts
       are specified.
     - make test-dl_overlap (a downlink symbol across an uplink data burst
       and the next pilot burst, every beat exact, no input stall, weights
       ready within 612 cycles, DL throughput in each phase).
   * - R-03
     - With K not a multiple of L the residual kept the energy of unused
       cover codes, so K = 13, L = 4, P = 2 counted 8 instead of 11 degrees
       of freedom a group and sigma^2 was 1.4 dB high.
     - medium
     - dof = antennas x (pilot subcarriers in the bundle - K).
     - che unit test at K = 5, 13 with L = 4; make test-k_not_multiple
       (noise and SINR at K = 5, 6, 13, 14 with L = 4).
   * - R-04
     - 1-PRB bundles last 48 cycles while gram needs 64, wgen 64 and inv 80,
       and the store would be 133 % busy.
     - medium
     - che has absolute priority at the store, gram and wgen are paced, the
       backlog waits in the store, and the 2 us figure is stated for bundles
       of two or more PRBs.
     - che unit test with 136 back-to-back 1-PRB bundles, wst arbitration
       test; make test-bundles_1prb (136 one-PRB bundles at K = 12).
   * - R-05
     - Two 32-bit adds in one stage take 2.2 ns against the 2.0345 ns period,
       and the real adds are 38 to 44 bits wide.
     - high
     - One carry-propagate add a stage, carry-save inside trees, and an early
       synthesis run before stage counts were frozen.
     - make synth-probe (figures in the architecture document); make synth
       unit by unit (figures in the README; gram and mac not yet run at
       full size, che failing by 284 ps before its last arithmetic changes,
       inv not finished).
   * - R-06
     - Two fixed fraction bits in the estimate fail the accuracy target at
       -42 dBFS (about -38 dB output error at a 30 dB condition number).
     - high
     - Shadowed estimate scale F of 1 to 6 fraction bits, set by software
       from the input power meter by the rule of the interface datasheet.
     - make numerics sweep from -6 to -42 dBFS; make test-accuracy and make
       accept (accuracy_full) at -6, -12, -24, -36 and -42 dBFS.
   * - R-07
     - A noise estimate from the rounded estimates misses the SINR target by
       up to 0.08 dB rms at -42 dBFS and 30 dB SINR.
     - high
     - The residual energy is taken from the exact despread sums.
     - che unit test of R; make numerics SINR cases.
   * - R-08
     - gram could not hold its local Gram while the children's arrived
       100 to 175 cycles later.
     - medium
     - A Gram merge buffer of four bundles in every chip.
     - gram unit test with late children; make test-tree_quad (four
       16-antenna chips at one RE every four cycles, every bundle valid,
       weights within 2 us); make accept runs tree_quad_full (four 64-antenna
       chips over 273 PRBs): no Gram is lost and every output is exact, but
       the weights of the deepest leaf were ready up to 996 cycles after the
       last pilot RE against 983 with Gram frames streamed through the merge
       (1,112 before), so that run fails (known issue). The gram unit test
       covers a child frame cut while it is streamed (scenarios B9 and B11),
       and make test-tree_cut_gram (a16_l8_c4) cuts the leaf's Gram packet
       after its first link frame: the bundle is invalid on every chip and
       the next slot exact.
   * - R-09
     - A new pilot overwrote weights that a DL symbol still needed, so its
       remaining REs were zeroed depending on timing.
     - high
     - DL symbols are bound at the root and pin every bundle they have yet
       to load, and slots come from a free set with a per-generation map
       (R-18). Any RE that still finds another generation is zeroed and
       flagged.
     - make model (wst and wst_nolead runs); wst unit test of pins; make
       test-dl_bundle_change (a pilot with another bundle size while a bound
       symbol is still read, no RE zeroed).
   * - R-10
     - A pilot dropped at a leaf of a depth-two tree deadlocked the middle
       chip or mixed generations.
     - high
     - Child timeout at every node, generation and bundle tags on Gram and
       inverse frames, incomplete flag, invalid inverse for an incomplete
       bundle, stale frames dropped.
     - gram unit test with a child beyond the timeout and a stale frame;
       make test-tree_drop (the deepest leaf of a two-chip and of a
       four-chip tree misses a pilot; its parent raises CHILD_TO, every
       chip but the leaf counts the slot's bundles bad, the slot's REs leave
       the root as zeros with INVALID, and the next slot is exact); make
       test-tree_cut_gram (a line cut beyond CFG_CTO).
   * - R-11
     - With two identical users in MMSE mode one exponent per bundle left
       the healthy layers about 2 significant bits.
     - high
     - Per-row exponents of D and A, column equilibration shifts (R-16), the
       weight shift from n_l and the MMSE near-singularity flag.
     - make numerics rank-deficient case; inv unit test with two identical
       users.
   * - R-12
     - Link re-initialization after one chip's core reset flushed repeatedly
       and reused sequence numbers.
     - high
     - INIT and INIT-ACK with a reset epoch, one flush per new epoch, frames
       tagged with the epoch (see R-15).
     - make model (link run with resets of either end); make test-link
       (reset of either end in mid-traffic and during INIT, cases L1 to
       L4); make test-tree_child_reset (core reset of the only child of two
       chips, and of the middle chip or the deepest leaf of four, halfway
       through a data burst; the parent raises LINK_DOWN, the links come up
       in a new epoch within about 1,300 cycles of the ROLE write, the
       slot's later REs leave as zeros with MERGE_TO and the next two slots
       are exact); make test-tree_stale_epoch (frames of the old session
       dropped with STALE_EPOCH on both ends).
   * - R-13
     - The four-chip budget had 83 cycles of slack with inv at 100 % load,
       so one replay made every later bundle late.
     - medium
     - inv accepts one bundle every 80 cycles, the deadline is required on
       error-free links and the CRC test reports the worst weight latency.
     - inv unit throughput test; make test-link (replay cost at line
       rate); make test-tree_crc (two and four chips with bit errors on every
       line, outputs bit-exact, worst weight-ready time 714 cycles and RE
       latency 506 cycles under 77 CRC errors and 16 replays); make
       test-tree_crc_slot (the deepest leaf's detector frames fail their CRC
       for about 9,000 cycles across a slot boundary at full carrier,
       outputs bit-exact, worst weight-ready time and RE latency under
       replay reported).
   * - R-14
     - A line-rate DL symbol that outranked weight generation starved it
       through a pilot burst, so UL weights were late and the input FIFO
       overflowed.
     - high
     - Weight generation ranks above DL precoding. The DL input is held
       when the array has no cycles for it. Pins keep DL weights safe.
     - mac arbitration unit test; make test-dl_overlap (weights of the pilot
       ready within 612 cycles while a downlink symbol runs, no input stall).
   * - R-15
     - A core reset cleared the epoch register to its reset value, so the
       partner took the new INIT for a repeat, never flushed, and the link
       hung.
     - high
     - A port leaving reset stays quiet for longer than a round trip, then
       learns the last epoch its partner saw and takes the next one, as the
       tree port document states. The echo alone is not enough (case L2).
     - make model: link_rule0 shows the failure with the epoch cleared by
       reset, link_rule1 shows the echo alone failing, link passes with the
       fix.
   * - R-16
     - An 18-bit D with row exponents alone reached only about -38 dB with
       one layer 30 dB weaker than the others.
     - high
     - Column equilibration shifts c_j applied to the estimates before the
       array, with per-row exponents folded into the weight shifts.
     - make numerics power-imbalance case; inv unit test.
   * - R-17
     - Generations were only slot and symbol, so after 10 ms a bundle not
       rewritten by a shorter pilot passed old weights as current.
     - high
     - The generation includes the system frame number, and a superseded
       generation's slots are freed, so only the live generations exist.
     - wst unit test of supersession and MISMATCH; make test-frame_wrap
       (across the frame and SFN wrap, a later pilot over fewer PRBs) and
       make test-generations.
   * - R-18
     - With a bundle-size change a pilot overwrote slots that a bound DL
       symbol had yet to read, because slot index equalled bundle index.
     - high
     - Slots come from a free set with a bundle-to-slot map per generation,
       and a bound DL symbol pins its remaining bundles.
     - make model (wst run); wst unit test of pins; make
       test-dl_bundle_change and make test-dl_layer_change (bundle size and
       layer count changed while a bound symbol is read).
   * - R-19
     - Shadow registers committed at every slot change, so a tree could run
       one slot with mixed configurations without a flag.
     - high
     - Commit only at an armed target frame and slot, written last, and a
       configuration id in Gram frames whose mismatch makes the bundle
       incomplete.
     - seq unit test of armed commit; gram unit test of id mismatch; make
       test-reconfig (configuration changed every slot, writes that straddle
       a slot boundary, a commit naming the slot in progress refused).

3. Review of the landed design
==============================

A later code review of the landed RTL, tests and known-issue list worked
cases through the block in the same way. Its findings are listed below with
the fix and the test or run that covers each.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C-01
     - After a root core reset that follows a link frame holding only the
       tag beat of an inverse packet, a child's Gram partial of the slot
       before the reset opened an entry in the root's merge that no local sum
       would join. It held the in-order output until CFG_CTO ran out, so the
       next slot's bundles timed out on every chip (root 3 of 24 valid).
     - high
     - After a core reset the merge holds child Gram tags until che has
       finished its first bundle and keeps that bundle's generation. Until
       the first merged bundle is sent, a child tag of an older generation
       is dropped on arrival and counted in STALE, and nothing of it leaves
       the chip.
     - gram unit test, scenario D; gram checker assertion
       a_child_after_local; make test-cover_dn_stall (next slot valid on
       every chip and exact); make test-tree_reset_recover (root reset
       halfway through a pilot on four chips, next slot valid and none bad on
       every chip, exact); make test-tree_child_reset (first full slot after
       a child reset valid and none bad on every chip, exact).
   * - C-02
     - tree_quad_full ran at CFG_BTO 835, 983 cycles less the store's
       decision window, and so required every bundle within 835 cycles,
       which is stricter than the 2 us requirement. Bundles ready between
       855 and 958 cycles timed out and the run failed.
     - low
     - The deadline is decided by the bound monitor's exact ready time at
       the valid write, which fails a run above 983 cycles on any chip. The
       test runs at CFG_BTO 983 and requires every bundle valid.
     - make accept (tree_quad_full, every bundle of both slots valid, worst
       958 cycles on the deepest leaf, every output exact).
   * - C-03
     - With one-PRB bundles weight generation needs more array time a
       bundle than the bundle's pilot REs take, so the bundles queue. With a
       data symbol right after the pilot, 136 bundles at 128 antennas left
       bundles 103 to 135 unready when their data came, and under the reset
       CFG_BTO 244 of 1,632 REs were dropped with FIFO_OVF. No rule said
       which configurations are safe.
     - medium
     - The interface datasheet (section 6.8) states the rule from the array
       time, its table by bundle size and antenna count, and the outcome
       outside it (zeros with INVALID, BUNDLE_BAD, UL_RE_FLAG, BUNDLE_TO and
       ``irq``, or FIFO_OVF under a CFG_BTO longer than the symbol).
     - make test-bundles_1prb_inside (10 PRBs at CFG_BTO 983 on a64_l16_c1
       in CI, 97 PRBs on a128_l16_c1 in make accept, every RE exact); make
       test-bundles_1prb_outside (136 PRBs on both builds, late bundles
       zeroed and counted, next slot exact).
   * - C-04
     - The inv checker allowed a held inverse output 4,000 cycles
       (a_stall_ends), but wgen legally holds it for a whole data burst while
       one-PRB bundles queue (13,149 cycles at 128 antennas), and a down-line
       outage holds it through the replay timer and a round trip.
     - low
     - The bound is derived in the checker from a full data burst, two
       queued bundles, one inverse packet and one link outage with its
       replay (18,545 cycles at 16 layers).
     - make test-bundles_1prb_outside (a128_l16_c1, 13,149-cycle hold
       passes); make test-inv; every top-level run.
   * - C-05
     - A load of a bundle that its generation never opened, while a later
       pilot had superseded that generation but the store still held it, was
       answered MISMATCH (GEN_MISM), where the bundle life cycle gives
       INVALID.
     - low
     - Such a load is answered INVALID for as long as the store holds the
       generation. MISMATCH is left for a released generation or a freed
       slot.
     - wst unit test (unopened bundle while held and after release); wst
       checker assertions a_ld0_unopened and a_ld1_unopened; make
       test-wst_unopened (REs zero with INVALID, UL_RE_FLAG counted, no
       GEN_MISM).
   * - C-06
     - NKR_LINK_FLUSH_CYC below 3 let the staging queue's idle close take
       the frame CRC before the CRC register held the last beat, and nothing
       stopped such a build.
     - medium
     - nkr_link_txq refuses to elaborate unless the value lies between 3 and
       16 (the CRC register's delay and the 4-bit idle count).
     - make lint and make elab at the shipped value of 8; a Verilator lint of
       nkr_top with the value at 2 and 17 fails, at 3 and 16 passes (run by
       hand, not in CI).
   * - C-07
     - ``.ci/run`` took 362 CPU minutes at commit 810f9b1, which a CI
       machine of two cores would not finish within its 120 minutes.
     - high
     - Unit testbench tasks kept out of line where their logs are unchanged,
       each top-level build dispatching only its own tests, and repeated or
       otherwise covered runs moved to the accept suite, each listed with
       the CI run that still covers its feature.
     - ``.ci/run`` at commit 0f1abd5 on an idle machine: passed, 124 CPU
       minutes and 939 s (verification document, section 7.4).
   * - C-08
     - A bundle of a superseded generation that gram had taken and wgen had
       not yet found had no holder, so the store freed its slot and wgen's
       lookup failed. Its weights were dropped, BUNDLE_OK did not count it,
       and data REs waiting for it left as zeros with GEN_MISM. The random
       traffic of the wst unit test reached the window on both seeds
       unnoticed, and the bounded proof finds it at step 8.
     - medium
     - A slot is held by its own bundle while the bundle is in progress and
       returns to the free set only once it is valid or invalid with no
       reader and no pin. The hold adds only the states that the timeout
       scan covers, so it ends within the bundle timeout. Not fixed: such a
       bundle is freed as soon as it turns valid, before the uplink load
       that waits on it asks again (known issues, section 4).
     - wst unit test, build 1 (find, BUNDLE_OK and timeout checks pass,
       its loads are a listed failure); wst checker assertion
       a_progress_held in every unit and top-level run; make formal-ci
       (nkr_wst_bmc, a_progress_held, depth 14, fails at step 8 without the
       fix); make test-wst_unopened, test-generations, test-missed_bundle,
       test-tree_reset_recover and test-tree_child_reset pass with the
       hold.
   * - C-09
     - With legal input on a tree, a child's downward line stalled across
       the next pilot (36,672 cycles, CFG_BTO at 65,535) lets pilot B
       supersede A while the child still waits for A's inverse. The child
       frees each slot of A as soon as it turns valid, and A's data REs
       leave the root as zeros with INVALID where the model detects them.
     - high
     - Not fixed in this release. The store cannot see from its ports that
       data REs of a superseded generation still wait in the input FIFO, so
       the fix is an uplink pin, bound when a data symbol's first RE enters
       the FIFO and released after its last RE is loaded, like the downlink
       pins (known issues, section 4).
     - make test-tree_stall_pilot (a16_l4_c2, seeds 1 and 2), a listed
       failure.
   * - C-10
     - The interface datasheet did not say how soon after a pilot's last
       beat a downlink symbol binds that pilot, on one chip or on a tree.
     - low
     - Section 4.6 of the interface datasheet gives the bind gap of 16
       cycles, counted at the root from the last beat of the pilot's last
       RE, and what a symbol taken earlier receives. The change was
       measured at 9 cycles on one chip and on trees of two and four.
     - make test-dl_bind_gap (a16_l4_c1, a64_l16_c1, a16_l4_c2,
       a16_l4_c4).
   * - C-11
     - The read data and metadata outputs of wst (``wst_rd_data``,
       ``wst_ld0_meta``, ``wst_ld1_meta``) and ``wgen_mac_mu_data`` leave
       through the RAM wrapper's muxes but were timed as registered ports.
     - medium
     - Added to the list of ports driven through logic in ``syn/nkr.sdc``,
       which ``make synth-ports`` now compares with the elaborated RTL.
     - make synth-ports (107 ports, no difference).
   * - C-12
     - Full-size timing of the large units did not fit the machine: gram
       took 7.4 GB timed flat and mac ran out of memory, and the 16
       elimination steps of inv were never merged because their submodule
       names carry the instance path.
     - high
     - Each instance is compared with its submodules flattened, so the
       steps merge into one module. A unit with kept modules is timed
       whole from timing models of those modules, made a second time at
       the input slews found in the unit. On gram the models gave the flat
       run's worst setup and hold.
     - make synth-gram (models against the flat run of the same netlist),
       make synth-mac, make synth-inv (16 instances, one module).
   * - C-13
     - In an inv elimination step the pivot row read and the 24x24
       multiply shared one cycle (-268 ps), and che's accumulator RAM
       select reached 1,664 loads through a chain of buffers (-28 ps).
     - high
     - The pivot row entry is registered one cycle ahead of its multiply,
       with the same cycles and values. che's accumulator is kept as a
       module of its own, and che meets setup by +124 ps.
     - make test-inv (15 of 15, bit-exact, latency and interval
       unchanged); make synth-che.
   * - C-14
     - Three units still miss setup at full size: inv by -304 ps from the
       elastic FIFO read of its row stage to the row maxima, mac by -201 ps
       on the path from ``dl_mac_set`` to ``mac_dl_ready`` through mac, and
       wgen by -35 ps on its feed-through of the store's read data.
     - high
     - inv is not fixed in this release, because its path needs the FIFO
       read and the compare tree in separate cycles. The mac and wgen paths
       crossed the unit between two ports that each carry the half-period
       budget, and each now has a register at one end (C-18 and C-19).
     - make synth-inv, make synth-mac, make synth-wgen (known issues,
       section 3).
   * - C-15
     - ``syn/nkr.sdc`` gives unit-port delays against the ideal clock, so a
       unit laid out alone fails hold at every register that takes a unit
       input through little logic by the insertion delay of its clock tree
       (119 to 140 ps at WC). This stopped the layouts of wst, ing_align,
       link_tx and link_rx in the clock tree stage.
     - high
     - Unit-port delays follow the clock tree in a layout (C-29).
     - make pnr PNR_UNIT=wst PNR_BUILD=16_4_2, and PNR_UNIT=ing_align,
       link_tx and link_rx at 64_16_273 (known issues, section 3).
   * - C-16
     - Stages dominated by pins (wgen_ld with 7,020 port bits, gram_read
       with 2,989) do not fit the die that the 40 % utilization gives, and
       the clock tree dummy load of wgen_in cannot be placed beside its 11
       RAM macros.
     - medium
     - ``syn/config.mk`` gives wgen_ld a utilization of 1 % and gram_read
       30 %, for about 10 % more pin positions than port bits. The dummy
       load of wgen_in is not fixed. None of the three was laid out again.
     - make pnr PNR_UNIT=wgen_ld, gram_read and wgen_in at 64_16_273.
   * - C-17
     - nkr_top synthesized flat did not pass Yosys' first passes within
       4 GB, so no netlist of the whole top level existed for the
       gate-level checks.
     - medium
     - nkr_top is synthesized in one flow run with each unit and each
       replicated module kept as a level of hierarchy (2,948,292 cells at
       16_4_2). The gate-level testbench is built on a library with one
       block a kept module. che, mac, inv and link have not been gates in
       a passing gate_smoke run, and mac not in gate-x (known issues,
       section 2).
     - make gate-netlist; make gate-sim with gram and dl, ing and post,
       and seq, wst and wgen as gates (72 of 72 REs equal to the model);
       make gate-x with every unit but mac as gates.
   * - C-18
     - che's drop of a bundle whose first RE finds all four contexts held
       was never reached, and the datasheet did not give its outcome.
     - low
     - Section 4.3 of the interface datasheet gives it: FRAMING in ERR
       without a count, no weight-store slot, and the bundle's data REs
       zeros with INVALID. The drop for lack of an accumulator is still
       not reached (known issues, section 4).
     - make test-che, 16-antenna bench, case "no free context" (six
       bundles of one RE at the legal rate, four cut INVALID, two dropped
       with one FRAMING pulse each and no allocation or che_done, then two
       valid bundles); che checker assertion a_drop_when_full in every unit
       and top-level run.
   * - C-19
     - The 16-antenna bench of the che unit test had no saturated
       antennas and no refused allocation.
     - low
     - Cases added, and the bench now counts NO_SLOT in ERR against the
       refusals in both benches.
     - make test-che, 16-antenna bench, cases "saturated antennas" (three
       bundles with EST_SAT in the flags, ERR and counter) and "no slot"
       (three refusals with NO_SLOT and INVALID).
   * - C-20
     - No test wrote a pilot table entry while che read the table within a
       pilot symbol, and the datasheet's rule (old or new value, order
       free) did not say which REs must see the new value.
     - low
     - The RTL reads an entry once a pilot RE, at its first beat, with its
       written bit in the same cycle, so an RE uses one whole value.
       Section 8 of the interface datasheet now states that rule and that
       every RE accepted after the write's PREADY uses the new value. No
       RTL change.
     - make test-che, 16-antenna bench, case "table writes in the pilot
       symbol" (a write that meets its own entry's lookup, one that meets
       the lookup before its entry's, one served in the cycle before its
       entry's lookup, one to an entry already read, each estimate and
       read-back against the testbench's model).
   * - C-21
     - The bind gap of section 4.6 of the interface datasheet held only for
       trees whose chips take a pilot's beats in the same cycles as the
       root. On a real tree a child takes its input later, and the
       datasheet gave neither the skew a tree tolerates nor the gap under
       it. With chip 1 of a16_l4_c2 2,000 cycles behind the root, a probe
       30 cycles after the root's last pilot beat reaches chip 1 before its
       pilot starts, and chip 1 outputs it as zeros with GEN_MISM while the
       root precodes it with the pilot.
     - medium
     - Section 5.5 of the interface datasheet gives the skew a chip may
       have behind its parent, ``min(CFG_CTO, CFG_MTO, 248 c) - 250``
       cycles (742 at the reset timeouts up to 64 antennas), and section
       4.6 makes the bind gap ``s + 16`` under a skew s, with what a chip
       gives below it. No RTL change.
     - make test-tree_skew_bind (a16_l4_c2 with skews of 2,000, 742 and
       300 cycles, a16_l4_c4 with 2,000, 492 and 300).
   * - C-22
     - A bundle whose inverse never comes keeps its weight-store slot until
       CFG_BTO. With the root reset as chip 1 of a16_l4_c2 takes pilot A of
       136 one-PRB bundles, A holds 136 of chip 1's 144 slots for CFG_BTO
       (30,000 cycles), and pilot B of 16 bundles a symbol period later gets
       8 slots, so its bundles 8 to 15 are lost for the slot. The datasheet
       did not give the outcome.
     - medium
     - Section 6.7 of the interface datasheet gives it: a refused bundle is
       invalid at once with NO_SLOT, counts in BUNDLE_BAD, goes up the tree
       invalid so the root answers it INVALID without CHILD_TO, and its
       data REs leave as zeros with INVALID. No RTL change in this release.
       Software can keep CFG_BTO below the time between two pilots where a
       parent may lose a pilot's inverse (known issues, section 4).
     - make test-tree_slot_held (a16_l4_c2); make test-che_paths reaches
       NO_SLOT on one chip through a held downlink symbol.
   * - C-23
     - With two antennas saturated in a pilot alone, the EST_SAT counter
       read 1 where the model counted the 2 clamped complex estimates of
       the bundle. The datasheet named the counter "saturated estimates",
       which read either way, and WEIGHT_SAT in the same way.
     - low
     - The datasheet now counts a bundle once in EST_SAT and in WEIGHT_SAT,
       as the RTL does with one pulse a bundle like BUNDLE_OK and
       BUNDLE_BAD, and the model follows it. No RTL change.
     - make test-che_sat (a16_l4_c1).
   * - C-24
     - inv missed setup at full size by -304 ps from the elastic FIFO read
       of its row stage to the row maxima, by -91 ps at the 24x24
       multiplies of the update lanes of each elimination step, and by up
       to -143 ps in the squares, field and noise stages.
     - high
     - The FIFO read and the lane values of a beat are registered ahead of
       the compare tree of the maxima, which adds one capture cycle. The
       single-cycle multiplies wider than 18 bits on both sides (24x24 in
       the update lanes and the row fields, 41x24 in the row fields, 48x20
       in the noise stage) are split at half of one operand, and the next
       add of the pipeline takes the partial products. The DL normalization
       forms x times the squared seed as x times the seed, times the seed
       again in the next cycle. The row fields get
       an entry register for this, which adds one cycle, and the noise
       stage one cycle that its wait for the Gram body hides. The output
       valid of an elimination step leaves a flop. inv latency rises from
       268 to 270 cycles and its accept interval from 77 to 78 at 16
       layers, and the results stay bit-exact to the model.
       A second change cleared the two end points still at -10 ps and
       -2 ps. The reciprocals of the row fields and of the noise stage form
       their Newton product as two partial products at half of the seed,
       which the normalize cycle sums with the seed. The reciprocal of the
       elimination step keeps the single product, because the split form
       there gave -118 ps in that module in one run. In the sum of squares
       a shift past the width of the sum clears the squares one cycle
       earlier, so the shifter takes only even amounts. Latency and accept
       interval are unchanged.
     - make test-inv (15 of 15, bit-exact, 270 cycles and 78 at most at 16
       layers); make test-smoke, test-uc1_short, test-tree_pair (weights
       ready within the deadline) on the first change only; make synth-inv
       (setup +36 ps at WC with no failing end point, worst from one
       elimination step to the next, hold -2 ps at BC at register-file
       write data before repair; the first change alone gave -10 ps).
   * - C-25
     - ``mac_dl_ready`` was decoded from the inputs ``dl_mac_set``,
       ``dl_mac_zero`` and ``wgen_mac_row_valid``. ``dl_mac_set`` and
       ``mac_dl_ready`` both carry the half-period budget, so mac missed
       setup by -201 ps between them.
     - high
     - mac takes downlink beats into two beat registers, and
       ``mac_dl_ready`` is a register that is high while one is free. A
       downlink set that an uplink load needs is announced on
       ``mac_dl_lost`` first and freed once no waiting beat uses it, and
       its waiting beats go ahead of detection. ``mac_dl_ready`` is low in
       the cycle after a detection beat, so that such beats are rare, which
       at 64 antennas kept the input stall of the arbitration phase of
       test-mac at zero (10 cycles without it).
     - make test-mac (6 of 6, no input stall in the arbitration phase at
       64 antennas), make test-dl (4 of 4, 4.00 cycles an RE at 64
       antennas), and the runs of dl_bits, dl_calib, dl_overlap,
       dl_layer_change and dl_bind_gap on a16_l4_c1 and a64_l16_c1 (15 of
       15, dl_calib again taking 38 and 26 REs with the output held), and
       dl_bind_gap and tree_pair on a16_l4_c2 (3 of 3). tree_dl and the
       other tree builds were not run on this RTL before the CI run. make
       synth-mac on the RTL of 6a8725a gave +243 ps setup at WC with no
       failing end point and -2 ps hold at BC at register-file write data.
   * - C-26
     - wgen passed the store's read data and metadata to the array through
       one buffer, between two ports with the half-period budget, and
       missed setup by -35 ps.
     - medium
     - wgen registers the quads and the uplink metadata after the mux of
       its two loaders. The load's done keeps its time, so a set still
       turns READY at the edge that writes its last quad, and the weight
       budget is unchanged.
     - make test-wgen (6 of 6), and uc1_short, smoke and backpressure on
       a64_l16_c1 (5 of 5, weight ready within 570 cycles and no input
       stall, as before); make synth-wgen (setup at WC +135 ps at the
       loop segment of ``wgen_wr_req``, register to register +891 ps, and
       the store's read data no longer among the worst groups, hold at
       BC -2 ps at a register file's write data as before).
   * - C-27
     - The configuration inputs of dl (``cfg_root``, ``cfg_dl_en`` and
       ``cfg_child_en``) reached ``dl_in_tready`` and ``dl_up_dl_ready``
       without a register, the only paths from an input to an output of
       mac, wgen and dl besides the weight-store loop and C-18.
     - low
     - dl registers the three inputs and applies them one cycle later.
     - A search of the elaborated RTL of nkr_top for paths from a unit
       input to a unit output through no flip-flop, which found none in
       mac, wgen and dl after the change (make synth-ports now makes it); make test-dl
       and the top-level downlink tests.
   * - C-28
     - The calibration coefficient of each antenna lane was selected by
       ``mac_dl_beat`` in nkr_dl_out after its last register, so a layout
       of nkr_dl_lane alone, which times that input as registered, was
       optimistic.
     - low
     - Each lane takes its coefficient from a register loaded a cycle
       ahead for the next beat, because the array returns the beats in
       turn. A calibration write at the same edge is passed on, so a beat
       still sees the table of its own cycle. The bound checker asserts
       the beat order.
     - make test-dl, make test-dl_calib.
   * - C-29
     - The port budgets of ``syn/nkr.sdc`` were given against the clock at
       the port, so after clock tree synthesis a unit input was launched
       the whole insertion delay (69 to 140 ps) ahead of the register that
       takes it. Ports of laid-out modules that the enclosing unit drives
       or takes through logic had the register budget.
     - high
     - The clock tree stage names the register clock pin of median
       insertion delay (``syn/pnr_cts.tcl``), and every unit-port delay is
       given again with it as the reference pin, so it follows the tree at
       each corner. A virtual clock was not used, because OpenROAD keeps it
       ideal and its latency is one figure for both corners. Chip and APB
       ports keep the port clock. Synthesis and the stages before the tree
       time as before. The module ports get the half-period budget by name.
     - make pnr PNR_UNIT=wst PNR_BUILD=16_4_2, whose clock tree stage
       found 109 endpoints with hold violations (worst -18.0 ps, against
       1,162 and -373.0 ps with the old SDC) and inserted 128 hold buffers
       (detailed routing not finished when this was written); make
       synth-seq, whose row with the old and the new SDC is the same
       (+290 ps setup at WC, -6 ps hold at BC); make synth-wst on the RTL of
       3a4edd1 (+110 ps and +8 ps, as with the old SDC); make synth-ports
       for the input-to-output paths.
   * - C-30
     - After the mac, wgen and dl fixes, ``make synth-ports`` still found
       paths through logic alone from a unit input to a unit output
       outside the weight-store loop: ``cfg_root`` to the valid outputs of
       gram and post, ``psel`` and ``penable`` to ``pready`` and
       ``pslverr`` in seq, ``che_wr_valid`` to the grants of wst, and the
       schedule lookup from ``ing_sched_slot`` and ``ing_sched_symbol`` to
       ``seq_sched_class``. Each such path leaves a budget that the
       half-period rule cannot split between the two units.
     - medium
     - gram and post register the tree role, so a ROLE write reaches them
       a cycle later. seq drives ``pready`` and ``pslverr`` from their
       registers, which are set only inside an access phase. seq exports
       its schedule table flops and ing looks the class up itself, in the
       same cycle as before. che's estimate write is a request of the
       weight-store loop in ``syn/nkr.sdc``, because it takes the store's
       port ahead of every request.
     - make synth-ports (26 paths, all inside the loop, and the shared
       ports equal to the list of ``syn/nkr.sdc``); make test-gram,
       test-post, test-seq, test-ing, test-smoke, test-regs, test-resets,
       test-tree_pair, test-reconfig.

4. Review of the uplink hold
============================

The change that makes queued uplink data hold their generation in the weight
store was worked through with the cases below, each on the slot table, the
hold counts and the timeout, before the RTL was changed. The Murphi model of
the store (``make model``, wst run) holds the input FIFO and the hold.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - H-01
     - On a tree the root's downward line to chip 1 stalls from pilot A's
       first inverse frame, so chip 1's data REs of A wait at the head of
       its input FIFO. Pilot B supersedes A, and each slot of A is freed as
       soon as it turns valid, because uplink load ports register only on
       an OK answer. A's data REs leave the root as zeros with INVALID
       with legal input.
     - high
     - Every data RE adds to the hold of its generation as it enters the
       input FIFO and leaves it as its output leaves the array. No slot of
       a generation with a hold is freed, and the context is not released.
     - make test-tree_stall_pilot (both seeds, every RE equal to the
       model); wst unit test, wait_d_step with three queued REs;
       a_free_unowned in nkr_wst_chk.
   * - H-02
     - A hold bound per data symbol and released at the symbol's last RE
       needs the store to know the last RE of a symbol, which neither ing
       nor mac marks, and a release at the next symbol's first RE comes
       only after the next pilot, when the slots are needed.
     - medium
     - The hold counts REs, from the FIFO entry to the array output, so
       it ends with the last queued RE and needs no new flag on the load
       path.
     - wst unit test (hold counts in the reference model of every cycle);
       make test-generations, test-close_pilots, test-smoke.
   * - H-03
     - A count that never returns to zero, for example after an RE that
       leaves the array without passing the FIFO count, keeps every slot
       of its generation for ever, and later pilots run out of slots.
     - high
     - Once the generation is superseded its hold ends after CFG_BTO
       cycles whatever the count. Under legal input the queued REs have
       left long before, because every bundle of the generation is
       resolved within CFG_BTO + NKR_WST_SLOTS + 4 cycles of its own last
       pilot RE, at least 4,432 cycles before the next pilot.
     - wst unit test, hold_expiry_step (a bundle loadable at CFG_BTO / 2
       and freed at CFG_BTO + 40 cycles with one RE left in the count).
   * - H-04
     - Pilot B starts while A's queued REs hold all of A's slots. Over the
       whole range B needs NKR_BUNDLES slots and finds 8, so B's later
       bundles find no slot while the hold lasts.
     - medium
     - None in the store, because the old slots are still needed. The
       datasheet states the outcome: NO_SLOT in ERR and ``irq``, the bundle
       in BUNDLE_BAD, its data REs zeros with INVALID, no wait and no hang,
       and later bundles take the slots that A frees. The model check of
       ``free list empty under legal timing`` admits this case only while
       a superseded generation holds slots through queued data.
     - make test-tree_hold_slots (a16_l4_c2, 273 PRBs, the line cut of
       36,672 cycles given to the root's inv checker as an injected
       outage; 18 bundles of B with NO_SLOT on each chip, 432 REs zeroed
       with INVALID, every other RE exact, then a clean slot); make model
       (wst run, and wst spare 1, which still finds case W3 without a
       hold).
   * - H-05
     - A hold add and an allocation of a new generation meet in one cycle,
       or a hold add names a generation whose context is being created or
       released.
     - low
     - An add or a remove counts only for a live context and is ignored
       otherwise. Creation clears the count, and release needs an empty or
       expired hold, so a released context never carries a count.
     - wst unit test (the model applies the same rule each cycle); make
       formal-ci (a_free_unowned, bounded).

5. Review of tree recovery, the APB crossing and the constraints
================================================================

The cases below were worked through on the landed design and its
constraints. Each fix was made where the cause lies, and each test was seen
to fail on the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T-01
     - A child misses a pilot of 74 one-PRB bundles on two 64-antenna
       chips. A merge entry loaded its CFG_CTO timer when it opened, and a
       local sum opened one only when one of the four was free, so the
       bundles closed four at a time, one CFG_CTO apart. The backlog ran
       about 76,000 cycles, 840 of the next slot's 888 data REs were
       dropped with FIFO_OVF and its bundles 0 to 3 were invalid.
     - high
     - A bundle's timer counts from its first arrival. The cycles that a
       local bundle or a child's tag waits for an entry while every entry
       is held and the oldest waits for a source that is not on its way are
       charged against it, and an entry opens, or a later source lowers it,
       with what is left. Time behind gram's own reads is not charged,
       because the children's frames of the bundle are as late.
     - make test-tree_child_miss (a16_l4_c2 in CI, a64_l16_c2 in the
       accept suite); gram unit test; checker assertions in nkr_gram_chk.
   * - T-02
     - A root is reset 100 cycles into a pilot of 74 one-PRB bundles at 16
       layers. It held its child's 70 frames of that pilot until its own
       first bundle of the next pilot and then dropped them one about every
       60 cycles, while the new bundles' timers ran out first, so bundles
       0 to 3 of the next pilot were invalid with CHILD_TO.
     - high
     - Until che has finished its first bundle since the reset, a child
       Gram frame is dropped with STALE when its tag arrives. Under the
       skew rule no frame of the chip's own first generation comes before
       that bundle.
     - make test-tree_reset_drain (a64_l16_c2); make
       test-tree_reset_recover (frames from before the reset dropped, the
       next slot valid everywhere); gram unit test.
   * - T-03
     - rst_n falls within the setup window of a pclk edge while an APB
       write waits for the core's acknowledge. The core-up flag came from
       a reset synchronizer that rst_n cleared asynchronously and was data
       of the bridge's state, request, ready, error and read data flops, so
       the bridge could end idle with its request set. The write answered
       PSLVERR then ran after the release, and the first read returned its
       answer unexecuted.
     - high
     - The core's live and up flags reach pclk only through the handshake
       synchronizer under the APB reset. After a reset the core keeps its
       up flag low until it has seen the pclk side halted, so no reset is
       missed and no request from before it is served after the release.
     - make test-apb_core_reset (a16_l4_c1, three pclk frequencies); seq
       unit test; checker assertions in nkr_seq_chk.
   * - T-04
     - The clocks were declared asynchronous, while the held request (49
       bits) and response (33 bits) cross without synchronizers, qualified
       by a synchronized request or acknowledge, with nothing bounding
       their skew.
     - medium
     - Every path between clk and pclk is bounded by one clk period,
       ignoring clock latency, and hold between them is not checked.
     - make synth-seq; make pnr (seq), both clocks met at WC and BC.
   * - T-05
     - In a unit run rst_n carries the synchronized core reset, but it was
       false-pathed, so the release that the datasheet serves in the next
       cycle was timed nowhere.
     - medium
     - rst_n of a unit is a registered input with the register budget, and
       recovery and removal are checked at every reset pin. Only the chip's
       reset ports are false paths. Synthesis still times data pins only,
       because the reset nets are not buffered before placement.
     - make pnr (ing_frame and seq), recovery and removal of rst_n in the
       corner report.
   * - T-06
     - The SDC timed 2,035.0 ps, not the 2,034.5 ps of 491.52 MHz, and
       pclk at 100 MHz with 4,000 ps budgets, while the testbench runs pclk
       at up to 345 MHz and no document gave its range.
     - low
     - The clock is 2,034.5 ps. The datasheet gives pclk up to 350 MHz, and
       the SDC times it there with 40 % of its period for each APB budget.
     - make synth-seq, make pnr (seq).
   * - T-07
     - make coverage keyed a waiver by unit and kind, so waiving one wst
       cover point hid every cover point of wst.
     - medium
     - A cover point is waived by name, and a malformed waiver fails.
     - make coverage; the CI coverage data with c_no_slot zeroed fails it.
   * - T-08
     - The SerDes model delayed 49 cycles, 99.7 ns, under the 100 ns a hop
       of the requirements, and the four-chip figures were measured with it.
     - low
     - The model delays 50 cycles (101.7 ns), and the four-chip runs were
       made again.
     - make accept (tree_quad_full), make test-tree_quad, test-link.
