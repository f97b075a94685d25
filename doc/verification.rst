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
nkr_tb_serdes            tree link with a fixed hop delay (49 cycles by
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
=======================  =====================================================

Every test runs from random initial state (``+verilator+rand+reset+2`` and
``--x-initial unique``) with assertions on. At power-up the clocks run for four
cycles with both resets high before the resets are asserted. The bound
checkers of ``dv/checkers`` run in the unit tests only, because several of
their assertions also hold in reset and fire on the random state of the
power-up cycles before the first reset. With random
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
model) and FIFO overflow (never provoked). The downlink and the tree port are not modeled.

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
``// suite:`` (``ci`` unless it says ``accept``). A build is named by its
antennas, layers and chips (``a64_l16_c1``) and always has 273 PRBs. The
testbench ``tb_top`` is built once for each build named by any test, with
``rtl/nkr.f`` and ``dv/top/common/tb.f`` and a list of every test that is
generated in the build folder. A run selects its test with ``+test=<test>``
and its seed with ``+seed=<n>``. A unit test is built from
``dv/unit/<unit>/`` once for each line of its ``vflags.txt``.

``make test`` runs every ``ci`` test on each of its builds and seeds, every
unit test and ``check_numpy.py``, in parallel under ``make -j``, and ends
with the line ``N passed, N failed``. ``make test-<test>`` runs one test or
unit, and ``make accept`` runs the ``accept`` suite. A run passes when it
prints ``PASS <test>`` and no line beginning with ``FAIL`` or ``%Error``
within ``TEST_TIMEOUT`` (900 s). A failed build, a crash or a time-out fails
the run. Runs listed in ``dv/tests/known_failures.txt`` are reported as XFAIL,
or XPASS when they pass. ``+verbose=1`` prints the model's bundles and
commits and ``+max_reports=N`` lists up to N mismatching REs.

4. Tests
========

The top-level tests are listed below. All of them run on fixed seeds, on the
build a64_l16_c1 unless the table names others.

==============  ==============================================================
test            content
==============  ==============================================================
smoke           one slot, 4 PRBs, K = 4, a pilot and three data symbols
uc1_short       16 layers, 2-PRB bundles, 24 PRBs, four slots of a pilot and
                three data symbols at line rate (Rayleigh and Kronecker, MMSE
                and ZF, up to 30 dB condition number, -18 to -42 dBFS),
                CFG_BTO at 2 us, weight-ready time of every bundle
uc1_full        273 PRBs, 14-symbol slots with pilots on symbols 2 and 11,
                eight slots from -6 to -42 dBFS in both modes, condition
                numbers to 30 dB, weight-ready time of every bundle (accept
                suite)
corners         odd final bundle at the carrier edge with an all-zero and four
                saturated antennas, a pilot on symbol 13 followed by the next
                slot's data, data before the slot's pilot, framing errors
twin_users      two identical users in MMSE and ZF at 40 dB SNR, with NEAR_SING
                or ILL_COND raised and the other layers within the error
                target
bundles_1prb    136 bundles of one PRB at K = 12, every bundle valid before
                the next symbol's RE of it, weight-ready time of every bundle
gains_level     K = 5 and 13 with L = 4 and lane gains, -42 dBFS at 13 dB
                SNR (about 30 dB SINR after detection)
resets          a core reset alone and an APB reset alone in mid-traffic, an
                APB access during the core reset, a beat and an APB access in
                the first cycle after each reset
backpressure    random ``tready``, ``tready`` low within the 64-RE buffer and
                beyond it
regs            reset values, fields and unused bits, unlisted addresses,
                pilot, calibration and schedule tables, commit at an armed target, ten illegal commits, W1C,
                interrupt, counters, power meter, saturation counters, a
                commit naming the slot in progress (CFG_LATE)
sweep           MMSE and ZF at K = NKR_LAYERS on the builds a16_l4_c1,
                a32_l8_c1 and a64_l8_c1
k_not_multiple  K = 5, 6, 13 and 14 with L = 4, the SINR against the
                double-precision path and the mean reported noise against the
                generator's noise variance (bias within 0.25 dB)
generations     two slots of two pilots each with new channels at the second
                pilot, MMSE then ZF, exactly one output per data RE
pilot_unset     pilot table entries unwritten after power-up and after a core
                reset give an INVALID bundle and PILOT_UNSET, entries read zero
                until written, the first transfer after the reset writes the
                table within the transfer time bound
reconfig        K, PRB range, P (1, 2, 4), L and MMSE/ZF changed every slot
                through the armed commit, every fourth slot's next set
                written half before and half after its start, an illegal
                mixed set armed for its own slot refused, data ahead of a
                slot's pilot (a64_l16_c1 and a16_l4_c1; reconfig_full runs 40
                slots up to 273 PRBs in the accept suite)
frame_wrap      from SFN 1023 across the frame and SFN wrap, a commit armed
                for a slot with no uplink symbol, a pilot on symbol 13 of slot
                19, a narrower range for a repeated slot number (RANGE), a
                pilot over fewer PRBs than the range (INVALID)
bad_input       CFG_BTO = 1 between two valid slots (every RE zeroed with
                INVALID), short, long and swapped REs in a pilot symbol, a
                decreasing subcarrier in data, identical users in one cover
                group at K = NKR_LAYERS in MMSE and ZF
missed_bundle   a pilot that never opens bundle 0 under CFG_BTO = 30000, with
                data over the whole range
edge_bundles    P = 4 with a final bundle of 7 PRBs, an all-zero antenna and
                four saturated antennas, P = 4 over 3 PRBs, P = 1 at PRB 272,
                P = 2 over the whole carrier
accuracy        output and SINR error at -6, -12, -24, -36 and -42 dBFS, K = 1
                and K = 16, Rayleigh and Kronecker, 30 dB condition number in
                MMSE and ZF, F by the rule of the interface datasheet
                (accuracy_full in the accept suite)
tree_pair       two chips (a16_l4_c2 and a64_l16_c2), the root's output
                against the model of one chip with every antenna of the tree,
                links up, exactly one output per RE in order
tree_identity   a two-chip 128-antenna tree (a64_l16_c2) and one 128-antenna
                chip (a128_l16_c1) against the same 128-antenna model, with a
                digest of every output bit of each run
tree_order      the antenna blocks assigned to the chips in another order
                (a16_l4_c2 and a16_l4_c4), the same output digest
tree_crc        bit errors on every tree line in both directions, replays,
                outputs unchanged, worst weight-ready time and RE latency
tree_quad       four chips in a tree of depth two (a16_l4_c4); tree_quad_full
                is the full-size form in the accept suite
tree_drop       a child that misses a pilot symbol, the slot's REs zeroed
                and flagged on the root, the next slot correct
==============  ==============================================================

5. Measured figures
===================

5.1 Methods
-----------

Each test prints its figures on ``FIGURES`` lines, worst over the run. The
methods are listed below.

===============  =============================================================
figure           measurement
===============  =============================================================
weight ready     Per bundle, from the cycle in which the last beat of the
                 bundle's last pilot RE is taken at ``ul_in`` to the end of
                 the first APB read of BUNDLE_OK (counter 3) that counts the
                 bundle. The counter is read back to back during every pilot
                 symbol of the tests that time weights, and bundles become
                 valid in bundle order, so the count names the bundle. The
                 figure is an upper bound, high by at most the poll interval
                 (from the start of the previous read), which is reported
                 with it. A bundle of two or more PRBs fails above 983 cycles
                 (2 us), and any bundle fails when it is not valid before the
                 first RE of it in the next symbol. The use case runs also
                 set CFG_BTO to 983 cycles, so a late bundle would fail the
                 comparison as well.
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
the model on every bundle. The ports do not expose D, so they are not checked
on the design directly. Every output RE is compared bit for bit, which holds
only when the design used the model's weights of the RE's own bundle and
generation. The generations test gives each bundle and each pilot its own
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
figures below are the worst over the seeds. The weight-ready figure is an
upper bound, high by at most the poll interval of 49 cycles (30 cycles on
seeds with the fast ``pclk``).

==============  ======  =========  ==========  =========  ========  ======
test            runs    RE         weight      error, dB  SINR, dB  input
                passed  latency,   ready,                           stall
                        cycles     cycles
==============  ======  =========  ==========  =========  ========  ======
smoke           2 of 2  64         not timed   -88.3      0.000     0
uc1_short       1 of 1  64         600         -61.1      0.002     0
uc1_full        1 of 1  64         610         -54.4      0.032     0
corners         2 of 2  64         not timed   not a      not a     0
                                               target     target
twin_users      2 of 2  64         not timed   -73.2      0.000     0
resets          3 of 3  64         not timed   -88.7      0.000     0
backpressure    2 of 2  see below  not timed   -89.1      0.000     0
regs            3 of 3  64         not timed   -85.8      0.001     0
sweep, a16_l4   1 of 1  48         not timed   -85.5      0.002     0
sweep, a32_l8   1 of 1  53         not timed   -84.0      0.000     0
sweep, a64_l8   1 of 1  64         not timed   -88.0      0.000     0
k_not_multiple  2 of 2  64         not timed   -81.2      0.000     0
generations     2 of 2  64         599         -88.8      0.000     0
pilot_unset     3 of 3  64         not timed   -89.8      0.000     0
bundles_1prb    2 of 2  64         3,921       -86.0      0.000     0
gains_level     2 of 2  64         not timed   -66.9      0.004     0
==============  ======  =========  ==========  =========  ========  ======

The RE latency of 64 cycles is 130 ns against the 1.5 us target. The corners
test saturates four antennas on purpose and measures no accuracy. In
backpressure the latency includes the cycles with ``tready`` held low (up to
761). The weight-ready time of 610 cycles (1,241 ns) is the worst of 2,176
bundles in uc1_full, against the 2 us (983-cycle) target, and uc1_short and
generations saw at most 600 cycles. uc1_full was rerun with the driver that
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
core reset until ROLE enables the downlink (7).

Two observations concern the flags of identical users. The numerics study
models them by copying one user's estimate to the other, which puts the
second MMSE pivot at about 2 s. When two users have the same channel over the
air their least-squares estimates still differ by estimation noise, which
raises the second pivot to up to about 31 s with 2-PRB bundles and 50 s with
1-PRB bundles (section 5.3), so a threshold of 2.0 never raises NEAR_SING. For
the same reason the ZF pivot clamps only above about 30 dB SNR, and the
twin_users test runs at 40 dB SNR.
