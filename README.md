# Nekkar-MIMO

Nekkar-MIMO is a 64-antenna, 16-layer massive-MIMO detector and precoder for a
100 MHz 5G NR TDD carrier, written in Verilog-2005 for a 491.52 MHz core clock
on ASAP7. It estimates the channel per bundle of PRBs from orthogonal pilots,
forms regularized MMSE or zero-forcing weights from the Gram matrix, and
applies them in an array of 256 complex MACs. Identical chips join in a tree
of up to four, and only the root inverts the Gram matrix.

```
 UL AXI-S in --> ing --+--> che --> wst <------------------+
   (512 bit)           |            |  ^                    | weights in place
                       |           gram |                   |
                       |            |  (children)           |
                       |            v                       |
                       |           inv (root) --> wgen -----+
                       |                           |
                       +--> input FIFO ---------> mac --> post --> UL AXI-S out
                                                                    (512 bit)
 APB <--> seq (registers, schedule, pilot table, commit, errors, counters)
```

## Status

This release runs the units of the one-chip uplink as separate blocks with
their own tests and joins them in `rtl/nkr_top.v`. What each part does and what
it does not yet do is listed below and in `doc/known_issues.rst`.

| part | state |
| --- | --- |
| ing, che, wst, gram, inv, wgen, mac, post, seq | built, unit tests pass (`make test`) |
| one-chip uplink end to end | runs in `nkr_top`; `uc1_short`, `regs` and the 16-antenna sweep pass, and other top-level tests fail on some seeds as listed in `doc/known_issues.rst` |
| tree port (link), downlink (dl) | not built, their top-level ports are held idle |

## Documents

| document | content |
| --- | --- |
| `doc/interface.rst` | ports, stream formats, registers, reset, colliding requests |
| `doc/architecture.rst` | units, bit-exact arithmetic, interfaces, budgets, timing probes |
| `doc/numerics.rst` | the inverter's algorithm and the numerics study |
| `doc/tree_port.rst` | tree port protocol and its Murphi models |
| `doc/design_review.rst` | review findings and what covers each |
| `doc/verification.rst` | reference model and top-level testbench |
| `doc/known_issues.rst` | failing tests, missed targets and missing features |
| `sw/nkr_regs.h` | register header for software |

## Build and test

The tools are the ones of the machine image: Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, rumur for the protocol models and OpenROAD-flow-scripts
for synthesis.

| command | what it does |
| --- | --- |
| `make test` | unit and top-level tests on fixed seeds, ends with `N passed, N failed` |
| `make lint` | Verilator -Wall and slang on the builds 64/16, 16/4 and 32/8 |
| `make elab` | Yosys elaboration check: no latch, loop, undriven or multiply driven net |
| `make model` | Murphi models of the tree port and the weight store (outside CI, about 10 min) |
| `make numerics` | inverter numerics study and model cross-check (outside CI, about 12 min) |
| `make accept` | full use case 1 acceptance run (outside CI, not yet run) |
| `make synth-probe` | ASAP7 timing of the array arithmetic (outside CI) |
| `make synth` | ASAP7 synthesis of the full design (outside CI, not yet run) |

CI runs `.ci/run`, which installs its Debian packages and runs `make lint`,
`make test` and `make elab`.

## Measured results

| figure | value | make target |
| --- | --- | --- |
| complex 18x18 MAC, four-multiply stage, slow corner | 1,412 ps of 2,035 ps | `make synth-probe` |
| che, last pilot beat to last estimate row | 46 cycles (budget 64) | `make test-che` |
| gram, last row to last Gram beat | 67 cycles (budget 80) | `make test-gram` |
| wgen, last inverse beat to weights valid | 78 cycles at 64 antennas (budget 100) | `make test-wgen` |
| mac, last input beat to detector result | 34 cycles at 64 antennas | `make test-mac` |
| post, detector result to UL output | 18 cycles | `make test-post` |
| inv, bundle accept interval and latency at 16 layers | 77 cycles (budget 80), 268 cycles (budget 300) | `make test-inv` |
| top level, bias-free output error, reduced use case 1 run | -61.1 dB (target below -45 dB) | `make test-uc1_short` |
| top level, SINR error | 0.002 dB (target 0.2 dB) | `make test-uc1_short` |
| top level, weights ready, measured from `che_done` by bisecting CFG_BTO | 492 cycles, about 1.1 us from the last pilot RE (target 2 us) | `make test-uc1_short` |
| top level, RE latency | 63 cycles, 128 ns (target 1.5 us) | `make test-uc1_short` |
| inverter numerics, worst error up to 30 dB condition | -51.5 dB | `make numerics` |

Place and route has not been run. Because one complex MAC costs about 9,500
cells, the full design holds about 3.5 million cells, so layout will use
reduced sizes or single units.
