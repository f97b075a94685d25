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

The testbench is built from the parts listed below. Each test is one module
``tb_<test>`` in ``dv/top/<test>/`` that instantiates the harness, configures
the block over APB and runs symbols.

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
nkr_apb_driver           APB3 transfers with a wait limit; a write that ends
                         without PSLVERR is mirrored into the model
nkr_ul_driver            uplink REs from the stimulus generator at one RE every
                         four cycles, short and long REs on request, random
                         data on idle beats, abort on a core reset
nkr_ul_in_monitor        feeds every accepted input beat to the model
nkr_ul_out_monitor       drives ``ul_out_tready`` (always, random or held low),
                         checks that a stalled output stays unchanged and that
                         no output is valid in reset
nkr_scoreboard           pops the model's expected RE for each output, compares
                         tag, exponent, flags, noise, SINR, every layer and
                         TLAST, measures latency and accuracy, tolerates drops
                         only where a test allows them
nkr_env                  configuration, commits, schedule and pilot loading,
                         slot and symbol sequencing, watchdog, register and
                         counter checks, figures and the verdict
=======================  =====================================================

Every test runs from random initial state (``+verilator+rand+reset+2`` and
``--x-initial unique``) with assertions on. At power-up the clocks run for four
cycles with both resets high before the resets are asserted. With random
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
register mirror, commit     interface datasheet 6.1 to 6.3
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
count equal to the counter), bundle timeouts (only in the weight-ready probe,
where a zeroed RE flagged INVALID is accepted) and FIFO overflow (never
provoked). The downlink and the tree port are not modeled.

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

The estimate scale F follows the rule of the numerics document (section 3.2),
``F = floor(15 - log2(P_rms) / 2)`` with ``P_rms`` the pilot symbol's mean
complex sample power in input LSB squared, limited to the legal range 2 to 6.

3. Running
==========

The model checks run without a simulator:

.. code-block:: text

    cc -O2 -o nkr_model_check dv/model/nkr_model_check.c dv/model/nkr_model.c \
       dv/model/nkr_model_inv.c dv/model/nkr_model_ref.c dv/model/nkr_model_gen.c -lm
    ./nkr_model_check
    python3 dv/model/check_numpy.py

A top-level test is built and run by ``make test-<test>`` with the common
Verilator command of the Makefile, ``make test`` runs every CI test and
``check_numpy.py``, and ``make accept`` runs uc1_full. A test's file list
names ``rtl/nkr.f`` and ``dv/top/common/tb.f``, which holds the testbench and
the model sources. ``+verbose=1`` prints the model's bundles and commits and
``+max_reports=N`` lists up to N mismatching REs.

4. Tests
========

The top-level tests are listed below. All of them run on fixed seeds.

==============  ==============================================================
test            content
==============  ==============================================================
smoke           one slot, 4 PRBs, K = 4, a pilot and three data symbols
uc1_short       16 layers, 2-PRB bundles, 24 PRBs, four slots of a pilot and
                three data symbols at line rate (Rayleigh and Kronecker, MMSE
                and ZF, up to 30 dB condition number, -18 to -42 dBFS),
                CFG_BTO at 2 us, then the weight-ready probe
uc1_full        273 PRBs, 14-symbol slots with pilots on symbols 2 and 11,
                eight slots from -6 to -42 dBFS in both modes, condition
                numbers to 30 dB, then the weight-ready probe (outside CI)
corners         odd final bundle at the carrier edge with an all-zero and four
                saturated antennas, a pilot on symbol 13 followed by the next
                slot's data, data before the slot's pilot, identical users in
                MMSE and ZF, framing errors, 136 bundles of one PRB at K = 12,
                K = 5 and 13 with L = 4 and lane gains, -42 dBFS near 30 dB
                SINR
resets          a core reset alone and an APB reset alone in mid-traffic, an
                APB access during the core reset, a beat and an APB access in
                the first cycle after each reset
backpressure    random ``tready``, ``tready`` low within the 64-RE buffer and
                beyond it
regs            reset values, fields and unused bits, unlisted addresses,
                tables, commit at an armed target, ten illegal commits, W1C,
                interrupt, counters, power meter, saturation counters
sweep_a16_l4    16 antennas and 4 layers, MMSE and ZF
sweep_a32_l8    32 antennas and 8 layers, MMSE and ZF
sweep_a64_l8    64 antennas and 8 layers, MMSE and ZF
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
weight ready     The ports give no weight-ready event. The bundle timeout
                 CFG_BTO counts from a bundle's last pilot RE, and a bundle not
                 valid by then gives zeroed REs flagged INVALID. The probe runs
                 slots of a pilot and one data symbol and bisects CFG_BTO to
                 the smallest value with no such RE. A first probe at
                 CFG_BTO = 1 must invalidate bundles, or the figure is not
                 measurable. The use case runs also set CFG_BTO to 983 cycles
                 (2 us), so any late bundle fails the comparison.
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
===============  =============================================================

The numerics document's bounds on D (Hermitian and residual) are checked in
the model on every bundle. The ports do not expose D, so they are not checked
on the design.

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
condition 30 dB, MMSE, -42 dBFS      -53.4       0.012
condition 30 dB, ZF, -42 dBFS        -52.6       0.022
uc1_full, worst of eight slots       -54.4       0.032
===================================  ==========  ============

No bundle broke a bound of the numerics document (largest Hermitian ratio 0.50,
largest residual ratio 0.46). ``check_numpy.py`` passed on its nine cases.

5.3 Design results
------------------

Every CI test passed on each of its seeds (17 runs) against ``nkr_top``, with
every output RE equal bit for bit to the model. The figures below are from
seed 1 of each test.

==============  ===========  ===========  ==========  ==========  ============
test            RE latency   weight       error, dB   SINR, dB    input stall
                cycles       ready, cyc.
==============  ===========  ===========  ==========  ==========  ============
smoke           63           not run      -88.3       0.000       0
uc1_short       63           484 to 492   -61.1       0.002       0
uc1_full        63           488 to 492   -54.4       0.032       0
corners         63           not run      -67.1       0.005       0
sweep_a16_l4    47           not run      -85.5       0.002       0
sweep_a32_l8    52           not run      -84.0       0.000       0
sweep_a64_l8    63           not run      -88.0       0.000       0
==============  ===========  ===========  ==========  ==========  ============

uc1_full also passed, with 343,980 output REs over eight slots of 273 PRBs.
The RE latency of 63 cycles is 128 ns against the 1.5 us target. The weight
ready figures are the bisection of CFG_BTO over probe slots of 12 bundles
(uc1_short) and 136 bundles (uc1_full), counted from ``che_done`` as the
architecture states (V15). The time from the last pilot RE is longer by the
che latency, about 40 cycles in the architecture's budget, so about 1.1 us
against the 2 us target. The error figure is the worst layer of the worst
slot, which in uc1_full is ZF at a 30 dB condition number and -42 dBFS.

6. Open questions
=================

Where the specification is silent or unclear the model follows the assumption
listed below, and the tests check that assumption.

===  ========================================================  ==========================================
id   question                                                  assumption
===  ========================================================  ==========================================
V1   The numerics rule for F gives 1 above -12 dBFS, which     F limited to 2. The uplink tests run 16
     the legality check of the commit refuses.                 layers, where F = 2 does not saturate.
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
V10  R is 48 bits, but full-scale input over a 7-PRB bundle    Wrapped to 48 bits.
     can exceed 2^47.
V11  A commit armed for the slot in progress: the interface    Taken only at the first beat of a new slot.
     datasheet (6.2) takes it at the next beat, the
     architecture (4.1) only after a slot start.
V13  The contents of the rsqrt seed table.                     ``round(4096 / sqrt((1 + (i + 1/2)/256)
                                                               2^p))``, at most 4095. Only beta uses it.
V14  Floor and thresholds in force when a bundle is            The active set at the bundle's last pilot
     inverted (they are not in the snapshot).                  RE.
V15  The interface datasheet counts the bundle timeout from    The weight-ready probe reports the
     a bundle's last pilot RE, the architecture (4.9) from     architecture's reference, so it is low by
     ``che_done``.                                             the time from the last pilot RE to
                                                               ``che_done``.
===  ========================================================  ==========================================

The rules of the architecture document (section 4.9) settle two earlier
questions: a FRAMING pilot RE closes its bundle INVALID with zero residual
energy and degrees of freedom, and a data RE whose generation has no bundle
for it waits and is flagged INVALID after the bundle timeout.

Two observations concern the flags of identical users. The numerics study
models them by copying one user's estimate to the other, which puts the
second MMSE pivot at about 2 s. When two users have the same channel over the
air their least-squares estimates still differ by estimation noise, and the
second pivot is then about ``s (1 + 2A / (L n_g))``, about 6 s with 64
antennas and 2-PRB bundles, so neither the reset value of CFG_MM_TH (2.0) nor
3.0 raises NEAR_SING, while 16.0 does. For the same reason the ZF pivot clamps
only above about 30 dB SNR. The corners test uses 40 dB SNR and
CFG_MM_TH = 16.0.
