# Bourget-DSP

Bourget-DSP is the receive and cancellation DSP of one 1000BASE-T copper PHY
port, written in SystemVerilog for IHP SG13G2. It runs on one 62.5 MHz clock and
handles the four hybrid pairs at 125 MBd, two symbols per pair in every cycle.
Each pair has a 128-tap echo canceller, three 48-tap NEXT cancellers, a 16-tap
feed-forward equalizer with a digital gain trim, a 12-tap decision-feedback
equalizer whose first tap is resolved by lookahead, a PAM5 slicer and a deskew
stage. The block ends at PAM5 soft symbols and decisions.

This release is the receive chain at full size with its final ports and
pipeline. Every coefficient can be loaded and read over APB4, and every filter
adapts by LMS in fixed point under software control. The start-up sequencer and
timing recovery are not built yet (see [Known issues](#known-issues)).

```
            ┌──────────────────────────── one of four pairs ─────────────────────────────┐
ADC  ──────►│ FFE, 16 taps ─► gain trim ─► FFE out (sat) ─► canceller sum (sat) ─► slicer │─► deskew ─► RX soft,
2 x 10 bit  │                                                 ▲      ▲       ▲        │  │   0..8     decisions
            │                                 echo, 128 taps ─┘      │       └ DFE, 12 ◄┘  │
            │                            NEXT, 3 x 48 taps ──────────┘   (lookahead tap 1)  │
TX codes ──►│ code check ─► TX history ─► shaper ─► DAC words                              │
2 x 3 bit   │                  └──► echo of this pair, NEXT of the other three pairs       │
            └──────────────────────────────────────────────────────────────────────────────┘
APB4 ─► registers, indirect coefficient access, counters        phase and gain ─► AFE
```

## Features

- Four pairs, two symbols per pair per cycle at 62.5 MHz, no stall.
- Echo canceller of 128 taps and three NEXT cancellers of 48 taps per pair,
  symbol-select products, 24-bit coefficients of which 14 rounded bits are used,
  and a per-pair output shift.
- FFE of 16 taps with 32 real 10x14 multipliers per pair and a digital gain trim;
  the FFE cursor is a design parameter that also sets the canceller window.
- DFE of 12 taps with the first tap resolved by five candidates per symbol,
  chained across both symbols of a cycle, so the decision loop closes in one
  cycle.
- PAM5 slicer and a training slicer for the -2, 0, +2 symbols of 1000BASE-T
  training and idle, selected by the training phase or forced by register.
- Deskew of 0 to 8 symbols per pair.
- Programmable 2-tap partial-response shaper on the DAC words.
- APB4 registers: configuration, status, adaptation control, indirect read and
  load of every coefficient, and counters of illegal TX codes, illegal phase
  codes, both saturation nodes and coefficient clamps. The C header is `include/bgt_regs.h`.
- LMS adaptation of every echo, NEXT, FFE and DFE coefficient and of the gain
  trim, round-robin in the cancellers (every tap every fourth symbol), from the
  slicer error or, for echo and NEXT, the residual, with per-unit step shifts,
  freeze bits and a clamp counter. The updates of both symbols of a cycle equal
  the serial definition bit for bit.
- Fixed latencies: DAC 2 cycles, ADC to RX soft symbol 10 cycles, error to
  coefficient update 1 cycle after the error is registered.

The specification (`doc/specification.rst`) gives every node's format,
rounding, saturation and bound. The interface (`doc/interface.rst`) gives the
ports, the AFE contract and the registers.

## Getting started

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy
and SciPy, and for synthesis the OpenROAD flow scripts in `$FLOW_HOME` with the
ihp-sg13g2 platform.

| Command | What it does |
|---|---|
| `make test` | unit and top-level tests against the reference model |
| `make lint` | Verilator `-Wall` and slang on the whole design and every unit |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make synth` | synthesis of the full design for IHP SG13G2 and timing at the slow corner |
| `make -C dv long` | the top-level tests with long traffic |

The test command is `make test`. CI runs `.ci/run`, which installs SciPy and
runs `make lint elab test`.

## Measured results

The SNR and echo figures below use ideal coefficients, computed by the
double-precision model in `dv/scripts/bgt_double_model.py` for the generated
channel and loaded over APB, or coefficients adapted by the block from a
perturbed start. Every top-level test also compares every output of the block
with the fixed-point reference model, cycle by cycle, adaptation included; all
25 tests show no mismatch.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Slicer SNR at 0 m, block against double model | within 0.5 dB | -0.23 to +0.01 dB (39.3 to 39.8 dB) | `make test` (`snr_0m`) |
| Slicer SNR at 50 m | within 0.5 dB | -0.09 to +0.04 dB (30.2 to 31.1 dB) | `make test` (`snr_50m`) |
| Slicer SNR at 100 m | within 0.5 dB | -0.07 to +0.10 dB (23.0 to 23.5 dB) | `make test` (`snr_100m`) |
| Residual echo plus NEXT at 0 m | 45 dB below input | 53.9 to 55.8 dB (45.3 to 45.7 dB with ADC quantization counted as residual) | `make test` (`echo_cancel_0m`) |
| Coefficient-quantization share of that residual | | 5.5 to 9.5 % | `make test` (`echo_cancel_0m`) |
| Slicer SNR after adaptation at 100 m, against the double model | within 0.5 dB | 0.31 to 0.38 dB lower | `make test` (`adapt_all_100m`) |
| Slicer SNR after adaptation at 0 m, against the double model | within 0.5 dB | 0.50 to 0.55 dB lower (missed, see known issues) | `make test` (`adapt_all_0m`) |
| Residual echo plus NEXT at 0 m after adaptation, ADC quantization excluded | 45 dB below input | 49.4 to 50.6 dB (all units adapting), 49.3 to 51.6 dB (echo and NEXT from the residual, partner silent); 44.5 to 44.9 dB with ADC quantization counted as residual | `make test` (`adapt_all_0m`, `adapt_residual`) |
| Synthesis, IHP SG13G2, slow corner (1.08 V), 16 ns, before the LMS engines | no negative slack | 1,653,478 cells, 43,808 flops, 19.4 mm², worst setup slack +2.98 ns (DFE decision loop) | `make synth` |

The start-up, convergence-time and SER targets need the start-up sequencer and
are not measured yet.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit with its `.f` lists, `rtl/top/bgt_top.f` for the whole design |
| `dv/model/` | fixed-point reference model and port-level scoreboard |
| `dv/tb/`, `dv/tests/` | testbench with channel, ADC, DAC, link partner and APB host, and the top-level tests |
| `dv/scripts/` | channel generator and double-precision model (NumPy, SciPy) |
| `dv/unit/dfe/` | unit testbench of the DFE lookahead |
| `doc/` | specification, interface, test plan, design review |
| `syn/` | flow configuration and timing script |
| `include/` | C register header |

## Known issues

| Issue | Reason |
|---|---|
| Start-up sequencer (training phases, step gears, MSE, signal presence, timers, Loc_rcvr_status), ADC overload hold-off and AFE gain loop are not built | next step of the build order; adaptation runs under software control through ADAPT_CTRL, ADAPT_STEP and FREEZE, Loc_rcvr_status is held low and the AFE outputs come from the AFE register |
| LMS updates round half up, so a step shift above 10 (echo, NEXT, DFE, gain trim) biases every update the same way and the finest usable step is 10; the cancellers diverge at step shifts of 5 and below | found by the adaptation tests; unbiased rounding of the update, or more fraction bits, would make finer steps usable |
| `adapt_all_0m` fails: the adapted SNR ends 0.5 to 0.65 dB below the double-precision figure | the test compares with the ideal MMSE solution, not with a double-precision LMS run with the same steps; the block matches the reference model bit for bit; listed in `dv/tests/known_failures.txt` |
| The synthesis figures are for the design before the LMS engines were added; the LMS engines are not synthesized at full size yet | unit runs before placement showed the FFE update path meeting 16 ns only after buffering and the DFE update path with about 1.2 ns of slack |
| Synthesized area is 19.4 mm² (1.65 million cells) before the LMS engines, which add about as much again to the FFE | no area target is set; the symbol-select products and the coefficient rounding are the first places to save |
| Timing recovery is not built | next step; the phase command comes from the AFE register |
| Registers cover configuration, coefficient access, status and three counters only | MSE readout, slip, clamp, overload, maxwait and retrain counters come with the units that produce them |
| Start-up, convergence, SER and steady-state SNR targets are not measured | they need adaptation |
| Coverage, formal and mutation targets are not in CI yet | they start once every unit runs at the top level |
| The symbol-select product, the coefficient clamp, the coefficient rounding and the FFE's LMS step are written out in each unit (the echo, NEXT and DFE step values share `bgt_lms_delta`), and the FFE and DFE coefficient banks are two modules of the same form | found in review; one shared helper each would serve, and the behaviour is checked in every unit |
| At 100 m the far-end reflection falls partly outside the 128-tap window, so the residual echo with ideal coefficients is about 33 dB below the input | the window span is set by the tap count; the double-precision model has the same limit and the 45 dB target applies at 0 m |
