# Bourget-DSP

Bourget-DSP is the receive and cancellation DSP of one 1000BASE-T copper PHY
port, written in SystemVerilog for IHP SG13G2. It runs on one 62.5 MHz clock and
handles the four hybrid pairs at 125 MBd, two symbols per pair in every cycle.
Each pair has a 128-tap echo canceller, three 48-tap NEXT cancellers, a 16-tap
feed-forward equalizer with a digital gain trim, a 12-tap decision-feedback
equalizer whose first tap is resolved by lookahead, a PAM5 slicer and a deskew
stage. The port has a start-up sequencer, Mueller-Muller timing recovery and an
AFE gain loop. The block ends at PAM5 soft symbols and decisions.

Every unit is built at full size and wired at the top level, and every output
and register is checked cycle by cycle against the fixed-point reference model.
At 0 and 50 m both roles reach Loc_rcvr_status OK within the start-up target
and decide without error in DATA in the listed runs: the leader at 0 m, at 50 m,
near full scale and after a replug, and the loop-timed follower at 0 m and at
50 m with the partner 150 ppm off. A pair that decides the negated partner
symbols does not qualify and is started again. A follower whose frequency
stays near its limit in SILENT starts its acquisition again, which lets the
follower near full scale at 0 m start up after its frequency winds up.

The follower's equalizer can stall in TRAINING for some stimuli, a step of
the partner's clock in DATA loses lock, and a pair whose arrival phase puts
two nearly equal samples at its pulse peak can stay near 6 dB. The collapse
restart starts such a pair of the leader again from its other FFE start,
which passes the leader at 0 m after a follower start. In the start-up
study's cycle model 11 of 48 leaders at 0 and 50 m do not start up, and
neither role starts up at 100 m (see [Known issues](#known-issues)).

The block is not released. A release needs the start-up at 100 m, which does
not hold yet. The netlist of `make synth` leaves reset from X with every output
known (`make gate_reset`) and passes a gate-level replay of the `smoke` test
(`make gate_sim`). All ten units of `make pnr` pass with the reset release
timed, the cancellers, the FFE and the DFE at reduced sizes. Only
`bgt_seq_average` was laid out after the last change to the RTL. The others
were laid out from earlier revisions in which the unit's own files are those
of this revision (see [Layout](#layout)). The sequencer's control logic around
its averages is not laid out (see [Known issues](#known-issues)).

```
            ┌──────────────────────────── one of four pairs ─────────────────────────────┐
ADC  ──────►│ FFE, 16 taps ─► gain trim ─► FFE out (sat) ─► canceller sum (sat) ─► slicer │─► deskew ─► RX soft,
2 x 10 bit  │                                                 ▲      ▲       ▲        │  │   0..8     decisions
            │                                 echo, 128 taps ─┘      │       └ DFE, 12 ◄┘  │
            │                            NEXT, 3 x 48 taps ──────────┘   (lookahead tap 1)  │
TX codes ──►│ code check ─► TX history ─► shaper ─► DAC words                              │
2 x 3 bit   │                  └──► echo of this pair, NEXT of the other three pairs       │
            └──────────────────────────────────────────────────────────────────────────────┘
APB4 ─► registers, coefficient access, MSE, counters   sequencer, timing recovery, gain loop ─► AFE phase and gain
```

## Features

- Four pairs, two symbols per pair per cycle at 62.5 MHz, no stall.
- Echo canceller of 128 taps and three NEXT cancellers of 48 taps per pair,
  symbol-select products, 24-bit coefficients of which 14 rounded bits are used,
  and a per-pair output shift from -4 to 3 that places those bits at the
  echo level of the installation.
- FFE of 16 taps with 32 real 10x14 multipliers per pair and a digital gain trim;
  the FFE cursor is a design parameter that also sets the canceller window.
- DFE of 12 taps with the first tap resolved by five candidates per symbol,
  chained across both symbols of a cycle, so the decision loop closes in one
  cycle.
- PAM5 slicer and a training slicer for the -2, 0, +2 symbols of 1000BASE-T
  training and idle, selected by the training phase or forced by register.
- Deskew of 0 to 8 symbols per pair.
- Programmable 2-tap partial-response shaper on the DAC words.
- LMS adaptation of every echo, NEXT and DFE coefficient, of every FFE tap but
  the main tap, which only an APB load changes, and of the gain trim, round-
  robin in the cancellers (every tap every fourth symbol), from the slicer
  error or, for echo and NEXT, the residual. Updates round to nearest even, so
  a zero-mean error leaves no drift. The updates of both symbols of a cycle
  equal the serial definition bit for bit.
- Start-up sequencer: the IDLE, SILENT, TRAINING and DATA phases of PHY
  control, a schedule of 16 steps in registers with a first step per role and
  phase (adaptation mask, step shifts, error source, timing and gain-loop
  modes), far-end detection for the leader, MSE, signal and residual averages
  per pair, Loc_rcvr_status with hold times and thresholds per symbol set,
  minwait and maxwait, warm and cold restart, a retrain command, an overload
  hold-off that follows each rail sample through the pipeline (the good run of
  the status pauses over it), a per-pair gate that holds a pair's FFE, DFE and
  gain trim in the gated steps until its MSE falls below MSE_GATE, and a
  polarity average per pair that keeps a pair deciding the negated partner
  symbols from qualifying and starts its equalizer again, and a windup restart
  that starts the follower's SILENT schedule, its equalizers and its frequency
  again when the frequency has stayed within an eighth of its limit for 4,096
  cycles, and a collapse restart that starts a leader's pair again from its
  other FFE start when it stays failing or short of good in TRAINING step 14.
- Timing recovery: Mueller-Muller detector over a register mask of pairs, with
  a term from the DFE's first tap and the FFE taps next to the main tap,
  weighted by the decisions, that gives the loop its lock point while the FFE
  adapts; the detector sum and the scaled error registered ahead of the loop
  update; a second-order loop with acquire and track gains, a frequency limit,
  a modular phase with 16 fraction bits, a command slewed one code per cycle,
  slips counted each way. In TRACK the loop coasts while every pair that both
  TIMING_PAIRS and STATUS_PAIRS count fails. The leader holds its programmed
  phase.
- AFE gain loop on windowed peak magnitude, with rail steps after three
  windows of rail hits, and each code step compensated in the gain trim.
- APB4 registers: configuration, status, adaptation and schedule, indirect read
  and load of every coefficient, MSE readout, sticky flags and 16-bit counters
  of slips, timing limits, frequency clamps, rail steps, maxwait expiries,
  retrains, overloads, illegal TX and phase codes, both saturation nodes and
  coefficient clamps. The C header is `include/bgt_regs.h`.
- ADAPT_CTRL.SOFTWARE hands adaptation, timing and the gain loop to software.
- Fixed latencies: DAC 2 cycles, ADC to RX soft symbol 10 cycles, error to
  coefficient update 1 cycle after the error is registered.

The specification (`doc/specification.rst`) gives every node's format,
rounding, saturation and bound. The interface (`doc/interface.rst`) gives the
ports, the AFE contract and the registers.

## Getting started

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy
and SciPy, SymbiYosys with yices and bitwuzla for the proofs, eqy for two rows
of `make mutants`, for synthesis and layout OpenROAD on PATH and the OpenROAD
flow scripts in `$FLOW_HOME` with the ihp-sg13g2 platform, and for the
gate-level targets Icarus Verilog (`iverilog`, `vvp`) and the ihp-sg13g2 cell
models under `$PDK_ROOT`.

| Command | What it does |
|---|---|
| `make test` | unit and top-level tests against the reference model, on testbenches built with coverage |
| `make coverage` | line and branch coverage of the RTL over the last `make test` (which it runs first if it has no data) against 90%, and the hit count of every cover point, as described in the test plan |
| `make lint` | Verilator `-Wall` and slang on the whole design and every unit |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the deskew, phase command, event counter, APB slave, DFE tap range and DFE lookahead |
| `make synth` | synthesis of the full design for IHP SG13G2 and timing at the slow corner |
| `make -C dv study` | the start-up study in the double-precision cycle model of the whole port over its grid of roles, lengths, phases, seeds, clock offsets and levels, not in CI (about two hours on 3 processes for the full grid) |
| `make pnr` | layout of the units with the OpenROAD flow, timed at the slow and fast corners (`PNR_UNITS` selects units) |
| `make -C dv long` | the top-level tests with long traffic and the full SER run |
| `make mutants` | the 30 mutants of `dv/mutants/mutants.tsv`, each against its check, the rows of one testbench from one shared build (`MUTANT_IDS=4,6` selects rows) |
| `make mutants_unit`, `make mutants_top` | only the mutants caught by a unit testbench, or only those caught by a top-level test |
| `make gate_sim` | replay of one recorded top-level test (`GATE_TEST`, default `smoke`) into the netlists of `make synth` in Icarus, not in CI |
| `make gate_reset` | reset of the netlists of `make synth` from an all-X start in Icarus, not in CI |

The test command is `make test`. CI runs `.ci/run`, which installs SciPy and
runs `make lint elab formal test coverage mutants`, so every row of the mutant
table, the two eqy proofs included, runs in CI. The last `.ci/run` from a
clean clone, at commit `31a4c0e` with an empty HOME, gave 899 passed and
0 failed in 48.6 minutes on 8 cores shared with a gate-level replay.
`make test` took 2,324 s of it, with 90 top-level tests passed and the 14
listed known failures, and `make mutants` took 505 s. Lint, elab, formal and
coverage took under 35 s each.

## Measured results

Every top-level test compares every output of the block and every register
read with the fixed-point reference model, cycle by cycle, adaptation and the
sequencer included. No test showed a mismatch in the runs below. The SNR and
echo figures with ideal coefficients use the MMSE coefficients of
`dv/scripts/bgt_double_model.py` for the generated channel, loaded over APB.
The figures come from `make test` runs of the current design (seeds of
`dv/tests/bgt_test_list.txt`). The start-up figures are the same in the logs
of the last clean-clone `.ci/run`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Slicer SNR at 0 m with ideal coefficients, against the double model | within 0.5 dB | -0.21 to -0.05 dB (39.3 to 39.9 dB) | `make test` (`snr_0m`) |
| Line and branch coverage of the RTL, checkers excluded, and the test plan's cover points | 90% each, every point hit | 97.7% of lines, 94.8% of branches, every point hit | `make coverage` |
| Slicer SNR at 50 m, the same | within 0.5 dB | -0.17 to +0.08 dB (30.2 to 31.1 dB) | `make test` (`snr_50m`) |
| Slicer SNR at 100 m, the same | within 0.5 dB | -0.09 to +0.05 dB (23.0 to 23.4 dB) | `make test` (`snr_100m`) |
| Residual echo plus NEXT at 0 m, ideal coefficients, ADC quantization excluded | 45 dB below input | 53.8 to 55.8 dB (45.4 to 45.5 dB with ADC quantization counted) | `make test` (`echo_cancel_0m`) |
| Coefficient-quantization share of that residual | | 5.5 to 9.5 % | `make test` (`echo_cancel_0m`) |
| Residual echo plus NEXT at 0 m after adaptation, ADC quantization excluded | 45 dB below input | 48.5 to 49.7 dB (all units adapting), 48.4 to 50.8 dB (echo and NEXT from the residual, partner silent) | `make test` (`adapt_all_0m`, `adapt_residual`) |
| Residual echo plus NEXT at 0 m, ideal coefficients, weak line echoes (`a` from 0.2 to 0.3, 0.37 to 0.55 level rms at the FFE output), ADC quantization excluded | 45 dB below input | 47.28 to 50.74 dB over 8 draws, with echo and NEXT shifts of -4 (41.58 to 45.73 dB with the shifts at 0) | `make test` (`echo_cancel_weak`) |
| The same at 0.30 level rms, the weakest level at which every draw of the sweep stayed 45 dB below | 45 dB below input | 45.25 to 45.55 dB over 4 draws | `make test` (`echo_cancel_weak`) |
| The same, `a` from 0.4 to 0.8 (0.72 to 1.39 level rms) | 45 dB below input | 52.78 to 58.37 dB over 8 draws, shifts -3 or -2 and -4 | `make test` (`echo_cancel_strong`) |
| Residual echo plus NEXT after adaptation from the residual, echo of 0.65 level rms at the FFE output (0.49 on the line), shifts -3 and -4, step shifts lowered by 4 | 45 dB below input | 50.53 to 50.90 dB | `make test` (`adapt_residual_weak`) |
| Slicer SNR after software-driven adaptation at 100 m, against the MMSE figure | within 0.5 dB | 0.22 to 0.35 dB lower | `make test` (`adapt_all_100m`) |
| Slicer SNR after software-driven adaptation at 0 m, against the MMSE figure | within 0.5 dB | 0.44 to 0.60 dB lower (missed, see known issues) | `make test` (`adapt_all_0m`) |
| Steady-state slicer SNR after a start-up from reset through the follower schedule of the LMS model, against that model, 0 m | within 0.5 dB | -0.43 to +0.12 dB (38.15 to 38.70 dB against 38.39 to 38.82 dB) | `make test` (`adapt_lms_0m`) |
| The same at 50 m | within 0.5 dB | -0.72 to +0.21 dB, model not settled on pair 0 (missed, see known issues) | `make test` (`adapt_lms_50m`) |
| The same at 100 m | within 0.5 dB | -8.65 to -0.15 dB, pairs 0 and 2 at 12.5 and 14.9 dB against 21.1 dB (missed) | `make test` (`adapt_lms_100m`) |
| Steady-state slicer SNR after a leader start-up, against the leader run of the LMS model over the same window after DATA, 0 m | within 0.5 dB | -0.16 to +0.14 dB (38.50 to 39.16 dB against 38.65 to 39.07 dB) | `make test` (`startup_snr_0m`) |
| The same at 50 m | within 0.5 dB | -0.14 to +1.48 dB, model not settled on pair 3 (missed) | `make test` (`startup_snr_50m`) |
| The same at 100 m | within 0.5 dB | not measured, because neither the block nor the model reaches DATA (the block with pairs 0 and 2 near 6 to 7 dB after repeated collapse restarts, the model with pair 0 near 7.2 dB) | `make test` (`startup_snr_100m`) |
| PAM5 SER at 100 m, noise set for a floating-point SER of 1e-4 to 1e-3 | within 1.5 times the model | 147 errors in 320,000 decisions (4.59e-4) against the model's 1,655 in 4,000,000 (4.14e-4), ratio 1.11, short run | `make test` (`ser_100m`) |
| PAM5 SER at 100 m over 10**6 symbols per pair, the same | within 1.5 times the model | 1,632 errors in 4,000,000 decisions (4.08e-4) against the model's 1,655 in 4,000,000 (4.14e-4), ratio 0.99 | `make -C dv long` (`ser_100m`) |
| Loc_rcvr_status OK after training start, leader at 0 m | at most 300,000 symbols | 106,650 symbols, then 16,000 decisions in DATA with none wrong | `make test` (`startup_leader_0m`) |
| The same, leader at 50 m | at most 300,000 symbols | 131,728 symbols, then 16,000 decisions in DATA with none wrong | `make test` (`startup_leader_50m`) |
| The same, leader at 0 m near full scale, with the gain trim starting at half, and after a replug | at most 300,000 symbols | 106,640, 107,158 and 107,570 symbols, none wrong in DATA | `make test` (`full_scale_startup_leader`, `startup_half_gain`, `replug_retrain`) |
| The same, loop-timed follower at 50 m, partner at -150 ppm | at most 300,000 symbols | 86,932 symbols (the second OK 57,958 symbols after the follower entered TRAINING), then 16,000 decisions in DATA with none wrong, 5 forward and 19 backward wraps absorbed | `make test` (`startup_follower_50m`) |
| The same, follower at 0 m at the nominal level and near full scale, partner at +150 ppm | at most 300,000 symbols | 73,522 and 72,618 symbols (the second OK 45,070 symbols after TRAINING in both), none wrong in 16,000 decisions of DATA | `make test` (`startup_follower_0m`, `full_scale_startup_follower`) |
| Phase wraps of the loop-timed follower at 0 m near full scale, partner at +150 ppm, then a new start at -150 ppm | every wrap absorbed, slip counters equal to the wraps | 3 forward and 3 backward wraps, each between two cycles, 80,000 decisions per run and 592 around each wrap with none wrong, CNT_SLIP_FWD and CNT_SLIP_BACK equal to the wraps of the port and the interpolator | `make test` (`phase_wraps_full_scale`) |
| Follower's phase command at the change from TRAINING to DATA, 50 m, partner at -150 ppm | a few codes, status stays OK | at most 1.5 codes off the partner's clock over 4,096 cycles of DATA (the test's limit is 4), no status drop, none wrong in 16,000 decisions | `make test` (`data_transition_50m`) |
| Decisions of the loop-timed follower at 50 m while the partner's clock drifts from -150 to +150 ppm at 0.00375 ppm per cycle (234 ppm per ms), from the start of `startup_follower_50m` | every decision right at a constant delay, no status drop, CNT_SLIP_FWD and CNT_SLIP_BACK equal to the wraps | 704,000 decisions with none wrong, 8 forward and 8 backward wraps, each count equal in CNT_SLIP_FWD and CNT_SLIP_BACK, the command and the AFE model, status held. The partner's phase at the samples stayed within -6.4 to +0.9 codes of the aligned phase | `make test` (`clock_drift`) |
| Loc_rcvr_status OK and PAM5 SER at 100 m, leader at AFE.PHASE 16 and 80 | OK within 300,000 symbols, then SER within 1.5 times the double-precision model at the same phase | phase 16: no OK within 154,096 cycles, every pair near 6 dB after repeated collapse restarts; phase 80: no OK within 154,096 cycles, pairs 0 and 3 near 6 dB and pairs 1 and 2 near 12 dB (missed, see known issues) | `make test` (`phase_leader_100m_16`, `phase_leader_100m_80`) |
| The same, follower at +150 ppm with the partner arriving at channel phase 0 and 48 | OK within 300,000 symbols, then SER within 1.5 times the model at its best phase | no OK, the follower stays in SILENT with pair 0 (phase 0) or pairs 1 and 3 (phase 48) between 13.8 and 17.3 dB; the model makes 0 errors in 4,000,000 at its best phase (missed) | `make test` (`phase_follower_100m_0`, `phase_follower_100m_48`) |
| Coefficient drift at the finest usable step, zero-mean error | within the specification's bound | 0.49 to 0.77 of the bound, every coefficient equal to the sum of its updates | `make test` (`drift_*`) |
| A follower at 50 m, +150 ppm, whose pair 1 samples its pulse at +0.80 UI and settles on the negated partner symbols without the polarity rule | OK within 300,000 symbols, no pair qualified while it decides anything but the partner symbols | OK at 147,624 symbols, every pair follows the partner at every rise of the status, 16,000 decisions in DATA with none wrong | `make test` (`closed_eye_sign_50m`) |
| A follower at 0 m near full scale whose pair 3 takes sparse rail samples in TRAINING (echo above its signal) | OK within 300,000 symbols | OK at 74,290 symbols, 16,000 decisions in DATA with none wrong | `make test` (`sparse_rail_full_scale`) |
| A leader at 0 m after a follower start, pair 1 sampling its pulse at +0.51 UI (0.426/0.611) and pair 2 at +0.42 UI | OK within 300,000 symbols | OK at 261,538 symbols after two collapse restarts (step 14 back to step 12 twice), pairs at 27.1, 34.9, 28.6 and 39.8 dB in DATA, 16,000 decisions in DATA with none wrong | `make test` (`closed_eye_restart_0m_leader`) |
| Collapse restart of a leader's pair that fails on its signal, the other pairs good | the firing exactly FAILING or SLOW cycles into the COLLAPSE steps, the pair at its other FFE start with `A_mse` at its maximum, STATUS.STEP at COLLAPSE_STEP, the other pairs kept, no firing in software mode, with the FFE frozen, with the status OK or for the follower, and a RETRAIN in the same cycle winning | as specified, in the cycles the reference model gives (firings 2,048 cycles apart, the third meeting the RETRAIN), every checked register and coefficient as specified | `make test` (`collapse_restart`) |
| A leader at 50 m with a pair sampling its pulse at +0.78 or +0.79 UI, where its two largest samples are nearly equal (0.430/0.396 and 0.435/0.392), AFE delay 3 and 2 | OK within 300,000 symbols | OK at 113,604 and 107,996 symbols, that pair at 31.8 and 31.1 dB in DATA, 16,000 decisions in DATA with none wrong in each | `make test` (`closed_eye_leader_50m`, `closed_eye_leader_50m_afe2`) |
| A follower at 0 m near full scale, partner at +150 ppm, whose loop winds its frequency to FREQ_LIMIT in SILENT step 1 | OK within 300,000 symbols | the windup restart starts SILENT again twice, then the loop locks at 0.0385 code per cycle (the partner needs 0.0384), OK at 127,594 symbols, 16,000 decisions in DATA with none wrong | `make test` (`windup_full_scale`) |
| Windup restart of a follower whose frequency is held at its clamp in SILENT | exactly WINDUP_HOLD cycles after the frequency stays wound up, SILENT's first step, `I` at 0, the equalizer at its initial values, everything else kept, no restart in software mode, TRAINING or for the leader | as specified, in the cycle the reference model gives (4,096 cycles after the windup began at cycle 4,217), every checked register and coefficient as specified | `make test` (`windup_restart`) |
| A negated pair (FFE, echo and NEXT of pair 2 negated) | never good, started again FAIL_HOLD cycles after its polarity goes negative | the status stays NOT_OK, the rule fires 63 cycles after the first negative cycle with FAIL_HOLD 64, and every FFE, DFE and gain-trim coefficient of the pair reads its initial value | `make test` (`polarity_negated`) |
| Isolated rail samples during the OK hold | the good run pauses over each hold-off and is not restarted | OK in the cycle the reference model gives | `make test` (`holdoff_pause`) |
| Deliberate test bugs of `dv/mutants/mutants.tsv` caught | every row killed or proven equivalent, at most two waived | 28 of 30 killed, rows 7 and 27 proven equivalent with eqy, none waived, in the last clean-clone `.ci/run` | `make mutants` |

The 10**6-symbol SER figure comes from the `ser_100m` test alone under the
settings of `make -C dv long` (its channel and model files and `+LONG`), about
15 minutes of simulation. The start-up of both roles at 100 m and the
steady-state SNR against the double-precision LMS model at 50 m and 100 m are
not met or not measured yet (see known issues). The six rows against the LMS
model come from runs of those tests alone on the same design and seeds. The
four weak-echo rows come from runs of those tests alone on the design with
the shift range of -4 to 3, and the test plan gives the sweep behind the
0.30 level rms figure.

`make formal` proves eight properties by k-induction (deskew mapping and
order, the phase command's slew and slip count, the event counter, the APB
slave rules, the DFE tap range and the DFE lookahead against a serial DFE at
five taps) in about 50 seconds. The test plan lists them with their sizes.

`make synth` maps the design as six blocks in parallel (the top level, the
pair wrapper, and the echo canceller, NEXT canceller, FFE and DFE of one
pair, which all four pairs share), joins their netlists and times the whole
design at the slow corner before placement. The blocks are mapped against
the slow library. The block netlists leave the nets across blocks
unbuffered, and the slicer error alone drives several hundred pins in other
blocks. `syn/bgt_timing.tcl` therefore reports setup with those nets
unbuffered and again after the resizer has buffered every net above a
fanout of 16. On the RTL of this revision, `make synth` gives the following
result.

| Figure | Result |
|---|---|
| Cells | 2,162,575 |
| Flops | 46,744 |
| Buffers added on the nets above a fanout of 16 | 15,487 |
| Worst setup slack at the slow corner | +1.906 ns, in the FFE's coefficient update |
| Worst setup slack with the nets unbuffered | -4.83 ns |
| Worst recovery and removal slack after the fanout-16 buffering | -575.554 ns and +582.374 ns, the delay of the unbuffered reset net |
| Buffers added by the pre-placement repair | 159,463 |
| Worst recovery and removal slack after the pre-placement repair | +14.141 ns and +1.116 ns |

The slicer symbol set is decoded from the next values of the held phase and
of CTRL.SLICER_MODE and held in one flop for each of its six consumers, so
every cycle sees the same set as the decode of the held values. A bound
assertion compares the two in every test. In the netlist of a `make synth`
run on the RTL before the last change to the sequencer average (commit
`7368252`) the six flops are separate cells. Timed after the same fanout-16
buffering by an OpenSTA script kept outside the repository, the worst path
from them kept +5.280 ns (the sequencer's copy into the timing loop's
frequency update) and the worst path into them +8.171 ns. That script was not
run on the netlist of this revision.

The timing of `make synth` also checks the release of the synchronized
reset. The block's `rst_n` port reaches only the asynchronous pins of the
synchronizer, so it stays a false path in `syn/constraint.sdc`, but the
synchronizer flop's output is timed into every reset flop for recovery and
removal, with the flop's arcs enabled. The setup figures leave these two
checks out. The fanout-16 buffering leaves the synchronized reset as one net
to every reset flop, so the recovery and removal figures after it are the
delay of that net and no figure of the block. `syn/bgt_timing.tcl` reports
them again after the unit table, once the resizer's pre-placement repair has
buffered that net too. The script reads only the slow library, so every
figure it gives, removal included, is at the slow corner, and removal at the
fast corner is checked by `make pnr` alone.

The script was also run on a netlist of `bgt_agc` behind the synchronizer,
mapped by the flow of `syn/config.mk` and constrained with the clock, the
uncertainty and the reset false path of `syn/constraint.sdc`. The wrapper
and its SDC were kept outside the repository.

| Step | Recovery slack (ns) | Removal slack (ns) | Reset net |
|---|---|---|---|
| after the fanout-16 buffering | +13.484 | +2.061 | 60 pins on the synchronizer flop |
| after the pre-placement repair | +14.698 | +0.726 | the flop, a four-times buffer and eight-times buffers of fanout 8 |

The worst setup path of each unit in the same `make synth` run is given
below.

| Unit (pair 0 for the per-pair units) | Worst setup slack (ns) | Endpoint |
|---|---|---|
| `u_ffe` | +1.906 | `u_lms/lms_reg_clamp[1]` |
| `u_dfe_slicer` | +2.481 | `dfe_dsk_soft[21]` |
| `u_echo_canceller` | +3.905 | `u_bank/cbk_lms_coef[1902]` |
| `u_next_canceller` | +3.932 | `u_bank/cbk_lms_coef[342]` |
| `u_seq` | +4.382 | `g_average[0].u_residual/avg_seq_value[27]` |
| `u_agc` | +4.555 | `window_peak[4]` |
| `u_timing` | +4.653 | `tr_reg_freq[30]` |
| `u_apb_regs` | +7.340 | `u_counter_bank/g_pair[0].g_lane[3].u_counter/cnt_regs_count[1]` |
| `u_tx_history` | +10.307 | `txh_cancel_hist[0]` |
| `u_phase_input` | +10.288 | `seq_phase[0]` |
| `u_deskew` | +13.996 | `dsk_pcs_soft[10]` |

The gate-level checks run the six netlists of `make synth` in Icarus, with
the PDK's cell models at zero delay. `make gate_reset` passes on the
netlists of the `make synth` run above. From an all-X start every output
held its reset value in reset, and every output bit was known in the 32
cycles after the release. The compile took 260 s at a peak of 17.0 GB and
the run 346 s, on 8 cores shared with other runs. Because of that peak,
`GATE_MEMORY_GB` is 20 by default.

`make gate_sim` with `smoke` (seed 1) passes on the same netlists: the 233
recorded cycles replayed with 2,098 checked port values and no mismatch. The
compile took 197 s at a peak of 17.0 GB and the run 8,742 s at a peak of 6.7
GB, on 8 cores shared with a CI run for part of that time. It is the only
test replayed at gate level (see the known issues).

### Layout

`make pnr` takes units of the block through the stock OpenROAD flow for
ihp-sg13g2 to a routed layout, every unit from the same configuration
(`syn/pnr.mk`) and SDC (`syn/pnr.sdc`). The whole design is about two million
cells, far more than the 40,000 cells that one flow run is meant to take, so
it is laid out unit by unit, and the large units at reduced sizes. A unit
passes when every net is routed, the detailed router reports no violation,
and no setup, hold, recovery or removal slack is negative at the slow
(1.08 V, 125 C) or the fast (1.32 V, -40 C) corner with the 16 ns clock.
`syn/bgt_pnr_report.py` reads these figures from the reports of every unit.
A missing report, figure or corner counts as a failure, and so do a slack
that rounds to -0.000, a check with no timed path, a line of the sign-off
report that does not parse, slacks that were not timed on extracted
parasitics, and a clock other than 16 ns in the final constraints.

| Unit | Size laid out | Full size | Why the size represents the unit |
|---|---|---|---|
| `bgt_agc`, `bgt_deskew`, `bgt_tx_history`, `bgt_apb_regs`, `bgt_timing` | full | about 400 to 11,000 cells each | laid out whole |
| `bgt_seq_average` | one of the twelve averages of the sequencer | `bgt_seq`, about 127,000 cells, with no size parameter | the averages hold about 85,000 of those cells and the worst setup path of the sequencer in `make synth`. The control logic around them is not laid out (see the known issues) |
| `bgt_echo_canceller` | `TAPS 20` (20 terms) | 128 taps, about 135,000 cells | the same filter, bank and update engine in five whole groups of four taps. The first tree stage (symbol select and three adder levels) and the last (one adder level and the output shift) are as deep as at full size, and the second stage has one adder level instead of three |
| `bgt_next_canceller` | `TAPS 8` (24 terms) | 48 taps per filter, 144 terms, about 149,000 cells | the three filters and their shared update engine, with the first tree stage as at full size. The second stage has one adder level instead of three and the last one instead of two |
| `bgt_dfe_slicer` | `TAPS 5` | 12 taps, about 35,000 cells | the lookahead loop (five candidates per symbol, chained across both symbols) and the slicer do not depend on the tap count. The early sum of held decisions has two or three terms instead of nine or ten, so that stage is shorter than at full size |
| `bgt_ffe` | `TAPS 3 CURSOR 1` | 16 taps, about 189,000 cells | the smallest size with a tap on each side of the cursor, and about 38,000 cells. The 10x14 multipliers, the gain trim and its update are as at full size, and the tap sum has two adder levels instead of four |

Every output of a laid-out unit but one (below) is a register, so a path
between units runs from the source register over a net across the block into
the receiving unit. The SDC charges a quarter of the cycle to that net at each
end, and it references those delays to the clock pin of a register in the
unit, so the clock tree of a unit is not seen as a hold violation at every
input. The APB ports are timed as at the block boundary. The flow may add
hold buffers beyond its default limit of 20 percent of the instances
(`syn/pnr_repair.tcl`), because most stages of the deskew and TX history
delay lines are register-to-register paths that need one.

The register block's next slicer mode (`reg_top_slicer_mode_next`) is the
one unit output that is not a register. It is decoded from the APB write of
the same cycle and feeds the slicer-set flops of the top level through one
gate, so `syn/pnr.sdc` times it as an APB output. With the 12 ns output
delay of a registered unit output, the layout of the same RTL missed setup
on that port by 2.759 ns at the slow corner and 1.792 ns at the fast corner.

The `rst_n` input of a unit is the synchronized reset. Its release is
launched by the synchronizer flop of the block (`bgt_reset_sync`) on `clk`,
so the SDC times it like the other unit inputs, and every reset flop has a
recovery and a removal check against it. OpenSTA makes these checks by
default (`sta_recovery_removal_checks_enabled` is 1) and counts them in its
worst setup and hold slack, so the setup and hold columns below include
them. `syn/pnr_signoff.tcl` also writes the worst path of the asynchronous
path group of each corner as separate recovery and removal figures, and it
writes an error line instead if the checks are off or the path found is not
of that check. Before placement the reset is one unbuffered net to every
reset pin, so `syn/pnr_repair.tcl` turns the two checks off in the
floorplan step. With the checks on, that net missed recovery by up to
15.3 ns in the floorplan of `bgt_apb_regs`, and the setup repair found 2,095
violating endpoints, all of them reset pins that it cannot mend. Global
placement buffers the net in its own `repair_design`, and every stage from
there on times the checks.

You choose the units and a unit's size with make variables, for example:

```
make pnr PNR_UNITS="bgt_timing bgt_agc" PNR_WORK=$HOME/bgt_pnr
make pnr PNR_UNITS=bgt_next_canceller PNR_PARAMS_bgt_next_canceller="TAPS 12"
```

Each unit runs in a clean folder under `PNR_WORK` (`build/pnr` by default),
`PNR_JOBS` units at a time (2 by default) on `PNR_CORES` cores each (by
default the machine's cores shared between the jobs). The units start longest
first.

The figures below come from `make pnr` on a machine shared with other runs,
read by `syn/bgt_pnr_report.py`, with the reset timed. The Commit column
gives the revision whose RTL and flow files each unit was laid out from. The
unit's own RTL files there are those of the current revision. The package
differs only in constants and structure fields that the unit does not use,
and `syn/pnr.sdc` differs only by the exception for
`reg_top_slicer_mode_next`, a port of the register block alone.
`bgt_apb_regs` and `bgt_dfe_slicer` were laid out from the current package
and SDC, and `bgt_seq_average` from this revision with the default job and
core counts. The cancellers ran in one `make pnr` with `PNR_JOBS=2` on 2 cores
each, the FFE alone on 4 cores, the register block alone on 6 cores and the
DFE alone on 3 cores. Slacks are in ns
at 16 ns, cells and area count every cell of the routed layout except fill
and decap cells, and the run time is the sum of the wall times of the unit's
flow steps.

| Unit | Size | Commit | Cells | Area (um2) | Setup slow | Hold slow | Recovery slow | Removal slow | Setup fast | Hold fast | Recovery fast | Removal fast | Unrouted nets | Router DRC | Run time | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `bgt_deskew` | full | `a8e12a4` | 678 | 15,520 | 2.558 | 0.434 | 9.555 | 0.795 | 3.162 | 0.181 | 10.824 | 0.486 | 0 | 0 | 18 min | pass |
| `bgt_agc` | full | `a8e12a4` | 2,010 | 23,025 | 2.201 | 0.477 | 10.054 | 0.768 | 3.165 | 0.195 | 11.005 | 0.479 | 0 | 0 | 49 min | pass |
| `bgt_tx_history` | full | `a8e12a4` | 2,124 | 43,491 | 2.397 | 0.455 | 8.461 | 0.928 | 3.098 | 0.187 | 10.379 | 0.534 | 0 | 0 | 22 min | pass |
| `bgt_timing` | full | `b132fde` | 10,591 | 112,928 | 1.836 | 0.463 | 8.211 | 0.894 | 3.151 | 0.210 | 10.274 | 0.537 | 0 | 0 | 49 min | pass |
| `bgt_apb_regs` | full | `995b467` | 13,674 | 243,316 | 1.724 | 0.399 | 6.612 | 1.507 | 3.079 | 0.172 | 9.638 | 0.774 | 0 | 0 | 31 min | pass |
| `bgt_echo_canceller` | `TAPS 20` | `2a181a8` | 20,642 | 231,164 | 0.505 | 0.454 | 7.158 | 1.417 | 3.157 | 0.190 | 9.850 | 0.695 | 0 | 0 | 133 min | pass |
| `bgt_next_canceller` | `TAPS 8` | `2a181a8` | 22,646 | 256,355 | 0.536 | 0.440 | 7.198 | 1.358 | 3.249 | 0.187 | 9.877 | 0.697 | 0 | 0 | 143 min | pass |
| `bgt_ffe` | `TAPS 3 CURSOR 1` | `2a181a8` | 30,216 | 324,720 | 0.637 | 0.417 | 7.017 | 2.191 | 3.069 | 0.195 | 9.791 | 1.021 | 0 | 0 | 55 min | pass |
| `bgt_dfe_slicer` | `TAPS 5` | `41229ab` | 17,374 | 182,870 | 0.576 | 0.476 | 7.641 | 1.311 | 3.064 | 0.197 | 10.044 | 0.693 | 0 | 0 | 123 min | pass |
| `bgt_seq_average` | one average | this revision | 6,504 | 65,681 | 0.832 | 0.478 | 9.862 | 0.804 | 3.167 | 0.196 | 10.934 | 0.491 | 0 | 0 | 29 min | pass |

The detailed router of `bgt_timing` reported 8,996 violations after its
first pass, 4,955, 4,780, 422 and 16 after the next four and none after the
eighth. The repair of two antenna violations that followed was routed again
from 49 violations to none, with the router's default settings.

The sequencer average forms the update of both symbols of a cycle as one
exact sum of shifted terms, so its squares reach the register through one
carry chain. Its worst path runs from the sample input, after the quarter
cycle that the SDC gives the net across the block, through the square, the
shift and that sum into the average register. The adaptation
step inputs of the cancellers and the DFE are timed as single-cycle paths,
because the sequencer changes the step between TRAINING steps while the
filter adapts.

The LMS step rounding (`bgt_lms_delta`) rounds the steps of the negative
codes from the negated error, which keeps a carry chain off the path from
the late step input. Round to nearest even is odd-symmetric, so every output
bit equals that of negating the rounded step. A SymbiYosys miter of the two
forms proved this at ERROR_SHIFT 10, the value of every instance (and at 0
and 11), and a deliberately wrong version failed it. The miter was run
outside the repository and is not a make target.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | one folder per unit with its `.f` lists, `rtl/top/bgt_top.f` for the whole design |
| `dv/model/` | fixed-point reference model and port-level scoreboard |
| `dv/tb/`, `dv/tests/` | testbench with the cable channel, the loop-timed AFE and ADC, DAC, link partner, PHY-control model and APB host, and the top-level tests |
| `dv/scripts/` | channel generator, double-precision MMSE and LMS models (NumPy, SciPy), test runner, mutant script, coverage report |
| `dv/cover/`, `dv/coverage/` | cover modules bound to the RTL units with their file lists, the coverage configuration and the exclusions |
| `dv/unit/dfe/`, `dv/unit/timing/` | unit testbenches of the DFE lookahead and of the timing loop |
| `dv/mutants/` | the table of deliberate test bugs and a wrapper for one of its eqy proofs |
| `doc/` | specification, interface, test plan, design review |
| `syn/` | flow configurations, constraints, timing script and layout report script |
| `include/` | C register header |

## Known issues

| Issue | Reason |
|---|---|
| The follower's equalizer can stall in TRAINING step 7 with every pair below the MSE gate, depending on the stimulus (`follower_reset` listed: 0 m, partner at +150 ppm, pairs between -2 and 10 dB until its 80,000-cycle limit) | the MSE gate keeps a pair from training its FFE on wrong decisions, and with it `startup_follower_0m`, `data_transition`, `data_transition_full_scale`, `follower_reset_50m` and `phase_wraps_50m` pass, but when the blind echo steps leave every pair below the gate the cancellers alone must lift it, and with this stimulus they do not. The start-up study saw the same in 3 of 6 followers at -150 ppm with the frequency at its limit, and 14 of the 192 followers at 0 and 50 m of the follower grid stalled in step 7 with pairs below the gate. The coast rule of review case 45 (the loop also coasting while every pair is gated) freed 6 of those 14 in the study but made one start-up that passes without it stall, and left 3 of the 4 windups to FREQ_LIMIT. With another stimulus the start-ups that it changed pass or fail alike with and without it, so it is not taken |
| The follower at 100 m stays in SILENT: pair 1 stays near 12 dB and pair 2 near 18 dB with the loop locked (`startup_follower_100m` listed) | the loop picks one phase for all four pairs, and a pair whose pulse then has two nearly equal samples at its peak starts with a closed eye, as for the leader below |
| The leader does not reach OK at 100 m (`startup_leader_100m`, `startup_snr_100m`, `phase_leader_100m_16`, `phase_leader_100m_80` listed), and neither does the follower (`startup_follower_100m`, `phase_follower_100m_0`, `phase_follower_100m_48`) | a pair whose sampling phase puts two nearly equal samples at its pulse peak has a deep null of its folded spectrum at half the symbol rate (-29 dB and deeper at 100 m in the study), which a symbol-spaced FFE cannot fill. Decision-directed acquisition from that closed eye falls into the state of least output power, in the double-precision model as in the block, and with one AFE phase for the four pairs and the skew of every pair, some pair lands there at most phases. Per-pair FFE start values, output-power normalization, a constant-modulus error and per-pair timing qualification did not free these pairs in the model, and a tilted FFE start halved the stuck pairs at 100 m but made 50 m worse. Freeing them needs a sampling phase per pair, a fractionally spaced FFE or reference-directed training, which the architecture does not have |
| The leader's start-up at 0 m is sensitive to the timing of the status rules. With the sequencer averages delayed by one cycle (a timing fix tried and not taken), the second leader start of `role_change` (after a start as follower) stalled in TRAINING step 14 with pair 0 near 6 dB while pairs 1 to 3 reached 38 to 40 dB, and every other start-up test passed | it is the closed-eye state of the 100 m start-ups above, which one AFE phase for the four pairs leaves open at 0 m as well. The design as it is passes `role_change`, but the margin against this state is not known |
| The steady-state SNR target against the double-precision LMS model is met at 0 m but not at 50 m and 100 m (`adapt_lms_50m`, `adapt_lms_100m`, `startup_snr_50m` listed) | at 50 m the model's own runs do not settle within 65,536 DATA cycles, so they are no reference. At 100 m pairs 0 and 2 of the block end 6 to 9 dB below the model. Quantizing one node at a time in the model (every coefficient's used and stored width, the error LSB, the ADC) leaves the end SNR within 0.7 dB, while the double-precision model itself ends pair 0 or 2 7 to 10 dB low in 6 of 10 stimulus seeds of the same schedule, so the loss is the closed-eye start above, not a number format |
| `make gate_sim` has replayed only `smoke` (233 cycles: reset, the ID read and the outputs with reset coefficients), so no test with loaded or adapting coefficients has been replayed at gate level | run time. Icarus needs 18 s or more per cycle of the 2.2-million-cell netlist (8,742 s for `smoke` on a shared machine, 4,342 s for an earlier netlist of the same size), so `ideal_0m` (9,064 cycles, the ideal coefficients loaded over APB) would take at least 45 hours. Because of the compile, both gate-level targets need a machine with about 20 GB free |
| `adapt_all_0m` fails: the adapted SNR ends 0.44 to 0.60 dB below the MMSE figure (listed) | the test compares with the ideal MMSE solution, not with an LMS run with the same steps. The block matches the reference model bit for bit |
| The tests that compare with the double-precision LMS model (`adapt_lms_*`, `startup_snr_*`) use its path with ideal timing and a held gain code | the cycle model of the whole port (timing loop with the detector registers, gain loop, AFE at the commanded phase, partner at its offset, schedule and status) runs in `make -C dv study` only, and its start-up times are not compared with the block's in a test |
| `make pnr` does not lay out the sequencer's control logic around its averages (status, schedule, run counters, overload, collapse, polarity and the logic of `bgt_seq` itself, about 41,000 of its 127,000 cells after the flow's synthesis), the phase input (8 cells), the reset synchronizer (5 cells) or the request decode and multiplexers of `bgt_pair` and `bgt_top`. Only `make synth` times them, in the whole design before placement | `bgt_seq` has no size parameter and is three times the 40,000 cells of one flow run. Most outputs of its submodules, and many of `bgt_seq` itself, are formed in the cycle in which they are used, so laid out alone under `syn/pnr.sdc`, whose unit boundary assumes a register at every output, their paths would not be timed as the whole design has them |
| The whole block has not been laid out, so its timing after placement is known only unit by unit. Before placement the worst setup slack of `make synth` at the slow corner is +1.906 ns with no wire placed (see the synthesis result) | a layout of about two million cells is far beyond one run of the flow |
| The follower's timing loop responds weakly in DATA, so a step of the partner's clock from -150 to +150 ppm makes it decide wrongly from about 240 cycles after the step and drops the status 2,530 cycles after it (`clock_step_50m`, `phase_wraps` listed) | the detector gives only 14 to 19 units per code in DATA, against about 230 from the tap-term slope that the specification states, because the DFE's first tap takes up the change of the first postcursor that the Mueller-Muller term sees and the tap term follows only at the FFE's DATA step. With the TRACK gains (7 and 11) that gives a loop time constant of about 2,700 cycles, and in the 550 cycles after the step `I` moves only from -0.0384 to -0.0373 code per cycle, where +0.0384 is needed. The clock trace (`+CLOCK_TRACE=16`) shows the partner's phase at the samples moving smoothly through the step, so the testbench is not at fault |
| The follower's loop lags a drift of the partner's clock by 6 to 7 codes at the 0.00375 ppm per cycle of `clock_drift`. With seed 435 instead of the listed one, the same start reached DATA with pair 3 near 17 dB and made 74 wrong decisions in the 4,000 cycles at -150 ppm before the drift, and none during it | the lag follows from the detector's gain of 14 to 19 units per code in DATA (see the weak loop response above). The test's rate is over 10**5 times faster than a drift of 1 ppm per second, so a real crystal pair leaves a small fraction of a code. The errors of seed 435 come from pair 3, which was still converging at OK |
| The 100 m start-ups from programmed phases fail at every phase that has been run (`phase_leader_100m_16`, `phase_leader_100m_80`, `phase_follower_100m_0`, `phase_follower_100m_48` listed). The leader at phase 80 does not reach OK within 154,096 cycles. Its schedule goes back from step 14 to step 12 repeatedly, and pairs 0 and 3 end near 6 dB. The other six phases per role run only under `make -C dv long`, which has not run them | the closed-eye fault of the leader and the follower at 100 m above. Each failing run has a pair sampled near half a UI off its pulse peak (peaks at codes 10, 79, 119 and 65 for pairs 0 to 3), and that pair stays between 6 and 17 dB. The model's SER at a fixed phase ranges from 0 (phases 64, 72 and 80) to 3.96e-4 (phase 112) over 10**6 symbols per pair |
| The start-up study has not run its whole grid with one register set. Its leader half has run with the accepted set at 18 of its 144 points, and its follower half has run in full with the accepted set | time. With the accepted set (MSE gate, 18 dB OK threshold, 8,192-cycle hold) 157 of the 192 followers at 0 and 50 m pass, and none of the 96 at 100 m, which stay in SILENT. Of the others at 0 and 50 m, 14 stay in SILENT (10 of them with the frequency at FREQ_LIMIT), 14 stall in TRAINING step 7 with pairs below the gate (4 with the frequency at FREQ_LIMIT), one stalls in step 3 and 6 enter DATA and make decision errors, at least 4 of them on a pair that decides the negated symbols (below). These figures come from an earlier form of the cycle model, which took the timing and gain-loop modes one cycle early |
| The double-precision cycle model of the start-up study (`PortBatch` in `dv/scripts/bgt_lms_model.py`) takes the timing and gain-loop modes from the step held in the cycle, and no grid has been run with exactly this form | time. Two close forms were run, one that took both modes one cycle early and one that took them from the held step but pipelined its averages by one cycle (tried in the block and not taken, below). In both, 76 of the 96 followers at 0 and 50 m near full scale passed, with 18 outcomes changing both ways because the shared stimulus diverges from the first step change |
| A leader whose fixed phase puts two nearly equal samples at the pulse peak of one pair can keep that pair near 6 dB, so that it does not reach OK. In the start-up study's cycle model this happens in 11 of 48 leaders at 0 and 50 m with the collapse restart, against 19 without it | decision-directed acquisition from a closed eye falls into the state of least output power. The schedule adapts the leader's cancellers at shift 10 in steps 10 and 12 and acquires the gain trim in a 64-unit step 11, which passes the two reported 50 m cases (`closed_eye_leader_50m`, `closed_eye_leader_50m_afe2`). A summed FFE start (tap `P-1` at 1.25) left the same pairs near 6 dB in 27 of the 30 study leaders that failed with both starts (see the test plan), so it is not in the design. The collapse restart of step 14 starts such a pair again from its other FFE start, and with it `closed_eye_restart_0m_leader` passes (see the measured results). With the rule in its specified form the study passes 37 of the 48 leaders at 0 and 50 m (29 without it) and 5 of the 24 at 100 m (2 without it), and the reported start at 261,470 symbols (see the test plan). Nine of the 11 failures at 0 and 50 m are 50 m start-ups at the nominal level, and one 50 m start-up near full scale enters DATA with 8 wrong decisions on one pair |
| The windup restart acts in SILENT only, so a follower whose frequency winds up to FREQ_LIMIT in TRAINING step 7 stays there (one of the 96 followers at 0 and 50 m in the start-up study). The study's grid shows no gain from the rule (80 of 96 pass with and without it) | the follower's TRAINING steps do not acquire, and a maxwait restart in TRAINING keeps `I`. The study's cycle model stops a follower after 32,768 cycles in SILENT, before a restarted acquisition can qualify. With 98,304 cycles allowed, three of the four points where the rule fired pass with it and none without it (see the test plan) |
| Three reported start-up failures did not show in the testbench: a follower at -150 ppm with a pair at +0.73 UI, a follower at -150 ppm after a leader start at 0 m, and a follower at 50 m with two pairs near +0.72 UI (`closed_eye_sign_50m_minus`, `closed_eye_restart_0m`, `closed_eye_follower_50m` pass). In each run the follower's timing loop moved the named pair off its closed eye within SILENT | the tests keep the reported settings and their first seeds, and they show one draw of the stimulus each |
| Every APB transfer draws from the testbench's shared random source, so adding a register read to a test changes its stimulus. `closed_eye_sign_50m` shows the negated pair with seed 621 and not with 521 | one seed per test shows one draw of a stimulus-dependent start-up |
| The header names the RETRAIN bit `BGT_RETRAIN_COLD`, although RETRAIN keeps the timing loop and the gain code | renaming it changes the software interface |
| CI has been timed on 8 cores only, and the last clean-clone `.ci/run` shared them with other runs (see [Getting started](#getting-started)). An earlier revision took 24.9 minutes with no other run, within the half hour it aims at, and 44.1 minutes under a heavier load. On 2 cores it is likely to take about twice that | the top-level tests dominate. `clock_step_50m`, `clock_drift` and the four phase tests add about 860 s of simulation, and no test is shortened to save time |
| A follower whose timing has lost every pair in TRAINING recovers only through IDLE | a maxwait restart in TRAINING keeps the loop, and no TRAINING step acquires. The specification states it, and PHY control's own link timer takes the port to IDLE |
| A nonzero TIMING_TARGET still acts when every decision is 0, so with the partner silent it winds the frequency toward FREQ_LIMIT until the status drops | the specification states it, and TARGET is 0 at reset |
| The joined update of the sequencer average (both symbols of a cycle in one sum) is proved equal to the serial update of the specification only outside the repository, and only in steps | a single SMT proof of the next average over every shift did not finish in 20 minutes for any of the three parameter sets of `bgt_seq`. Split into eight steps for each shift and set (384 single-cycle SMT checks, bitwuzla and z3), with the squarer proved equal separately and the module proved from reset by 1-induction under those results, every check passed, and each failed with one term of the sum deliberately negated. A Verilator co-simulation of the two forms ran 500 million cycles for each set with no mismatch. None of this is a make target |
| The DFE lookahead proof's serial reference reuses the design's candidate rounding and slicer (`bgt_dfe_candidate`) | the proof covers the candidate selection, the chaining across both symbols and the tap alignment. The full-width serial sum is covered by the DFE unit testbench and checker |
| Of `make -C dv long`, only the 10**6-symbol SER run (`ser_100m`) has been run, and the long start-up runs, the 800,000-cycle drift of `clock_drift` and the twelve phase tests that only it runs have not | time |
| At 100 m the far-end reflection falls partly outside the 128-tap window, so the residual echo with ideal coefficients is about 33 dB below the input | the window span is set by the tap count. The double-precision model has the same limit, and the 45 dB target applies at 0 m |
| Synthesized area is large (see the cell count of `make synth`) | no area target is set |
| The reset values of the gain-loop band are first estimates, and the status thresholds, hold and MSE gate come from a partial study grid | they are registers. A 100 m pair that settles between the 10 dB fail threshold and the 18 dB OK threshold is neither good nor failing, so the follower then waits for a maxwait expiry, after the start-up target (review case 46). The leader restarts such a pair by the collapse restart after SLOW cycles |
| Verilator 5.052 never counts an arm that ends in a `return`, so 22 branches in the functions of `bgt_dfe_lms`, `bgt_dfe_slicer`, `bgt_cancel_lms`, `bgt_timing` and `bgt_tx_history` count as missed in `make coverage`, although the tests run those functions | the figures keep them as missed. Writing a result variable in those functions and returning it once would make them count |
| The unit layouts time the sequencer's controls that act in the cycle in which they are formed (adaptation control, reinitialization pulses, windup clear, timing and gain-loop modes, hold-off flags and events, as the specification lists them) with the 4 ns input delay of a registered unit output, so the sequencer's own logic on those paths is left out of `make pnr` | the sequencer is not laid out whole. `make synth` times those paths through the whole design before placement, where the receiving units keep the slacks of its unit table |
| The double-precision LMS model that gives the references of `adapt_lms_*` and `startup_snr_*` runs its status rules with OK_HOLD at 0x0800 and MSE_OK_TRAINING at 0x0010_3000, where the block resets to 0x2000 and 0x0008_2000, and without the MSE gate | its references and the figures above are of the model as it is. With the reset values its start-up would qualify later and its window after DATA would move, and that has not been run |
| The AFE model's check that `dsp_afe_phase` moves by at most one code outside reset runs only in the tests that start from the start-up setup and in `afe_loop_model` | the check is off by default in the ADC model, and the other tests have not been run with it on. The specification bounds every step of the command, so the check could run in every test |
| Each backward step of the follower's interpolator shortens one cycle of its clock by 62.5 ps | this is not in the SDC's clock uncertainty |
