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
| tree of two and four chips | trees of two and four chips of 16, 32 and 64 antennas and a two-chip 128-antenna tree match the model bit for bit, also under CRC errors, a cut Gram packet, frames of an old link session, a child that misses a pilot and a core reset of a child or of the root, after which the next slot has every bundle valid on every chip; four 64-antenna chips have every bundle valid at CFG_BTO 983 and their weights within 958 cycles of the 983-cycle deadline, timed exactly |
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
A run of `.ci/run` on a clean clone of commit 0f1abd5 with an empty HOME,
on this otherwise idle 8-core machine, passed in 939 s and 124 CPU minutes
(116 user and 8 system). In it `make test` gave 130 passed and 0 failed
with no listed failure, `make coverage` met every floor, `make mutants`
killed 28 of 30 (M11 and M28 waived), and lint, elab and formal-ci passed.
At that CPU time a two-core CI machine needs about an hour. The CPU time
grows with the machine's load: the same run at commit e72cf8c, with other
jobs loading the machine for its first half, took 190 CPU minutes and
2,993 s (verification document, section 7.4).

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
| two 16-antenna chips, weights ready and RE latency | 414 cycles (842 ns), 164 cycles (334 ns) | 2 us, 2.5 us | `make test-tree_pair` |
| four 16-antenna chips in a tree of depth two, weights ready, RE latency | 516 cycles (1.05 us) timed exactly, 280 cycles (570 ns) | 2 us, 2.5 us | `make test-tree_quad` |
| four 64-antenna chips over 273 PRBs, two slots at CFG_BTO 983, weights ready per chip timed at the store's valid write (root, middle, middle, deepest leaf), RE latency | 768, 864, 865 and 958 cycles (1.95 us on the deepest leaf) over all 272 bundles, every bundle valid, 304 cycles (618 ns), all 72,072 outputs bit-exact | 2 us, 2.5 us | `make accept` (tree_quad_full, on b5a7208 and on f75a86b) |
| four 16-antenna chips with bit errors on every tree line, worst weights ready and RE latency | 714 cycles (1.45 us), 506 cycles (1.03 us), outputs bit-exact | reported | `make test-tree_crc` |
| sweep of 16, 32 and 64 antennas a chip, 4, 8 and 16 layers, one, two and four chips, all 27 points | worst error -58.7 dB, SINR error 0.019 dB, weights 951 cycles timed exactly at a64_l16_c4 (other points by a poll, up to 894), latency 64 cycles on one chip, 185 on two and 304 on four | below -45 dB, 0.2 dB, 2 us, 1.5 and 2.5 us | `make test-sweep`, `make accept` (tree_sweep) |
| 136 one-PRB bundles at the reset value of CFG_BTO (32,768 cycles), last bundle ready | 5,575 cycles on a 64-antenna chip, 9,238 on a 128-antenna chip, 5,719 on two 64-antenna chips, every bundle valid and every RE exact | every bundle valid | `make accept` (bundles_1prb_full, on bdc4418 and on f75a86b) |
| one-PRB bundles with a data symbol right after the pilot, at the largest PRB count of the rule of the interface datasheet (section 6.8) | 10 PRBs at CFG_BTO 983 on a 64-antenna chip (ready within 561 to 858 cycles), 97 PRBs at CFG_BTO 16,384 on a 128-antenna chip (758 to 6,738 cycles), every bundle valid and every RE exact | every bundle valid inside the rule | `make test-bundles_1prb_inside` |
| two 64-antenna chips against one 128-antenna chip | equal digests of every output bit, both bit-exact to the model | bit identity | `make test-tree_identity` |
| MMSE near-singularity at the reset threshold 64.0 sigma^2, identical-user bundles flagged and use case 1 bundles flagged falsely | 9,840 of 9,840 and 0 of 9,864 | every identical-user bundle | `nkr_model_check mmth` (doc/verification.rst, section 3) |
| tree port, detector frames at five REs a 16-beat frame over a 49-cycle hop | 0.800 beats a cycle taken, no credit stall | line rate | `make test-link` |
| tree port, latency added by one corrupted frame | about 135 cycles | reported | `make test-link` |
| inv, bundle accept interval and latency at 16 layers | 77 and 268 cycles | 80 and 300 cycles | `make test-inv` |
| downlink throughput with the array free, 64 antennas | 4.00 cycles an RE | 4 cycles | `make test-dl` |
| downlink throughput during an uplink data burst and a pilot burst, 64 antennas | held, 10.5 cycles an RE, weights of the pilot ready within 612 cycles, no input stall | stated | `make test-dl_overlap` |
| downlink leakage through a calibrated reciprocal channel, one 64-antenna chip, four conditions over 8 PRBs | -50.3 dB | below -40 dB | `make test-dl_leakage` |
| the same, ten conditions over 273 PRBs | -44.1 dB | below -40 dB | `make accept` (dl_leakage_full) |
| the same on two and four 16-antenna chips | -62.0 dB, -61.4 dB | below -40 dB | `make test-tree_dl_leakage` |
| use case 2 on four 64-antenna chips, ten conditions over 273 PRBs | -52.5 dB | below -40 dB | `make accept` (tree_dl_leakage_full) |
| longest APB transfer out of reset | 66.6 ns | 10 pclk + 24 clk | `make accept` (uc1_full) |
| complex 18x18 MAC, four-multiply stage, slow corner | 1,412 ps | 2,035 ps | `make synth-probe` |

The accept runs accuracy_full, reconfig_full, dl_leakage_full and
tree_dl_leakage_full were run on the previous release's RTL and not again.
tree_quad_full was run to its end on commit f75a86b and again on b5a7208,
which holds the gram merge change of this release, with the same figures and
output digest. bundles_1prb_full was run on f75a86b and again on bdc4418,
with the same figures and output digests. The
a64_l16_c4 point of tree_sweep was run before the replicated arithmetic was
moved into modules of its own, and uc1_full was not run to its end on this
release. Weight-ready times are taken by a bound monitor at the metadata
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
large unit (a complex MAC of mac and gram, a lane of dl and che, an
elimination step of inv) is now a module of its own, which
`syn/canonicalize.tcl` merges across its instances and keeps, so that ABC
maps it once and relaxes it only to its own longest path. The rest of each
unit is flattened. With this dl went from -459 ps to +307 ps.

The figures below are those of `make synth-<unit>` on this release. The
RTL column gives the commit whose RTL of that unit was run.

| unit | cells | area, um^2 | setup WC, ps | hold BC, ps | wall time | peak memory | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- |
| seq | 25,241 | 3,436 | +290 | -6 at the `irq` output (register to register +31) | 21 min | 0.5 GB | 0b24aca, before the reset value of CFG_BTO was raised |
| ing | 109,946 | 17,215 | +498 | -2 at a register file's write data | 39 min | 0.8 GB | 21df859 |
| dl | 417,126 | 56,164 | +307 | -2 at a RAM's write data | 95 min | 2.3 GB | 21df859 |
| post | 262,425 | 56,453 | +312 | not reported, the run ended before its hold report | | | 21df859 |
| wgen | 135,438 | 38,735 | not reported, the run ended in its timing step | | | | 21df859 |
| wst | 147,241 | 264,850 | +124 | +8 | 45 min | 1.2 GB | f75a86b |
| link | 160,087 | 50,402 | +439 | -6 at the registered `tx_ctrl` and `tx_valid` outputs of its three ports (-2 at a register file's write data) | 14 min | 1.1 GB | f75a86b |
| che, inv, gram, mac | not run on this release | | | | | | |

The wall times are those of a machine loaded two to six times over its
cores. The area includes the RAM macros, of which wst holds 153 and link 96.
The hold figures at BC are before clock tree synthesis and hold repair, and
the layout repairs them (below). The link figure of -6 ps is that of a flop
driving a chip port through one inverter, 44 ps against the 50 ps that the
SDC requires at the fast corner, like the `irq` output of seq. `syn/nkr.sdc`
lists the unit ports driven through logic after their last register,
refreshed from the full-size elaboration of this release.

The weight-store grant loop segments (architecture document, section 8.1)
are reported by `syn/timing.tcl` in `loop_segments.txt`. The grant segment
of wst, from each request input to the grant outputs, is given below from
`make synth-wst` against its budget of 500 ps.

| request | used, ps | slack, ps |
| --- | --- | --- |
| wgen_rd_req | 282 | +218 |
| wgen_wr_req | 279 | +221 |
| gram_rd_req | 277 | +223 |
| ld0_rd_req | 248 | +252 |
| ld1_rd_req | 279 | +221 |

The launch and capture segments lie in the requesting units, wgen and gram,
and neither finished its timing on this release, so those segments are not
measured.

## Layout

`make pnr PNR_UNIT=<unit> PNR_BUILD=<antennas>_<layers>_<prbs>` places and
routes one unit, or one replicated module of a unit (`PNR_UNIT=mac_cmac`,
`inv_stage`, `che_dsp_lane` and the others listed in the Makefile), through
detailed routing and the finish stage, from the one `syn/config.mk` and
`syn/nkr.sdc` of synthesis, and `syn/pnr_row.py` reads the flow's reports
into a table row, failing on any missing or unparsed report. A layout should
stay near or below 50,000 cells, so a unit is laid out at full size where it
fits, otherwise at the smallest legal build (16 antennas, 4 layers, 2 PRBs),
and a unit that keeps 16 lanes at every build by its largest replicated
module at full size. The cell counts below are those of the flow's synthesis
(`make pnr-size`), flat, on this release's RTL.

| unit or module | cells at full size | cells at 16_4_2 | what is laid out |
| --- | --- | --- | --- |
| seq | 25,241 | 14,818 | full size, finished (below) |
| wst | 147,241 (`make synth-wst`, which keeps no module) | 33,610 | 16_4_2; stopped in global placement |
| mac, one complex MAC (mac_cmac) | 9,593 | | full size, finished (below) |
| gram, one complex MAC (gram_cmac) | 10,740 | | full size; detailed routing not finished (below) |
| wgen | 135,438 | 57,731 | not laid out, too large at the smallest build |
| ing | 109,946 | 107,858 | not laid out, keeps 16 lanes and has no lane module |
| post | 262,425 | 138,068 | not laid out, no replicated module |
| link, one tree port (`syn/pnr_link_port.v`) | 55,354 | | not laid out, stopped at floorplan |
| inv, one elimination step (inv_stage) | 103,475 | 91,788 | not laid out, too large |
| che, one estimate component (che_est_comp) | 5,158 | | full size, finished (below) |
| che, one residual term (che_resid_scale) | 8,437 | | full size, finished (below) |
| che, one despread lane (che_dsp_lane) | 7,850 | | full size, finished (below) |
| dl, gram, che, mac whole | | not measured | |

Five layouts reached the finish stage on this release: one complex MAC of
mac on the RTL of f75a86b, one estimate component, one residual term and
one despread lane of che on the RTL of 3681c88, and seq whole at full size
on the RTL of 4c09dca. Their figures are given below, as `syn/pnr_row.py`
wrote them. The slack is that of the routed and extracted design with
propagated clocks, the worst over both clocks where the unit has two.

| unit | build | cells | area, um^2 | utilization | setup slack WC / BC, ps | hold slack WC / BC, ps | route DRC | unrouted nets | wall time | peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mac_cmac | 64_16_273 | 10,155 | 1,184 | 41 % | +509.5 / +1236.3 | +56.3 / +25.2 | 0 | 0 | 28 min | 3.2 GB | `make pnr PNR_UNIT=mac_cmac PNR_BUILD=64_16_273` |
| che_est_comp | 64_16_273 | 5,516 | 647 | 41 % | +669.2 / +1331.1 | +18.5 / +14.4 | 0 | 0 | 13 min | 2.1 GB | `make pnr PNR_UNIT=che_est_comp PNR_BUILD=64_16_273` |
| che_resid_scale | 64_16_273 | 8,937 | 1,076 | 41 % | +634.5 / +1312.8 | +39.4 / +14.3 | 0 | 0 | 21 min | 2.9 GB | `make pnr PNR_UNIT=che_resid_scale PNR_BUILD=64_16_273` |
| che_dsp_lane | 64_16_273 | 8,188 | 975 | 41 % | +403.4 / +1202.7 | +27.3 / +8.6 | 0 | 0 | 18 min | 3.2 GB | `make pnr PNR_UNIT=che_dsp_lane PNR_BUILD=64_16_273` |
| seq | 64_16_273 | 34,187 | 4,035 | 47 % | +141.8 / +505.0 | +65.7 / +5.0 | 0 | 0 | 82 min | 8.8 GB | `make pnr PNR_UNIT=seq PNR_BUILD=64_16_273` |

In the layout of mac_cmac the clock tree stage met setup by +523 ps and hold
by 0.7 ps, and the hold repair and routing that followed left 25.2 ps of
hold slack at BC. This layout covers one of the 256 copies (16 layers by 16
lanes) in the array of mac. The rest of mac, with its CSA trees, rounding
and weight registers, is not laid out.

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

| clock | setup WC, ps | setup BC, ps | hold WC, ps | hold BC, ps |
| --- | --- | --- | --- | --- |
| clk | +141.8 | +505.0 | +67.5 | +30.5 |
| pclk | +1789.1 | +1905.2 | +65.7 | +5.0 |

The layout of seq was run with two routing threads
(`make pnr PNR_UNIT=seq PNR_BUILD=64_16_273 PNR_CORES=2`) on a machine
loaded about twice over its cores. Its clock tree stage found 2,788
endpoints with hold violations and inserted 4,036 hold buffers, and the
cell count grew from 29,716 after placement to 34,187 in that stage.
Detailed routing peaked at 8.8 GB. The last finished layout of seq before this one
was on an older RTL (24,333 cells, +118 ps setup, +2.9 ps hold).

One complex MAC of gram (gram_cmac, one of the 120 off-diagonal entries of
the 16-layer Gram array) was laid out on the same RTL and had not finished
on this release. It passed clock tree synthesis with +342.8 ps setup after
inserting 11 hold buffers at 55 endpoints, and global routing with
+294.8 ps setup and +15.7 ps hold (the flow's metrics, the worst over both
corners with estimated parasitics). Its detailed routing was stopped once,
to keep the two runs within 8 GB together, at 90 % of its second
iteration with 370 violations, and the resumed run from the global route
ended in pin access when the session's processes ended, so no layout figure
is given. Note that its outputs leave through the
accumulator add with the 150 ps register budget, which is optimistic
(Known Issues).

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
54 min of it in ABC, and gave 2,948,292 cells. Their division over the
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
