=================================
Nekkar-MIMO Verification
=================================

1. Testbench
============

The top-level testbench drives ``nkr_top`` through its ports only and compares
every uplink output RE bit for bit with a transaction-level reference model
written in C from the specification (the interface datasheet, sections 3 and
4 of the architecture document and the numerics document). The model is
called over DPI. Expected values never come from the design.

The testbench is one module, ``tb_top``, with the build parameters
NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS and CHIPS. It instantiates the harness and
runs the one test named by ``+test``. Every test is a task that configures the
block over APB and runs symbols. The parts are listed below.

=======================  =====================================================
part                     content
=======================  =====================================================
nkr_tb_harness           core clock of 491.52 MHz, APB clock (one of three
                         unrelated periods chosen by the seed), one, two or
                         four chips joined by SerDes link models in a tree of
                         depth two
nkr_tb_serdes            tree link with a fixed hop delay (50 cycles by
                         default) and optional bit errors
nkr_chip_if              every port of one chip and a cycle counter
nkr_apb_driver           APB3 transfers, each checked against the transfer
                         time bound of the interface datasheet (section 6.6)
                         while the core is out of reset; a write that ends
                         without PSLVERR is mirrored into the model
nkr_ul_driver            uplink REs from the stimulus generator at one RE every
                         four cycles, so at 64 antennas ``tvalid`` stays high
                         through a burst, short and long REs on request,
                         random data on idle beats, abort on a core reset
nkr_ul_in_monitor        feeds every accepted input beat to the model
nkr_ul_out_monitor       drives ``ul_out_tready`` (always, random or held low),
                         checks that a stalled output stays unchanged and that
                         no output is valid in reset
nkr_scoreboard           pops the model's expected RE for each output, compares
                         tag, exponent, flags, noise, SINR, every layer and
                         TLAST, measures latency and accuracy, tolerates drops
                         only where a test allows them
nkr_env                  configuration, commits, schedule and pilot loading,
                         slot and symbol sequencing, weight-ready timing of
                         every bundle, watchdog, register and counter checks,
                         figures and the verdict
nkr_inv_d_chk            bound to every inv of a top-level build, checks the
                         numerics document's bounds on the design's own D
                         (section 5.1)
=======================  =====================================================

Every test runs from random initial state (``+verilator+rand+reset+2`` and
``--x-initial unique``) with assertions on. At power-up the clocks run for four
cycles with both resets high before the resets are asserted. The bound
checkers of ``dv/checkers`` are bound in every unit test and in every
top-level build, except nkr_inv_d_chk and the weight-ready monitor, which are
bound in the top-level builds only (the inv unit test checks the same bounds
itself). A checker keeps its assertions off until it has seen the
first reset of its clock domain, because the design state before that reset
is random. The flag that records the reset belongs to the checker and has its
own initial value, so it does not depend on the initial-state randomization.
With random
initial values a reset net that starts low has no falling edge, so its
asynchronously reset flops would clear only at the first clock edge; the
sequence gives every reset in the design an edge, and the outputs are checked
for the whole reset. A watchdog fails the test when the
cycle budget of the test runs out, and ``drain`` fails it when an expected RE
does not come out within 50,000 cycles. A test prints ``PASS <test>`` or one
``FAIL <test>: <reason>`` line for each failed check.

2. Reference model
==================

2.1 Scope
---------

The model covers the one-chip uplink bit for bit, per bundle and per RE. It
is organized around a generation table, a bundle store keyed by generation and
bundle, and an output RE queue, so the tree, the downlink and reconfiguration
can be added without restructuring it. The covered steps are listed below.

==========================  ================================================
step                        reference
==========================  ================================================
register mirror, commit     interface datasheet 6.1 to 6.3, late commit
pilot table validity        interface datasheet 7
framing, range, order       interface datasheet 4.3
classification, binding     interface datasheet 6.3, architecture 5
gain alignment, power       architecture 3.1
despreading, estimate, R    architecture 3.2
Gram                        architecture 3.3
inverse and row fields      numerics document 1.3 to 1.8
weight generation           architecture 3.5
detection                   architecture 3.6
output, flags, counters     architecture 3.7, interface datasheet 4.4 to 6.5
bounds on D                 numerics document 2
==========================  ================================================

Behaviour that depends on cycle timing is not predicted by the model. It is
checked by scoreboard rules instead: UL_OVF drops (an ordered subsequence, a
count equal to the counter), bundle timeouts (the uplink tests leave CFG_BTO
above the weight-ready time, and a test that provokes a timeout tells the
model) and FIFO overflow (never provoked). A tree is modeled as one chip with
every antenna of the tree (up to 256), because partial sums are exact. The
tree tests tell the model which data REs leave the root incomplete (zeros
with MERGE_TO), since that depends on the fault that the test injects. For the tree tests the model also gives the
downlink beats of an RE precoded with a stored bundle of a named generation
and calibration 1.0, while the downlink model of section 2.4 covers binding
and calibration on one chip. The link protocol and its timers are not
modeled.

2.2 Double-precision path
-------------------------

For every bundle the model also runs the same algorithm in double precision
on the same aligned input: the least-squares estimate from the exact despread
sums, the noise variance ``R / dof`` with the floor, regularized MMSE or ZF
weights through LDL^H with the pivot rules of the bit-exact path, the MMSE bias
and the SINR. ``dv/model/check_numpy.py`` dumps each case of
``dv/tests/cases/numpy_cases.txt`` through this path and recomputes it with
``numpy.linalg.solve``; the relative difference must stay below 1e-9.

2.3 Stimulus
------------

The generator draws, per slot and bundle, Rayleigh channels or Kronecker
channels with exponential correlation, optionally reshaped to a target Gram
condition number, identical users, a weak layer, saturated and all-zero
antennas and lane gain exponents around the reference. Data symbols are QPSK
to 256QAM. Noise is set by a per-antenna SNR and the level by the data RMS in
dBFS. Pilots are unit-modulus Q1.14 values of random phase, loaded into the
pilot table by the test. Everything is drawn from the test seed.

The estimate scale F follows the rule of the interface datasheet (section
6.2), ``F = min(6, max(1, floor(15 - log2(P_in) / 2)))`` with ``P_in`` the
pilot symbol's mean complex sample power in aligned input LSB squared. The
generator also reports its own noise variance (``noise_power``), against which
the reported noise is checked.

2.4 Downlink model
------------------

The downlink model (``dv/model/nkr_model_dl.c``) keeps its own copy of the
uplink model and feeds it the accepted uplink beats and the APB writes that
the bench sees at the ports, so it follows commits, schedules and pilots as
the core does. When the RE of a pilot symbol's last active subcarrier is
accepted, the generation is complete and the model copies the weights, beta,
validity and snapshot of each of its bundles. The first RE of a downlink
symbol binds the symbol to the newest complete generation, and each RE is
then precoded as the architecture document states (section 3.8): the bundle
from the generation's own layout, beta normalization of the layers below the
generation's K, the lane sums with the detector weights, calibration,
rounding and the SAT flag of each beat. An RE without a generation, outside
the generation's PRB range or in an invalid bundle is expected as zeros with
NO_WEIGHTS, FRAMING or INVALID. The counters DL_RE_IN, DL_RE_OUT and DL_SAT
and the downlink bits of ERR are kept as well.

Two outcomes depend on timing, and the bench checks them by rule. For an RE
that was accepted before a CAL write ended, or while one is in its APB
transfer, each antenna may use the old or the new coefficient, but never a
mix of I and Q. When a test lets a newer pilot overtake a symbol's intake,
which the input rules forbid, an RE may also leave as zeros with GEN_MISM or
INVALID, and any other value fails. For a symbol taken within the bind gap of
the interface datasheet (section 4.6), dl_bind_gap runs a second downlink
model that takes the pilot's last RE only after the symbol's first RE, and
every beat of the symbol must equal the same one of the two models.

The leakage meter applies the definition of the architecture document
(section 3.8) to the output bits. Its own choices are the calibration error
e_a of each antenna, drawn by the test within +-1.5 dB and any phase, with
``CAL a = 1/e_a`` written in Q1.14, 64QAM layer symbols at -12 dBFS a layer,
and the figure taken per bundle run of one symbol, worst layer of the worst
run.

3. Running
==========

The model checks run without a simulator:

.. code-block:: text

    cc -O2 -o nkr_model_check dv/model/nkr_model_check.c dv/model/nkr_model.c \
       dv/model/nkr_model_inv.c dv/model/nkr_model_ref.c dv/model/nkr_model_gen.c -lm
    ./nkr_model_check
    ./nkr_model_check mmth 500 2
    python3 dv/model/check_numpy.py

The second command runs the CFG_MM_TH study of section 5.3 for one seed base
and bundle size. It takes about two minutes.

Each top-level test is one file ``dv/top/tests/<test>.svh`` holding the task
``test_<test>`` and the header lines ``// builds:``, ``// seeds:`` and
``// suite:`` (``ci`` unless it says ``accept``). The runs named
``<build>/<seed>`` on an optional ``// accept:`` line run in the accept
suite instead. A build is named by its antennas, layers and chips
(``a64_l16_c1``) and always has 273 PRBs. The testbench ``tb_top`` is built
once for each build named by any test, with ``rtl/nkr.f``,
``dv/top/common/tb.f`` and every test file, and a list generated in the
build folder dispatches the tests whose ``// builds:`` line names that
build. A run selects its test with ``+test=<test>``
and its seed with ``+seed=<n>``. A unit test is built from
``dv/unit/<unit>/`` once for each line of its ``vflags.txt``.

``make test`` runs every ``ci`` test on each of its builds and seeds, every
unit test and ``check_numpy.py``, in parallel under ``make -j``, and ends
with the line ``N passed, N failed``. The ``ci`` runs of the coverage builds
(section 7.2) run on the coverage build, where a run takes up to twice the
CPU time. ``make test-<test>`` runs one test or unit, and ``make accept``
runs the ``accept`` suite. A run passes when it prints ``PASS <test>`` and
no line beginning with ``FAIL`` or ``%Error`` within ``TEST_TIMEOUT`` (900 s
of CPU time, and four times that in wall-clock time, so that a loaded
machine does not time out a run that waits for a core). A failed build, a
crash or a time-out fails the run. Runs listed in
``dv/tests/known_failures.txt`` are reported as XFAIL, or XPASS when they
pass. ``+verbose=1`` prints the model's bundles and
commits and ``+max_reports=N`` lists up to N mismatching REs.

4. Tests
========

The top-level tests are listed below. All of them run on fixed seeds, on the
build a64_l16_c1 unless the table names others.

==================  ==============================================================
test                content
==================  ==============================================================
smoke               one slot, 4 PRBs, K = 4, a pilot and three data symbols
uc1_short           16 layers, 2-PRB bundles, 24 PRBs, four slots of a pilot and
                    three data symbols at line rate (Rayleigh and Kronecker, MMSE
                    and ZF, up to 30 dB condition number, -18 to -42 dBFS),
                    CFG_BTO at 2 us, weight-ready time of every bundle
uc1_full            273 PRBs, 14-symbol slots with pilots on symbols 2 and 11,
                    eight slots from -6 to -42 dBFS in both modes, condition
                    numbers to 30 dB, weight-ready time of every bundle (accept
                    suite)
corners             odd final bundle at the carrier edge with an all-zero and four
                    saturated antennas, a pilot on symbol 13 followed by the next
                    slot's data, data before the slot's pilot, framing errors
twin_users          two identical users in MMSE and ZF at 40 dB SNR, with NEAR_SING
                    or ILL_COND raised and the other layers within the error
                    target
bundles_1prb        136 bundles of one PRB at K = 12, every bundle valid before
                    the next symbol's RE of it, weight-ready time of every bundle
gains_level         K = 5 and 13 with L = 4 and lane gains, -42 dBFS at 13 dB
                    SNR (about 30 dB SINR after detection)
resets              a core reset alone and an APB reset alone in mid-traffic, an
                    APB access during the core reset, a beat and an APB access in
                    the first cycle after each reset
backpressure        random ``tready``, ``tready`` low within the 64-RE buffer and
                    beyond it
regs                reset values, fields and unused bits, unlisted addresses,
                    pilot, calibration and schedule tables, commit at an armed target, ten illegal commits, W1C,
                    interrupt, counters, power meter, saturation counters, a
                    commit naming the slot in progress (CFG_LATE), the DL_SAT
                    and STALE_EPOCH registers, downlink saturation counts
                    against the model after a near-full-scale symbol
commit_overlap      a COMMIT write whose APB transfer meets the first beat of its
                    target slot at eight offsets, exactly one of taken and
                    CFG_LATE, registers and every output against the model told
                    that order (a16_l4_c1)
sweep               MMSE and ZF at K = NKR_LAYERS over 16 PRBs with 2-PRB
                    bundles, Rayleigh at a 20 dB and Kronecker at a 30 dB Gram
                    condition number, the root's output against the model of
                    the whole array, weight-ready time of every bundle, RE
                    latency (1.5 us on one chip, 2.5 us on a tree), no input
                    stall (a16_l4_c1, a16_l4_c4, a32_l8_c2, a64_l16_c1 and
                    a64_l16_c2)
tree_sweep          the sweep on the other 22 points of 16, 32 and 64 antennas a
                    chip, 4, 8 and 16 layers and one, two and four chips (accept
                    suite)
corner_cover        the corner cases of the requirements at 16 antennas for the
                    coverage build: the odd final bundle at the carrier edge
                    with an all-zero antenna and saturated antennas and
                    pilot-table reads during the pilot burst, a pilot on symbol
                    13 and the next slot's data ahead of its own pilot, framing
                    errors in a data and a pilot symbol, a pilot over unwritten
                    table entries, an interrupt on FRAMING and PSLVERR on an
                    unlisted address (a16_l4_c1)
k_not_multiple      K = 5, 6, 13 and 14 with L = 4, the SINR against the
                    double-precision path and the mean reported noise against the
                    generator's noise variance (bias within 0.25 dB)
generations         two slots of two pilots each with new channels at the second
                    pilot, MMSE then ZF, exactly one output per data RE
pilot_unset         pilot table entries unwritten after power-up and after a core
                    reset give an INVALID bundle and PILOT_UNSET, entries read zero
                    until written, the first transfer after the reset writes the
                    table within the transfer time bound
reconfig            K, PRB range, P (1, 2, 4), L and MMSE/ZF changed every slot
                    through the armed commit, every fourth slot's next set
                    written half before and half after its start, an illegal
                    mixed set armed for its own slot refused, data ahead of a
                    slot's pilot (a64_l16_c1 and a16_l4_c1; reconfig_full runs 40
                    slots up to 273 PRBs in the accept suite)
frame_wrap          from SFN 1023 across the frame and SFN wrap, a commit armed
                    for a slot with no uplink symbol, a pilot on symbol 13 of slot
                    19, a narrower range for a repeated slot number (RANGE), a
                    pilot over fewer PRBs than the range (INVALID)
bad_input           CFG_BTO = 1 between two valid slots (every RE zeroed with
                    INVALID), short, long and swapped REs in a pilot symbol, a
                    decreasing subcarrier in data, identical users in one cover
                    group at K = NKR_LAYERS in MMSE and ZF
missed_bundle       a pilot that never opens bundle 0 under CFG_BTO = 30000, with
                    data over the whole range
wst_unopened        a pilot over two of three bundles and data queued behind
                    the first bundle's weights, the next pilot started before
                    the third bundle's REs load, so they load from a superseded
                    generation that the store still holds (INVALID, counted in
                    UL_RE_FLAG, no GEN_MISM)
close_pilots        pilot B sent 80 to 919 cycles after the last beat of pilot A
                    with a data symbol of two REs a bundle between them and no
                    symbol periods, which the input rules forbid (interface
                    datasheet, section 4.3), so that B supersedes A while some
                    of A's bundles are between gram and wgen; every RE of that
                    data symbol equal to the model or zeros with GEN_MISM, the
                    data symbol after B exact, one output per data RE,
                    UL_RE_FLAG with the zeroed REs, then a legal slot exact
                    with every bundle valid (2-PRB bundles on seed 1, 1-PRB on
                    seed 2)
edge_bundles        P = 4 with a final bundle of 7 PRBs, an all-zero antenna and
                    four saturated antennas, P = 4 over 3 PRBs, P = 1 at PRB 272,
                    P = 2 over the whole carrier
accuracy            output and SINR error at -6, -12, -24, -36 and -42 dBFS, K = 1
                    and K = 16, Rayleigh and Kronecker, 30 dB condition number in
                    MMSE and ZF, F by the rule of the interface datasheet
                    (accuracy_full in the accept suite)
tree_pair           two chips (a16_l4_c2 and a64_l16_c2), the root's output
                    against the model of one chip with every antenna of the tree,
                    links up, exactly one output per RE in order
tree_identity       a two-chip 128-antenna tree (a64_l16_c2) and one 128-antenna
                    chip (a128_l16_c1) against the same 128-antenna model, with a
                    digest of every output bit of each run
tree_order          two assignments of antenna blocks to chips in one run, on two
                    chips (swapped, then in order) and on four (two of four
                    permutations by seed), every output equal to the model
tree_crc            bit errors on every tree line in both directions, replays,
                    outputs unchanged, worst weight-ready time and RE latency
tree_crc_slot       full carrier, the deepest leaf's detector frames fail their
                    CRC from late in slot 0's last data burst until 2,000 cycles
                    into slot 1's pilot burst, so replays run across the slot
                    boundary and a configuration change, every output exact,
                    worst weight-ready time and RE latency under replay
tree_quad           four chips in a tree of depth two (a16_l4_c4); tree_quad_full
                    is the full-size form (four 64-antenna chips, 256 antennas,
                    273 PRBs) in the accept suite
tree_drop           the deepest leaf (two and four chips) misses a pilot symbol,
                    its parent raises CHILD_TO, the slot's REs leave as zeros
                    with INVALID, the leaf counts no bad bundle, the next slot
                    exact
tree_drop_data      a leaf gets 24 REs less (those REs zeros with MERGE_TO, the
                    others exact), then its detector frames are dropped on the
                    line for 1,500 cycles (REs zeros with MERGE_TO or exact, late
                    partials STALE), CFG_MTO 800, the rest exact
tree_child_reset    core reset of a non-root chip (the middle chip or a leaf of
                    four) halfway through a data symbol, every later RE of the
                    slot zeros with MERGE_TO, the parent's LINK_DOWN, ROLE and
                    pilot table rewritten, links up in a new epoch, the next two
                    slots exact with every bundle valid and none bad on every
                    chip
tree_cut_gram       the deepest leaf's upward line cut inside its first Gram
                    packet of a slot for 300 cycles (the short unit dropped as a
                    CRC error and replayed in time, every output exact) or 6,000
                    cycles (CHILD_TO on the middle chip and the root, the slot's
                    bundles bad on every chip, its REs zeros with INVALID, late
                    Gram frames STALE), the next slot exact; at eight layers
                    (a16_l8_c4) the cut falls in the packet's second link frame,
                    after the middle chip holds the tag (a16_l4_c4 and
                    a16_l8_c4)
tree_stale_epoch    a detector and an inverse frame of the deepest leaf, kept by
                    the SerDes model and put back on the lines after the leaf's
                    parent enable is cleared and set, raise STALE_EPOCH on the
                    leaf and its parent (counter 16 at 1 on each, 0 elsewhere),
                    the next slot exact (a16_l4_c2 and a16_l4_c4)
tree_dl             downlink layer symbols at the root after a pilot, every beat
                    of every chip equal to the model of the whole array
                    (a64_l16_c2 and a128_l16_c1 give the same bits, a16_l4_c4),
                    DL_RE_IN and DL_RE_OUT of every chip
tree_dl_leakage     the dl_leakage run on a tree (four conditions over 8 PRBs),
                    every chip's beats against the downlink model of the whole
                    array, leakage on the whole array's output, DL_RE_IN,
                    DL_RE_OUT and DL_SAT of every chip, CFG_BTO 4,096 (a16_l4_c2
                    and a16_l4_c4); tree_dl_leakage_full runs all ten conditions
                    over 273 PRBs on four 64-antenna chips in the accept suite
dl_bits             downlink after a pilot, every TDATA and TUSER bit against the
                    model, K = NKR_LAYERS - 3 and NKR_LAYERS in MMSE and ZF, a
                    symbol before any pilot (NO_WEIGHTS), subcarriers outside
                    the range (FRAMING), random ``dl_out_tready`` on seed 2
                    (a64_l16_c1 and a16_l4_c1)
dl_leakage          leakage through the reciprocal channel over 8 PRBs, four
                    conditions of ``dv/tests/cases/dl_leakage_conditions.txt``;
                    dl_leakage_full runs all ten over 273 PRBs in the accept
                    suite
dl_layer_change     a commit of a new K in the middle of a downlink symbol, a
                    symbol after the commit and before the new pilot (old K
                    and weights), then the new K (a64_l16_c1 and a16_l4_c1)
dl_bundle_change    a pilot with another bundle size while a bound symbol is
                    still read, no RE zeroed, then the output held while a
                    third pilot overtakes a symbol's intake (a64_l16_c1 and
                    a16_l4_c1)
dl_bind_gap         a downlink symbol taken 1 to 16 cycles after the last beat of
                    a pilot, the gap from which it binds the pilot found by
                    bisection, every beat against the downlink models of both
                    bindings, the pilot's generation required from the bind
                    gap of the interface datasheet (section 4.6), the
                    generation before superseded (zeros with GEN_MISM), pinned
                    by a held symbol (its weights) and absent after a core
                    reset (NO_WEIGHTS) (a16_l4_c1 and a64_l16_c1); on the
                    trees a16_l4_c2 and a16_l4_c4 the probe goes to the root
                    and every chip's beats are compared with the model of the
                    whole array, and the first pilot after the reset is
                    probed at the rule's gap while chip 1's Gram frames are
                    dropped for 3,000 cycles and every downlink output is held
dl_overlap          a downlink symbol across an uplink data burst and the next
                    pilot burst over 168 PRBs, weight-ready time of the pilot,
                    no input stall, downlink throughput with the array free and
                    during each burst (a64_l16_c1 and a16_l4_c1)
dl_calib            CAL reset value and read-back, CAL written during traffic,
                    DL_SAT and SAT, random and held ``dl_out_tready``, a core
                    reset in mid-symbol with a beat held across it, then CAL
                    at 1.0 and NO_WEIGHTS (a64_l16_c1 and a16_l4_c1)
cover_hold          the uplink output held past its buffer (UL_OVF), and a held
                    downlink symbol pinning every 1-PRB bundle while the next
                    pilot is refused slots (NO_SLOT) (a16_l4_c1)
cover_child_wait    the root's data waiting 35,000 cycles for a child that missed
                    the pilot, so mac's look-ahead buffer and the input FIFO fill
                    (FIFO_OVF), then a load answered MISMATCH after a newer pilot
                    supersedes the generation (a16_l4_c2)
cover_late_gram     child Gram frames replayed after CFG_CTO and dropped as stale
                    (a16_l4_c2)
cover_flush         a root reset while the child's downlink output is held, then
                    the root rejoins (a16_l4_c2)
cover_dn_stall      the down line to chip 1 cut during inverse traffic, then a
                    root reset between the two link frames of an inverse packet,
                    the children's later Gram of that slot dropped as stale at
                    the root, the next slot exact with every bundle valid on
                    every chip (a16_l8_c4); its first run found inv starting a
                    row pass before the previous pass's field rows were in,
                    after the cut had stalled the inverse output, which
                    deadlocked the root's inverter and is now fixed
tree_reset_recover  a root reset halfway through a pilot of 24 one-PRB bundles
                    while the children take the rest, the children's Gram that
                    reaches the rejoined root dropped as stale, the next slot
                    exact with every bundle valid and none bad on every chip
                    (a16_l8_c4)
tree_child_miss     two chips, a child that misses a pilot of 74 one-PRB
                    bundles (odd seeds) or is reset 100 cycles into it (even
                    seeds), each bundle counted bad by CFG_CTO plus the one-PRB
                    ready time of the interface datasheet (section 6.8), every
                    data RE of the slot zeros with INVALID alone, nothing
                    dropped, the next slot valid and exact (a16_l4_c2, and
                    a64_l16_c2 in the accept suite)
tree_reset_drain    two 64-antenna chips, a root reset 100 cycles into a pilot
                    of 74 one-PRB bundles, the root set up again, the next
                    pilot three symbol periods later valid on both chips and
                    every RE exact (a64_l16_c2)
apb_core_reset      core resets of 1, 3, 10 and 40 cycles falling at every
                    point of an APB write and read of IRQ_EN, on a 0.25 ns
                    grid and either side of every clk and pclk edge, the
                    transfer's answer against the table of the interface
                    datasheet (section 7), its effect after the release, and
                    the first access after the release (a16_l4_c1, the three
                    pclk choices)
cover_inv_cut       a root reset right after a link frame that carries body
                    beats of the last bundle's inverse packet and does not end
                    it, so that every child cuts that packet after a body beat
                    and counts its bundle invalid, then a slot exact
                    (a16_l8_c4)
cover_dl_cut        one child's downlink output held until the layer stream
                    stops inside a layer frame, then a root reset, so that the
                    other child drops the layer frame that its flush ends
                    short (FRAMING) and outputs exactly the REs whose frames
                    came whole, every downlink beat against the model, then a
                    slot exact (a16_l8_c4)
cover_all_wait      the child's Gram frames dropped on its upward line for
                    about two symbol periods under CFG_CTO and CFG_BTO of
                    65,535, with a held downlink symbol pinning the generation
                    on both chips, so that the root's data REs of one RE a
                    bundle wait and load their weights while the next pilot
                    writes its estimates, every output against the model
                    (a16_l4_c2)
tree_stall_pilot    the root's downward line to chip 1 cut for 36,672 cycles from
                    the first inverse frame of pilot A (symbol 12), with a data
                    symbol of two REs a bundle on symbol 13 and pilot B and its
                    data symbol on symbols 0 and 1 of the next slot, all at
                    their symbol periods, and CFG_BTO, CFG_CTO and CFG_MTO at
                    65,535, so that B supersedes A while chip 1 still waits
                    for A's weights; every data RE against the model, then a
                    clean slot (2-PRB bundles on seed 1, 1-PRB on seed 2,
                    a16_l4_c2)
tree_skew_bind      every chip but the root takes every uplink beat later than
                    the root: by 2,000 cycles for the first pilot after the
                    reset, with a downlink probe 30 cycles after the root's
                    last pilot beat, far outside the skewed bind gap (what
                    each chip gives is printed), by the largest skew of the
                    interface datasheet (section 5.5) at the reset timeouts
                    (742 cycles on two chips, 492 on four) with a data burst
                    of 288 REs and a probe at the skewed gap, and by 300
                    cycles with CFG_CTO and CFG_MTO at their least values for
                    it; every probe inside the gap and every beat of a
                    downlink symbol over the range equal to the model on every
                    chip, every uplink RE exact (a16_l4_c2, and a16_l4_c4 in
                    the accept suite)
tree_slot_held      the root reset as chip 1 takes pilot A of 136 one-PRB
                    bundles, so A's inverse never comes and A holds 136 of
                    chip 1's 144 slots under CFG_BTO 30,000; pilot B of 16
                    bundles a symbol period later gets 8 slots and its
                    bundles 8 to 15 are refused (NO_SLOT and ``irq`` on chip 1,
                    no CHILD_TO, BUNDLE_BAD on both chips, their data REs zeros
                    with INVALID, the others exact), then A times out on chip
                    1 (BUNDLE_TO, BUNDLE_BAD) and a slot is exact with every
                    bundle valid on both chips (a16_l4_c2)
che_paths           pilot table entries written during a pilot burst, ahead of
                    it (used by that pilot) and behind it (used by the next
                    pilot), every output equal to the model and every transfer
                    within the transfer time; a pilot of 136 one-PRB bundles
                    pinned by a held downlink symbol except bundle 0, whose
                    REs fill the output FIFO, so the next pilot's bundles 9 to
                    135 are refused (NO_SLOT, ``irq``, BUNDLE_BAD, data REs
                    zeros with INVALID), the held symbol then exact
                    (a16_l4_c1)
che_sat             two antennas saturated in a pilot alone, IN_SAT in ERR and
                    on no data RE, SAT a and the EST_SAT counter against the
                    model, then a clean slot (a16_l4_c1)
tree_hold_slots     the same cut with pilots A and B over all 273 PRBs in 2-PRB
                    bundles and two data REs in each of A's first 8 bundles,
                    so that A's queued REs hold its slots when B starts; A's
                    data exact, B's data exact or zeros with INVALID past the
                    8 spare bundles, NO_SLOT in ERR, IRQ_STATUS and ``irq``,
                    every bundle counted once, every zeroed RE of B counted
                    and matched with the REs the monitor let be flagged, then
                    a clean slot (a16_l4_c2); the inv checker's stall bound
                    of the root is raised by the cut's length during it
bundles_1prb_full   136 one-PRB bundles with the reset registers, every bundle
                    valid and every RE exact (a64_l16_c1, a128_l16_c1 and
                    a64_l16_c2, accept suite)
==================  ==============================================================

5. Measured figures
===================

5.1 Methods
-----------

Each test prints its figures on ``FIGURES`` lines, worst over the run. The
methods are listed below.

===============  =============================================================
figure           measurement
===============  =============================================================
weight ready     Per bundle and chip, from the cycle in which the last beat
                 of the bundle's last pilot RE is taken at the chip's
                 ``ul_in`` to the cycle of wgen's metadata write that marks
                 the bundle valid in the weight store. The bound monitor
                 ``nkr_wready_mon`` records both cycles on every chip. A
                 bundle of two or more PRBs fails above 983 cycles (2 us),
                 and any bundle fails when it is not valid before the first
                 RE of it in the next symbol or when the monitor saw no
                 valid write for it. The first APB read of BUNDLE_OK
                 (counter 3) that counts the bundle gives the polled figure,
                 printed beside the exact one as a cross-check. It is high
                 by at most the poll interval (from the start of the
                 previous read), which is reported with it. uc1_full and
                 tree_quad_full set CFG_BTO to 983 cycles and require every
                 bundle valid, and the exact figure decides the deadline.
RE latency       From the cycle of the last input beat of a data RE to the
                 cycle its output is taken, with ``tready`` high.
output error     ``10 log10`` of the summed ``|o 2^(E-15) - x|^2`` over the
                 summed ``|x|^2`` of each layer, x the unbiased
                 double-precision output, worst layer, per slot.
SINR error       Largest ``|10 log10|`` difference between the reported SINR
                 and the double-precision SINR, for double-precision SINRs up
                 to 30 dB.
input stall      Cycles with ``ul_in_tvalid`` high and ``ul_in_tready`` low
                 outside a reset.
noise bias       ``10 log10`` of the mean reported noise of the detected REs
                 over the generator's noise variance (quantization included),
                 per K.
APB time         Longest APB transfer from its setup phase to PREADY while
                 the core is out of reset.
===============  =============================================================

The numerics document's bounds on D (Hermitian and residual) are checked in
the model on every bundle, and on the design's own D by the bound checker
``nkr_inv_d_chk`` in every top-level build. The checker is bound to every inv
and keeps each Gram frame that inv takes. For every bundle that leaves with
mu rows it rebuilds D as ``D_lj = mu_lj * 2^(r_l + c_j)`` with
``r_l = -(F + 18 + gsh_l + wsh_l)``, forms ``G + s*I`` with s from the noise
of the tag beat, and applies both bounds of section 2 of the numerics
document. It also checks that the tag follows the Gram frame in order, that
the inverter adds no flag other than ILL_COND, NEAR_SING and WEIGHT_SAT, and
that mu and the row fields at or above Ke are zero. A bundle with WEIGHT_SAT
is exempt from the bounds, as that section states. A Gram frame with INVALID
or INCOMPLETE, or of the wrong length, must give the tag beat alone with
INVALID. A violation fails the test, and so does an inv that inverted
bundles and had none checked. Every output RE is compared bit for bit, which
holds only when the design used the model's weights of the RE's own bundle
and generation. The generations test gives each bundle and each pilot its own
channels, so weights of another bundle or generation cannot pass.

5.2 Model results
-----------------

The model was run alone through ``nkr_model_check`` and through the full
acceptance configuration of ``uc1_full``. The figures below compare its
bit-exact path with its double-precision path.

===================================  ==========  ============
run                                  error, dB   SINR, dB
===================================  ==========  ============
Rayleigh MMSE, K = 16, -18 dBFS      -82.7       0.000
condition 30 dB, MMSE, -18 dBFS      -66.2       0.000
condition 20 dB, MMSE, -6 dBFS, F 1  -77.4       0.002
condition 30 dB, MMSE, -42 dBFS      -53.4       0.012
condition 30 dB, ZF, -42 dBFS        -52.6       0.022
uc1_full, worst of eight slots       -54.4       0.032
===================================  ==========  ============

No bundle broke a bound of the numerics document (largest Hermitian ratio 0.50,
largest residual ratio 0.46). ``check_numpy.py`` passed on its nine cases.

5.3 MMSE near-singularity threshold
-----------------------------------

The reset value of CFG_MM_TH was sized on the bit-exact model alone with
``nkr_model_check mmth <seed base> <P>``. Each scenario is one slot over the
carrier (136 bundles) with a pilot symbol and one data RE a bundle, F from the
power rule and a floor of 1.0. Bundles with two identical users (users 1 and
K-1 share the channel over the air) were drawn at K = 4, 8 and 16 with 2-PRB
bundles and K = 4, 8 and 11 with 1-PRB bundles, at SNRs of 10 to 40 dB, -18
and -42 dBFS, Rayleigh and Kronecker. The use case 1 bundles have K = 16, 2-PRB
bundles, Rayleigh and Kronecker channels, condition numbers up to 30 dB, SNRs
of 20 to 40 dB, -18 and -42 dBFS. The counts below are summed over the seed
bases 500 and 900 (2-PRB bundles) and 1300 (1-PRB bundles).

=========  ======================  ======================  ==================
CFG_MM_TH  identical users,        identical users,        use case 1,
           2-PRB, flagged          1-PRB, flagged          falsely flagged
=========  ======================  ======================  ==================
2.0        0 of 6,576              0 of 3,264              0 of 9,864
8.0        1,897                   0                       0
16.0       4,756                   1,080                   0
32.0       6,576                   2,996                   0
64.0       6,576                   3,264                   0
96.0       6,576                   3,264                   0
128.0      6,576                   3,264                   14
256.0      6,576                   3,264                   610
=========  ======================  ======================  ==================

The smallest value that flags every identical-user bundle is 64.0 (0x4000),
with no false flag, and the interface datasheet takes it as the reset value. Bisection of the code puts the exact limit at 29.9 and
31.3 for the two seed bases of 2-PRB bundles and at 49.5 for 1-PRB bundles,
because estimation noise sets the second pivot of the pair and a bundle of
fewer blocks averages less. At K = 12 P the noise has no degrees of freedom,
sigma^2 falls to CFG_FLOOR and no threshold flags the pair.

5.4 Design results
------------------

Every test of the table below was run through ``make test-<test>`` (uc1_full
through ``make accept``) on each of its builds and seeds against ``nkr_top``,
and every run passed with every output RE equal bit for bit to the model. The
figures below are the worst over the seeds. The weight-ready figure of
uc1_short is exact (section 5.1). The other rows were polled before the exact
figure was added and are upper bounds, high by at most the poll interval of
49 cycles (30 cycles on seeds with the fast ``pclk``).

==============  ======  =========  ==========  =========  ========  ======
test            runs    RE         weight      error, dB  SINR, dB  input
                passed  latency,   ready,                           stall
                        cycles     cycles
==============  ======  =========  ==========  =========  ========  ======
smoke           2 of 2  64         not timed   -88.3      0.000     0
uc1_short       1 of 1  64         570         -61.1      0.002     0
uc1_full        1 of 1  64         610         -54.4      0.032     0
corners         2 of 2  64         not timed   not a      not a     0
                                               target     target
twin_users      2 of 2  64         not timed   -73.2      0.000     0
resets          3 of 3  64         not timed   -88.7      0.000     0
backpressure    2 of 2  see below  not timed   -89.1      0.000     0
regs            3 of 3  64         not timed   -85.8      0.001     0
k_not_multiple  2 of 2  64         not timed   -81.2      0.000     0
generations     2 of 2  64         599         -88.8      0.000     0
pilot_unset     3 of 3  64         not timed   -89.8      0.000     0
bundles_1prb    2 of 2  64         3,921       -86.0      0.000     0
gains_level     2 of 2  64         not timed   -66.9      0.004     0
==============  ======  =========  ==========  =========  ========  ======

The RE latency of 64 cycles is 130 ns against the 1.5 us target. The corners
test saturates four antennas on purpose and measures no accuracy. In
backpressure the latency includes the cycles with ``tready`` held low (up to
761). The polled weight-ready time of 610 cycles (1,241 ns) is the worst of
2,176 bundles in uc1_full, against the 2 us (983-cycle) target, and
generations saw at most 599 polled cycles. uc1_short, rerun through
``dv/bin/run_test`` with the bound monitor, gave 570 cycles exactly (599
polled). uc1_full was rerun with the driver that
sends the REs of a burst back to back at one RE every four cycles. The other
rows were taken with one idle cycle after every RE at 64 antennas (one RE
every five cycles), and every one of these tests also passes at the
four-cycle rate in ``make test``. uc1_full delivered 314,496
output REs with no input stall. With 1-PRB bundles the backlog in the weight
store makes the last of 136 bundles ready 3,921 cycles after its last pilot
RE, which is before the next symbol's RE of it, as the architecture document
expects (the 2 us target applies to bundles of two or more PRBs). The error
figure of uc1_full is the worst layer of the worst slot, ZF at a 30 dB
condition number and -42 dBFS. The -6 dBFS slots run at F = 1 and reach -83.7
dB.

k_not_multiple reported a noise within 0.137 dB of the generator's noise
variance at K = 5, 6, 13 and 14 (limit 0.25 dB), where a degree-of-freedom
count without the unused cover codes would be 0.5 to 1.4 dB high. The longest
APB transfer out of reset was 100.1 ns, inside the bound of section 6.6 of the
interface datasheet at every ``pclk``.

close_pilots passed on both seeds (``make test-close_pilots``, a64_l16_c1).
Pilot B started before every bundle of pilot A was valid in 9 of the 14
trials of seed 1 and in all 14 of seed 2, where A's eight 1-PRB bundles
queue. With the uplink hold, every bundle of A became valid, and every data
RE between the pilots (112 on seed 1, 224 on seed 2), every data RE of B and
of the legal slot was exact, with no RE lost or added. Before the hold the
store freed 12 of A's 56 bundles on seed 1 and 38 of 112 on seed 2, and 46
and 126 of the REs between the pilots left as zeros with GEN_MISM.

5.5 Downlink results
--------------------

The downlink tests were run through ``make test-<test>`` on each of their
builds and seeds, and every run passed with every downlink beat equal bit for
bit to the downlink model. The figures are listed below.

================  ======  ==============================================
test              runs    figure
                  passed
================  ======  ==============================================
dl_bits           4 of 4  551 REs a run, 35 of them zeroed by rule
dl_leakage        1 of 1  leakage -50.3 dB, worst of four conditions
dl_leakage_full   1 of 1  leakage -44.1 dB, worst of ten conditions
dl_layer_change   4 of 4  no RE zeroed
dl_bundle_change  4 of 4  no RE zeroed, also with the output held
dl_overlap        2 of 2  weight ready 612 cycles, no input stall
dl_calib          2 of 2  held beat taken with the ROLE write, 38 REs
                          taken with the output held at 16 antennas and
                          26 at 64 (the bound)
dl_bind_gap       4 of 4  the symbol binds the new pilot from a gap of 9
                          cycles on a16_l4_c1, a64_l16_c1, a16_l4_c2 and
                          a16_l4_c4 (rule 16), below it the generation
                          before, zeros with GEN_MISM when superseded,
                          its weights when pinned and NO_WEIGHTS after a
                          core reset; on the trees the first pilot after
                          the reset bound at 16 cycles with none of its
                          bundles valid on the root
tree_dl_leakage   2 of 2  leakage -62.0 dB on two chips and -61.4 dB on
                          four, worst of four conditions at K = 4;
                          tree_dl_leakage_full (1 of 1) -52.5 dB on four
                          64-antenna chips, worst of ten conditions over
                          273 PRBs
================  ======  ==============================================

The leakage target is below -40 dB of the desired layer. In dl_leakage_full
the worst case is ZF on a Kronecker channel at a 30 dB condition number and
-42 dBFS (-44.1 dB, mean -55.5 dB over the 136 bundles). The worst MMSE
slot, a Rayleigh channel at the same condition number and level, gives -46.1
dB. On four 64-antenna chips the worst slot is the MMSE one (-52.5 dB). The DL_LEAKAGE line of the test prints the figure. Layer symbols are
64QAM at -12 dBFS a layer.

The downlink throughput measured by dl_overlap is given in the following
table, in cycles an RE at the output.

==============  ==========  =====================  ===================
build           array free  uplink data burst      pilot burst
==============  ==========  =====================  ===================
a64_l16_c1      4.00        held, no RE            10.5
a16_l4_c1       1.00        2.99                   1.20
==============  ==========  =====================  ===================

At 64 antennas the downlink input is held for the whole uplink data burst,
as the architecture document states, and during a pilot burst the downlink
runs at 10.5 cycles an RE, because weight generation shares the array. The
pilot moves at 4 cycles an RE, so a downlink symbol that meets a pilot burst
must start well ahead of it to finish its intake first (interface datasheet,
section 4.3). A rate is taken over the span of the REs that leave inside the
burst. In dl_bundle_change the symbol whose output was held while the next
pilot ran came out with its own generation's weights on every RE. In dl_calib
the beat offered across the core reset was taken 11 to 14 cycles before the
ROLE write's PREADY, because the write lands in the core before the APB
transfer ends. With the output held, dl_calib saw 38 REs taken at 16 antennas
and 26 at 64, the bound of the interface datasheet (section 4.6), and 32 and
24 REs taken before the first output beat of a symbol with the output free.

dl_bind_gap was also run on seed 2 of both one-chip builds outside make,
with the same changeover at 9 cycles. It was not run at 32 or 128 antennas.
On the trees the change to the new pilot lies at the same gap from the
root's last pilot beat. It does not move with the Gram frames of the first
pilot after the reset, which chip 1's upward line drops for 3,000 cycles, so
the probe binds the pilot long before the root's inverse comes back and then
waits for its weights. The NO_WEIGHTS answer of the known issues (section 4)
was not reproduced. Runs outside make on a16_l4_c2 with the range and bundle
size of cover_all_wait (``+bind_p=1 +bind_first=0 +bind_prbs=48``) and the
first probe at 30 and 16 cycles (``+reset_gap``) bound the pilot with the
Gram frames dropped and the outputs held, with each of the two alone, and
with neither. A search up to
2,000 cycles (``+bind_rule=2000``) found the same changeover at 9 cycles on
a16_l4_c2.

5.6 Tree results
----------------

The tree tests compare the root's uplink output with the model of one chip
holding every antenna of the tree, and tree_dl compares every downlink beat
of every chip with the same model. The figures below are the worst over the
seeds of each build. The weight-ready figure is the worst chip. It is exact
(section 5.1) in the rows of tree_quad and tree_quad_full. The other rows
were polled before the exact figure was added and are high by at most the
poll interval of 49 cycles.

================  ===========  ======  =========  ==========  =================
test              build        runs    RE         weight      result
                               passed  latency,   ready,
                                       cycles     cycles
================  ===========  ======  =========  ==========  =================
tree_pair         a16_l4_c2    2 of 2  165        365         exact
tree_pair         a64_l16_c2   2 of 2  185        837         exact
tree_identity     a64_l16_c2   1 of 1  185        837         same digest as
                                                              one chip
tree_identity     a128_l16_c1  1 of 1  88         741         exact
tree_order        a16_l4_c2    2 of 2  164        414         exact
tree_order        a16_l4_c4    2 of 2  280        583         exact
tree_quad         a16_l4_c4    2 of 2  282        523         exact
tree_quad         a16_l8_c4    2 of 2  281        667         exact
tree_crc          a16_l4_c2    2 of 2  270        490         exact
tree_crc          a16_l4_c4    2 of 2  514        707         exact
tree_crc_slot     a16_l4_c2    1 of 1  7,830      2,497       exact
tree_crc_slot     a16_l4_c4    1 of 1  8,358      2,566       exact
tree_cut_gram     a16_l4_c4    2 of 2  280        1,174       exact, cut slot
                                                              invalid (seed 2)
tree_cut_gram     a16_l8_c4    2 of 2  279        1,246       exact, cut slot
                                                              invalid (seed 2)
tree_stale_epoch  a16_l4_c2    1 of 1  164        389         exact
tree_stale_epoch  a16_l4_c4    1 of 1  280        536         exact
tree_drop         a16_l4_c2    2 of 2  164        413         exact
tree_drop         a16_l4_c4    2 of 2  280        583         exact
tree_child_reset  a16_l4_c2    2 of 2  4,139      413         exact
tree_child_reset  a16_l4_c4    2 of 2  4,145      583         exact
tree_drop_data    a16_l4_c2    2 of 2  843        413         exact, 96 STALE
tree_drop_data    a16_l4_c4    2 of 2  849        583         exact, 96 STALE
tree_dl           a64_l16_c2   1 of 1  185        839         every DL beat
tree_dl           a128_l16_c1  1 of 1  88         741         every DL beat
tree_dl           a16_l4_c4    1 of 1  280        583         every DL beat
tree_quad_full    a64_l16_c4   1 of 1  306        965         every output
================  ===========  ======  =========  ==========  =================

The rows of tree_pair (a16_l4_c2), tree_quad, tree_crc and tree_quad_full
were measured with 50-cycle hops, timed exactly, tree_quad_full on this
release's RTL and the others on the RTL of 9a9350f, before its gram change,
or in its CI run (tree_pair a16_l4_c2, tree_quad a16_l8_c4). The other rows
were measured with 49-cycle hops. The rows of tree_crc_slot, tree_cut_gram
and tree_stale_epoch were measured after children's Gram
frames were streamed through the merge (architecture document, section 4.5),
which brought the worst weight-ready time of tree_quad from 583 to 553
cycles. The other rows are from the RTL before that change. In
tree_drop_data every run counted the 96 stale partials in counter 7. The
worst tree_crc run (a16_l4_c4, seed 2) had 77 CRC errors and 17 replays. In
tree_cut_gram a cut of 300 cycles is replayed after the 512-cycle replay
timer, which makes those bundles late, and a cut of 6,000 cycles also raises
BUNDLE_TO on every chip, because CFG_BTO runs out before the root's invalid
inverse frame arrives. The test checks the outcome at the ports and cannot
see whether the middle chip had started streaming the cut packet. In
tree_stale_epoch the parent dropped the kept detector frame for its old
source epoch and the leaf dropped the kept inverse frame for its old
destination epoch, with no CRC error.

tree_stall_pilot passes on both of its seeds (``make test-tree_stall_pilot``,
a16_l4_c2, run on the coverage build of the uplink hold). Before the hold it
failed: chip 1 made every bundle of A valid while B had already superseded
A, freed each slot at once because no load port held it, and all 8 data REs
of A (16 on seed 2) left the root as zeros with INVALID where the model
detects them. With the hold, A's queued data REs keep A's slots on chip 1
until their outputs leave the array, and every RE of A's data symbol, of B's
data symbol and of the clean slot was exact.

tree_hold_slots passes (seed 1, a16_l4_c2, ``make test-tree_hold_slots``,
75 s of CPU time on the coverage build). Over 273 PRBs the 136 inverse frames
of A fill the root's replay window to chip 1 during the cut of 36,672
cycles, and the root's inverse pipeline stalled for up to 35,744 cycles (the
same binary run by hand with ``+inv_stall_figure``), past the derived
18,481-cycle bound of the inv checker's ``a_stall_ends`` at 4 layers. The
test therefore writes the cut's length into the root's checker while the cut
can hold the stream and clears it before the clean slot. Each chip counted
254 bundles in BUNDLE_OK and 18 in BUNDLE_BAD, so 18 bundles of B found no
free slot. The test's own count took 432 REs of B (18 bundles of 24) that
left the root as zeros with INVALID, the lowest in bundle 8, and the monitor
let exactly those 432 be flagged. Every other RE, A's data and the clean
slot (-90.3 dB) included, was equal to the model. Chip 1 showed NO_SLOT in
ERR and IRQ_STATUS and raised ``irq``, and neither chip set GEN_MISM,
FIFO_OVF or MERGE_TO.

The two-chip 128-antenna tree and the 128-antenna chip gave the same uplink
digest (7cd86aeede4aa3bd in tree_identity) and every downlink beat of both
equal to the model of 128 antennas, 192 REs of two generations, so the
downlink is bit-identical as well. In tree_crc_slot 245 CRC errors and 16
replays delayed the leaf's detector frames across the slot boundary for
about 9,000 cycles, and the Gram frames of the next pilot queued behind them,
so the figures of that row are those under replay. The RE latency of
tree_child_reset includes the REs that wait CFG_MTO (4,096 cycles) for the
reset chip. The reset chip's links were up again 1,270 to 1,314 cycles after
its reset. Of the REs of the burst before the reset, 14 to 38 of 48 left as
zeros with MERGE_TO, and all 144 REs after it did.

tree_quad_full runs four 64-antenna chips (256 antennas, 273 PRBs, pilot and
11 data symbols in each of two slots) at CFG_BTO 983 cycles. On commit
b5a7208 it passed (``make accept``, 678 s of CPU time, and with the same
figures and output digest on f75a86b): every one of the
272 bundles was valid on every chip, every one of the 72,072 output REs was
exact (output error -67.1 dB, SINR error 0.000 dB), no input was stalled and
the RE latency was at most 304 cycles (618 ns) against 2.5 us. The bundles
were ready within 768, 864, 865 and 958 cycles of their last pilot beat on
chips 0 to 3, timed exactly, which meets the 2 us (983-cycle) target on the
deepest leaf by 25 cycles. The architecture document (section 7) splits the
leaf's time into its steps. The polled figures were 808, 904, 905 and 996
cycles, 30 to 40 cycles above the exact ones. On commit d74bf7f, with the
two cycles added to inv, the registered mac and wgen ports and the uplink
hold, it passed again (400 s of CPU time for the run) with the same error,
latency and stall figures and every bundle valid. The bundles were ready
within 768, 866, 868 and 960 cycles (polled 808, 904, 908 and 998), and the
output digest was 5fe14161f9dda48d. With 50-cycle hops, on commit 03b7d5a,
it passed with the same digest and every bundle valid, ready within 772,
870, 872 and 965 cycles (polled 810, 909, 909 and 1,004), an RE latency of
306 cycles and 1,054 s of CPU time on a loaded machine, which is why the
accept runs have a limit of their own (``ACCEPT_TIMEOUT``).

The deadline is decided on the exact figure, not by the bundle timeout.
The interface datasheet (section 6.7) lets a bundle that becomes ready
within the store's decision window of NKR_WST_SLOTS + 4 cycles after CFG_BTO
be either valid or timed out, so a timeout check of 983 cycles would have to
run at CFG_BTO 835 and would then demand every bundle within 835 cycles,
which is stricter than the requirement. An earlier run at that setting
failed for this reason, with every exact time on chips 1 to 3 between 835 and
983 cycles. The test now runs at CFG_BTO 983, requires every bundle valid on
every chip, and fails when the bound monitor times any bundle of any chip
above 983 cycles.

On the RTL before the streamed Gram merge the run at CFG_BTO 983 gave 1,112
polled cycles on the deepest leaf, and 161 of its bundles timed out.
tree_dl_leakage_full on the same build gave polled figures of 807, 903, 905
and 998 cycles. A frame buffer in front of wgen, so that a middle chip
forwards the inverse without waiting for its own weight generation, was tried
and left the polled figures of tree_quad and tree_quad_full unchanged (553 and
996 cycles), so it was not kept.

5.7 Sweep results
-----------------

The sweep covers 27 points, every combination of 16, 32 and 64 antennas a
chip, 4, 8 and 16 layers and one, two and four chips. Every point is a legal
build of the interface datasheet (section 2). Five points run in CI (sweep)
and the other 22 in the accept suite (tree_sweep). The channels are shaped to
the stated Gram condition numbers, because an unshaped 16 by 16 Rayleigh
channel (a16_l16_c1) is usually far above the 30 dB that the accuracy target
assumes. Each point below was run on seed 1 with ``make test-sweep`` or
``make test-tree_sweep`` and passed with every root output bit equal to the
model of the whole array and no input stall. The latency target is 737
cycles (1.5 us) on one chip and 1,229 cycles (2.5 us) on a tree.

==========  ======  =========  ==========  ========  ==========  =========
point       suite   error, dB  SINR error  weight    RE latency  result
                               dB          ready,    cycles
                                           cycles
==========  ======  =========  ==========  ========  ==========  =========
a16_l4_c1   CI      -64.3      0.013       203       48          pass
a16_l8_c1   accept  -64.3      0.015       314       48          pass
a16_l16_c1  accept  -58.7      0.019       480       48          pass
a32_l4_c1   accept  -66.9      0.013       266       53          pass
a32_l8_c1   accept  -65.7      0.009       338       53          pass
a32_l16_c1  accept  -61.9      0.008       505       53          pass
a64_l4_c1   accept  -66.7      0.014       360       64          pass
a64_l8_c1   accept  -66.9      0.009       432       64          pass
a64_l16_c1  CI      -63.2      0.002       599       64          pass
a16_l4_c2   accept  -66.9      0.013       386       164         pass
a16_l8_c2   accept  -65.7      0.009       506       163         pass
a16_l16_c2  accept  -61.9      0.008       673       162         pass
a32_l4_c2   accept  -66.7      0.014       433       149         pass
a32_l8_c2   CI      -66.9      0.009       528       165         pass
a32_l16_c2  accept  -63.2      0.002       696       166         pass
a64_l4_c2   accept  -66.1      0.012       503       168         pass
a64_l8_c2   accept  -67.9      0.001       622       179         pass
a64_l16_c2  CI      -65.6      0.000       790       185         pass
a16_l4_c4   CI      -66.7      0.014       516       280         pass
a16_l8_c4   accept  -66.9      0.009       700       279         pass
a16_l16_c4  accept  -63.2      0.002       870       280         pass
a32_l4_c4   accept  -66.1      0.012       583       262         pass
a32_l8_c4   accept  -67.9      0.001       726       274         pass
a32_l16_c4  accept  -65.6      0.000       894       282         pass
a64_l4_c4   accept  -64.6      0.000       677       260         pass
a64_l8_c4   accept  -66.4      0.000       820       286         pass
a64_l16_c4  accept  -66.5      0.000       951       304         pass
==========  ======  =========  ==========  ========  ==========  =========

a16_l4_c2 and a32_l4_c1 gave the same output digest, as the exact partial
sums require. a16_l8_c1, a32_l4_c1 and a16_l4_c2 were run through make,
and the other accept points through ``dv/bin/run_test`` on their tree_sweep
builds, because a make of many points was seen to start every build before
any run. The weight-ready figures of a16_l4_c1, a16_l4_c4 and a64_l16_c4
are exact (section 5.1), the worst chip. The other points were polled before
the exact figure was added and are high by at most the poll interval of 49
cycles. Those three points were rerun through ``dv/bin/run_test`` for the
exact figure. The chips of a64_l16_c4 were ready within 764, 858, 859 and 951
cycles (polled 796, 892, 892 and 988).

6. Open questions
=================

Where the specification is silent or unclear the model follows the assumption
listed below, and the tests check that assumption.

===  ========================================================  ==========================================
id   question                                                  assumption
===  ========================================================  ==========================================
V2   The bit length of the complex ``q_l`` in the output       The larger bit length of ``|Re q_l|`` and
     exponent is not defined.                                  ``|Im q_l|``.
V3   Noise and SINR fields of a zeroed RE.                     Zero.
V4   Bundle flags (ILL_COND, NEAR_SING, EST_SAT, WEIGHT_SAT)   Not compared on a zeroed RE, nor INVALID
     on a zeroed RE, INVALID and GEN_MISM on an RE with        and GEN_MISM on an RE with FRAMING or
     FRAMING or RANGE.                                         RANGE.
V5   Whether REs of symbols of class 0 or 3 start a slot,      ing handles every accepted RE alike
     feed the power meter and count framing errors and         (slot start, power, framing, range,
     saturation.                                               saturation); only classes 1 and 2 go on.
V6   The block count ``n_g`` of a group when REs of a bundle   Counted from the bundle's size; N_sc
     are missing.                                              counts received REs.
V8   Whether UL_RE_OUT counts dropped REs.                     It counts delivered REs only.
V9   Whether the FRAMING counter counts RANGE REs.             It does.
V13  The contents of the rsqrt seed table.                     ``round(4096 / sqrt((1 + (i + 1/2)/256)
                                                               2^p))``, at most 4095. Only beta uses it.
V14  Floor and thresholds in force when a bundle is            The active set at the bundle's last pilot
     inverted (they are not in the snapshot).                  RE.
===  ========================================================  ==========================================

The rules of the architecture document (section 4.9) settle two earlier
questions: a FRAMING pilot RE closes its bundle INVALID with zero residual
energy and degrees of freedom, and a data RE whose generation has no bundle
for it waits and is flagged INVALID after the bundle timeout. The interface
datasheet now settles four more, and the model follows it: F is legal from 1
to 6 (6.2), a commit naming the slot in progress is refused with CFG_LATE
(6.2), the bundle timeout starts at the last beat of the last pilot RE (6.7),
R is 54 bits wide, so it does not wrap, and ``dl_in_tready`` stays low after a
core reset until ROLE enables the downlink (7). Counter 13 (FRAMING) counts
uplink REs only (6.5), and a clamp of a normalized layer symbol sets SAT on
every beat of its RE and counts in DL_SAT but in no DL_SAT a register
(architecture document, section 3.8). The downlink model follows both.

Two observations concern the flags of identical users. The numerics study
models them by copying one user's estimate to the other, which puts the
second MMSE pivot at about 2 s. When two users have the same channel over the
air their least-squares estimates still differ by estimation noise, which
raises the second pivot to up to about 31 s with 2-PRB bundles and 50 s with
1-PRB bundles (section 5.3), so a threshold of 2.0 never raises NEAR_SING. For
the same reason the ZF pivot clamps only above about 30 dB SNR, and the
twin_users test runs at 40 dB SNR.

7. Continuous integration
=========================

7.1 Targets
-----------

``.ci/run`` runs ``make -k -j ci`` on a clean clone with one job a core, and
prints its time and the CPU time of its jobs. ``make ci`` makes the targets
below in one make, so that the short jobs of one target fill the cores that
the long runs of another leave idle, and the unit runs shared by ``test`` and
``mutants`` run once. A tool that is not on PATH stops the run before the
first target.

===========  =================================================================
target       content
===========  =================================================================
lint         Verilator -Wall and slang on each shipped build
test         every ``ci`` top-level run, every unit test and ``check_numpy.py``
elab         Yosys reads the whole design and finds no latch, loop, undriven
             or multiply driven net
mutants      the mutant table against the unit tests
coverage     the coverage runs of section 7.2 and the floors of each unit
formal-ci    the proofs of ``formal/ci`` (section 7.3)
===========  =================================================================

Every bound checker runs in every build of ``test`` and ``coverage``. make
starts the proofs first, then the top-level builds in the order of the CPU
time of their Verilator step, which runs on one core (``SLOW_BUILDS`` in the
Makefile), then the runs in a fixed order with the longest first
(``SLOW_TESTS``), so that short runs fill the end. The C++ compiles of every
build take their jobs from the job server of the same make. At the end
``.ci/run`` lists the builds and runs of the highest CPU time
(``dv/bin/ci_costs``), from which these lists are kept.

Each mutant waits for the unmutated build of its unit, so that ccache serves
the C++ files that the mutation leaves unchanged. gcc writes a different
precompiled header on every build, and an identical build of seq in a second
folder found only 4 of its 35 files in the cache. ``dv/bin/build_tb``
therefore writes a hash of the header's inputs (the Verilator command and
version, the make options and every generated header) beside each
precompiled header, and ccache hashes that file in place of the header
(``pch_external_checksum``). With it, the mutant builds of M07 and M27 each
found 35 of their 37 files in the cache and took 18 s and 16 s of CPU time,
against 125 s for the whole wst build (``make mutants``). Leaving the header
out instead made the seq build take 45 % more CPU time.

Unit builds are compiled at -O0, because most unit tests run for seconds
while their full-size builds compile for minutes. They also keep functions
and tasks out of line (``-fno-inline-funcs``), because Verilator otherwise
copies a testbench task into every place that calls it. In the che unit
test these copies made up 67 of the 96 MB of C++, and the build took 185 s
of CPU time inlined and 53 s out of line, with the same run time (17 s).
Verilator warns (IMPURE) where such a function reads a
variable outside its own scope, since a continuous assignment through it
would not see that variable change. The testbench tasks and checker
functions are called only from initial blocks, clocked blocks and clocked
assertions, and a design function only reads its own static locals and
constant tables, so ``dv/unit/build.vlt`` waives exactly these cases and
any other fails the build. Verilator makes some forked branches of an
out-of-line task private members that it calls from outside the class, so
these builds compile with ``-fno-access-control``. Only the units whose runs
print the same lines inlined and out of line are built out of line (che,
common, dl, gram, ing, inv, mac and post). The seq test forces a design
register inside a task, which Verilator supports only inlined. Out of line,
the wst test failed and the link and wgen tests drew other stimulus, because
their clocked tasks share state whose order Verilator sees only inlined, so
these four stay inlined. Out of line, the a16_l4_c1 top-level build compiled its
testbench files in 21 s instead of 60 s, but its dl_overlap run took about
10 % longer, so top-level builds stay inlined.

The che unit test runs a 64-antenna and a 16-antenna bench side by side in
one build, so it has no ``vflags.txt``. The 16-antenna bench also runs
saturated antennas, refused allocations, six bundles sent as their first RE
alone at the legal rate, of which the two past the four contexts are
dropped, and four pilot table writes placed within a pilot symbol, each
against the testbench's own model.
The 64-antenna bench runs longer, so these cases cost at most about 1 s of
CPU time a seed, 14 s against 13 to 14 s without them with each seed run
alone (``dv/bin/ci_costs``).

A top-level build dispatches only the tests whose ``// builds:`` line names
it, and reads every test file, since tests share tasks. Verilator drops the
tasks that no dispatched test calls, which cut the testbench's C++ of
a16_l4_c1 from 60 s to 16 s of CPU time and its Verilator step from 45 s
to 38 s. A test run on a build that its header does not name fails with
``no test named``. The link unit test stays at Verilator's -Os, because its
runs take minutes. The design in the top-level builds is compiled at -O1
and the top-level testbench's own files at -O0
(``dv/top/common/tb_compile.mk``), because every test ends up in one
coroutine function that gcc takes over 20 minutes to compile at -Os and
90 seconds at -O0, and ``nkr_top`` is kept out of the testbench's files for
this (``dv/top/common/tb.vlt``). A dl_overlap run on a16_l4_c1 took 23 s
with this split and 24 s with the whole build at -Os. In one build of
a64_l16_c1 the design's files took 110 s of compiler CPU time at -O1
against 138 s at -Os, and a frame_wrap run took 96 s on either build (both
pairs side by side on the same loaded machine). The whole a16_l4_c1 build at
-O0 compiled in about 7 % less CPU time than with the -Os split. With
``--output-split 100000`` (58 C++ files instead of 88) the same build took
430 s of CPU time against 342 s with Verilator's default, so the default is
kept.

The runs below moved from CI to the accept suite (``// accept:``, and for
a unit build a ``vflags.txt`` line that begins with ``accept:``). Most
repeat the scenario of a CI run on another seed, which changes only the
random draws and the APB clock. The others run a case that a CI run on
another build still covers: the downlink run of the 128-antenna chip is
checked against the same 128-antenna model as the two-chip tree of
a64_l16_c2, the one-PRB rule runs of the 128-antenna chip repeat those of
the 64-antenna chip with the rule's other figures, the Gram cuts of
a16_l8_c4 are those of a16_l4_c4 with the cut in the packet's second link
frame, and the four-chip runs of a16_l4_c4 repeat a two-chip run or run
on a16_l8_c4 in CI. The middle sizes of the mac, wgen and inv unit tests
repeat the full and the reduced size, and the top-level builds a32_l8_c2
and a16_l8_c4 run those units at that size in CI. The CI run beside each
still covers its feature, and ``make test-<test>`` runs both. CI
therefore builds no a16_l4_c4. No CI run resets the middle chip of a
four-chip tree (tree_child_reset, odd seeds on a16_l4_c4) or cuts a leaf's Gram
packet for less than CFG_CTO (tree_cut_gram, odd seeds), which
``make accept`` runs.

====================================  =====================================================
accept run                            CI run of the feature
====================================  =====================================================
accuracy/a64_l16_c1/2                 accuracy/a64_l16_c1/1
frame_wrap/a64_l16_c1/2               frame_wrap/a64_l16_c1/1
corners/a64_l16_c1/2                  corners/a64_l16_c1/1
edge_bundles/a64_l16_c1/2             edge_bundles/a64_l16_c1/1
bad_input/a64_l16_c1/2                bad_input/a64_l16_c1/1
backpressure/a64_l16_c1/2             backpressure/a64_l16_c1/1
bundles_1prb/a64_l16_c1/2             bundles_1prb/a64_l16_c1/1
gains_level/a64_l16_c1/2              gains_level/a64_l16_c1/1
generations/a64_l16_c1/2              generations/a64_l16_c1/1
k_not_multiple/a64_l16_c1/2           k_not_multiple/a64_l16_c1/1
missed_bundle/a64_l16_c1/2            missed_bundle/a64_l16_c1/1
reconfig/a64_l16_c1/2                 reconfig/a64_l16_c1/1 and reconfig/a16_l4_c1/1
reconfig/a16_l4_c1/2                  reconfig/a16_l4_c1/1
resets/a64_l16_c1/2, /3               resets/a64_l16_c1/1
commit_overlap/a16_l4_c1/2, /3        commit_overlap/a16_l4_c1/1
smoke/a64_l16_c1/2                    smoke/a64_l16_c1/1
twin_users/a64_l16_c1/2               twin_users/a64_l16_c1/1
wst_unopened/a64_l16_c1/2             wst_unopened/a64_l16_c1/1
bundles_1prb_inside/a128_l16_c1/1     bundles_1prb_inside/a64_l16_c1/1 and
                                      tree_identity/a128_l16_c1/1 (the 128-antenna build)
bundles_1prb_outside/a128_l16_c1/1    bundles_1prb_outside/a64_l16_c1/1
tree_dl/a128_l16_c1/1                 tree_dl/a64_l16_c2/1
tree_dl/a16_l4_c4/1                   tree_dl/a64_l16_c2/1
tree_drop/a16_l4_c4/1, /2             tree_drop/a16_l4_c2/1 (the deepest leaf of two chips)
tree_drop/a16_l4_c2/2                 tree_drop/a16_l4_c2/1
tree_quad/a16_l4_c4/1, /2             tree_quad/a16_l8_c4/1 (four chips at eight layers)
tree_quad/a16_l8_c4/2                 tree_quad/a16_l8_c4/1
tree_reset_recover/a16_l4_c4/1        tree_reset_recover/a16_l8_c4/1
tree_child_miss/a64_l16_c2/1, /2      tree_child_miss/a16_l4_c2/1, /2 (the same cases at four
                                      layers)
tree_order/a16_l4_c4/1, /2            tree_order/a16_l4_c2/1 (both orders of two chips)
tree_order/a16_l4_c2/2                tree_order/a16_l4_c2/1
tree_drop_data/a16_l4_c2/2            tree_drop_data/a16_l4_c2/1
tree_drop_data/a16_l4_c4/1, /2        tree_drop_data/a16_l4_c2/1
tree_stale_epoch/a16_l4_c4/1          tree_stale_epoch/a16_l4_c2/1
sweep/a16_l4_c4/1                     tree_quad/a16_l8_c4/1 (four chips)
sweep/a64_l16_c2/1                    tree_identity/a64_l16_c2/1 (the same point)
sweep/a64_l16_c1/1                    uc1_short/a64_l16_c1/1 (the same point)
dl_bits/a64_l16_c1/2                  dl_bits/a16_l4_c1/2 (the same case)
dl_bits/a16_l4_c1/1                   dl_bits/a64_l16_c1/1 (the same case)
dl_bundle_change/a64_l16_c1/2         dl_bundle_change/a16_l4_c1/2 (the same case)
dl_bundle_change/a16_l4_c1/1          dl_bundle_change/a64_l16_c1/1 (the same case)
dl_layer_change/a64_l16_c1/2          dl_layer_change/a16_l4_c1/2 (the same case)
dl_layer_change/a16_l4_c1/1           dl_layer_change/a64_l16_c1/1 (the same case)
dl_bind_gap/a16_l4_c4/1               dl_bind_gap/a16_l4_c2/1 (the probe on a tree)
dl_bind_gap/a16_l4_c1/1               dl_bind_gap/a64_l16_c1/1 (one chip)
cover_flush/a16_l4_c2/2               cover_flush/a16_l4_c2/1 (the earlier root reset)
pilot_unset/a64_l16_c1/2, /3          pilot_unset/a64_l16_c1/1
regs/a64_l16_c1/2, /3                 regs/a64_l16_c1/1
tree_pair/a16_l4_c2/2                 tree_pair/a16_l4_c2/1
tree_pair/a64_l16_c2/1, /2            tree_identity/a64_l16_c2/1 (the same scenario) and
                                      tree_pair/a16_l4_c2/1
tree_dl_leakage/a16_l4_c4/1           tree_dl_leakage/a16_l4_c2/1
tree_crc_slot/a16_l4_c4/1             tree_crc_slot/a16_l4_c2/1 (the leaf's frames replayed
                                      across the slot boundary)
tree_child_reset/a16_l4_c4/1, /2      tree_child_reset/a16_l4_c2/1 (a leaf reset)
tree_child_reset/a16_l4_c2/2          tree_child_reset/a16_l4_c2/1
tree_crc/a16_l4_c4/1, /2              tree_crc/a16_l4_c2/2 (the other error interval)
tree_crc/a16_l4_c2/1                  tree_crc/a16_l4_c2/2 (the other error interval)
tree_cut_gram/a16_l4_c4/1             tree_cut_gram/a16_l8_c4/2 (the long cut)
tree_cut_gram/a16_l8_c4/1             tree_cut_gram/a16_l8_c4/2 (the long cut)
tree_cut_gram/a16_l4_c4/2             tree_cut_gram/a16_l8_c4/2 (the long cut)
mac/32x8/1, /2 (unit)                 mac/64x16 and mac/16x4, and sweep/a32_l8_c2/1 (the
                                      32x8 chip)
wgen/32x8/1, /2 (unit)                wgen/64x16 and wgen/16x4, and sweep/a32_l8_c2/1 (the
                                      32x8 chip)
inv/8/1 to /5 (unit)                  inv/16 and inv/4, and the a16_l8_c4 runs (eight
                                      layers)
====================================  =====================================================

7.2 Coverage
------------

The coverage builds (``COVERAGE_BUILDS`` in the Makefile) are a16_l4_c1,
a16_l4_c2 and a16_l8_c4. Each is built with ``--coverage-line --coverage-user``, and every
``ci`` run of it runs on that build and writes its coverage data, so that
``make test`` and ``make coverage`` share the run and ``make ci`` makes no
plain build of either. Every unit is placed in every build. The tree port is
in use in the two- and four-chip builds, and the four-chip build has eight
layers, so that a Gram or inverse packet spans two link frames. The data of the runs is merged with
``verilator_coverage`` and summarized per unit in ``coverage.txt`` of the
build folder. A point counts as covered when any instance of its module
reaches it. Line and branch points come from ``rtl/``, cover points from the
cover properties of the bound checkers. A missing data file, a failed run or
a unit without points fails the target.

The floors below are those of the requirements. Toggle, expression and FSM
coverage are not collected, because they have no floor and made each
coverage run about five times slower.

==========  =======  ==================================================
kind        floor    exclusions
==========  =======  ==================================================
line        90 %     the generated constant tables
                     ``nkr_che_divmod_rom``, ``nkr_che_recip_rom`` and
                     ``nkr_rsqrt_rom``, whose unread case items are data
branch      90 %     as for lines
cover       100 %    none
==========  =======  ==================================================

The functions of the RAM wrappers ``nkr_ram_sp`` and ``nkr_ram_1r1w`` that
pick a macro run at elaboration only, so they are kept out of coverage by
Verilator ``coverage_off`` pragmas.

The table below lists the covered points of each kind over all points. It
was measured on the coverage builds of ``make coverage`` with the run recipe
of that target and merged with ``verilator_coverage``, over the 15 ``ci``
runs of a16_l4_c1 and ``cover_hold``, and on a16_l4_c2 over
``tree_child_reset`` seed 1, ``tree_drop`` seed 2, ``tree_drop_data`` seed 1
and ``cover_late_gram``. The other ``ci`` runs of a16_l4_c2 are not in it, so
its cover figures of inv, wgen and link are below those of the full set.

======  ============  ============  ==========
unit    line          branch        cover
======  ============  ============  ==========
ing     44/45         99/104        6/8
che     72/72         210/214       9/9
seq     69/76         109/118       3/3
wst     59/60         127/130       1/3
gram    54/56         160/174       3/4
inv     166/170       450/480       2/4
wgen    36/38         129/136       1/3
mac     43/47         123/128       3/4
post    54/57         135/146       5/5
dl      73/75         171/186       2/3
link    82/87         191/198       4/5
common  283/283       42/42         3/3
top     none          12/12         none
======  ============  ============  ==========

Every unit meets the line and branch floors. The cover points of the five
corner cases of the requirements are reached (``c_odd_edge_bundle`` and
``c_zero_antenna`` in che, ``c_pilot_slot_end`` in ing, ``c_layer_change`` in
dl and ``c_replay_across_slot`` in link). ``cover_hold`` reaches wst
``c_no_slot`` and post ``c_overflow``, and ``cover_late_gram`` reaches gram
``c_stale``. ``cover_child_wait`` reaches ing ``c_dat_stall`` and
``c_overflow``, mac ``c_load_buffer_full`` and wst ``c_ld_mismatch`` in its
own run on a16_l4_c2, which is not in the table. gram's short-frame cover
needs a child Gram packet of two link frames, that is eight or more layers,
and ``tree_cut_gram`` seed 2 reaches it on a16_l8_c4.

``cover_dn_stall`` reaches inv ``c_out_held`` on a16_l8_c4, where an
inverse packet spans two link frames and the root's downward port holds it
(``make test-cover_dn_stall`` on the coverage build, seed 1, read with
``verilator_coverage``). At four layers the downward port stages a 7-beat
inverse packet whole, so the point is not reached there.

``cover_inv_cut`` reaches wgen ``c_frame_cut`` on chips 1 to 3 and
``cover_dl_cut`` reaches dl ``c_short_frame`` on chip 2, both on a16_l8_c4,
and ``cover_all_wait`` reaches wst ``c_all_wait`` on the root of a16_l4_c2
(``make test-cover_inv_cut test-cover_dl_cut test-cover_all_wait`` on the
coverage builds, seed 1, read with ``verilator_coverage``). Merged with
``cover_hold``, ``dl_layer_change`` and ``dl_calib`` on a16_l4_c1 and
``cover_child_wait`` and ``tree_drop`` on a16_l4_c2 (seed 1 each), these
runs reach every cover point of wst, dl and wgen in ``dv/bin/coverage_summary``.
Those three points are therefore no longer listed.

An uplink load reads weights only while data REs reach mac, and che writes
estimates only during a pilot burst and about 65 cycles after it. A data
symbol that uses pilot A starts at least one symbol period after pilot A,
and the next pilot B at least one period after that, so a data RE can load
during pilot B only if its bundle's weights are ready more than
2 x 17,536 - 13,104 = 21,968 cycles after the bundle's last pilot RE. On
one chip a data RE waits only for a bundle still in weight generation, and
the longest ready time of a legal one-chip configuration is 9,238 cycles
(interface datasheet, section 6.7), so no legal input on a16_l4_c1 gives
``c_all_wait``. ``cover_all_wait`` therefore holds the root's weights back
through its child, and pins the generation with a downlink symbol so that
pilot B does not free it.

A unit below its line or branch floor is listed in
``dv/tests/known_failures.txt`` as ``coverage:<unit>:<kind>``, and a cover
point that no run reaches as ``coverage:<unit>:cover:<point>``. Each is
reported as XFAIL, so that CI runs the target, while an unlisted shortfall,
a malformed line or a point name that matches no point fails it. The only
such line is wst's ``c_ld_mismatch`` (known issues, section 3).

7.3 Formal proofs
-----------------

``make formal`` runs every proof of ``formal/<unit>`` at its full size and
depth, outside CI. ``make formal-ci`` runs the forms of ``formal/ci`` on the
same harnesses. Every proof fails on any result other than PASS, an
undecided induction (UNKNOWN) and a time-out included.

The proofs and their measured times are listed below.

=====================  ========================================  ===========
proof                  method                                    time
=====================  ========================================  ===========
link/nkr_link          abc pdr, unbounded                        391 s
link/nkr_link_e2e      abc bmc3, bounded, 89 cycles from reset   38 min loaded
wst/nkr_wst            bounded, 16 cycles from reset             405 s
ci/nkr_link_kind       k-induction at depth 8, unbounded         1 s
ci/nkr_wst_bmc         bounded, 12 cycles from reset             101 s loaded
=====================  ========================================  ===========

The link proofs are described in the tree port document (section 12.7).
Before the uplink hold, ci/nkr_wst_bmc ran to 14 cycles in 373 s on a machine
loaded about 3.5 times over its cores, and its limit is 1,500 s. The hold
adds two free generation inputs and a count and timer for each context. With
them, the 13th cycle had not finished after 6 minutes on a machine loaded about
four times over its cores, so the CI bound is 12 cycles. The harness holds
only the watched generation (``m_hold_watched``). The times
without a note were measured on an unloaded machine.
Neither weight-store bound reaches the whole life of a bundle (allocated,
written, read, superseded and released). Unbounded runs of the same harness
by abc pdr, one at this size for 70 minutes and one with one spare slot
instead of 8 for 50 minutes, each proved one of the 9 properties of that time
(the harness then had 9) and decided no other before they were stopped. With
the hold, the harness has 11 properties, among them ``a_free_unowned`` (no
slot is freed while a reader, pin or hold of it is live). Two attempts at an
unbounded proof of it were made with the files of ``formal/wst/ind``, which
``make formal`` does not run. k-induction at depth 10 with smtbmc and yices
failed its induction step at once on ``a_progress_held``, because the
harness has no helper invariants that tie its own tracking to the store's
state. abc pdr proved two of the 11 properties in 20 minutes and then
stopped at its limit. So no weight-store proof is unbounded (known issues,
section 4).

A bounded check of the link from reset at the design's timers would prove
nothing, because a port stays quiet for 1,024 cycles after reset. The CI
form of the port control proof is therefore an induction, and the delivery
proof uses shorter timers.

``make model`` checks the Murphi models of the tree port and the weight
store (tree port document, section 10) with a limit of 300 s a run, outside
CI. Each run prints its states and time.

7.4 CPU time
------------

CI must finish ``.ci/run`` within 90 minutes on a machine of two cores
(``taskset -c 0,1``, where ``nproc`` gives 2), and aims at half an hour on
eight. This release misses the two-core limit: ``.ci/run`` of commit
ab4fe0f had given 79 of its 168 results after 90 minutes under ``taskset -c
0,1``, and on eight cores it took 38 min 47 s and 261 CPU minutes, of which
the builds took 84 and the runs 169 (``dv/bin/ci_costs``), where the previous
release took 120 CPU minutes in all. The figures below are those of earlier
releases. On two cores the run takes about half the CPU time of ``make ci``,
plus the tail of its longest job. A ``.ci/run`` of commit f915766 on a
clean clone took 2,165 s and 282 CPU minutes (builds 116, runs 155) on an
8-core machine of a slower host, which would need about 141 minutes on two
of its cores. The same release took 124 to 154 CPU minutes on this machine,
so ``make ci`` must come down to about 55 % of that, or 70 to 80 CPU
minutes here.

The table below gives the CPU time of the parts of ``make ci`` at commit
f915766, from ``dv/bin/ci_costs`` of a ``.ci/run`` of that commit under
``taskset -c 0,1`` on this machine, for the jobs that had ended when this
table was written (every top-level build and run of CI). The unit builds
are from ``make test-<unit>`` on cores 2 to 7 of this machine while it was
loaded about five times over its cores. The unit runs, the mutants and the
other targets were not measured in this round. In the run of commit 0f1abd5
on the idle machine they took 2.6, 8.4 and 6.4 CPU minutes and the unit
builds 14.0.

======================  ===========  ========
part                    build (s)    runs (s)
======================  ===========  ========
a64_l16_c1              275          1,047
a64_l16_c2              395          166
a128_l16_c1             280          26
a32_l8_c2               294          33
a16_l4_c4               387          649
a16_l4_c1 (coverage)    209          508
a16_l4_c2 (coverage)    319          870
a16_l8_c4 (coverage)    548          551
top level, all          2,707        3,850
unit tests (loaded)     about 1,100
======================  ===========  ========

The top-level builds and runs make up about 109 of the CPU minutes. Each
build spends 80 to 100 s in the Verilator step on one core. In the C++ of
a64_l16_c1 (243 s of compiler time in 138 files) the design's files at -Os
took 138 s, Verilator's runtime files 14 s, the files of constructors and
initial values at -O0 48 s and the testbench's files at -O0 34 s. Each file also loads the precompiled
header of 113 MB, which alone costs about 0.4 s. ccache hits across builds
only Verilator's runtime files (about 14 s a build), because the precompiled
header and every generated header differ from build to build. A compile that
misses the cache took the same CPU time as one without ccache (2.4 s for one
design file), so ccache stays for the mutant builds.

The changes below cut the CPU time of ``make ci``. Every run they name
moved to the accept suite, except tree_quad and tree_reset_recover, which
moved to a16_l8_c4. The figures of removed runs and builds are those of the
table above. The runs added to a16_l8_c4, the unit builds and the -O1 build
were measured with ``make`` on the loaded machine, and the -O1 pair of
builds and pair of frame_wrap runs ran side by side. Every top-level CI run
that remains passed in the ``.ci/run`` above (tree_stall_pilot as its
listed failure), and the two added runs passed.

======================================================================  ===========
change                                                                  saved (s)
======================================================================  ===========
a16_l4_c4 no longer built in CI, its build                              387
its runs                                                                649
tree_quad and tree_reset_recover added to a16_l8_c4                     -206
tree_cut_gram/a16_l8_c4/1 (the long cut stays)                          175
reconfig/a16_l4_c1/2, commit_overlap/a16_l4_c1/2 and /3                 184
resets/a64_l16_c1/2 and /3, tree_pair/a64_l16_c2/1                      119
cover_flush/a16_l4_c2/2, tree_crc/a16_l4_c2/1                           86
dl_bind_gap, dl_bits, dl_bundle_change, dl_layer_change on a16_l4_c1/1  64
unit builds mac/32x8, wgen/32x8 and inv/8                               173
design at -O1 (28 s for a64_l16_c1, estimated for seven builds)         about 180
total                                                                   about 1,810
======================================================================  ===========

With the coverage data of the ``.ci/run`` above, merged without the runs
that left the coverage builds and with the two added runs, ``make
coverage``'s summary met every floor: every cover point, and at least
91.5 % of lines (mac) and 91.5 % of branches (seq) of each unit. Leaving
out reconfig/a16_l4_c1/1 or dl_calib/a16_l4_c1/1 as well put seq's branches
at 89.8 %, so both stay in CI. The mutants run against the last build of
each unit, which is unchanged, so ``make mutants`` runs the same builds and
seeds as before.

A ``.ci/run`` of the baseline commit f915766 on a clean clone with an
empty HOME under ``taskset -c 0,1`` (``nproc`` 2) on this machine, while
other jobs loaded its other six cores, took 77 min 2 s and 147 CPU minutes
(138 user, 9 system), and passed. The same run of commit d74bf7f, which
holds the changes above and the uplink hold, the registered mac, wgen, gram,
post and seq ports and the new tests of this release, took 59 min 31 s and
119 CPU minutes (111 user, 8 system), again beside other jobs on the other
cores. In it ``make ci`` took 3,568 s, ``make test`` gave 117 passed, 0
failed and no listed failure, ``make mutants`` killed 28 of 30 (M11 and M28
waived), lint, elab and formal-ci passed (the weight-store proof in 23 s),
and ``make coverage`` failed on the one cover point of wst that the uplink
hold leaves unreached at the top level (``c_ld_mismatch``, now listed in
``dv/tests/known_failures.txt`` and the known issues). Its builds took 56
CPU minutes and its runs 56. The largest single jobs were the a16_l8_c4
coverage build (533 s) and the long cut of tree_cut_gram (178 s), so the
tail of the two-core run is short. A host twice as slow, as the 282-minute
run above suggests, would need about two hours on two cores, which is the
margin that is left. A ``.ci/run`` of commit d57d73a on a clean clone with an
empty HOME on all eight cores of this machine, with no other job, passed in
16 min 32 s and 120 CPU minutes (111 user, 8 system). In it ``make test``
gave 117 passed and 0 failed, ``make coverage`` passed with the listed wst
cover point as its one XFAIL, ``make mutants`` killed 28 of 30 (M11 and M28
waived), and lint, elab and formal-ci passed.

Further savings that were weighed and not made:

* The full-size unit builds (mac/64x16, wgen/64x16, dl/64x16 and inv/16,
  about 390 s) could move to the accept suite, since a64_l16_c1 runs these
  units at full size, but no coverage build has 64 antennas, so their
  widths would then be checked only by the top-level tests.
* The testbench could choose the chips and layers in use at run time, so
  that one coverage build of a16_l8_c4 also runs the tests of a16_l4_c2,
  which would save a build and the second coverage run of each tree test.
  This changes ``tb_top`` and is left for a later release.
* Keeping the testbench's own lines out of coverage (``coverage_off`` on
  ``dv/top``) saved 4 % of the a16_l4_c1 coverage build and nothing in a
  dl_overlap run, so it was not kept.

The runs of tree_skew_bind, tree_slot_held, che_paths and che_sat came
after the table above. On a machine loaded about four times over its cores
they took 47 s and 48 s (tree_skew_bind and tree_slot_held, a16_l4_c2
coverage build), 33 s and 12 s (che_paths and che_sat, a16_l4_c1 coverage
build) of CPU time, and tree_hold_slots took 76 s (a16_l4_c2 coverage
build). The a16_l4_c4 run of tree_skew_bind is in the accept suite.
