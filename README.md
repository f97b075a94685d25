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
| tree of two and four chips | trees of two and four chips of 16, 32 and 64 antennas and a two-chip 128-antenna tree match the model bit for bit, also under CRC errors, a cut Gram packet, frames of an old link session, a child that misses a pilot and a child's core reset; four 64-antenna chips miss the 2 us weight deadline on the deepest leaf by up to 13 cycles (known issue) |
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
| `make coverage` | line, branch and cover-point coverage of the one- and two-chip 16-antenna builds against the floors |
| `make formal-ci` | the bounded and inductive proofs of `formal/ci` |
| `make ci` | every CI target in one make, as `.ci/run` runs it |
| `make accept` | full-size acceptance runs (outside CI) |
| `make formal` | SymbiYosys proofs of the link and the weight store (outside CI, about 40 min) |
| `make model` | Murphi models of the tree port and the weight store (outside CI) |
| `make numerics` | inverter numerics study and model cross-check (outside CI) |
| `make synth` | ASAP7 synthesis and timing, unit by unit (outside CI) |
| `make synth-probe` | ASAP7 timing of the array arithmetic (outside CI) |
| `make pnr` | ASAP7 layout of one unit, `PNR_UNIT` (seq by default), through routing and the finish stage (outside CI) |

CI runs `.ci/run`, which installs its Debian packages and runs `make ci`,
which makes `lint`, `test`, `elab`, `mutants`, `coverage` and `formal-ci` in
one make. On a clean clone with an empty HOME on this 8-core machine it took
2,666 s (296 CPU minutes), above the ten-minute aim. `make test` gave 160
passed and 0 failed, and lint, elab, mutants and formal-ci passed. In that run
`make coverage` failed on two cover points added in this release (inv
`c_out_held` and wgen `c_frame_cut`), which are now listed as known failures,
and `make coverage` run again alone on the same clone then passed in 295 s.
The coverage builds now collect line, branch and cover points only, which
made each coverage run about five times faster.

## Measured results

The figures below are the worst of each run. The targets are those of the
requirements.

| figure | value | target | make target |
| --- | --- | --- | --- |
| one chip, weights ready after the last beat of a bundle's last pilot RE, worst of 2,176 bundles | 610 cycles (1.24 us) | 2 us | `make accept` (uc1_full) |
| one chip, RE latency from the last input beat | 64 cycles (130 ns) | 1.5 us | `make accept` (uc1_full) |
| one chip, bias-free output error against double-precision MMSE or ZF | -54.4 dB | below -45 dB | `make accept` (uc1_full) |
| one chip, SINR error up to 30 dB | 0.032 dB | 0.2 dB | `make accept` (uc1_full) |
| one chip, input stall cycles at one RE every four cycles | 0 | 0 | `make accept` (uc1_full) |
| output and SINR error from -6 to -42 dBFS, K = 1 and 16, up to 30 dB condition number, 12 PRBs a point | -52.5 dB, 0.034 dB | below -45 dB, 0.2 dB | `make test-accuracy` |
| the same at 100 PRBs a point | -54.0 dB, 0.034 dB | below -45 dB, 0.2 dB | `make accept` (accuracy_full) |
| two 16-antenna chips, weights ready and RE latency | 414 cycles (842 ns), 164 cycles (334 ns) | 2 us, 2.5 us | `make test-tree_pair` |
| four 16-antenna chips in a tree of depth two, weights ready, RE latency | 553 cycles (1.13 us), 280 cycles (570 ns) | 2 us, 2.5 us | `make test-tree_quad` |
| four 64-antenna chips over 273 PRBs, weights ready on the deepest leaf, RE latency | 996 cycles (2.03 us) by a poll high by up to 49 cycles, 304 cycles (618 ns), every output bit-exact | 2 us (known issue), 2.5 us | `make accept` (tree_quad_full) |
| four 16-antenna chips with bit errors on every tree line, worst weights ready and RE latency | 714 cycles (1.45 us), 506 cycles (1.03 us), outputs bit-exact | reported | `make test-tree_crc` |
| sweep of 16, 32 and 64 antennas a chip, 4, 8 and 16 layers, one, two and four chips, 26 of 27 points run | worst error -58.7 dB, SINR error 0.019 dB, weights 894 cycles, latency 64 cycles on one chip, 185 on two and 286 on four | below -45 dB, 0.2 dB, 2 us, 1.5 and 2.5 us | `make test-sweep`, `make accept` (tree_sweep) |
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

The accept runs uc1_full, accuracy_full, reconfig_full (both seeds),
dl_leakage_full, tree_dl_leakage_full and tree_quad_full were run on this
release's RTL, before the event outputs of link and dl were registered for
timing. Every one passed except tree_quad_full (known issue).

## Synthesis

The whole design at full size holds about 3.5 million cells and does not fit
one run on the 24 GB machine, so `make synth` synthesizes each unit on its own
at 64 antennas and 273 PRBs, from one configuration and one SDC, and times it
at the slow corner with ideal clocks and the port budgets of `syn/nkr.sdc`.
Slack is the worst setup slack after gate sizing and before placement.

| unit | size run | cells | area, um^2 | worst setup slack, ps | RTL |
| --- | --- | --- | --- | --- | --- |
| ing | full size | 109,389 | 17,144 | +423 | before this release's changes |
| seq | full size | 18,003 | 2,468 | +320 | before this release's changes |
| post | full size | 263,734 | 56,914 | +139 | this release |
| wgen | full size | 131,538 | 38,462 | +202 | before this release's changes |
| wst | full size | 147,241 | 264,850 | +124 | this release |
| che | full size | 1,155,196 | 180,235 | -284 | before the last estimate, residual and accumulator changes |
| gram | 8 layers (36 complex MACs) | 357,005 | 49,770 | +634 | this release |
| inv | full size | not finished (through Yosys in 65 minutes, ABC ended after 15 of 17 modules) | | | this release |
| mac | 2 layers (32 complex MACs) | 426,468 | 57,280 | -39 at two feed-through ports, +100 register to register | before the downlink load request was registered |
| link | full size | 160,087 | 50,402 | +439 | this release |
| dl | full size | 395,078 | 53,926 | -459 | before the event outputs were registered |

wst's grants are combinational from the requests, so `syn/nkr.sdc` splits the
request-to-grant loop through the requesting unit and wst by measured
segments rather than giving each side half the period. che failed by up to
284 ps in stages that hold a single multiply or a single add, although the
flow maps every carry chain with Kogge-Stone adders; those stages have since
been split into smaller multiplies and single carry chains, and che has not
been synthesized again. inv gets through Yosys' optimization passes only
with each elimination step kept as its own module, and its run had not
ended when this release was made. mac failed only at two handshake ports
that passed through one gate between two half-period budgets, a path that
the registered downlink load request has since removed. dl failed by up to
459 ps at 771 end points, in the calibration multiply and the rounded complex
sum of its output stage, each alone in its stage and mapped with rippled
carries as in che. Its error and count outputs failed the port budget by
314 ps and have since been registered, and dl has not been synthesized since.
The port list of `syn/nkr.sdc` now gives half-period budgets to the link and
dl ports driven through logic and to the nets that the top-level forks
select. link was run with it, after its dropped-packet report was
registered, and no other unit was. link and dl were run one at a time with
`make synth SYNTH_UNITS=link` and `SYNTH_UNITS=dl`. Hold at the fast corner with ideal clocks was between
-22 ps (che) and +8 ps on every unit run, before any hold repair.

## Layout

`make pnr` places and routes one unit at full size with the settings and
port budgets of synthesis, at the slow corner, with clock tree synthesis and
hold repair. Only seq has been laid out, from the RTL of the previous
release, before the DL_SAT a registers and the STALE_EPOCH bit and counter
were added. The figures below are those of the finish stage.

| unit | cells | area, um^2 | utilization | worst setup slack, ps | worst hold slack, ps | route DRC | power | wall time | peak memory | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| seq | 24,333 | 2,886 (die 6,842) | 47 % | +118.0 at 2,035 | +2.9 | 0 | 7.2 mW | 62 min | 6.7 GB | `make pnr` |

A layout of the current seq did not finish. Its first run was stopped by the
machine's memory limit in detailed routing while other jobs ran beside it,
and the second, resumed at detailed routing, was ended with 611 routing
violations left after two iterations to free the machine for the tests.
