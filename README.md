# Nekkar-MIMO

Nekkar-MIMO is a 64-antenna, 16-layer massive-MIMO detector and precoder for a
100 MHz 5G NR TDD carrier, written in Verilog-2005 for a 491.52 MHz core clock
on ASAP7. It estimates the channel per bundle of PRBs from orthogonal pilots,
forms regularized MMSE or zero-forcing weights from the Gram matrix, and
applies them in an array of 256 complex MACs for uplink detection and
downlink precoding. Identical chips join in a tree of up to four through
three tree ports, and only the root inverts the Gram matrix.

```
 UL AXI-S in --> ing --+--> che --> wst <-------------------------+
   (512 bit)           |            |  ^                           | weights in place
                       |           gram <--- link (dn0, dn1) <---- children's Gram
                       |            |  \---> link (up) ----------> parent (off the root)
                       |            v                              |
                       |           inv (root) ---> wgen -----------+
                       |             |      link (up) inverse ---> wgen (off the root)
                       |             +---> link (dn0, dn1) ------> children
                       |
                       +--> input FIFO ---------> mac --> post --> UL AXI-S out (root)
                                                  ^  |      \---> link (up) partials
 DL AXI-S in (root) --> dl -----------------------+  +--> dl --> DL AXI-S out
                         \--> link (dn0, dn1) layer frames
 APB <--> seq (registers, schedule, pilot table, commit, errors, counters)
```

## Features

- Uplink: input framing and gain alignment, least-squares estimation with
  length-2 or length-4 covers, noise from the exact residual, the Gram matrix
  on 136 complex MACs, LDL^H inversion with per-row exponents, MMSE or ZF
  weights formed on the array, detection at one RE every NKR_ANTENNAS/16
  cycles, bias removal, block exponent, per-bundle noise and per-layer SINR.
- Weight store: a bundle is overwritten only after its last reader retires,
  downlink symbols pin their generation, and queued uplink data hold theirs
  until their last RE has left the array.
- Downlink: layer intake with per-layer normalization, precoding with the
  transposed detector weights, per-antenna calibration, saturation counted.
- Tree of up to four chips: exact partial sums up, one inversion at the root,
  CRC-32 frames, two virtual channels with their own credits, go-back-N
  replay and reset epochs on every tree port.
- Layer count, PRB range, bundle size and MMSE/ZF mode shadowed and committed
  at an armed frame and slot.
- Build parameters NKR_ANTENNAS (16, 32, 64, 128), NKR_LAYERS (4, 8, 16) and
  NKR_PRBS.

## Status

The state of each part is given below. What does not yet work is listed in
`doc/known_issues.rst`.

| part | state |
| --- | --- |
| ing, che, wst, gram, inv, wgen, mac, post, seq, link, dl | built, unit tests pass (`make test`) |
| one-chip uplink | every top-level test passes bit for bit against the model, at one RE every four cycles |
| tree of two and four chips | trees of two and four chips of 16, 32 and 64 antennas and a two-chip 128-antenna tree match the model bit for bit, also under CRC errors, a cut Gram packet, frames of an old link session, a child that misses a pilot of 74 one-PRB bundles and a core reset of a child or of the root in mid-pilot, a child whose downward line stalls across the next pilot and a child that takes its input up to the datasheet's skew behind the root, after which the next slot has every bundle valid on every chip; four 64-antenna chips with 50-cycle (101.7 ns) hops have every bundle valid at CFG_BTO 983 and their weights within 965 cycles of the 983-cycle deadline, timed exactly |
| downlink | every beat matches the downlink model on one chip and on trees of two and four chips, at one RE every four cycles with the array free |

## Documents

| document | content |
| --- | --- |
| `doc/interface.rst` | ports, stream formats, registers, tree roles, reset, colliding requests |
| `doc/architecture.rst` | units, bit-exact arithmetic, interfaces, budgets, timing probes |
| `doc/numerics.rst` | the inverter's algorithm and the numerics study |
| `doc/tree_port.rst` | tree port protocol, its Murphi models and the link unit |
| `doc/design_review.rst` | review findings and what covers each |
| `doc/verification.rst` | reference model, testbench, tests and their figures |
| `doc/known_issues.rst` | failing tests, missed targets, missing features and weaknesses |
| `sw/nkr_regs.h` | register header for software |

## Build and test

The tools are the ones of the machine image: Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, rumur for the protocol models and OpenROAD-flow-scripts
for synthesis.

| command | what it does |
| --- | --- |
| `make test` | unit tests and top-level tests on fixed seeds, each top-level build compiled once; ends with `N passed, N failed` |
| `make test-<name>` | one unit or top-level test on its builds and seeds |
| `make lint` | Verible's format check of rtl/, then Verilator -Wall and slang on the builds 64/16, 16/4 and 32/8 |
| `make elab` | Yosys elaboration check: no latch, loop, undriven or multiply driven net |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its unit test |
| `make coverage` | line, branch and cover-point coverage against the floors, from the CI runs of the builds a16_l4_c1, a16_l4_c2 and a16_l8_c4, which run on instrumented builds for test and coverage alike |
| `make formal-ci` | the bounded and inductive proofs of `formal/ci` |
| `make ci` | every CI target in one make, as `.ci/run` runs it |
| `make accept` | full-size acceptance runs (outside CI) |
| `make formal` | SymbiYosys proofs of the link and the weight store (outside CI, about 40 min) |
| `make model` | Murphi models of the tree port and the weight store (outside CI) |
| `make numerics` | inverter numerics study and model cross-check (outside CI) |
| `make synth` | ASAP7 synthesis and timing, unit by unit (outside CI) |
| `make synth-probe` | ASAP7 timing of the array arithmetic (outside CI) |
| `make pnr` | ASAP7 layout of one unit or replicated module, `PNR_UNIT`, at the build `PNR_BUILD`, through routing and the finish stage (outside CI) |
| `make pnr-size` | cell count of `PNR_UNIT` at `PNR_BUILD` after the flow's synthesis (outside CI) |
| `make gate-netlist` | nkr_top synthesized whole at 16_4_2 with its units kept, and its cells by kept module (outside CI) |
| `make gate-sim` | one top-level test on that netlist in Verilator, the units of `GATE_UNITS` as gates (outside CI) |
| `make gate-x` | that netlist from X in Icarus, every control output known after both resets (outside CI) |

CI runs `.ci/run`, which installs its Debian packages and runs `make ci`,
which makes `lint`, `test`, `elab`, `mutants`, `coverage` and `formal-ci` in
one make. The CI runs of the coverage builds (a16_l4_c1, a16_l4_c2 and
a16_l8_c4) run once, on instrumented builds, for both test and coverage.
A run of `.ci/run` on a clean clone of commit 03b7d5a (this release less
commits to documents) with an empty HOME, on this 8-core machine while an
accept run and other tests used some of its cores for the first 15 minutes,
passed in 38 min 47 s and 261 CPU minutes (253 user and 8 system). In it
`make test` gave 123 passed and 0 failed, `make coverage` met every floor
with the one cover point of wst waived by name (`c_ld_mismatch`, Known
Issues), `make mutants` killed 28 of 30 (M11 and M28 waived), and lint, elab
and formal-ci passed. Under `taskset -c 0,1` (two cores), with an empty
HOME and the other six cores nearly idle, `.ci/run` of commit ab4fe0f had
given 79 of its 168 test, mutant and proof results after 90 minutes, all of
them passing, so this release misses the two-core limit of 90 minutes
(Known Issues). The previous release (d74bf7f) took 59 min 31 s there.

## Measured results

The figures below are the worst of each run. The targets are those of the
requirements.

| figure | value | target | make target |
| --- | --- | --- | --- |
| one chip, weights ready after the last beat of a bundle's last pilot RE, timed at the store's valid write | 570 cycles (1.16 us) over 24 PRBs; 610 cycles (1.24 us) by a poll over 2,176 bundles in the previous release's uc1_full | 2 us | `make test-uc1_short`, `make accept` (uc1_full) |
| one chip, RE latency from the last input beat | 64 cycles (130 ns) | 1.5 us | `make accept` (uc1_full) |
| one chip, bias-free output error against double-precision MMSE or ZF | -54.4 dB | below -45 dB | `make accept` (uc1_full) |
| one chip, SINR error up to 30 dB | 0.032 dB | 0.2 dB | `make accept` (uc1_full) |
| one chip, input stall cycles at one RE every four cycles | 0 | 0 | `make accept` (uc1_full) |
| output and SINR error from -6 to -42 dBFS, K = 1 and 16, up to 30 dB condition number, 12 PRBs a point | -52.5 dB, 0.034 dB | below -45 dB, 0.2 dB | `make test-accuracy` |
| the same at 100 PRBs a point | -54.0 dB, 0.034 dB | below -45 dB, 0.2 dB | `make accept` (accuracy_full) |
| two 16-antenna chips with 50-cycle hops, weights ready timed exactly and RE latency | 365 cycles (743 ns), 165 cycles (336 ns) | 2 us, 2.5 us | `make test-tree_pair` |
| four 16-antenna chips in a tree of depth two with 50-cycle hops, weights ready timed exactly, RE latency | 523 cycles (1.06 us) at 4 layers and 667 (1.36 us) at 8, 282 and 281 cycles (574 ns) | 2 us, 2.5 us | `make test-tree_quad` |
| four 64-antenna chips over 273 PRBs, two slots at CFG_BTO 983, weights ready per chip timed at the store's valid write (root, middle, middle, deepest leaf), RE latency | 772, 870, 872 and 965 cycles (1.96 us on the deepest leaf) over all 272 bundles with 50-cycle hops, every bundle valid, 306 cycles (623 ns), all 72,072 outputs bit-exact | 2 us, 2.5 us | `make accept` (tree_quad_full, on 03b7d5a) |
| four 16-antenna chips with bit errors on every tree line and 50-cycle hops, worst weights ready and RE latency | 707 cycles (1.44 us), 514 cycles (1.05 us), outputs bit-exact | reported | `make test-tree_crc` |
| sweep of 16, 32 and 64 antennas a chip, 4, 8 and 16 layers, one, two and four chips, all 27 points | worst error -58.7 dB, SINR error 0.019 dB, weights 959 cycles timed exactly at a64_l16_c4 with 50-cycle hops (other points by a poll with 49-cycle hops, up to 894), latency 64 cycles on one chip, 185 on two and 306 on four | below -45 dB, 0.2 dB, 2 us, 1.5 and 2.5 us | `make test-sweep`, `make accept` (tree_sweep) |
| 136 one-PRB bundles at the reset value of CFG_BTO (32,768 cycles), last bundle ready | 5,575 cycles on a 64-antenna chip, 9,238 on a 128-antenna chip, 5,719 on two 64-antenna chips, every bundle valid and every RE exact | every bundle valid | `make accept` (bundles_1prb_full, on bdc4418 and on f75a86b) |
| one-PRB bundles with a data symbol right after the pilot, at the largest PRB count of the rule of the interface datasheet (section 6.8) | 10 PRBs at CFG_BTO 983 on a 64-antenna chip (ready within 561 to 858 cycles), 97 PRBs at CFG_BTO 16,384 on a 128-antenna chip (758 to 6,738 cycles), every bundle valid and every RE exact | every bundle valid inside the rule | `make test-bundles_1prb_inside` |
| two 64-antenna chips against one 128-antenna chip | equal digests of every output bit, both bit-exact to the model | bit identity | `make test-tree_identity` |
| MMSE near-singularity at the reset threshold 64.0 sigma^2, identical-user bundles flagged and use case 1 bundles flagged falsely | 9,840 of 9,840 and 0 of 9,864 | every identical-user bundle | `nkr_model_check mmth` (doc/verification.rst, section 3) |
| tree port, detector frames at five REs a 16-beat frame over a 50-cycle hop | 0.800 beats a cycle taken, no credit stall | line rate | `make test-link` |
| tree port, latency added by one corrupted frame | about 135 cycles | reported | `make test-link` |
| inv, bundle accept interval and latency at 16 layers | 78 and 270 cycles | 80 and 300 cycles | `make test-inv` |
| downlink throughput with the array free, 64 antennas | 4.00 cycles an RE | 4 cycles | `make test-dl` |
| downlink throughput during an uplink data burst and a pilot burst, 64 antennas | held, 10.5 cycles an RE, weights of the pilot ready within 612 cycles, no input stall | stated | `make test-dl_overlap` |
| downlink leakage through a calibrated reciprocal channel, one 64-antenna chip, four conditions over 8 PRBs | -50.3 dB | below -40 dB | `make test-dl_leakage` |
| the same, ten conditions over 273 PRBs | -44.1 dB | below -40 dB | `make accept` (dl_leakage_full) |
| the same on two and four 16-antenna chips | -62.0 dB, -61.4 dB | below -40 dB | `make test-tree_dl_leakage` |
| use case 2 on four 64-antenna chips, ten conditions over 273 PRBs | -52.5 dB | below -40 dB | `make accept` (tree_dl_leakage_full) |
| longest APB transfer with the core out of reset | 110.1 ns at a 100 MHz pclk | 10 pclk + 24 clk (148.8 ns) | `make test-resets` |
| complex 18x18 MAC, four-multiply stage, slow corner | 1,412 ps | 2,035 ps | `make synth-probe` |

The accept runs accuracy_full, reconfig_full, dl_leakage_full and
tree_dl_leakage_full were run on the previous release's RTL and not again.
tree_quad_full was run to its end on commit 03b7d5a, this release's RTL with
50-cycle hops, and gave the output digest of the earlier run with 49-cycle
hops. bundles_1prb_full was run on f75a86b and again on bdc4418, with the
same figures and output digests. The a64_l16_c4 point of tree_sweep was run
again with 50-cycle hops on the RTL of 9a9350f, before the gram change of
this release (weights within 767, 865, 864 and 959 cycles, latency 306
cycles), and uc1_full was not run to its end on this release. Weight-ready times are taken by a bound monitor at the metadata
write that marks a bundle valid. The poll of BUNDLE_OK is kept as a
cross-check and reads 30 to 40 cycles later.

## Synthesis

The whole design at full size holds about 3.5 million cells and does not fit
one run on the 24 GB machine, so `make synth` synthesizes each unit on its own
at 64 antennas, 16 layers and 273 PRBs, from one configuration and one SDC,
and times it with ideal clocks and the port budgets of `syn/nkr.sdc`, setup at
the slow corner (WC) and hold at the fast corner (BC). Slack is taken after
gate sizing and before placement, and hold before any hold repair.

The flow's ABC scripts set no required time, so ABC's area recovery slows
every path of a module down to that module's longest path. A unit that holds
many copies of one block, and a stage that holds one multiply beside an
over-long stage, therefore failed although the stage alone met the period
(`make synth-probe`, probes relax and split). The replicated block of each
large unit (a complex MAC and the carry-save trees of mac, a complex MAC of
gram, a lane of dl, the lanes and terms of che, an elimination step of inv)
is a module of its own, which `syn/canonicalize.tcl` merges across its
instances and keeps, so that ABC maps it once and relaxes it only to its own
longest path. Each instance is compared with its own submodules flattened
into it, because their names carry the instance path. che's accumulator is
kept in the same way. The rest of each unit is flattened.

A unit with kept modules is not timed flat, because OpenROAD took 7.4 GB to
time gram flat and ran out of memory on mac. `syn/timing_module.tcl` times
each kept module alone for its own register paths and writes its timing
model (OpenSTA `write_timing_model`) at both corners and an abstract of its
area. `syn/timing.tcl` then links the unit at its own level with one model
instance for every copy and times it whole. The models are scalar in the
input slew, so they are made a second time with each input at the slowest
and fastest slew that the first pass found at that pin. On the same gram
netlist the models gave the flat run's worst setup (+200 ps), input and
output slack and hold (+2 ps), and +354 ps on register paths where the flat
run gave +380 ps, in 4 min and 1.1 GB against 23 min and 7.4 GB. Models
made at the driving cell of the SDC alone gave +435 ps, because one
unbuffered register drives every complex MAC with a 497 ps slew.

The figures below are those of `make synth-<unit>`. The RTL column gives
the commit whose RTL of that unit was run. The rows of seq and gram were made
with this release's SDC, which times the clock at 2,034.5 ps, pclk at
350 MHz and every path between the two clocks within one clk period. The
other rows were made with the SDC before it, which timed 2,035.0 ps and
declared the clocks asynchronous, and were not made again, so each of their
setup figures would be 0.5 ps lower on the same netlist. The cells and area
of a unit with kept modules count every copy. Synthesis times data pins only
and leaves recovery and removal out, because the reset nets are not buffered
before placement; the layouts time them (below).

| unit | cells | area, um^2 | setup WC, ps | hold BC, ps | wall time | peak memory | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- |
| seq | 24,606 | 3,363 | +615 | -6 at the `irq` output (register to register +31) | 3 min | 0.5 GB | a52efb3 |
| ing | 110,354 | 17,208 | +373 | -2 at a register file's write data | 7 min | 0.8 GB | 6bccd40 |
| che | 1,206,995 | 185,666 | +124 | -22 at the pilot table's write data (register to register -2) | 43 min | 2.3 GB | 6bccd40 |
| wst | 144,367 | 264,945 | +198 | +8 | 22 min | 1.2 GB | 6bccd40 |
| gram | 1,526,527 | 194,603 | +51 | +2 | 13 min | 1.1 GB | 88985d9 |
| inv | 1,976,033 | 247,052 | +36 | -2 | 33 min | 2.3 GB | 49cdfb6 |
| wgen | 143,612 | 40,852 | +135 | -2 | 16 min | 1.2 GB | 6bccd40 |
| mac | 3,364,580 | 427,242 | +243 | -2 | 47 min | 5.0 GB | 6a8725a |
| post | 263,817 | 56,954 | +130 | -2 | 12 min | 1.6 GB | 6bccd40 |
| link | 160,087 | 50,402 | +439 | -6 at the registered `tx_ctrl` and `tx_valid` outputs of its three ports (-2 at a register file's write data) | 14 min | 1.1 GB | f75a86b |
| dl | 420,329 | 56,519 | +360 | -2 | 11 min | 1.1 GB | 6bccd40 |

Every unit meets setup at WC. The worst path of gram runs from
`gram_first_s3` to the 1,880 shadow registers of its accumulator front, which
the merge change of this release does not touch.
The wall times are those of a machine loaded
two to six times over its cores. The area includes the RAM macros, of which
wst holds 153 and link 96. The RTL of mac at 6a8725a and of every unit at
6bccd40 is that of this release, and inv's RTL changed last at 49cdfb6.
link was not run again, because nothing in its RTL has changed since
f75a86b except an elaboration check, and none of its ports changed class.

The three misses of the previous release were fixed in the RTL. In inv a
register now sits between the capture FIFO and the row maxima, the wide
multiplies of the update lanes, row fields and noise stage are split over
the next add, and the reciprocals of the row fields and noise stage form
their Newton product as two partial products, which adds two cycles to its
latency (270 cycles at 16 layers). mac registers `mac_dl_ready`, which had
been decoded from `dl_mac_set` between two half-period ports (-201 ps),
and wgen registers the store's read data and metadata before the array
(-35 ps). The worst path of inv now runs from one elimination step to the
next, and +36 ps is a thin margin: the same elimination step gave +58 ps
with its reciprocal's product whole and -118 ps with it split.

che missed by 28 ps at 92 end points when its accumulator was flattened into
it, because ABC drove the select of the accumulator RAM's read hold, 1,664
loads, through a chain of 30 buffers and relaxed the residual adder tree to
the same delay. The accumulator is now kept as a module of its own, whose
register paths have +678 ps.

The hold figures at BC are before clock tree synthesis and hold repair, and
the layout repairs them (below). The figure of -2 ps is that of a register
that drives the write data of a RAM macro directly. The link figure of
-6 ps is that of a flop driving a chip port through one inverter, 44 ps
against the 50 ps that the SDC requires at the fast corner, like the `irq`
output of seq, and che's -22 ps is the pilot write data from the seq port
straight into its table macro.

`make synth-ports` lists the unit ports driven through logic after their
last register, from the elaborated default build, and fails if the shared
ports of `syn/nkr.sdc` differ. It also lists every path through logic alone
from a unit input to a unit output and fails on any outside the weight-store
request and grant loop. On this release it finds 26 such paths, all inside
the loop, and 101 shared ports equal to the list of `syn/nkr.sdc`. The paths
it found outside the loop were removed in the RTL (design review C-25 to
C-27 and C-30): gram and post register the tree role, seq drives `pready`
and `pslverr` from registers and exports its schedule table, which ing now
looks up itself, and che's estimate write counts as a request of the loop.

The weight-store grant loop segments (architecture document, section 8.1)
are reported by `syn/timing.tcl` in `loop_segments.txt` of each unit that
has loop ports. They are given below against their budgets from
`make synth-wst`, `make synth-wgen` and `make synth-gram`.

| segment | port | unit | budget, ps | used, ps | slack, ps |
| --- | --- | --- | --- | --- | --- |
| launch | `wgen_rd_req` | wgen | 450 | 310 | +140 |
| launch | `wgen_wr_req` | wgen | 450 | 315 | +135 |
| launch | `ld0_rd_req` | wgen | 450 | 159 | +291 |
| launch | `ld1_rd_req` | wgen | 450 | 157 | +293 |
| launch | `gram_rd_req` | gram | 450 | 250 | +200 |
| grant | `wgen_rd_req` | wst | 500 | 302 | +198 |
| grant | `wgen_wr_req` | wst | 500 | 298 | +202 |
| grant | `gram_rd_req` | wst | 500 | 298 | +202 |
| grant | `ld0_rd_req` | wst | 500 | 258 | +242 |
| grant | `ld1_rd_req` | wst | 500 | 296 | +204 |
| grant | `che_wr_valid` | wst | 500 | 258 | +242 |
| capture | `wst_wgen_rd_gnt` | wgen | 1,085 | 236 | +849 |
| capture | `wst_wgen_wr_gnt` | wgen | 1,085 | 532 | +553 |
| capture | `wst_ld0_rd_gnt` | wgen | 1,085 | 226 | +859 |
| capture | `wst_ld1_rd_gnt` | wgen | 1,085 | 233 | +852 |
| capture | `wst_gram_rd_gnt` | gram | 1,085 | 216 | +869 |

The worst segments, 315 ps to launch, 302 ps to grant and 532 ps to capture,
add up to 1,149 ps of the 2,035 ps cycle. All are from the runs of the
table above on 6bccd40. che's estimate write (`che_wr_valid`) leaves a
register in che, so it has no launch segment.

## Layout

`make pnr PNR_UNIT=<unit> PNR_BUILD=<antennas>_<layers>_<prbs>` places and
routes one unit, or one replicated module or self-contained stage of a unit
(`PNR_UNIT=mac_cmac`, `dl_lane`, `inv_upd`, `link_tx` and the others listed
in the Makefile), through detailed routing and the finish stage, from the
one `syn/config.mk` and `syn/nkr.sdc` of synthesis, and `syn/pnr_row.py`
reads the flow's reports into a table row, failing on any missing or
unparsed report. A layout should stay near or below 50,000 cells, so a unit
is laid out at full size where it fits, otherwise at the smallest legal
build (16 antennas, 4 layers, 2 PRBs), and where even that is too large by
its largest replicated module, or by a stage of its own, at full size. A
stage keeps the port names of the unit where its ports are unit ports, so
`syn/nkr.sdc` gives them the unit's budgets, and a small top in
`syn/pnr_<name>.v` renames them where the stage does not.

The cell counts below are those of the flow's synthesis (`make pnr-size`),
flat. The stages and gram at 16_4_2 were measured on the RTL of 8cd8eb0,
and the other counts on earlier RTL of this release. che, dl and mac were
not synthesized whole for the table, and the synthesis of che at 16_4_2
was stopped at 2.2 GB to keep memory for the layouts.

| unit or module | cells at full size | cells at 16_4_2 | what is laid out |
| --- | --- | --- | --- |
| seq | 25,241 | 14,818 | whole at full size, finished |
| wst | 147,241 (`make synth-wst`) | 33,610 | whole at 16_4_2, missed after two attempts |
| mac | not measured, 256 complex MACs | not measured, 64 complex MACs | one complex MAC, and the rounding stage at 16_4_2 |
| mac, one complex MAC (mac_cmac) | 9,593 | | full size, finished |
| mac, rounding stage (mac_round) | 40,701 | 10,491 | 16_4_2, finished |
| gram | not measured | 190,720 | one complex MAC |
| gram, one complex MAC (gram_cmac) | 10,740 | | full size, finished |
| gram, estimate reads (gram_read) | 12,998 | | full size, stopped in pin placement |
| gram, intake of one child (gram_child) | 2,424 | | not laid out |
| che | not measured | not measured | three replicated modules |
| che, one estimate component (che_est_comp) | 5,158 | | full size, finished |
| che, one residual term (che_resid_scale) | 8,437 | | full size, finished |
| che, one despread lane (che_dsp_lane) | 7,850 | | full size, finished |
| dl | 417,126 | not measured, 16 lanes at every build | one antenna lane |
| dl, one antenna lane (dl_lane) | 17,931 | | full size, finished |
| inv, one elimination step (inv_stage) | 103,475 | 91,788 | one update of a step |
| inv, one update of a step (inv_upd) | 21,831 | | full size, finished |
| link | 160,087 | not measured | two stages of one port, missed after two attempts |
| link, one tree port (`syn/pnr_link_port.v`) | 55,354 | | not laid out |
| link, transmit side of a port (`syn/pnr_link_tx.v`) | 14,094 | | full size, stopped in clock tree synthesis |
| link, receive buffer of a channel (link_rxq) | 9,841 | | not laid out |
| link, transmit staging of a channel (link_txq) | 6,795 | | not laid out |
| link, receive pipeline (link_rx) | 5,551 | | full size, stopped in clock tree synthesis |
| link, port control (link_ctl) | 1,623 | | not laid out |
| wgen | 135,438 | 57,731 | two stages, missed after two attempts |
| wgen, row issue (wgen_row) | 58,186 | 23,793 | not laid out |
| wgen, write-back (wgen_wb) | 54,595 | 22,189 | not laid out |
| wgen, inverse intake (wgen_in) | 15,422 | | full size, stopped in clock tree synthesis |
| wgen, weight loads (wgen_ld) | 3,767 | | full size, stopped in pin placement |
| ing | 109,946 | 107,858 | the framing stage |
| ing, power meter (ing_power) | 58,537 | 58,537 | not laid out |
| ing, input FIFO (ing_fifo) | 30,333 | | not laid out |
| ing, gain alignment (ing_align) | 11,895 | | full size, stopped in clock tree synthesis |
| ing, framing (ing_frame) | 5,461 | | full size, finished |
| post | 262,425 | 138,068 | the detector frame packing |
| post, scale (post_scale) | 140,405 | 37,812 | not laid out |
| post, detector frame packing (post_pack) | 24,428 | | full size, finished |
| post, merge (post_merge) | 15,534 | | not laid out |
| post, unpacking (post_unpack) | 3,210 | | not laid out |

Eleven layouts reached the finish stage on this release. Three of them were
made with this release's SDC (2,034.5 ps clock, pclk at 350 MHz, the paths
between the clocks bounded, and rst_n timed for recovery and removal): seq
whole at full size on the RTL of a52efb3, and the framing stage of ing,
which has rst_n, and one complex MAC of mac, which has none, on the RTL of
9a9350f, whose ing and mac are those of this release. The other eight were made with the SDC before it
(2,035.0 ps, rst_n a false path) and not made again: one estimate
component, one residual term and one despread lane of che on the RTL of
3681c88, and one complex MAC of gram, one antenna lane of dl, the detector
frame packing of post, one update of an elimination step of inv and the
rounding stage of mac on the RTL of 8cd8eb0. Of these only post_pack has
rst_n, so its reset release is untimed. Their figures are given below, as
`syn/pnr_row.py` wrote them. The slack is that of the routed and extracted
design with propagated clocks, the worst over both clocks where the unit has
two, and for the three new layouts it includes the recovery and removal
checks of rst_n.

| unit | build | cells | area, um^2 | utilization | setup slack WC / BC, ps | hold slack WC / BC, ps | route DRC | unrouted nets | wall time | peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mac_cmac | 64_16_273 | 10,137 | 1,182 | 41 % | +380.2 / +1180.7 | +74.9 / +44.1 | 0 | 0 | 27 min | 3.5 GB | `make pnr PNR_UNIT=mac_cmac PNR_BUILD=64_16_273` |
| che_est_comp | 64_16_273 | 5,516 | 647 | 41 % | +669.2 / +1331.1 | +18.5 / +14.4 | 0 | 0 | 13 min | 2.1 GB | `make pnr PNR_UNIT=che_est_comp PNR_BUILD=64_16_273` |
| che_resid_scale | 64_16_273 | 8,937 | 1,076 | 41 % | +634.5 / +1312.8 | +39.4 / +14.3 | 0 | 0 | 21 min | 2.9 GB | `make pnr PNR_UNIT=che_resid_scale PNR_BUILD=64_16_273` |
| che_dsp_lane | 64_16_273 | 8,188 | 975 | 41 % | +403.4 / +1202.7 | +27.3 / +8.6 | 0 | 0 | 18 min | 3.2 GB | `make pnr PNR_UNIT=che_dsp_lane PNR_BUILD=64_16_273` |
| gram_cmac | 64_16_273 | 11,157 | 1,314 | 41 % | +345.7 / +1087.1 | +35.8 / +17.5 | 0 | 0 | 22 min | 3.4 GB | `make pnr PNR_UNIT=gram_cmac PNR_BUILD=64_16_273` |
| dl_lane | 64_16_273 | 19,099 | 2,244 | 41 % | +335.2 / +1239.8 | +63.4 / +31.4 | 0 | 0 | 29 min | 5.3 GB | `make pnr PNR_UNIT=dl_lane PNR_BUILD=64_16_273` |
| ing_frame | 64_16_273 | 8,917 | 1,132 | 48 % | +708.6 / +963.2 | +20.1 / +16.5 | 0 | 0 | 42 min | 3.2 GB | `make pnr PNR_UNIT=ing_frame PNR_BUILD=64_16_273` |
| post_pack | 64_16_273 | 26,386 | 3,460 | 42 % | +45.6 / +476.8 | +104.3 / +37.8 | 0 | 0 | 56 min | 7.6 GB | `make pnr PNR_UNIT=post_pack PNR_BUILD=64_16_273` |
| inv_upd | 64_16_273 | 22,751 | 2,674 | 41 % | +192.8 / +1149.9 | +58.0 / +24.0 | 0 | 0 | 47 min | 6.1 GB | `make pnr PNR_UNIT=inv_upd PNR_BUILD=64_16_273` |
| mac_round | 16_4_2 | 10,942 | 1,217 | 41 % | +990.5 / +1447.0 | +37.7 / +18.1 | 0 | 0 | 19 min | 6.0 GB | `make pnr PNR_UNIT=mac_round PNR_BUILD=16_4_2` |
| seq | 64_16_273 | 30,003 | 3,704 | 44 % | +540.8 / +798.6 | +27.1 / +4.4 | 0 | 0 | 64 min | 8.5 GB | `make pnr PNR_UNIT=seq PNR_BUILD=64_16_273 PNR_CORES=3` |

In the layout of mac_cmac the clock tree stage met setup by +523 ps and hold
by 0.7 ps, and the hold repair and routing that followed left 25.2 ps of
hold slack at BC. This layout covers one of the 256 copies (16 layers by 16
lanes) in the array of mac. The rounding stage of mac (mac_round) was laid
out at 16_4_2, where it rounds four layers, because it holds 40,701 cells
at full size. Its clock tree stage found 179 endpoints with hold violations
and inserted 57 hold buffers, and its worst setup path at WC runs from the
`mac_first_s5` input through the accumulator add.
The CSA trees and weight registers of mac are not laid out.

The three modules of che are given below with their copies in che at 16
layers, the hold violations that the clock tree stage of each layout found
and repaired, and its setup slack after that repair.

| module | copies in che | endpoints with hold violations | hold buffers inserted | setup after clock tree, ps |
| --- | --- | --- | --- | --- |
| che_est_comp | 64 | 18 | 11 | +675 |
| che_resid_scale | 32 | 14 | 21 | +656 |
| che_dsp_lane | 16 | 5 | 6 | +409 |

The inputs of every module enter its products directly, with the 150 ps
register budget of `syn/nkr.sdc`, because che registers them before the
stage. Note that the pilot word of the despread lanes is one register that
drives all 16 lanes, so its fanout is not seen in the layout of one lane.
The rest of che, with its accumulators, tables, control and RAMs, is not
laid out.

seq is the only unit with the APB clock. `syn/pnr_corners.tcl` reports the
worst slack of each clock at each corner beside the worst of all, and stops
if a clock has no timed path. The corner report of seq is given below.

| check | WC, ps | BC, ps |
| --- | --- | --- |
| setup, clk | +540.8 | +798.6 |
| setup, pclk | +1426.1 | +1583.2 |
| hold, clk | +27.1 | +16.6 |
| hold, pclk | +68.4 | +4.4 |
| recovery of rst_n | +1124.8 | +1503.7 |
| removal of rst_n | +27.1 | +16.6 |

The layout of seq was run with three routing threads on a machine loaded
about once over its cores. Its clock tree stage found 4 endpoints with hold
violations and inserted one hold buffer, where the layout before the
unit-port delays followed the clock tree had needed 4,036. Detailed routing
peaked at 8.5 GB. The paths between the clocks are timed against their
one-period bound at both corners within the pclk and clk rows. The hold
slack of pclk at BC, +4.4 ps, is thin.

One complex MAC of gram (gram_cmac, one of the 120 off-diagonal entries of
the 16-layer Gram array) was laid out on the RTL of 8cd8eb0 with two
routing threads. Its clock tree stage found 55 endpoints with hold
violations and inserted 11 hold buffers. Detailed routing began with 1,399
violations and ended with none after four iterations, where the earlier
attempt had been stopped in its second iteration. The worst setup path runs
from the `cmac_first_s3` input through the accumulator add to the
`cmac_re_next` output. That output leaves through logic after the last
register but gets the 150 ps register budget, which is optimistic (Known
Issues).

One antenna lane of dl (dl_lane, one of the 16 lanes of the antenna
output) was laid out at full size on the RTL of 8cd8eb0 with two routing
threads. Its clock tree stage found 210 endpoints with hold violations and
inserted 713 hold buffers, and detailed routing ended with no violation.
The worst setup path at WC is the multiply from the registered coefficient
to a product register. The coefficient input is selected in dl_out over the
beats of an RE, so its 150 ps register budget is optimistic (Known Issues).

The framing stage of ing (ing_frame) was laid out at full size on the RTL
of 8cd8eb0 as the second attempt at ing, after the gain alignment had
stopped in the clock tree stage (below), and laid out again on the RTL of
9a9350f with this release's SDC. Its inputs are the chip's uplink stream ports and
`seq_sched_class`, so they carry the chip and shared budgets of
`syn/nkr.sdc`. The clock tree stage found 337 endpoints with hold violations
at the input registers, whose chip budget has a minimum delay of 100 ps
against the insertion delay of the tree, and inserted 337 hold buffers. The
removal check of rst_n has +20.3 ps at WC and +16.5 ps at BC, where it is
the worst hold of the layout, and its recovery check +1549.7 ps at WC. The worst setup path at WC runs from
`seq_sched_class`, with its half-period budget, to the pilot generation
register. The power meter, the input FIFO and the gain alignment of ing
are not laid out.

The detector frame packing of post (post_pack) was laid out at full size
on the RTL of 8cd8eb0. Its clock tree stage found 3,555 endpoints with hold
violations and repaired them with 438 hold buffers. The worst setup path
at WC runs from the beat counter `pack_beat_q` through the beat select to
the `post_up_data` output, which has half the period as a shared port, and
starts 203 ps late at the end of the clock tree. The scale stage of post (post_scale, 37,812 cells at
16_4_2), which holds its products, and the merge and unpacking stages are
not laid out.

One update of an elimination step of inv (inv_upd, three in each of the
16 steps) was laid out at full size on the RTL of 8cd8eb0. The elimination
step itself holds 91,788 cells even at 4 layers. The clock tree stage found
230 endpoints with hold violations and inserted 404 hold buffers. Its
detailed routing was killed by the kernel in its second iteration when the
machine ran out of memory, and the flow was resumed from the global route,
so the row adds the wall time of both parts and gives the larger peak. The
worst setup path at WC is the 24-bit multiply from the `q` operand register
to a product register. The other stages of inv, with the reciprocal, the
row buffers and the output fields, are not laid out.

### Registered inputs of a unit laid out alone

The port budgets of `syn/nkr.sdc` are given against the ideal clock at the
port, but after clock tree synthesis every register is clocked through the
tree, 119 to 140 ps late at WC and 69 to 83 ps at BC in the layout of
dl_lane. A unit input that reaches a register through little logic, with
its minimum delay of 20 ps, therefore fails hold by about that insertion
delay, and the flow adds hold buffers to each such bit on its own. In the
chip the register that drives the input sits at the same depth of the same
tree, so these violations come from laying out a unit alone. They stopped
the layouts below in the clock tree stage, before routing. The first
attempt at wst had stopped in global placement, so wst is a miss after two
attempts.

| layout | registers | endpoints with hold violations | worst hold before repair, ps | outcome of the clock tree stage |
| --- | --- | --- | --- | --- |
| wst at 16_4_2 | 5,981 and 3 RAM macros | 1,162 | -373.0 | the repair grew the area by 18.1 % and left -18.3 ps, then detailed placement failed |
| ing_align at 64_16_273 | 2,784 | 637 | -198.9 | the repair stopped at the flow's buffer limit after 2,654 hold buffers with -128.6 ps left |
| link_tx at 64_16_273 | 2,629 and 8 RAM macros | 1,829 | -232.6 | the repair stopped at the buffer limit after 3,279 hold buffers with -146.5 ps left, at the write-data registers of the replay RAM |
| link_rx at 64_16_273 | 2,031 | 270 | -188.0 | the repair stopped at the buffer limit after 1,375 hold buffers with -108.6 ps left, at the line input registers |

The unit-port delays of `syn/nkr.sdc` now follow the clock tree in a
layout. The clock tree stage (`syn/pnr_cts.tcl`, run before its hold
repair) names the register clock pin of median insertion delay and gives
every unit-port delay again with that pin as its reference, so that a unit
input is launched about as late as the register that takes it. Chip and
APB ports keep the port clock, and synthesis, which has no tree, times as
before (`make synth-seq` gave the same row with the old and the new SDC). A
virtual clock was not used, because OpenROAD keeps a virtual clock ideal and
its latency is one figure for both corners, where the tree of wst is about
55 ps slower at WC than at BC.

With this SDC a third attempt at wst at 16_4_2, on the RTL of 3a4edd1
(before the uplink hold), passed the clock tree stage with 109 endpoints
with hold violations (worst -18.0 ps), repaired with 128 hold buffers, and
global routing with +20.8 ps setup. Detailed routing had 10,466 violations
after its first iteration at 13.9 GB and was stopped there to free the
machine's memory for the CI run, so it is not a finished layout, and no
layout of the present wst RTL was started. link_rx now has a renaming top
(`syn/pnr_link_rx.v`) that gives its line inputs the chip-port names
`up_rx_*`. ing_align, link_tx and link_rx were not laid out again.

Two other layouts stopped before routing for reasons of their own. In the
clock tree stage of wgen_in (20,663 cells and 11 RAM macros after
placement), one of the dummy loads that clock tree synthesis adds to
balance the tree (`clkload0`) could not be legalized, so detailed placement
failed before any timing repair. The weight loads of wgen (wgen_ld) have
7,020 port bits on a die sized for 3,767 cells, and pin placement stopped
because the die perimeter holds 1,240 pin positions. Both were the two
attempts at wgen. The estimate reads of gram (gram_read), tried after the
complex MAC of gram had finished, stopped in the same way with 2,989 port
bits against 2,860 positions. `syn/config.mk` now gives wgen_ld a
utilization of 1 % and gram_read 30 %, for about 10 % more pin positions
than port bits, but neither was laid out again.

## Gate-level checks

`make gate-netlist` synthesizes nkr_top whole at the smallest legal build
(16 antennas, 4 layers, 2 PRBs) in one Yosys run of the flow, with the
`syn/config.mk` and `syn/nkr.sdc` of the layouts. Every unit is kept as a
level of hierarchy, and the replicated modules of mac, gram, inv, dl and che
are merged across their copies and kept as in `make synth`, so Yosys maps one
module at a time. Whole therefore means one netlist of nkr_top from one run
on the RTL, in which no unit is optimized across its ports. It is not a flat
netlist, because nkr_top synthesized flat did not leave Yosys' first passes
within 4 GB, and the per-unit netlists of `make pnr-size` are no longer
used. On the RTL of 8cd8eb0 the run took 1 h 19 min with a peak of 4.4 GB,
54 min of it in ABC, and gave 2,948,292 cells. The RTL of wst (the hold of a slot in progress) and of inv (the registered pivot entry) changed after that run, and the netlist was not made again. Their division over the
units is given below, with each replicated module counted once a copy.

| unit | cells | replicated modules in it |
| --- | --- | --- |
| mac | 793,163 | 64 complex MACs of 9,593 cells, 40 CSA trees |
| che | 578,569 | 16 despread lanes, 16 estimate components, 8 residual terms |
| inv | 526,379 | 4 elimination steps of 92,438 to 94,250 cells |
| dl | 336,620 | 16 lanes of 17,931 cells |
| gram | 197,923 | 6 complex MACs of 10,740 cells and 4 diagonal ones of 5,487 |
| link | 161,984 | |
| post | 138,582 | |
| ing | 107,854 | |
| wgen | 57,933 | |
| wst | 33,213 | |
| seq | 14,778 | |
| top level | 1,294 | |

`make gate-sim` runs the test `gate_smoke` (a pilot and three data symbols
over 2 PRBs, 72 output REs) of tb_top on that netlist in Verilator, with the
cells' Liberty functions written out by Yosys and the RAM macro models of
`dv/models`, and passes when every output RE equals the model. The units
named in `GATE_UNITS` (every unit by default) stay gates, and
`dv/gate/gate_units.pl` puts the others back as RTL under their instance
names. Verilator cannot hold the netlist flat, so the netlist is verilated
into a library in which every kept module is a hierarchical block, verilated
once however many copies it has, and tb_top is built on that library. The
bound checkers need the RTL hierarchy and are left out.

`make gate-x` starts the same netlist from X in Icarus with the PDK's cell
models, every flop and RAM bit X and no initial values, applies both resets
and checks the 12 control outputs (every valid, ready and last, pready,
pslverr and irq) at both clocks for 2,000 cycles after them. Icarus cannot
read the RTL, so a unit that stays RTL is elaborated by Yosys first, which
makes the check weaker for it. Icarus needs about 11 KB a gate-level cell to
elaborate the netlist, so one run holds about 600,000 cells of gates within
7 GB. An earlier run failed on `ul_out_tlast` and `dl_out_tlast`, which came
from FIFO RAM data with no reset while TVALID was low, and both are now held
low with TVALID.

The runs on this netlist are listed below. Peak memory is that of the
largest process of the run, and the wall times are those of a machine
loaded one to three times over its cores.

| make target | units as gates | cells as gates | result | peak memory | wall time |
| --- | --- | --- | --- | --- | --- |
| `make gate-sim GATE_UNITS="gram dl"` | gram, dl | 535,837 | passed, 72 of 72 REs equal to the model | 6.0 GB (the block of dl's own module) | 17 min |
| `make gate-sim GATE_UNITS="ing post"` | ing, post | 247,730 | passed, 72 of 72 REs equal to the model | 3.2 GB (the block of post) | 11 min |
| `make gate-sim GATE_UNITS="seq wst wgen"` | seq, wst, wgen | 107,218 | passed, 72 of 72 REs equal to the model | 1.4 GB | 5.4 min |
| `make gate-sim GATE_UNITS="mac gram dl seq wst wgen"` | mac, gram, dl, seq, wst, wgen | 1,434,924 | not finished, the block of mac's own module (113,683 cells) was stopped at 11.9 GB | 7.3 GB before it (the planning run) | |
| `make gate-sim GATE_UNITS="che seq wst"` | che, seq, wst | 627,854 | not finished, the block of che's own module (302,329 cells) was killed by the kernel at 10.3 GB when the machine ran out of memory | 4.5 GB before it (the planning run) | |
| `make gate-x GATE_UNITS="seq ing wst wgen post"` | seq, ing, wst, wgen, post | 353,654 | passed, 12 control outputs known | 4.3 GB | 7.5 min |
| `make gate-x GATE_UNITS=link` | link | 163,278 | passed, 12 control outputs known | 2.4 GB | 3.5 min |
| `make gate-x GATE_UNITS=gram` | gram | 199,217 | passed, 12 control outputs known | 2.7 GB | 2.7 min |
| `make gate-x GATE_UNITS=dl` | dl | 337,914 | passed, 12 control outputs known | 3.8 GB | 2.8 min |
| `make gate-x GATE_UNITS=inv` | inv | 527,673 | passed, 12 control outputs known | 5.8 GB | 4.6 min |
| `make gate-x GATE_UNITS=che` | che | 579,863 | passed, 12 control outputs known | 6.3 GB | 8.2 min |

No run held every unit as gates, and the units that were not gates stayed
RTL. In Verilator the block of a module needs several GB more than its cells
suggest (6.0 GB for the 49,724 cells of dl's own module, more than 11.9 GB
for the 113,683 of mac's), and the planning run, which reads every
gate-level module once, needed 7.3 GB for 1.4 million cells, so the whole
netlist (`make gate-sim` with its default `GATE_UNITS`) does not fit in
7 GB. Of the units, gram, dl, ing, post, seq, wst and wgen have been gates
in a passing `gate_smoke` on this netlist, and che, mac, inv and link have
not. Every unit but mac has been gates in a passing `gate-x` run. At about
11 KB a cell in Icarus, the 793,163 cells of mac need more than 7 GB.
