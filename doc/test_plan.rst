Test plan
=========

Every output of the block and every register read is checked at the top
level, in every cycle, against one transaction-level fixed-point reference
model, written from the specification and the interface document without
reference to the RTL. The model is serial, symbol by symbol, and a port-level
scoreboard maps its symbols to the two-parallel port timing and decodes every
APB transfer on its own. Because the model is serial and the datapath is
two-parallel, every passing comparison also shows that the two-parallel
datapath equals the serial definition. Two loops also have a unit testbench of
their own: the DFE lookahead, the hardest loop of the block, against a serial
DFE, and the timing loop against a serial loop written from the specification.

Every simulation runs with the bound checkers' assertions on and from random
initial state (``--x-initial unique`` at build, ``+verilator+rand+reset+2`` and
a fixed seed per test at run). The channel responses and the ideal coefficients
are generated with NumPy and SciPy in the build folder while the top-level
testbench builds.

The testbenches are built without Verilator's eager function inlining, one
object per generated C++ file, with ``-O1`` for the top-level testbench and
``-O0`` for the short unit testbenches. With eager inlining every test task
ends up in one initial-block coroutine, and the object that holds it took more
than 30 minutes to compile with 2 jobs. The top-level tests start the longest
first, by the test times recorded in ``dv/tests/bgt_test_times.txt``
(written by ``bgt_run_tests.py --save-times``), and a test without a time
starts before all of them. A test of ``known_failures.txt`` counts as a known
failure only when it ran to its own FAILED verdict, so a time-out or a crash
fails ``make test``.

Top-level tests
---------------

``make test`` runs the reference-model smoke test, the DFE and timing unit
testbenches and the short versions of the top-level tests below. ``make -C dv
long`` runs the same list with long traffic, together with the tests of
``dv/tests/bgt_test_list_long.txt``.

The scoreboard checks the APB response in every cycle of every test. Out of
reset, ``pready`` must be high outside the access phase, and ``prdata`` must be
zero except in the access phase of a read that does not fail, where it must
show the register's value in that cycle, also while a COEF_RDATA read waits on
BUSY. A transfer whose access phase began in reset may wait after the reset,
because the interface lets it complete in cycle 0 or later. In reset,
``pready`` must be low and ``prdata`` zero. The read data of an access phase in
reset is not checked, because no rule fixes it while the port answers no
transfer.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``smoke``
     - reset, ID, RX valid in cycle 10, outputs against the model with reset
       coefficients
   * - ``ideal_0m``, ``ideal_50m``, ``ideal_100m``
     - ideal coefficients from the double-precision model loaded over APB,
       bit-exact agreement with the model at each cable length
   * - ``snr_0m``, ``snr_50m``, ``snr_100m``
     - slicer SNR of the block and of the double-precision model on the same
       channel and noise, printed against the 0.5 dB target
   * - ``random_coefs``
     - random coefficients in every unit and random shifts, random ADC and TX
       streams, saturation at both nodes
   * - ``full_scale_0m``
     - 0 m with the ADC driven near full scale
   * - ``echo_edge``
     - an echo response that ends at the far edge of the 128-tap window
   * - ``echo_cancel_0m``
     - residual echo plus NEXT at 0 m with ideal loaded coefficients, the
       partner silent and no noise, printed against the 45 dB target together
       with the coefficient-quantization share
   * - ``echo_cancel_weak``, ``echo_cancel_strong``
     - residual echo plus NEXT of the weak-echo line channels (see
       `Weak echoes`_) with the exact responses loaded and every unit frozen,
       negative output shifts written and read back, each draw printed
       against the 45 dB target
   * - ``deskew_sweep``
     - every deskew value on every pair, decisions aligned with the partner's
       symbols
   * - ``deskew_change``
     - deskew changed in traffic
   * - ``training_symbols``
     - the partner sends -2, 0 and +2 and the training slicer decides them
   * - ``illegal_codes``
     - illegal TX codes replaced by 0 and counted, illegal phase codes held and
       counted
   * - ``coef_access``
     - load and read back every coefficient of every unit of every pair,
       clamping of out-of-range loads
   * - ``counter_timing``
     - counters and STATUS read and cleared in heavy event traffic, exact
       counting cycle and the clear rule
   * - ``apb_rules``
     - PSLVERR cases, PSTRB, wait states while BUSY, back-to-back transfers
   * - ``reset_traffic``
     - reset in mid-traffic and an APB access in the first cycle after reset
   * - ``apb_sequences``
     - 240 steps of back-to-back reads and writes across the register groups,
       a read right after a write to the same and to another register, PSEL
       low for one cycle with the next address or a third register's on the
       bus, refused reads and writes, and a COEF_RDATA read held by BUSY
       after a LOAD and a READ
   * - ``apb_reset``
     - 16 resets in traffic, each with an access in cycle 0: reads and writes
       set up in the last cycle in reset, which complete in cycle 0 without a
       wait state, and reads, writes and a held COEF_RDATA read kept up
       through the reset, which complete on the reset values
   * - ``ser_100m``
     - PAM5 decision errors against the partner symbols at 100 m with the
       ideal coefficients loaded, at a noise level (channel ``ser``) where the
       double-precision SER is 1e-4 to 1e-3, against 1.5 times the model's
       rate, both counts printed; 80,000 symbols per pair in ``make test`` and
       10**6 under ``make -C dv long``

Adaptation tests
----------------

These tests drive adaptation through ADAPT_CTRL, ADAPT_STEP and FREEZE, and the
scoreboard checks every update bit for bit through the outputs and through
coefficient reads.

.. list-table:: Adaptation tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``adapt_each_unit``
     - each unit adapting alone at 50 m from perturbed ideal coefficients, the
       other units unchanged
   * - ``adapt_all_0m``, ``adapt_all_100m``
     - all units adapting together from perturbed ideal coefficients, SNR
       against the double-precision model and, at 0 m, residual echo against
       the 45 dB target
   * - ``adapt_residual``
     - echo and NEXT adapting from the residual with the partner silent at 0 m,
       from zero coefficients, against the 45 dB target
   * - ``adapt_residual_weak``
     - echo and NEXT adapting from the residual on the echo of `Weak echoes`_
       at 0.65 level rms at the FFE output, from zero coefficients, with
       negative output shifts and the step shifts lowered by them, against
       the 45 dB target
   * - ``adapt_freeze``
     - frozen coefficients never change (every coefficient read back), loads in
       traffic while adapting
   * - ``adapt_clamps``
     - clamps at both limits, CNT_CLAMP counted and cleared in traffic
   * - ``adapt_lms_0m``, ``adapt_lms_50m``, ``adapt_lms_100m``
     - start-up from reset coefficients through the phases and schedule steps
       of the LMS model (follower role, ADAPT_CTRL.SOFTWARE set), steady-state
       SNR per pair within 0.5 dB of ``snr_lms_db``, MMSE figure printed beside

Double-precision models
-----------------------

``bgt_double_model.py`` gives two SNR figures per pair in the coefficient file.
``snr_double_db`` is the ideal MMSE figure of the generated channel.
``snr_lms_db`` comes from ``bgt_lms_model.py``, which runs the same
architecture in double precision from reset through the reset schedule: the
same taps, regressors, signs, error delays, round-robin and step sizes, the two
saturated nodes and the coefficient ranges, with nothing rounded. ADC
quantization is added as uniform noise of 1/12 LSB squared. The model's
sequencer applies the step timer, the averages and their restarts, the far-end
run, the status rules and the maxwait timer at their reset register values,
except that OK_HOLD is 0x0800 (reset 0x2000) and MSE_OK_TRAINING is
0x0010_3000 (reset 0x0008_2000), and it has no MSE gate.
There is no overload in the model, so no hold-off is modelled, and phase changes
and schedule restarts take effect at 4-cycle boundaries.

The FFE starts as in the block, with the main tap at 1.0 and every other tap
at 0, at reset and at every reinitialization. The
sequencer of this model has no polarity average, so its status rules are those
of ``A_mse`` and ``A_sig`` alone.

The AFE gain code and sampling phase stay at the values of the MMSE design, so
the gain loop and timing recovery are taken as ideal. The gain trim therefore
does not start at GAIN_INIT (3.0) as in the block, where the gain loop brings
the ADC level into its band first. It starts at the value that brings the mean
main cursor to one level (``lms_gain_init``, about 5.7 at 0 m and 11.1 at 100 m),
and ``adapt_lms`` loads the same value into the block. PHY control moves to the
next phase at the first 512-cycle boundary after Loc_rcvr_status goes OK, and
the testbench replays the phases and steps that the model wrote.

The model runs once per cable length in each role. The follower run
(``coef_0m.txt`` and the others) is the one that ``adapt_lms`` replays. The
leader run (``coef_0m_leader.txt`` and the others) starts in TRAINING with the
partner silent for its first 2,048 cycles, as the block does in
``startup_snr``, and its file also holds the cycles of the partner's start and
of DATA. ``startup_snr`` takes the partner delay from that file and measures
the block over the model's steady-state window, counted from the cycle in which
the block enters DATA. The block runs its own gain loop there and starts the
gain trim at GAIN_INIT, so that comparison still includes the model's ideal
gain loop. A leader holds its sampling phase in both.

Both figures are the mean square decision over the mean square slicer error.
The steady-state figure is taken over the last quarter of the DATA phase, in
which the schedule runs its last step. Its drift is the figure of the last
eighth of DATA minus that of the eighth before. The limit of the drift is set
per pair from the model's own run. The last half of DATA is cut into 16 equal
windows, the spread of their figures is taken from their second differences,
so that a steady trend does not count as spread, and the limit is three times
the standard deviation that this spread gives for the drift. A run has settled
when it reached DATA and every pair's drift is below its limit, and a test that
compares with an unsettled run fails. The limit is 0.13 to 0.42 dB in the runs
of ``make test``. A fixed limit near 0.1 dB would reject settled runs, because
the figure of one eighth varies by about 0.1 dB from window to window. Note
that a trend smaller than the limit still passes, so the drift and its limit
are printed beside every comparison.

The model runs 65,536 cycles of DATA in ``make test`` and 131,072 under
``make -C dv long``, which writes its coefficient files to a folder of its own.
With 32,768 cycles the leader run at 0 m was still rising on pair 0 (0.72 dB
from one eighth to the next) when it ended. The SER count of the model uses
the unquantized MMSE coefficients with its own decisions fed back, over 10**6
symbols per pair.

Start-up tests
--------------

These tests run the block under the sequencer, with the testbench's PHY-control
model advancing both ends only on Loc_rcvr_status and the partner's own receiver
model. The AFE model samples the far-end waveform at the physical time of each
sample, so the follower runs loop-timed against a partner whose clock differs by
up to 150 ppm, and it checks every interpolator step. The target tests and the
tests whose names end in ``_50m`` or ``_full_scale`` run the reset schedule.
The others halve the step durations by register and say so in their printout.
The ``_50m`` tests start the follower at 50 m with the partner at -150 ppm, and
the ``_full_scale`` tests start at 0 m near full scale as
``full_scale_startup_follower`` and ``full_scale_startup_leader`` do.

Every start that reaches DATA has its decisions checked against the partner's
symbols. The test first finds the delay of each pair over 1,024 cycles, then
compares 2,000 cycles of decisions (20,000 under ``make -C dv long``) at that
constant delay and prints the wrong ones per pair. A single wrong decision
fails the test. Where a test measures something else in DATA, the check runs
after its own checks, so the stimulus of what it measures is unchanged. In
``follower_reset`` the check fills the 2,000 cycles before the reset, which
draw no stimulus of their own.

Every start-up test also checks each pair in STATUS_PAIRS in every cycle in
which Loc_rcvr_status goes OK. The testbench keeps the last 1,024 decisions of
each pair together with the partner time of their samples. It takes the
partner symbol nearest to each sample, against the phase of the newest sample,
and counts the decisions that equal that symbol and those that equal its
negation at every delay from 0 to 47 symbols. A pair follows the partner when
at most 20 of its 1,024 decisions differ from the partner's symbols at the best
delay. A pair with a few wrong decisions early in the window passes, while a
pair that decides the negated symbols (about 500 of 1,024 wrong in training), a
pair at 6 dB (400 to 500 wrong) or a pair that changes its delay inside the
window fails. When the test later aligns the decisions in DATA, each pair's
delay must equal the one that it had at every OK of the same start, with the
two delays referred to one phase the shorter way round. The check reads no
register and draws nothing from the random source, so the stimulus of a test
is the same with it and without it. A pair that fails either check fails the
test, and the printout names the verdict of every pair at every OK. In a run
of 29 of the start-up tests of ``make test`` every pair followed the partner
with all 1,024 decisions right at each of the 188 checks, the DATA delays
matched, and every test gave the same outcome and figures as without the
check.

You can follow the timing loop of any test that checks decisions with
``+CLOCK_TRACE=N``. Every ``N`` cycles while the check runs, the testbench
prints the partner's clock offset, the partner's phase at the samples in codes
from the phase at which the decisions were aligned, the loop's ``I``, ``PHI``
and mean ``D`` from the reference model, the tap terms, and per pair the wrong
decisions, the RMS and largest distance of the soft symbol from the sent level,
the MSE and the taps ``c[3]``, ``c[5]`` and ``d[1]``. The partner's phase comes
from the testbench alone, so it shows the loop's real lag.

.. list-table:: Start-up tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``startup_leader_0m``, ``startup_leader_50m``, ``startup_leader_100m``
     - leader start-up with the partner silent first (2,000, 12,000 and 30,000
       cycles), Loc_rcvr_status OK within 300,000 symbols of training start,
       decisions aligned with the partner in DATA
   * - ``startup_follower_0m``, ``startup_follower_50m``,
       ``startup_follower_100m``
     - follower start-up at +150, -150 and +150 ppm, the drop on entry to
       TRAINING, the second OK within 300,000 symbols of training start
   * - ``startup_snr_0m``, ``startup_snr_50m``, ``startup_snr_100m``
     - slicer SNR per pair after a leader start-up, partner silent for the
       first 2,048 cycles, within 0.5 dB either way of ``snr_lms_db`` of the
       leader run of the LMS model, over the same window after DATA entry
   * - ``phase_wraps``
     - follower in DATA at +150 and then -150 ppm, decisions at constant
       latency across every wrap, CNT_SLIP_FWD and CNT_SLIP_BACK equal to the
       wraps of the command and of the interpolator
   * - ``phase_wraps_50m``, ``phase_wraps_full_scale``
     - the follower in DATA for 10,000 cycles at the start's clock offset,
       then back through IDLE and started again at the opposite offset for
       another 10,000 cycles, each run 6,000 cycles after the entry to DATA.
       Every wrap is recorded in the cycle in which the interpolator crosses
       it, with code 127 or 0 in both samples of the cycle before and the
       other code in both samples of the wrap cycle, so the test sees that it
       falls on a cycle boundary. The decisions of the samples from 10 cycles
       before to 63 cycles after each wrap must all be right, and in each run
       the recorded wraps must equal the interpolator's, the command's and
       CNT_SLIP_FWD and CNT_SLIP_BACK read over APB, in each direction.
   * - ``clock_step_50m``
     - the follower at 50 m, started at -150 ppm, in DATA for 14,000 cycles,
       then the partner's clock steps to +150 ppm for another 14,000 cycles,
       with the decisions checked throughout and CNT_SLIP against the wraps.
       A crystal pair never steps, so this test measures the loop's margin
       rather than a requirement.
   * - ``clock_drift``
     - the follower at 50 m, started at -150 ppm, in DATA for 4,000 cycles,
       then the partner's clock drifts to +150 ppm at 0.00375 ppm per cycle
       (80,000 cycles, 800,000 under ``make -C dv long``), then 4,000 cycles
       at +150 ppm. Every decision is checked at the delay found before the
       drift, every wrap is recorded as in ``phase_wraps_50m``, CNT_SLIP_FWD
       and CNT_SLIP_BACK must equal the wraps of the command and of the AFE
       model, and the status must not drop. The partner's phase at the
       samples is printed as the loop's tracking error. The test runs with
       the seed of ``startup_follower_50m``, so it starts as that test does.
   * - ``phase_leader_100m_<code>``
     - leader start-up at 100 m with AFE.PHASE at ``<code>`` (0 to 112 in
       steps of 16), the far end and the echo sampled at that channel phase.
       Loc_rcvr_status must go OK within 300,000 symbols of training start,
       and the PAM5 SER over 80,000 symbols per pair in DATA (10**6 under
       ``make -C dv long``) must be at most 1.5 times the SER of the
       double-precision model at the same phase (``coef_100m_phase<code>.txt``,
       10**6 symbols per pair). Both error counts are printed. ``make test``
       runs codes 16 and 80, which sample pair 1 and pair 0 within 6 codes
       of half a UI off their pulse peaks (the peaks lie at codes 10, 79, 119
       and 65 for pairs 0 to 3), and ``make -C dv long`` runs the other six.
   * - ``phase_follower_100m_<code>``
     - the same for the follower at +150 ppm, with the partner's signal
       arriving at channel phase ``<code>`` when the follower starts to
       sample. Because the loop picks its own phase, the SER is taken
       against the model at its best phase (``coef_100m_best.txt``).
       ``make test`` runs codes 0 and 48, where pair 3 and pair 2 start
       within 7 codes of half a UI off their peaks.
   * - ``data_transition``
     - the follower's command moves by at most 4 codes in the 4,096 cycles
       after the change to DATA and the status stays OK (partner at 0 ppm)
   * - ``data_transition_50m``, ``data_transition_full_scale``
     - the same with the partner at -150 and +150 ppm, the command taken
       against the line that the partner's clock gives through its value at
       the change (0.0384 code per cycle at 150 ppm)
   * - ``role_change``
     - role changes both ways, also on the edge that leaves IDLE, followed by
       retraining
   * - ``role_change_full_scale``
     - the same from the leader start at 0 m near full scale, with the partner
       at +150 ppm while the block follows
   * - ``follower_reset``
     - reset of the follower in DATA, every command step checked, retraining
   * - ``follower_reset_50m``
     - the same from the 50 m start, with the first register write after the
       reset completing in cycle 0
   * - ``afe_loop_model``
     - the testbench's own AFE model with the phase steered by register at
       +150 and -150 ppm
   * - ``replug_retrain``
     - leader at 0 m, OK in DATA, then the echo and NEXT of the channel arrive
       3 symbols later as after a replug: the MSE of a pair rises above
       MSE_FAIL, the status drops, one retrain is counted, PHY control takes
       the port through IDLE once and the leader is OK again within 300,000
       symbols of the new training start; CNT_MAXWAIT stays 0 in DATA
   * - ``full_scale_startup_leader``, ``full_scale_startup_follower``
     - start-up at 0 m under PHY control with the echo and NEXT scaled by 0.25,
       so the partner is 12 to 14 dB above them, and the gain-loop band at 384
       to 480, so the ADC runs near full scale; OK within 300,000 symbols of
       training start (the follower at its second OK, at +150 ppm) and an ADC
       peak of at least 384 in DATA
   * - ``startup_half_gain``
     - leader start-up at 0 m with GAIN_INIT and every gain trim at 1.5, half
       the reset value, OK within 300,000 symbols of training start

Reported start-ups
~~~~~~~~~~~~~~~~~~

The ``closed_eye_``, ``windup_`` and ``sparse_rail_`` tests run start-ups that
failed in a symbol-spaced model of the line, on that line and with the
reported role, level, clock offset, AFE delay and arrival phases. Each test has
its own channel file, which ``bgt_channel.py --kind line`` writes in the format
of the cable channels:

* The partner's pulse is ``sum_k c[k] (0.75 rc(u - k) + 0.25 rc(u - k - 1))``,
  with ``rc`` a raised cosine of roll-off 0.5 and the line taps ``c`` = 1.0,
  0.04 at 0 m and 0.68, 0.20, 0.07, 0.03, 0.015 at 50 m. Row ``r`` and tap
  ``k`` of a pair's table hold the pulse at ``u = k + r / 128 + theta - 8``, so
  that 8 symbols of precursor fall on taps. The channel has no FEXT.
* ``theta`` (``--pair-phases``) is the pulse time in UI, counted from the
  centre of the raised cosine of the partner's main term, at which the pair
  samples with the interpolator at code 0. A pair then samples at ``theta``
  plus the interpolator position plus the drift of the partner's clock. The
  tests print this phase and the two largest pulse samples at it, for example
  ``+0.78 UI (0.430/0.396)``, when the link leaves IDLE and at the end of the
  start-up.
* The echo of each pair has 80 taps on its own TX code, ``a (U - 0.3)`` for the
  first 3 and ``a (U - 0.5) exp(-(k - 3) / 10)`` after, with ``a`` drawn from
  0.4 to 0.8 per pair and ``U`` from 0 to 1 per tap. Each NEXT path has 30
  taps ``b (U - 0.5) exp(-k / 8)`` with ``b`` from 0.03 to 0.06. Both start 8
  symbols after the TX code. ``--echo-rms`` scales the echo of each pair to a
  given rms in levels. The testbench drives these paths with the DAC level, so
  the generator divides the taps by the reset shaper (0.75 and 0.25), which
  gives exactly the taps on the code while SHAPER keeps its reset value.
* ``--level-lsb`` is the ADC LSB per level at gain code 32 (the reports' ``A``,
  70 to 90 at the nominal level and 2.4 times that near full scale), and the
  noise is 0.4 LSB rms added at the ADC after the AFE gain
  (``adc_noise_rms`` in the file).

The line kind does not change the cable channels (``cmp`` of the cable files
generated with and without it shows no difference). The coefficient files of
the line channels are designed at AFE phase 0, so that ``startup_setup`` leaves
the partner and the echo at the phases of the channel file, and the tests take
only the cancel shifts from them. Each test uses the AFE delay that was
reported, or 3 cycles where none was.

A leader stays in SILENT for 2,000 cycles, then trains, and its partner's
receiver is OK 14,000 cycles after the leader's TRAINING starts. A follower's
partner trains from the link start and its receiver is OK 4,000 cycles after
the follower transmits. The start-up time is counted from the leader's TRAINING
or the follower's link start. When a leader starts after a follower, the
testbench moves the partner's clock forward by less than one symbol while the
partner is silent, so that the leader samples every pair at the phase of the
channel file. Phases and levels that the reports do not give were drawn with
the channel seed of the test (521 to 529), which also draws its echo and NEXT,
uniform over one UI, or within 0.25 UI for the first start of a leader, and
the level from 70 to 90 LSB. A draw is repeated where the two largest pulse
samples come as close as those of the reported closed-eye pairs (the smaller
at least 0.55 of the larger at 0 m and 0.85 at 50 m), because each report names
every pair that failed.

.. list-table:: Reported start-ups
   :header-rows: 1

   * - Test
     - Configuration
     - What it shows
   * - ``closed_eye_sign_50m``
     - follower at +150 ppm, 50 m, 79.1 LSB per level, AFE delay 4, phases
       +0.12, +0.81, +0.35 and +0.25 UI, test seed 621
     - a pair that settles on the negated partner symbols. Without the
       polarity rule pair 1, at +0.80 UI (0.437/0.391), decided the negated
       symbols at both OKs (first OK at 65,482 symbols, second at 236,140),
       the status stayed OK with its MSE at 27.0 dB, and 3,221 of its 4,000
       decisions in DATA were wrong. With the rule the first OK comes at
       81,566 symbols and the second at 147,624, every pair follows the
       partner at both, and none of 16,000 decisions in DATA is wrong.
       The same channel with seed 521, and with pair 1 at +0.78 or +0.84 UI,
       passes: the loop moves pair 1 to +0.71 to +0.78 UI and it trains with
       the right sign
   * - ``closed_eye_sign_50m_minus``
     - follower at -150 ppm, 50 m, 81.5 LSB per level, AFE delay 4, pair 3 at
       +0.73 UI, pairs 0 to 2 drawn (+0.01, +0.66, +0.99 UI), test seed 522
     - no failure. The loop moves every pair by about +0.2 UI, pair 3 ends at
       +0.95 UI, and the second OK comes at 73,608 symbols with no wrong
       decision. Pair 3 at +0.76 UI, pairs 0 to 2 drawn with seed 532, and
       test seeds 622 and 723 pass as well
   * - ``closed_eye_leader_50m``
     - leader, 50 m, 85.3 LSB per level, AFE delay 3, pair 0 at +0.78 UI,
       pairs 1 to 3 drawn (+0.25, -0.08, +0.05 UI), test seed 523
     - the closed-eye stall of the leader. With the shift 8 schedule (echo
       and NEXT at shift 8 in steps 10 to 12) pair 0 stayed near 6.0 dB,
       pairs 1 to 3 reached 37.5, 40.0 and 36.8 dB, and no OK came within
       154,096 cycles. With the reset schedule OK comes at 113,604 symbols,
       pair 0 is at 31.8 dB in DATA and none of 16,000 decisions is wrong
   * - ``closed_eye_leader_50m_afe2``
     - leader, 50 m, 71.5 LSB per level, AFE delay 2, pair 1 at +0.79 UI,
       pairs 0, 2 and 3 drawn (0.00, -0.06, -0.13 UI), test seed 524
     - the same stall with the shift 8 schedule, on pair 1 at 6.0 dB, with
       pairs 0, 2 and 3 at 41.6, 41.5 and 40.5 dB. With the reset schedule
       OK comes at 107,996 symbols, pair 1 is at 31.1 dB in DATA and none of
       16,000 decisions is wrong
   * - ``closed_eye_restart_0m``
     - 0 m, 79.2 LSB per level (drawn), AFE delay 3, phases +0.12, +0.03,
       +0.25 and +0.19 UI (pair 2 at the edge of the leader's range, the
       others drawn), a leader start, then IDLE and a follower start at
       -150 ppm, test seed 525
     - no failure. The leader reaches OK at 87,356 symbols. The follower's
       loop moves pair 2 to +0.12 UI, not to the reported +0.46 to +0.52 UI,
       and the follower reaches OK at 72,550 symbols with no wrong decision.
       Pair 2 at +0.22 and +0.28 UI and test seeds 625 and 725 pass as well
   * - ``closed_eye_restart_0m_leader``
     - 0 m, 72.1 LSB per level (drawn), AFE delay 3, a follower start at
       +150 ppm, then IDLE and a leader start at phases +0.34, +0.51, +0.42
       and +0.05 UI (pairs 0 and 3 drawn), test seed 526
     - the closed eye of a leader at 0 m after a start as follower. The
       follower reaches OK at 72,430 symbols. Without the collapse restart
       the leader holds pair 1 at +0.51 UI (0.426/0.611) near 6.0 to 7.1 dB
       and pair 2 at +0.42 UI near 16.4 to 17.2 dB, with pairs 0 and 3 at
       27.5 and 44.2 dB, and no OK comes within 154,096 cycles of the second
       start. With it, step 14 goes back to step 12 twice, and the leader
       reaches OK at 261,538 symbols with pairs at 27.1, 34.9, 28.6 and
       39.8 dB and no wrong decision in DATA
   * - ``closed_eye_follower_50m``
     - follower at +150 ppm, 50 m, 87.5 LSB per level, AFE delay 2, pairs 0
       and 3 at +0.74 and +0.71 UI, pairs 1 and 2 drawn (+0.51, +0.47 UI),
       test seed 527
     - no failure. The loop moves every pair by about +0.47 UI, pairs 0 and
       3 end at +0.21 and +0.18 UI, and the second OK comes at 72,888 symbols
       with no wrong decision. Pairs 0 and 3 at +0.77 and +0.74 UI, pairs 1
       and 2 drawn with seed 537, and test seeds 627 and 727 pass as well
   * - ``windup_full_scale``
     - follower at +150 ppm, 0 m, 194 LSB per level, AFE delay 3, phases
       +0.42, +1.00, +0.69 and +0.26 UI, test seed 628
     - the windup of the timing loop. Step 0 takes the gain code from 32 to
       22, ``I`` reaches 0.0624 code per cycle by cycle 8,193 and then stays
       at the clamp of 0.0625 (the partner needs 0.0384). Without the windup
       restart the command slipped 216 times forward, every pair stayed
       between 5.6 and 11.5 dB, and no first OK came within 154,096 cycles.
       With the rule SILENT starts again twice, the third acquisition locks
       at 0.0385 code per cycle, the first OK comes at 82,524 symbols and the
       second at 127,594, and none of 16,000 decisions in DATA is wrong. With
       seed 528 and without the rule, the loop held the partner's frequency
       and pair 2, at +0.71 UI (0.598/0.476), stayed near 6 dB instead, also
       without a first OK
   * - ``sparse_rail_full_scale``
     - follower at +150 ppm, 0 m, 209.8 LSB per level, AFE delay 3, phases
       drawn (+0.12, +0.37, +0.96, +0.26 UI), echo scaled to 0.74, 0.97, 0.94
       and 1.35 levels rms, test seed 529
     - the sparse rail samples that keep a follower near full scale from its
       second OK. The first OK comes at 28,920 symbols at gain code 21, step
       3 takes the code to 13, every pair then reaches 35.6 to 45.2 dB, but
       pair 3 counts 188 overloads (pairs 0 to 2 count 0, 3 and 1) and 204
       samples reach a rail. Without the pause of the good run over a
       hold-off, no second OK came within 154,096 cycles. With it the second
       OK comes at 74,290 symbols, and none of 16,000 decisions in DATA is
       wrong

Six of the nine tests show the reported failure on a design without the
polarity rule, the paused good run, the windup restart and the shift 10
leader schedule. With these, ``closed_eye_sign_50m``,
``sparse_rail_full_scale``, ``windup_full_scale``, ``closed_eye_leader_50m``
and ``closed_eye_leader_50m_afe2`` pass, and with the collapse restart
``closed_eye_restart_0m_leader`` passes as well. Two of them show the failure
only with another stimulus seed than the first one tried (621 instead of 521,
628 instead of 528), and the table also gives what the first seed showed. In
the other three, the follower's loop moved the named pair away from its
closed eye within the first steps of SILENT, in every one of four or five
runs at neighbouring phases and other seeds, so the testbench does not
reproduce those reports. Those tests keep the reported configuration, because
they check the same start-ups whenever the start-up rules change.

Weak echoes
-----------

The weak-echo tests measure the residual echo plus NEXT of a reported
stimulus: the 0 m line of the start-up reports with the partner silent and no
noise, so that each ADC sample is ``round(A (echo + NEXT))`` with the echo and
NEXT tap laws of the line kind above. ``bgt_channel.py --kind line`` has four
options for it:

* ``--echo-range`` sets the range of the echo amplitude ``a``, 0.4 to 0.8
  unless given.
* ``--echo-next-rms`` scales each pair's echo so that echo plus NEXT has the
  given rms in levels on the line.
* ``--level-range`` draws ``A`` after every tap, so the taps do not depend on
  it.
* ``--peak-lsb`` (500) lowers a drawn ``A`` where ``2 A (sum |he| + sum
  |hn|)``, the largest sample that the taps can give, would pass that many
  LSB.

``bgt_double_model.py --cancel-only`` writes the coefficient file. The FFE
keeps its reset value (main tap 1.0), the AFE code is 32 and the gain trim is
``G = 256 / (0.75 A)`` in u20.16, so that the partner's levels would sit at
256 and 512 soft LSB. Each echo and NEXT coefficient is the response on the TX
code times ``A g``, rounded to the nearest used value, and each shift follows
the rule of the specification from ``--lowest-shift`` upwards (-4 for these
files). Without ``--lowest-shift`` the rule starts at 0, so the other
coefficient files keep their shifts. ``coef_0m.txt``, ``coef_edge.txt`` and
``coef_line_sparse_rail_0m.txt`` do not depend on the option, and the cable
and line channel files do not depend on the four channel options (``cmp`` of
the files written with and without them).

The script also predicts the residual from its parts: the coefficient
rounding, the response outside the canceller windows, the rounding of ``f``
and of ``y`` to one soft LSB (2.5e-6 level squared together), and the rounding
of each estimate below shift 0. The tests print this prediction in the model
column. It shows what the measurement should give and is not checked.

Each test resets the block, sets ADAPT_CTRL.SOFTWARE, loads every coefficient
over APB, writes AFE with GAIN_OVERRIDE, reads CANCEL_SHIFT back and checks
that every loaded shift follows the rule. The echo power is that of ``g``
times echo plus NEXT at the ADC and the residual that of ``y - g (x - echo)``,
both rebuilt from the ADC input in the testbench, so the ADC's quantization is
excluded. Every pair is one draw, measured over 3,000 cycles after 300 cycles
of settling. The scoreboard compares every RX symbol with the reference model
throughout.

.. list-table:: Weak-echo channels
   :header-rows: 1

   * - Channel
     - Seed
     - Echo
     - LSB per level
     - Echo plus NEXT at the FFE output (level rms)
     - Shifts (echo, NEXT)
   * - ``cancel_weak_1``
     - 531
     - ``a`` from 0.2 to 0.3
     - 76.21
     - 0.367 to 0.553
     - -4, -4
   * - ``cancel_weak_2``
     - 532
     - ``a`` from 0.2 to 0.3
     - 89.46
     - 0.384 to 0.528
     - -4, -4
   * - ``cancel_floor``
     - 535
     - echo plus NEXT 0.225 on the line
     - 75.29
     - 0.300
     - -4, -4
   * - ``cancel_strong_1``
     - 533
     - ``a`` from 0.4 to 0.8
     - 86.05 (88.24 drawn)
     - 0.722 to 1.252
     - -3 or -2, -4
   * - ``cancel_strong_2``
     - 534
     - ``a`` from 0.4 to 0.8
     - 86.59
     - 0.763 to 1.362
     - -3 or -2, -4
   * - ``cancel_adapt``
     - 536
     - echo 0.4875 on the line, 0.65 at the FFE output
     - 87.94
     - 0.62 to 0.68 with the NEXT
     - -3 or -4, -4

``echo_cancel_weak`` runs ``cancel_weak_1``, ``cancel_weak_2`` and
``cancel_floor`` with FREEZE.GLOBAL set before the loads, and
``echo_cancel_strong`` runs the two strong channels in the same way. The
plusarg ``+CANCEL_CHANNELS=tag,tag`` replaces the channel list of either test,
which is how the sweep below was run.

``adapt_residual_weak`` loads ``cancel_adapt`` with zero echo and NEXT
coefficients and adapts both from the residual (ADAPT_CTRL 0x8000_0103) at
step shifts 7, 9 and 10 for 6,000, 8,000 and 14,000 cycles. Each step is
lowered by ``-S`` of its unit, as the specification requires for a shift below
0. The pairs of a unit can have shifts that differ by one, and the step
shifts are common to the pairs, so the test lowers by the most negative shift,
as the specification says, and no pair adapts slower than at shift 0. With
echo shifts -3, -3, -4 and -3 and NEXT shifts of -4 both units run at 3, 5
and 6. The residual
is then measured over 3,000 cycles with the cancellers still adapting.

Weakest echo
~~~~~~~~~~~~

The weakest echo that ideal coefficients cancel by 45 dB was found by running
``echo_cancel_weak`` on extra channels outside the suite, with the shifts of
the rule. Fixed amplitudes ``a`` of 0.05 to 0.2 (seed 801) gave 0.12 to 0.33
level rms of echo plus NEXT at the FFE output and 37.2 to 46.2 dB. Channels
scaled to 0.26 to 0.32 level rms at the FFE output in steps of 0.01 (seeds 811
and 812, eight draws per level) gave the following.

.. list-table:: Residual against the level, ideal coefficients
   :header-rows: 1

   * - Echo plus NEXT at the FFE output (level rms)
     - Draws at least 45 dB below
     - Measured (dB)
     - Predicted (dB)
   * - 0.26
     - 0 of 8
     - 43.93 to 44.28
     - 44.13 to 44.14
   * - 0.27
     - 0 of 8
     - 44.24 to 44.58
     - 44.46 to 44.47
   * - 0.28
     - 0 of 8
     - 44.49 to 44.99
     - 44.77 to 44.79
   * - 0.29
     - 6 of 8
     - 44.89 to 45.33
     - 45.08 to 45.09
   * - 0.30
     - 8 of 8
     - 45.20 to 45.64
     - 45.37 to 45.38
   * - 0.31
     - 8 of 8
     - 45.45 to 45.77
     - 45.66 to 45.67
   * - 0.32
     - 8 of 8
     - 45.59 to 46.09
     - 45.93 to 45.94

The weakest level at which every draw stays 45 dB below is 0.30 level rms of
echo plus NEXT at the FFE output (0.225 on the line). The residual there is
almost all rounding of ``f`` and ``y``, and the coefficient rounding at shift
-4 is about 1 % of it, so no shift can move this level. A draw of 3,000
cycles lies within 0.3 dB of the prediction. ``cancel_floor`` holds four
draws at this level.

With every shift held at 0, the lowest shift of a rule limited to 0 to 3, the
same binary gave 41.58 to 45.73 dB on the eight weak draws, 47.32 to 52.70 dB
on the eight strong draws and 48.77 to 49.56 dB on a variant of
``cancel_adapt`` with the echo at 0.65 level rms on the line (0.87 at the FFE
output).

.. list-table:: Weak-echo results, seeds of the test list
   :header-rows: 1

   * - Test
     - Draws
     - Below the input (dB)
     - Predicted (dB)
   * - ``echo_cancel_weak``, ``a`` from 0.2 to 0.3
     - 8 of 8 at least 45 dB
     - 47.28 to 50.74
     - 47.14 to 50.68
   * - ``echo_cancel_weak``, 0.30 level rms
     - 4 of 4
     - 45.25 to 45.55
     - 45.37 to 45.38
   * - ``echo_cancel_strong``
     - 8 of 8
     - 52.78 to 58.37
     - 52.94 to 58.22
   * - ``adapt_residual_weak``, after 28,000 cycles of adaptation
     - 4 of 4
     - 50.53 to 50.90
     - 52.1 to 52.2 with ideal coefficients

The scoreboard found no mismatch in any of these runs (960,958, 640,838 and
1,175,901 checks).

Start-up study
--------------

``bgt_lms_model.py`` also holds a cycle model of the whole port
(``PortBatch``), which runs a batch of independent start-ups side by side in
double precision. Every array has the batch as its first axis, so the Python
cost of a cycle is paid once for the whole batch. Each start-up of the batch
has its own channel file, role, AFE phase, partner offset, level and stimulus.

The model describes the outside world of the start-up tests. The AFE moves its
interpolator one code per cycle toward the phase command of three cycles
before, and applies the gain code of the same age. The ADC rounds to 10 bits
with rails. The far end is sampled at the partner's time of each sample,
interpolated between two of the 128 phase tables as the testbench does, with
the partner's clock at its offset for the follower. The echo and NEXT keep the
phase of the MMSE design, because the DAC runs on the interpolator clock, and
the partner's arrival phase is that of the design as in ``startup_setup``. PHY
control of both ends and the partner's receiver (OK 4,000 cycles after the
DUT transmits, or the leader tests' silent times of 2,000, 12,000 and 30,000
cycles) follow ``bgt_tb_phy_control.svh``.

Inside the block the model has the timing loop of the specification with its
two detector registers, so the update at the end of cycle ``c`` uses
``D[c - 2]``, the modes with the forced COAST and HOLD, FREQ_LIMIT and the
command slewed one code per cycle. It has the AFE gain loop with its windows,
band, rail steps and the gain-trim compensation 9 cycles after each decision,
the overload hold-off, the schedule with step timers, far-end flag and
restarts, the three averages, Loc_rcvr_status with its run counters, minwait
and maxwait. Every control of a step, the timing mode and the gain-loop mode
included, is taken from the step held in the cycle, so after a step end or a
restart the new step applies from the next cycle. The filters
and updates are those of the LMS model above with their error delays, applied
cycle by cycle. Nothing is rounded.

Beside the three averages the model keeps the polarity average ``A_pol`` of
every pair, in ADC LSB times level (POLARITY / 256), with the good, failing and
pause rules of Loc_rcvr_status, and it applies the negated-pair rule, which
starts the FFE, DFE and gain trim of a pair again after FAIL_HOLD cycles of
negative ``A_pol``. The study register ``ffe_pre_init`` sets the start of tap
``P-1`` at reset and at every reinitialization (0 as in the block, for example
``--register ffe_pre_init=0x50000`` for 1.25). For
every start-up the records give ``negative_qualified``, which is set when a
counted pair ever met the MSE and signal thresholds with ``A_pol`` below zero
outside IDLE, ``negated_restarts``, the number of times the negated-pair rule
fired, and ``ok_polarity``, the lowest ``A_pol`` of the counted pairs
at the OK that the start-up time is taken at. The study prints the points with
``negative_qualified`` set after its summary.

The model applies the windup restart of the follower in SILENT as the
specification gives it. The records give ``windup_restarts`` and
``windup_first``, the cycle in which the rule first fired, and the study
prints the points that met the rule. ``--no-windup-restart`` leaves the rule
out and records only the cycle in which it would first have fired, for a
comparison.

The model differs from the block in these points:

* A drop of the status in DATA ends the measurement of that start-up, where
  the testbench takes the port back through IDLE.
* There is no deskew, no overloaded rule, no software mode, no FREEZE and no
  coefficient or register access.
* A follower that is still in SILENT after 32,768 cycles
  (``SILENT_ALLOWANCE``) is stopped and counts as failing, although the
  start-up target would allow it up to 150,000 cycles.
* ``D`` is formed with SCALE and TARGET of the cycle of the detector sums
  rather than of the cycle after it, which makes no difference while they
  keep their values.
* The run counters pause in IDLE instead of restarting, which makes no
  difference with the one IDLE at the start of each run.
* The stimulus comes from NumPy's generator, so a start-up of the model
  follows the same statistics as the testbench but not its symbols and noise.
* The model's collapse restart of the leader (see `Collapse restart of the
  leader`_) does not look at FREEZE, which the study never sets.

You run the study with ``make -C dv study``. It generates the channels of
0, 50 and 100 m for channel seeds 1 to 3 (``bgt_channel.py --seed``) and their
MMSE designs, and runs the model on 3 processes. ``STUDY_ARGS`` selects the
grid and the registers, for example ``STUDY_ARGS="--levels nominal --phases
4"``. For every point the study prints the symbols from training start to
Loc_rcvr_status OK (the follower's second OK), each pair's SNR from ``A_mse``
at that OK, each pair's SNR over the last 4,096 of 16,384 cycles of DATA and the
decision errors in the first 16,000 DATA symbols of each pair, taken against
the partner's symbols at the delay with the fewest errors. A point passes when
it reaches OK within 300,000 symbols, does not drop in DATA and, at 0 and
50 m, makes no decision error. Note that a pair which decides the negated
partner symbols counts close to 12,800 errors (four fifths of the uniform PAM5
symbols are not 0), the same figure as a pair taken at the wrong delay.

Speed
~~~~~

On the shared 8-core machine, with a load average near 25, a batch of 72
start-ups took 2,617 s for 160,793 cycles (16.3 ms per cycle, 0.23 ms per
start-up and cycle), a batch of 36 took 13.2 to 13.7 ms per cycle and a batch
of 8 took 4.8 ms per cycle. With a load average near 20, a batch of 96
followers took 1,966 s for 172,513 cycles (11.4 ms per cycle). A grid of 72
start-ups on one process therefore needs about 45 minutes, and the full grid
of 432 start-ups (both roles, three lengths, 8 phases, 3 seeds, two levels and
the follower at both offsets) about two hours on 3 processes. Only parts of
it have been run (below).

Reproduction
~~~~~~~~~~~~

The early cycle model (see Results below) was run with the registers of a
design without the MSE gate on the channels of the top-level tests (seed 1)
and their settings, against the figures of the same tests on a revision of
the block without the MSE gate. These runs are not in a make target. The
start-up figures of the design are in the measured results of the README and
are not repeated here.

.. list-table:: Model against the block, both without the gate
   :header-rows: 1

   * - Start-up
     - Block without the gate
     - Model
   * - leader, 0 m, PHASE 0
     - OK at 73,108 symbols
     - OK at 72,546 symbols, 18.5 to 22.8 dB at OK, 3 decision errors on
       pair 0
   * - leader, 50 m
     - OK at 122,466 symbols, pair 0 near 13 dB, 6 decision errors
     - OK at 128,082 symbols, pair 0 at 16.1 dB, 96 decision errors on pair 0
   * - leader, 100 m
     - no OK, pair 0 near 7.2 dB, the others 19 to 21 dB
     - no OK, pair 0 at 7.2 dB, the others 18.7 to 20.9 dB
   * - follower, 0 m, +150 ppm
     - stalled in step 7
     - OK at 32,778 symbols with this stimulus. Over 4 phases and 3 seeds,
       3 start-ups stall with every pair at 8 to 16 dB, one loses its
       decisions after OK and 2 more make decision errors
   * - follower, 50 m, -150 ppm
     - OK at 49,196 symbols, no decision error
     - OK at 34,016 symbols, pair 0 at 17.2 dB, 29 decision errors on pair 0
   * - follower, 100 m, +150 ppm
     - stays in SILENT, pairs 1 and 2 near 12 and 18 dB
     - no OK, pairs at 12.5 to 27.1 dB at the end of the run
   * - leader, 0 m near full scale
     - OK at 74,532 symbols
     - OK at 70,170 symbols, no decision error
   * - follower, 0 m near full scale, +150 ppm
     - OK at 47,332 symbols
     - no OK with this stimulus

The model reproduces that block's leader start-up time, its closed eye at
50 and 100 m and the follower's stall after the blind echo steps. The
follower's stall depends on the stimulus in both, so a single run of the model
and of the block can disagree (0 m nominal and near full scale). The model's
follower at 50 m reached OK about 15,000 symbols earlier than that block,
with pair 0 still converging, which is not explained.

Results
~~~~~~~

Every grid below was run with ``make -C dv study`` and the ``STUDY_ARGS``
given, and its figures are the printout's. The grids use 4 phases (0, 32, 64
and 96) and channel seeds 1 to 3 at each length, so every pair was seen at
four arrival phases per seed. A start-up passes as defined above. The lowest
SNR of a row is that of the worst pair of the passing and the failing
start-ups that reached OK or DATA.

The Reproduction runs, the first three grids below and the detector candidate
of `Mechanisms`_ ran on an early cycle model. It lacks two rules of the design
review (cases 43 and 44): the follower keeps its FFE, DFE and gain trim over a
TRAINING restart, and the hold-off coast comes two cycles after the hold-off.
Every other run of the cycle model in this section has both rules.

The first grid and the Reproduction runs use the registers of a design
without the MSE gate (MSE_GATE 0 and no GATE in steps 6 and 7), with
MSE_OK_TRAINING at 0x0010_3000 (about 15 dB) and OK_HOLD at 2,048 cycles.
With these registers (``STUDY_ARGS="--levels nominal --ppm 150 --phases 4
--batch 72 --jobs 1"``) 7 of 72 start-ups pass:

.. list-table:: Registers without the gate
   :header-rows: 1

   * - Start-ups
     - Passing
     - OK after training start (symbols)
     - Lowest pair SNR at OK (dB)
     - Lowest settled pair SNR (dB)
     - Decision errors in the first 16,000 DATA symbols
   * - leader, 0 m, nominal
     - 1 of 12
     - 69,596 to 201,502
     - 15.5
     - 15.8
     - 571 (at most 338)
   * - leader, 50 m, nominal
     - 0 of 12
     - 115,794 to 157,984
     - 15.5
     - 17.1
     - 582 (at most 516)
   * - leader, 100 m, nominal
     - 0 of 12
     - -
     - -
     - -
     - -
   * - follower, 0 m, nominal, +150 ppm
     - 6 of 12
     - 32,778 to 66,054
     - 16.6
     - 14.1
     - 12507 (at most 12420)
   * - follower, 50 m, nominal, +150 ppm
     - 0 of 12
     - 37,714 to 83,304
     - 15.7
     - 13.0
     - 1555 (at most 1005)
   * - follower, 100 m, nominal, +150 ppm
     - 0 of 12
     - -
     - -
     - -
     - -

Of the 24 followers at 0 and 50 m, 10 never qualify again after the blind
echo steps, most with every pair below 16 dB, and 8 of the other 14 enter DATA
with a pair at 15.7 to 18 dB and make decision errors on it. The leader holds a
pair near 6 to 7 dB, the closed-eye fault of ``startup_leader_100m``, in 4 of
12 start-ups at 0 m, 10 of 12 at 50 m and every start-up at 100 m.

With the gate of steps 6 and 7, MSE_OK_TRAINING and MSE_OK_PAM5 at
0x0005_1EB8 (20 dB) and OK_HOLD at 8,192 cycles (``STUDY_ARGS="--levels
nominal --ppm 150 --phases 4 --batch 36 --jobs 2 --register mse_gate=0x204D5C
--register mse_ok=0x51EB8,0x51EB8 --register ok_hold=0x2000 --step
6:0x00204C1F:0x00949D08 --step 7:0x0000641F:0x00A5214A"``) 31 of the same 72
start-ups pass and no start-up that reached DATA made a decision error:

.. list-table:: Gate, 20 dB thresholds and the longer hold
   :header-rows: 1

   * - Start-ups
     - Passing
     - OK after training start (symbols)
     - Lowest pair SNR at OK (dB)
     - Lowest settled pair SNR (dB)
     - Decision errors in the first 16,000 DATA symbols
   * - leader, 0 m, nominal
     - 7 of 12
     - 87,772 to 123,470
     - 23.9
     - 28.1
     - 0 (at most 0)
   * - leader, 50 m, nominal
     - 2 of 12
     - 176,402 to 261,720
     - 20.8
     - 22.1
     - 0 (at most 0)
   * - leader, 100 m, nominal
     - 0 of 12
     - -
     - -
     - -
     - -
   * - follower, 0 m, nominal, +150 ppm
     - 11 of 12
     - 45,066 to 63,846
     - 27.1
     - 29.6
     - 0 (at most 0)
   * - follower, 50 m, nominal, +150 ppm
     - 11 of 12
     - 45,066 to 104,702
     - 24.2
     - 26.0
     - 0 (at most 0)
   * - follower, 100 m, nominal, +150 ppm
     - 0 of 12
     - -
     - -
     - -
     - -

The two failing followers at 0 and 50 m stalled in TRAINING with every pair
below 10 dB. Run again with another stimulus seed they passed (45,066 and
65,704 symbols, no decision error), so the gate leaves a stimulus-dependent
stall. The leader's pairs at 100 m that do converge end at 17 to 22 dB, mostly
below a 20 dB threshold.

With the thresholds at 0x0008_2000 (18 dB) instead, the gate and the same hold
(``--points`` lists of the follower at 100 m and at -150 ppm, the leader at 0
and 50 m, and both roles at 0 m near full scale, phases 0 and 64 or 32, seeds
1 to 3, ``--register mse_gate=0x204D5C --register mse_ok=0x82000,0x82000
--register ok_hold=0x2000`` and the two ``--step`` words above) 24 of 36
start-ups pass:

.. list-table:: Gate, 18 dB thresholds and the longer hold
   :header-rows: 1

   * - Start-ups
     - Passing
     - OK after training start (symbols)
     - Lowest pair SNR at OK (dB)
     - Lowest settled pair SNR (dB)
     - Decision errors in the first 16,000 DATA symbols
   * - follower, 100 m, nominal, +150 ppm
     - 0 of 6
     - -
     - -
     - -
     - -
   * - follower, 0 m, nominal, -150 ppm
     - 2 of 3
     - 45,066 to 45,066
     - 31.0
     - 33.6
     - 0 (at most 0)
   * - follower, 50 m, nominal, -150 ppm
     - 1 of 3
     - 60,896 to 60,896
     - 24.2
     - 27.0
     - 0 (at most 0)
   * - leader, 0 m, nominal
     - 4 of 6
     - 88,660 to 104,846
     - 23.2
     - 30.6
     - 0 (at most 0)
   * - leader, 50 m, nominal
     - 2 of 6
     - 168,670 to 217,532
     - 19.4
     - 20.3
     - 0 (at most 0)
   * - leader, 0 m, full
     - 4 of 6
     - 87,934 to 95,208
     - 25.8
     - 34.3
     - 0 (at most 0)
   * - follower, 0 m, full, +150 ppm
     - 5 of 6
     - 45,066 to 89,882
     - 19.1
     - 19.6
     - 3 (at most 3)

Three of the six followers at -150 ppm stalled in step 7 with every pair
below 12 dB and the timing loop's frequency at -FREQ_LIMIT. One follower near
full scale entered DATA with a pair at 19.1 dB and made 3 decision errors on
it. The followers at 100 m stay in SILENT with their worst pair at 7.4 to
15.2 dB, and in 3 of the 6 the loop's frequency is -0.002 to 0.004 code per
cycle instead of the partner's 0.038. Every other failure is a leader with a
pair near 6 dB.

The follower half of the grid was run with the reset registers of the
cycle model, which include the rules of review cases 43 and 44, once as the
specification stands and once with the coast rule proposed in review case 45
(``--gate-coast``, which also coasts TRACK in a step with GATE set while every
counted timing pair is failing or at or above MSE_GATE). Each run was one
batch of 96 start-ups on one process, ``STUDY_JOBS=1`` and
``STUDY_ARGS="--roles follower --lengths 0,50 --levels nominal --batch 96"``,
then ``--levels full``, then ``--lengths 100 --levels nominal,full``, each with
and without ``--gate-coast``. Both rules ran the same stimulus seed, but the
stimulus of a batch diverges from the cycle in which the timing of one of its
start-ups differs. The first figure of a pair is without the rule and the
second with it.

.. list-table:: Followers without and with the coast rule of review case 45
   :header-rows: 1

   * - Start-ups
     - Passing
     - OK after training start without the rule (symbols)
     - OK after training start with the rule (symbols)
     - Stalls in step 7
   * - 0 m, nominal, +150 ppm
     - 22 / 22 of 24
     - 45,066 to 91,864
     - 45,066 to 92,750
     - 0 / 0
   * - 0 m, nominal, -150 ppm
     - 22 / 23 of 24
     - 45,066 to 88,986
     - 45,066 to 162,118
     - 1 / 0
   * - 0 m, full, +150 ppm
     - 21 / 21 of 24
     - 45,066 to 49,934
     - 45,066 to 91,246
     - 0 / 0
   * - 0 m, full, -150 ppm
     - 22 / 22 of 24
     - 45,066 to 45,864
     - 45,066 to 87,792
     - 1 / 1
   * - 50 m, nominal, +150 ppm
     - 18 / 20 of 24
     - 45,066 to 112,246
     - 45,066 to 113,504
     - 5 / 3
   * - 50 m, nominal, -150 ppm
     - 19 / 21 of 24
     - 45,066 to 143,154
     - 45,066 to 145,654
     - 4 / 3
   * - 50 m, full, +150 ppm
     - 14 / 15 of 24
     - 45,066 to 96,064
     - 45,066 to 119,730
     - 2 / 1
   * - 50 m, full, -150 ppm
     - 19 / 19 of 24
     - 45,066 to 92,478
     - 45,066 to 95,994
     - 1 / 1

The OK figures are those of the passing start-ups. At 0 and 50 m 157 of 192
start-ups pass without the rule and 163 with it. The rule changes the outcome
of the eight start-ups below, where the SNR is taken from ``A_mse`` at the end
of the run and the frequency is that of the loop in code per cycle.

.. list-table:: Start-ups whose outcome the coast rule changes
   :header-rows: 1

   * - Start-up
     - Without the rule
     - With the rule
   * - 0 m, nominal, -150 ppm, seed 1, phase 0
     - stall in step 7, 2.5, 1.8, 1.4 and 0.5 dB, frequency -0.0597
     - OK at 75,376 symbols, 40.0, 22.0, 37.8 and 31.8 dB
   * - 50 m, nominal, -150 ppm, seed 3, phase 16
     - stall in step 7, 8.2, 11.3, 11.3 and 11.5 dB, frequency -0.0384
     - OK at 61,236 symbols, 26.7, 26.9, 30.2 and 29.2 dB
   * - 50 m, nominal, -150 ppm, seed 3, phase 32
     - OK at 113,576 symbols, 28.4, 25.1, 30.2 and 24.9 dB, 4 decision
       errors on pair 3
     - OK at 99,308 symbols, 28.4, 25.1, 30.2 and 24.6 dB
   * - 50 m, nominal, +150 ppm, seed 1, phase 48
     - stall in step 7, 8.2, 10.8, 9.4 and 11.1 dB, frequency +0.0384
     - OK at 112,738 symbols, 29.6, 29.6, 29.3 and 29.5 dB
   * - 50 m, nominal, +150 ppm, seed 3, phase 16
     - OK at 47,318 symbols, 29.8, 28.4, 28.1 and 26.5 dB
     - stall in step 7, 8.6, 27.8, 28.4 and 25.2 dB, frequency +0.0382
   * - 50 m, nominal, +150 ppm, seed 3, phase 80
     - stall in step 7, 9.7, 11.4, 11.5 and 11.8 dB, frequency +0.0383
     - OK at 61,200 symbols, 26.6, 27.2, 29.9 and 29.4 dB
   * - 50 m, nominal, +150 ppm, seed 3, phase 112
     - stall in step 7, 8.9, 11.3, 11.0 and 11.5 dB, frequency +0.0383
     - OK at 112,822 symbols, 26.6, 27.8, 29.9 and 29.4 dB
   * - 50 m, full, +150 ppm, seed 3, phase 80
     - stall in step 7, 8.0, 6.0, 11.4 and 9.8 dB, frequency +0.0384
     - OK at 101,548 symbols, 28.4, 21.7, 30.8 and 29.1 dB

Five of the six stalls that the rule frees had the loop at the partner's
frequency, not at FREQ_LIMIT. The four stalls with the frequency at FREQ_LIMIT
(50 m, nominal, -150 ppm, seed 1 phase 16 and seed 3 phase 48, +150 ppm, seed
3 phase 0, and full, +150 ppm, seed 2 phase 32) all stall with the rule as
well, and three of them still reach the limit. With the rule the loop tracks
in steps 6 and 7 only in cycles in which some counted pair is below the gate,
so these windups come while the gated pairs still feed the detector after one
pair has passed it. The rule coasts every follower that reaches step 6 until
its first pair passes the gate. Of the 156 start-ups that pass both ways, 50
reach OK later with the rule and 14 earlier, the most at 0 m, nominal,
-150 ppm, seed 2, phase 0 (65,300 and 162,118 symbols). The rule created one
new failure, so it is not taken.

The eight start-ups of the second table were run again with stimulus seed 2,
each point three times in one batch of 24 per rule (``--points`` with the
eight points three times, ``--seed 2 --batch 24``). With and without the rule
the same 20 of 24 pass. Of the same four that fail in both runs, three stall
in step 7 with the frequency at FREQ_LIMIT without the rule (with it two end
at the limit and one at +0.0073), and one makes decision errors on pair 3 in
DATA. The outcomes that the rule changed in the grid therefore depend on the
stimulus, and the windup to FREQ_LIMIT happens with the rule as well.

At 100 m every one of the 96 followers stays in SILENT with both rules, with
its worst pair at 6.6 to 20.8 dB, the closed eye of the known issues. The rule
never acts there, and the records of both runs are the same.

In the model of the runs above, the timing and gain-loop modes change one
cycle early at every step change and restart. Every run below, except the
early-mode run of the next table and the detector candidate of `Mechanisms`_,
takes both modes from the step held in the cycle, as the block does.

The followers at 0 and 50 m near full scale were run on two models: the
early-mode model of the runs above, and a pipelined model that takes the modes
from the step held in the cycle and also pipelines its averages by one cycle.
That pipeline was tried in the block and is not in the design (see the
README's known issues), and the cycle model does not have it. Both runs were
one batch of 96 start-ups on one process, ``STUDY_JOBS=1`` and
``STUDY_ARGS="--roles follower --lengths 0,50 --levels full --batch 96"``,
with the same stimulus seed. The early-mode run gives the pass counts of the
review case 45 table without the rule. The model with the step-held modes
alone has not been run on this grid.

.. list-table:: Followers near full scale on the early-mode and the pipelined model
   :header-rows: 1

   * - Start-ups
     - Passing, early modes
     - Passing, pipelined
   * - 0 m, full, +150 ppm
     - 21 of 24
     - 22 of 24
   * - 0 m, full, -150 ppm
     - 22 of 24
     - 23 of 24
   * - 50 m, full, +150 ppm
     - 14 of 24
     - 13 of 24
   * - 50 m, full, -150 ppm
     - 19 of 24
     - 18 of 24

Of the failures, 10 stay in SILENT with the early modes and 11 on the
pipelined model, 5 stall in TRAINING on each (step 7, and one in step 3 with
the early modes or step 6 on the pipelined model), and 5 and 4 make decision
errors. Four of the five with the early modes and all four on the pipelined
model have an inverted pair (below), and the fifth with the early modes has a
pair at 19.4 dB with 4 errors (0 m, +150 ppm, seed 2, phase 64, which has an
inverted pair on the pipelined model). The step-held modes move the timing of
every start-up from its first step change, and the stimulus of a batch
diverges from there, so the two runs draw different stimuli. The 18
start-ups whose outcome differs are listed below, with the SNR of each pair
from ``A_mse`` at the end of the run and the loop's frequency in code per
cycle. They differ in both directions, and no repeat with another stimulus
was run to separate the model difference from the stimulus.

.. list-table:: Start-ups near full scale whose outcome differs between the two models
   :header-rows: 1

   * - Start-up
     - Early modes
     - Pipelined
   * - 0 m, +150 ppm, seed 1, phase 96
     - SILENT, 9.7 to 12.0 dB, frequency +0.0625
     - OK at 45,066 symbols
   * - 0 m, +150 ppm, seed 3, phase 0
     - OK at 45,066 symbols
     - SILENT, 7.8 to 13.9 dB, frequency +0.0625
   * - 0 m, +150 ppm, seed 3, phase 16
     - SILENT, 9.4 to 14.3 dB, frequency +0.0625
     - OK at 45,066 symbols
   * - 0 m, -150 ppm, seed 3, phase 64
     - stall in step 7, 3.8 to 33.5 dB, frequency -0.0388
     - OK at 45,066 symbols
   * - 0 m, -150 ppm, seed 3, phase 96
     - SILENT, 9.0 to 12.7 dB, frequency +0.0625
     - OK at 45,066 symbols
   * - 0 m, -150 ppm, seed 3, phase 112
     - OK at 45,742 symbols
     - SILENT, 9.4 to 13.2 dB, frequency +0.0625
   * - 50 m, +150 ppm, seed 1, phase 0
     - SILENT, 5.2 to 9.8 dB, frequency +0.0625
     - OK at 83,602 symbols, pair 2 inverted
   * - 50 m, +150 ppm, seed 1, phase 112
     - SILENT, 17.5 to 31.2 dB, frequency +0.0383
     - stall in step 7, -0.9 to 5.0 dB, frequency -0.0065
   * - 50 m, +150 ppm, seed 2, phase 16
     - stall in step 3, -6.3 to -3.7 dB, frequency +0.0387
     - stall in step 7, 0.7 to 6.4 dB, frequency +0.0625
   * - 50 m, +150 ppm, seed 2, phase 32
     - stall in step 7, -1.9 to 7.5 dB, frequency +0.0625
     - SILENT, 4.4 to 8.5 dB, frequency +0.0625
   * - 50 m, +150 ppm, seed 2, phase 96
     - OK at 45,066 symbols
     - SILENT, 18.1 to 30.7 dB, frequency +0.0382
   * - 50 m, +150 ppm, seed 3, phase 80
     - stall in step 7, 6.0 to 11.4 dB, frequency +0.0384
     - OK at 46,894 symbols
   * - 50 m, +150 ppm, seed 3, phase 96
     - OK at 46,098 symbols
     - stall in step 7, 7.5 to 10.6 dB, frequency +0.0383
   * - 50 m, -150 ppm, seed 1, phase 48
     - OK at 92,478 symbols
     - SILENT, 5.8 to 10.9 dB, frequency +0.0625
   * - 50 m, -150 ppm, seed 1, phase 112
     - OK at 45,066 symbols, pair 0 inverted
     - OK at 49,134 symbols
   * - 50 m, -150 ppm, seed 2, phase 64
     - OK at 45,066 symbols
     - stall in step 7, 17.6 to 31.7 dB, frequency -0.0385
   * - 50 m, -150 ppm, seed 2, phase 96
     - stall in step 7, -2.0 to 11.6 dB, frequency -0.0151
     - stall in step 6, -4.7 to 7.8 dB, frequency -0.0302
   * - 50 m, -150 ppm, seed 3, phase 80
     - OK at 47,248 symbols, pair 2 inverted
     - SILENT, 5.5 to 6.9 dB, frequency +0.0087

With the early modes the inverted pairs are those of 50 m, +150 ppm, seed 2,
phase 112 (pair 3) and -150 ppm, seed 1, phases 64 and 112 (pair 0) and seed
3, phase 80 (pair 2). On the pipelined model 0 m, +150 ppm, seed 2, phase 64
(pair 3), 50 m, +150 ppm, seed 1, phase 0 (pair 2) and seed 2, phase 112
(pair 3), and -150 ppm, seed 1, phase 64 (pair 0) have one. No other grid of
this section was run on the pipelined model.

The full grid of 432 start-ups has not been run with one register set. The
leader half has been run only at the points of the tables above.

The leaders at 0 and 50 m were run on the cycle model without the collapse
restart and with four schedules of the echo-training steps
(``STUDY_ARGS="--roles leader --lengths 0,50 --phases 4 --batch 24 --jobs
2"``, with ``--step`` giving the words that differ from the reset schedule).
"Shift 8" is the schedule with echo and NEXT at shift 8 in steps 10 to 12 and
step 11 at 8 units without the gain trim (STEP_CTRL[11] 0x0008_0163,
STEP_SHIFT 0x0000_0108, 0x0000_0108 and 0x0084_1508). "Shift 10" adapts them at shift 10 in steps 10 to 12. The other
three, the reset schedule among them, adapt the cancellers at shift 10 in
steps 10 and 12 and at shift 8 in step 11, and also the gain trim at shift 8
in step 11, which lasts 16, 32 or 64 units (STEP_CTRL[11] 0x0010_0173,
0x0020_0173 or 0x0040_0173, the last in the reset schedule).

.. list-table:: Leaders at 0 and 50 m, passing start-ups of 12 per row
   :header-rows: 1

   * - Length and level
     - Shift 8
     - Shift 10
     - Gain trim in step 11, 16 units
     - 32 units
     - 64 units (reset schedule)
   * - 0 m, nominal
     - 7
     - 8
     - 9
     - 9
     - 9
   * - 0 m, near full scale
     - 6
     - 11
     - 10
     - 11
     - 10
   * - 50 m, nominal
     - 2
     - 0
     - 1
     - 2
     - 3
   * - 50 m, near full scale
     - 1
     - 7
     - 7
     - 9
     - 7
   * - All
     - 16 of 48
     - 26 of 48
     - 27 of 48
     - 31 of 48
     - 29 of 48

Every failing leader has a pair near 6 dB or one that settles below the OK
threshold. At 100 m (``--lengths 100 --jobs 1``) the shift 8 schedule passes
none of the 24 leaders, and the 32-unit and the 64-unit step 11 pass 2 each,
both near full scale.

The same words were written by ``+SIDE_REGS`` into a block with the shift 8
schedule as its reset schedule (at cycle 40, and at cycle 1,000 for
``role_change``, where the test itself accesses APB at cycle 40) in runs of
the leader tests. With shift 10, ``closed_eye_leader_50m`` and
``closed_eye_leader_50m_afe2`` pass, but ``startup_leader_50m`` (pair 0 near
6.3 dB), ``role_change`` (pair 0 at 15.8 dB at the limit) and
``role_change_full_scale`` (pair 3 near 6 dB) do not reach DATA. With the
gain trim in step 11 as well, every leader test run passes
(``startup_leader_0m``, ``startup_leader_50m``,
``full_scale_startup_leader``, ``startup_half_gain``, ``replug_retrain``,
``startup_snr_0m``, ``role_change_full_scale`` and both closed-eye tests)
except ``role_change``, whose pair 0 reaches 16.5 dB at the limit. A control
run that wrote the shift 8 words at cycle 1,000 passed ``role_change``,
``role_change_full_scale`` and ``startup_leader_50m``. Neither of these two
schedules is in the design, because each makes a passing test fail. With the
32-unit step 11 written at cycle 1,000, every one of those leader tests
passed, but that write undid the halving of every step that ``role_change``
makes at its start. With 32 units as the reset value, ``role_change`` (which
then runs step 11 for 16 units) stalls as above, and ``startup_snr_0m`` fails
because the LMS model's leader run has not settled on pair 3 (drift 0.174 dB
against a limit of 0.153 dB), with the block within 0.21 dB of it. The block
with the 64-unit step 11 of the reset schedule passes every leader test that
passes with the shift 8 schedule, and both closed-eye tests at 50 m. Without
the collapse restart, ``closed_eye_restart_0m_leader`` fails with every
schedule tried.

The followers at 0 and 50 m were run with and without the windup restart
(``STUDY_ARGS="--roles follower --lengths 0,50 --phases 4 --batch 1 --jobs
3"``, and ``--no-windup-restart``). One point runs per batch, because the
points of a batch share one random stream and a restart in one point would
change the stimulus of the others. Both runs pass 80 of 96.

.. list-table:: Followers at 0 and 50 m with the windup restart, passing start-ups of 12 per row
   :header-rows: 1

   * - Length and level
     - +150 ppm
     - -150 ppm
   * - 0 m, nominal
     - 12
     - 11
   * - 0 m, near full scale
     - 11
     - 12
   * - 50 m, nominal
     - 9
     - 11
   * - 50 m, near full scale
     - 8
     - 6

The rule fired at four points, all at 50 m near full scale (+150 ppm seed 2
phase 0 and seed 3 phase 0, -150 ppm seed 3 phases 0 and 32). Without it each
of them stays in SILENT step 2 with ``I`` at the clamp (at +0.0625 code per
cycle also at -150 ppm). With it they restart once or twice, and the 32,768
cycles that the model allows in SILENT end before any of them qualifies. Run
again with 98,304 cycles allowed in SILENT (a build-folder copy of the
script, not a make target), three of the four pass with the rule and none
without it, and the fourth reaches TRAINING and stalls in step 7. The other
92 points are alike in both runs. Of the other failures, five stall in
TRAINING step 7, one of them with ``I`` at the clamp, where the rule does
not act, six stay in SILENT step 2 with a pair just short of MSE_OK_TRAINING
or with negated-pair restarts (four of them pass with 98,304 cycles, the rule
never firing), and one makes 10 decision errors in DATA.

Inverted pairs
~~~~~~~~~~~~~~

Some followers near full scale enter DATA with one pair that counts 12,600 to
12,750 of its 16,000 decisions wrong while its MSE gives 19 to 28 dB. The
count is right. Against the negated partner symbols such a pair makes no
error or one, at the delay of the other pairs or at a delay up to 4 symbols
shorter. Its equalizer has converged to a response of the opposite sign, with
the FFE taps either side of the main tap at -0.43 to -0.73, a negative first
DFE tap and a gain trim two to three times that of the other pairs. The
decision-directed MSE of such a pair is as low as that of a right one, so
Loc_rcvr_status qualifies it and the port enters DATA.

The four start-ups at 50 m of the early-mode run that count 12,681 to 12,744
errors are such start-ups, and so are the four with decision errors on the
pipelined model. The four points were also traced on the pipelined model,
each four times in one batch of 16 with stimulus seed 2. Two of the 16
start-ups entered DATA with a pair of this kind (12,689 and 12,712 errors),
and in both the pair fell into this state within about 2,000 cycles of the start of SILENT step 1
(FFE, DFE and gain trim acquiring), after step 0 had stepped the gain code from
32 to 48 and the compensation had halved the gain trim.

Mechanisms
~~~~~~~~~~

The reset values of the specification take the gate of steps 6 and 7
(MSE_GATE about 12 dB), the 18 dB thresholds and the hold of 8,192 cycles. The
gate removes the follower's stall in most start-ups at 0 and 50 m, and the
longer hold removes the decision errors after an early OK. A stall that
depends on the stimulus remains (2 of 24 followers at +150 ppm and 3 of 6 at
-150 ppm above, every pair below 12 dB in step 7). The 18 dB
thresholds are used instead of 20 dB because a 100 m pair that converges
settles near 20 dB and could not qualify above it.

These candidates were not taken:

* A per-pair trial of FFE start values (the main tap alone and half-UI
  interpolators either side) was run in the fixed-phase LMS model at the start
  of the leader's step 12. With the FFE held, every preset ends a window of
  2,048 or 4,096 cycles near 6.3 dB at 100 m, so no window short enough for a
  start-up ranks them, and no single start freed every stuck pair.
* A gain trim driven by the output power in the leader's steps 12 and 13, and
  a constant-modulus error for the FFE and gain trim in step 12, left the
  stuck pairs at 6.8 to 7.4 dB in the same model.
* Taking a pair out of the timing detector while the gate holds it was run in
  the cycle model with the 18 dB thresholds. The loop then kept the partner's
  frequency, but 0 of the 6 followers at -150 ppm of the table above passed
  (3 with the gate alone) and 3 of 6 other followers, with pairs held below the
  gate at 5.7 to 13.5 dB in step 7.
* Sato, constant-modulus, stop-and-go and reliability-gated errors for the
  leader's FFE, DFE and gain trim in steps 12 to 14 were run in the cycle
  model (see `Blind acquisition of the leader`_).

None of these candidates frees the closed eye of the leader and of the
follower at 100 m. The closed-eye pairs have a deep null of their folded
spectrum at half the symbol rate, which a symbol-spaced FFE cannot fill, and a tilted FFE start (tap ``P+1`` at -0.5) halved the stuck
pairs at 100 m in the fixed-phase model but made 50 m worse, so it is not in
the specification.

A summed FFE start, tap ``P-1`` at 1.25 beside the main tap, was run as the
study register ``ffe_pre_init`` of the cycle model (0 in the block). Both runs
were ``make -C dv study`` with ``STUDY_ARGS="--lengths 0,50 --phases 4"``, the
second with ``--roles leader --register ffe_pre_init=0x50000`` added, on the
reset registers and without the polarity rule.

.. list-table:: Leaders with and without the summed FFE start
   :header-rows: 1

   * - Start-ups
     - Passing, main tap alone
     - Passing, summed start
   * - leader, 0 m, nominal
     - 7 of 12
     - 8 of 12
   * - leader, 0 m, full
     - 6 of 12
     - 4 of 12
   * - leader, 50 m, nominal
     - 2 of 12
     - 1 of 12
   * - leader, 50 m, full
     - 1 of 12
     - 1 of 12

Of the 34 leaders that fail with the summed start, 30 fail with the main tap
alone as well, and in 27 of those the same pair ends below 10 dB (mostly near
6 dB) with both starts. The start moves the arrival phases at which a pair closes, as two
nearly equal weights of the summed start close it elsewhere, but the state of
least output power is reached from both. With the summed start the followers
wound their frequency to FREQ_LIMIT in the first cycles of SILENT step 1,
because the tap term of the timing detector starts at -1.25 per pair. Leaving
such pairs out of the detector still gave 3 of 48 followers at 0 and 50 m
wound up to FREQ_LIMIT, against 1 of 48 with the main tap alone (24,000-cycle
runs of the same 48 points, status never OK). The start is not in the
specification.

The same run with the main tap alone passed 94 of 144 start-ups: the leaders
as in the table, and 78 of 96 followers (0 m: 10, 12, 11 and 10 of 12 at
nominal +150 and -150 ppm and full +150 and -150 ppm, 50 m: 10, 9, 7 and 9 of
12). Three of the followers at 50 m and +150 ppm (one nominal, two full)
entered DATA with a negated pair, 12,664 to 12,731 of 16,000 decisions wrong.
This grid has not been run with the polarity rule. In the block the rule
keeps such a pair from qualifying (``closed_eye_sign_50m``).

Blind acquisition of the leader
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cycle model can replace the slicer error of the FFE, the DFE and the gain
trim by a blind error in chosen steps of the schedule. It reads bit 7 of a
step's control word as a study bit, which the block does not have and which
every reset STEP_CTRL word leaves clear. In a step with the bit set, the units
in the study register ``blind_units`` (their mask bits, 0x04 FFE, 0x08 DFE
and 0x10 gain trim, 0x0C at reset) take the error that ``blind_kind`` selects
from the slicer input ``y`` and the slicer error ``e``, both in levels.

.. list-table:: Blind errors of the cycle model
   :header-rows: 1

   * - ``blind_kind``
     - Error
     - Study register
   * - 0, Sato
     - ``y - 2 sgn(y)``, with ``sgn(0) = +1``
     - ``sato_level`` (512 for 2 levels)
   * - 1, constant modulus
     - ``y (y**2 - R) / 4``, clamped to -8 to 8 levels
     - ``cma_radius`` (1024 for ``R`` = 4)
   * - 2, stop-and-go
     - ``e`` where ``e`` and the Sato error have the same sign, otherwise 0
     -
   * - 3, reliability gate
     - ``e`` where ``|e|`` is below the limit, otherwise 0
     - ``blind_limit`` (128 for 0.5 levels)

The training set gives ``E[a**2] / E[|a|] = 2`` for the Sato level and
``E[a**4] / E[a**2] = 4`` for the radius. In the training set the
stop-and-go error is the slicer error of the symbols decided as -2 or +2,
because below one level the two errors always have opposite signs. With
``blind_decide=1`` the DFE of a pair in such a step is fed ``2 sgn(y)``
instead of the training decision. Otherwise the averages, the status rules,
the timing detector, the DFE feedback and every regressor keep the training
decisions and the slicer error. A point of ``--points`` takes an optional
seventh field, the partner's start in cycles after the DUT's training signal,
so that a study point can start its partner 14,000 cycles late as the reported
leader starts do.

The reported leader start after a follower start at 0 m was reproduced on two
line channels in the study folder. The first has the arguments of
``line_restart_0m_leader`` (seed 526, pairs at +0.34, +0.51, +0.42 and
+0.05 UI). The second has the same level and seed with the pairs at +0.143,
+0.506, +0.424 and +0.359 UI, the reported positions, and is stored under
seed 626. You make each with ``bgt_channel.py --kind line --length
0 --level-lsb 72.1 --pair-phases=... --seed 526 --out
<build>/study/channel_0m_s526.txt`` and ``bgt_double_model.py --channel ...
--phase 0 --out <build>/study/coef_0m_s526.txt``. The case runs as one batch
of four points. It holds both channels at AFE phase 0 and the first at phase
127, each with the partner 14,000 cycles late, and the second channel once
more with the partner 2,000 cycles late (``--points
leader:0:nominal:0:526:0:14000,leader:0:nominal:0:626:0:14000,leader:0:nominal:0:526:127:14000,leader:0:nominal:0:626:0:2000``).
The model leader enters TRAINING at once, without the 2,000 cycles of SILENT
of the reported start.

With the reset registers none of the four reaches OK within 150,000 cycles,
so the model reproduces the fault. At cycle 147,456 the pairs at the reported
positions are at 46.6, 6.6, 17.0 and 24.4 dB (40.4, 6.4, 16.0 and 25.4 dB
in the report), and those of ``line_restart_0m_leader`` at 27.3, 7.0, 16.9
and 47.0 dB. In all four points pair 1 ends with tap ``P-1`` at -0.67 to
-0.68, tap ``P+1`` at -0.98 to -1.01, the first DFE tap at -1.01 to -1.13
and the gain trim at its limit. At the end of step 12 that pair is at 6.0 to
6.4 dB with the first DFE tap at +0.43 to +0.69, and the FFE takes it into the
state of least output power from step 13 on.

For pair 1 (samples 0.426 and 0.611) the MMSE design of the channel puts the
cursor on the earlier, smaller sample and cancels the later one with the first
DFE tap (0.96 of the cursor, with ``P-1`` at +0.18 and ``P+1`` at -0.20 of
the cursor tap). From the main tap alone the training decisions follow the
larger sample, so the DFE holds the decision one symbol older than the term it
would have to cancel. The FFE can instead cancel the precursor of the larger
sample (0.70 of it), but four precursor taps leave about 0.17 of it, which
keeps the pair below the 18 dB threshold. Pair 2 (0.340 and 0.665) converges
in that way, slowly. An error taken from ``y`` alone does not tell these two
alignments apart. The Sato error is also biased with a partner that sends 0
half the time: for ``y = c a[j] + r a[j-1]`` with correct feedback, the DFE
settles where ``r = 0.5`` levels rather than 0. The constant-modulus error of
the DFE has ``r = 0`` as its minimum only while ``c`` exceeds ``sqrt(R / 6)``
(0.82 for ``R`` = 4), and pair 1 enters step 12 with ``c`` near 0.71.

Every candidate below was run on the case points and on the 48 leaders at 0
and 50 m, each time with ``--roles leader --lengths 0,50 --phases 4 --batch
24 --jobs 2`` and the words and registers given. The two runs marked "one
batch" used a batch of 48 on one process, which draws another stimulus at
50 m. The reset schedule passed 29 of the 48 leaders in the same layout, as in
the table of schedules above, and 0 of the 4 case points.

.. list-table:: Leaders at 0 and 50 m with a blind error, passing start-ups of 12 per column
   :header-rows: 1

   * - Candidate
     - Words and registers
     - 0 m nominal
     - 0 m full
     - 50 m nominal
     - 50 m full
     - All (reset schedule 29 of 48)
   * - Reset schedule
     -
     - 9
     - 10
     - 3
     - 7
     - 29 of 48
   * - Sato error for the DFE in step 12, the gain trim on the slicer error
     - step 12 0x0020_019B, 0x0084_154A, ``blind_units=0x08``
     - 3
     - 0
     - 0
     - 0
     - 3 of 48
   * - Sato error for the DFE in step 12, ``sgn(y)`` fed to the DFE, the gain
       trim held
     - step 12 0x0020_018B, 0x0084_154A, ``blind_units=0x08 blind_decide=1``
     - 8
     - 8
     - 0
     - 5
     - 21 of 48
   * - Sato error for the FFE and the DFE in step 12, with the FFE added and
       the gain trim held
     - step 12 0x0020_018F, 0x0084_1D4A
     - 6
     - 6
     - 1
     - 1
     - 14 of 48
   * - Constant modulus for the FFE in step 12, with the FFE added and the DFE
       and gain trim held
     - step 12 0x0020_0187, 0x0084_1D4A, ``blind_units=0x04 blind_kind=1``
     - 7
     - 9
     - 0
     - 5
     - 21 of 48 (21 of 48 in one batch)
   * - Constant modulus for the FFE and the DFE in step 12, with the FFE added
       and the gain trim held
     - step 12 0x0020_018F, 0x0084_1D4A, ``blind_kind=1``
     - 7
     - 7
     - 0
     - 4
     - 18 of 48
   * - Constant modulus for the DFE in step 12 with ``R`` = 1, the gain trim
       held
     - step 12 0x0020_018B, 0x0084_154A, ``blind_units=0x08 blind_kind=1
       cma_radius=256``
     - 8
     - 9
     - 1
     - 6
     - 24 of 48
   * - Stop-and-go for the FFE, DFE and gain trim in steps 12 to 14
     - steps 12 to 14 0x0020_019B, 0x0020_009F and 0x0000_209F with their
       reset shifts, ``blind_units=0x1C blind_kind=2``
     - 9
     - 9
     - 1
     - 7
     - 26 of 48 (28 of 48 in one batch)
   * - Reliability gate at 0.5 levels, the same steps and units
     - the same words, ``blind_units=0x1C blind_kind=3``
     - 0
     - 0
     - 0
     - 0
     - 0 of 48

No candidate brought a case point to OK. The case points alone were also run
with the Sato error and with the constant-modulus error for the FFE in step 12
while the gain trim adapted from the slicer error, with the Sato error for the
DFE alone and for the FFE alone with the gain trim held, with the
constant-modulus error for the FFE and DFE together while the gain trim
adapted, with the Sato error and ``sgn(y)`` fed to the DFE while the gain trim
adapted, and with a 128-unit step 12 on the slicer error. In every case run,
pair 1 ended between 5.2 and 7.5 dB, except where the gain trim collapsed
(below). During the 128-unit step 12 its first DFE tap stayed between +0.47
and +0.70.

With the Sato error in the DFE and the gain trim on the slicer error, the gain
trims of most pairs fell below 1 (0.15 to 0.89 at the end of the case runs),
and the DFE then drove its own decisions. Such a pair can show 18 to 35 dB
from its MSE while it does not follow the partner, and every case point and
24 of the 48 leaders had a pair qualify with a negative ``A_pol``. The
reliability gate keeps only the updates of the symbols near their level,
which at the start are mostly the zeros of the closed eye, and it took pair 2
of every case point, which reaches 16.9 to 18.2 dB with the reset schedule,
to -3.8 to -1.9 dB.

The 100 m leaders (``--lengths 100 --batch 24 --jobs 1``) were run with the
reset schedule and with the stop-and-go error, the candidate closest to the
reset figure at 0 and 50 m. Both passed 2 of 24, the same two start-ups near
full scale. The other candidates were not run at 100 m. The follower grid was
not run either, because every candidate sets the study bit in the leader's
steps 12 to 14 only and leaves the shared steps and the slicer as they are.

None of these errors is taken, and the specification, the reference model
and the RTL keep the slicer error in every step. The study bit and its
registers are kept in the model, and their defaults give the specified
behaviour.

Collapse restart of the leader
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the leader's last TRAINING step the cycle model starts a pair again when
it stays in the state of least output power. A pair that is failing for
8,192 cycles in a row, or not good for 32,768 cycles in a row, has its FFE,
DFE and gain trim reinitialized and its ``A_mse``, ``A_sig`` and ``A_pol``
restarted, and the schedule goes back to step 12, where the DFE and the gain
trim acquire with the FFE held. The pair then takes the other of its two FFE
starts. The first is the main tap alone. The second adds tap ``P-1`` at 0.75
and tap ``P+1`` at -0.25, which moves the pair's cursor half a symbol later
and opens the eye of a pulse whose two largest samples are nearly equal. Each
restart toggles the start, and every pair returns to the first start when
the averages of the whole port restart. The rule is the model's default, and
the block and the reference model have it as the specification states it,
with COLLAPSE set in step 14 of the reset schedule. You turn it off with ``--register
collapse_hold=0 --register collapse_slow_hold=0``.

.. list-table:: Study registers of the collapse restart
   :header-rows: 1

   * - Register
     - Default
     - Meaning
   * - ``collapse_hold``
     - 0x2000
     - cycles a pair must meet ``collapse_rule`` before it restarts (0 turns
       this hold off)
   * - ``collapse_rule``
     - 0
     - condition of ``collapse_hold``, failing (0) or not good (1)
   * - ``collapse_slow_hold``
     - 0x8000
     - cycles a pair must be not good before it restarts (0 turns this hold
       off)
   * - ``collapse_steps``
     - 0x4000
     - steps in which the rule acts, one bit per step (step 14)
   * - ``collapse_jump``
     - 12
     - step that the schedule goes back to (16 keeps the step)
   * - ``collapse_gain``
     - 0
     - 0 restarts the gain trim at GAIN_INIT, otherwise at the lowest trim of
       the other pairs times ``collapse_gain / 256``
   * - ``alt_pre_init``, ``alt_pre2_init``, ``alt_post_init``
     - 0x3_0000, 0, 0xF_0000
     - second start of taps ``P-1``, ``P-2`` and ``P+1``, stored as
       FFE_MAIN_INIT is

The records give ``collapse_restarts`` and ``second_start`` per pair,
``collapse_jumps`` per start-up and ``checkpoints``, the SNR of every pair
from ``A_mse`` at 0, 8,192, 16,384, 32,768, 49,152 and 65,536 cycles into the
first step 14.

The model also takes the line channels of ``bgt_channel.py --kind line``,
with their ADC noise added after the gain, and a point of ``--points`` can
give the partner's delay as a seventh field. The reported leader start after
a follower start at 0 m (``closed_eye_restart_0m_leader``) was run on a line
channel made as ``line_restart_0m_leader`` but with the pair phases at which
the block samples at the second start (``--pair-phases=0.143,0.506,0.424,0.359``,
AFE phase 0, partner 14,000 cycles after TRAINING). Without the rule the model
reproduces the fault. Pair 1 stays near 7 dB, pair 2 settles near 17 dB,
pairs 0 and 3 reach 42 and 23 dB, and no OK comes within 150,000 cycles. With
the pair phases of the Makefile rule (0.34, 0.51, 0.42 and 0.05) it fails in
the same way, with pair 1 near 7 dB and pair 2 near 17.5 dB. With the rule
both reach OK, at 260,138 and 261,550 symbols, and the second makes no
decision error in DATA (the first was run with the grid and passed as well).

The candidates were run on the 48 leaders at 0 and 50 m (``--roles leader
--lengths 0,50 --phases 4``) with the reported point added, in one batch of
49 or two of 25 and 24. The row without a restart is a run of two batches of
24 without the reported point, which was run on its own. Because the points
of a batch share one random stream, a point that no rule touches can still
change its start-up time slightly from run to run. The rows are in the order
of the runs. The second
start of the first two restart rows is tap ``P-1`` at 1.0 alone, and of the
others tap ``P-1`` at 0.75 with tap ``P+1`` at -0.25.

.. list-table:: Leaders at 0 and 50 m with the collapse restart
   :header-rows: 1

   * - Restart
     - Passing of 48
     - Reported point
   * - none
     - 29
     - fails
   * - not good for 16,384 cycles, no jump
     - 31
     - fails
   * - not good for 16,384 cycles, jump to step 12
     - 34
     - fails
   * - the same with the second start changed
     - 36
     - fails
   * - the same, jump to step 13
     - 33
     - fails
   * - not good for 16,384 cycles, jump to step 12, trim from the other pairs
     - 36
     - fails
   * - the same, not good for 8,192 cycles
     - 36
     - fails
   * - failing for 8,192 cycles, jump to step 12, trim at GAIN_INIT
     - 39
     - fails
   * - failing for 8,192 or not good for 24,576 cycles
     - 40
     - OK at 244,662 symbols
   * - failing for 8,192 or not good for 32,768 cycles (default)
     - 40
     - OK at 260,138 symbols
   * - failing for 8,192 or not good for 49,152 cycles
     - 40
     - OK at 293,560 symbols
   * - failing for 4,096 or not good for 32,768 cycles
     - 40
     - OK at 252,428 symbols
   * - failing for 16,384 or not good for 32,768 cycles
     - 37
     - fails

The holds sit in the middle of the range that the grid gives. Most collapsed
pairs are at 6 to 7 dB when step 14 starts and stay there, so a failing hold
of 4,096 or 8,192 cycles finds them. With 16,384 cycles three start-ups fail
that needed two or three restarts with 8,192. The grid does not tell 4,096
from 8,192, and the longer one is taken so that a pair still rising through
10 dB early in the step is not restarted. A pair that is still converging is
mostly at 9 to 15 dB when step 14 starts, and some of them, pair 3 of the
reported point among them, reach 18 dB only 16,000 to 32,000 cycles into the
step. A not-good hold of 16,384 cycles or less restarts them and loses the
start-up, while 24,576 to 49,152 cycles pass the same 40 points and the
reported one, the longest only 6,000 symbols inside the target.

The jump to step 12 matters, because a pair that restarts in step 14 acquires
at the tracking shifts and mostly falls back into the same state. Step 12 also
adapts the cancellers from the residual at shift 10, which in a traced 50 m
start-up took the other pairs from about 27 dB down to 14 dB for its 8,192
cycles, after which they recovered in step 13. Jumping to step 13 instead
skips the acquisition of the DFE and the gain trim with the FFE held, and
fewer restarted pairs open.

The default was run again with a second stimulus seed (``--seed 2``) and on
the 24 leaders at 100 m (``--lengths 100``, stimulus seed 1), each against
the same run without the rule.

.. list-table:: Leaders with and without the default restart
   :header-rows: 1

   * - Start-ups
     - Stimulus seed 1, without and with
     - Stimulus seed 2, without and with
   * - 0 m, nominal
     - 9 and 12 of 12
     - 9 and 11 of 12
   * - 0 m, near full scale
     - 10 and 12 of 12
     - 10 and 12 of 12
   * - 50 m, nominal
     - 3 and 5 of 12
     - 2 and 4 of 12
   * - 50 m, near full scale
     - 7 and 11 of 12
     - 8 and 11 of 12
   * - 100 m, nominal
     - 0 and 0 of 12
     - not run
   * - 100 m, near full scale
     - 2 and 5 of 12
     - not run

One start-up at 0 and 50 m that passed without the rule fails with it (50 m,
nominal, channel seed 2, phase 0, stimulus seed 1). Its pair 3 settled slowly
to 21 dB without the rule, and the rule restarts it. The 50 m nominal
start-ups that still fail restart their collapsed pairs with both starts
until the limit, and each jump takes the other pairs down again. At 100 m
nominal every start-up still fails, and the repeated jumps leave more pairs
near 6 dB at the limit than without the rule. A maxwait expiry then trains
the port again from the initial values.

A start chosen once per pair was measured as well. The model keeps an
average ``A_pre`` of the decision times the sample before the main tap's
(shift 8, as ``A_pol``) and notes ``A_pre / A_pol`` at the ends of steps 11
and 12, before the FFE adapts. A pair whose largest sample follows a large
one should show a large ratio. At the end of step 11 the 24 pairs that are
below 10 dB when step 14 starts (in the default run) give 0.32 to 0.49, while
87 of the other 168 give 0.32 or more. At the end of step 12 both groups
spread over -0.12 to 0.38. No threshold separates them, because the
decisions of these steps do not yet follow the partner, so this start choice
was not run on the grid. A schedule change that keeps the taps beside the
main tap from forming a difference filter was not run either.

The runs above used a form of the rule that acts whatever the status, counts
every pair and restarts the firing pair's failing run (design review cases 59
and 60). The specified rule needs the status NOT_OK, counts only the pairs in
STATUS_PAIRS and keeps the firing pair's failing run, and the cycle model has
that form. It was run on the 48 leaders at 0 and 50 m in two batches of 24
(``--roles leader --lengths 0,50 --phases 4 --batch 24 --jobs 2``), on the 24
leaders at 100 m in one batch (``--lengths 100 --batch 24 --jobs 1``) and on
the reported point alone.

.. list-table:: Leaders with the specified rule
   :header-rows: 1

   * - Start-ups
     - Passing
     - Without the rule
   * - 0 and 50 m
     - 37 of 48
     - 29 of 48
   * - 100 m
     - 5 of 24
     - 2 of 24
   * - reported point
     - OK at 261,470 symbols
     - fails

The same 48 start-ups run with a copy of the model whose rule did not need
the status NOT_OK gave the same 37 passes with the same OK times, so the
three fewer passes than in the table above come from the different batches,
whose points share one random stream, and not from the status condition. Of
the 11 failures, 9 are 50 m nominal start-ups, one is at 0 m nominal (channel
seed 3, phase 64) and one is a 50 m start-up near full scale that enters DATA
with 8 wrong decisions on pair 2.

The follower grid was not run with the specified rule, because it acts only
in the leader's TRAINING. Four followers at 0 and 50 m, one batch each (0 m
nominal at +150 ppm, 50 m near full scale at -150 ppm, 50 m nominal at
+150 ppm and 0 m near full scale at -150 ppm), gave identical records with
and without it.

Register, reset and rule tests
------------------------------

.. list-table:: Register, reset and rule tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``reg_map``
     - reset value and access type of every register, fields that read as
       zero, every unmapped address refused, partial strobes, back-to-back and
       waited transfers, and FFE_MAIN_INIT, FFE_ALT_PRE_INIT and
       FFE_ALT_POST_INIT written at and beyond both ends of the FFE range
   * - ``reg_header``
     - offsets, fields and reset values taken from ``include/bgt_regs.h`` (the
       header is compiled as C99 and evaluated by ``bgt_regs_table.py``) and
       checked over APB. The header must also give a field macro for
       STEP_CTRL.COLLAPSE and for both holds of COLLAPSE_HOLD
   * - ``counter_events``
     - every new counter driven by its own event and read, a clear meeting an
       event in one cycle
   * - ``ffe_saturation``
     - every FFE tap at 1.0 and a constant ADC sample of +256 and then -256, so
       that the gain trim sets each pair's FFE output to exactly 32767, 32768,
       32766 or 32769 and then -32767, -32768, -32769 or -40000: CNT_FFE_SAT
       counts every symbol past a rail and none at or inside it
   * - ``reset_roles``
     - reset in mid-cycle for both roles, the outputs in reset, a transfer in
       the first cycle after reset
   * - ``phase_illegal``, ``phase_orders``
     - one illegal phase code in DATA changes only its counter; all twelve
       phase changes for both roles, role changing on the same edge
   * - ``freeze_restarts``
     - frozen units survive a cold IDLE restart, RETRAIN and a maxwait expiry
       in TRAINING, unfrozen units take their initial values
   * - ``maxwait``
     - expiries at maxwait intervals in SILENT and TRAINING with no hang, no
       expiry after a replug in DATA
   * - ``overload_burst``
     - a 64-symbol rail burst in DATA: hold-off, one overload counted, no
       update of the pair during the hold-off, no status drop
   * - ``overload_coast``
     - a follower under software control with a rail burst while the timing
       loop acquires and another while it is held: the loop coasts only in
       the first, and the phase of the held loop does not move
   * - ``partner_silent``
     - the partner going silent in DATA drops the status and counts a retrain
   * - ``polarity_negated``
     - the 0 m channel with its ideal coefficients until the status is OK, then
       the FFE, echo and NEXT of pair 2 negated with its DFE kept, so that the
       pair decides the negated partner symbols at the same MSE. POLARITY of
       pair 2 goes negative, and with MSE_FAIL_PAM5 at its top the pair fails on
       it alone and drops the status in DATA. For 600 cycles after that the
       status stays NOT_OK while a monitor of the reference model finds every
       other rule met for more than OK_HOLD cycles in a row, and the
       negated-pair rule does not fire under ADAPT_CTRL.SOFTWARE. Then
       STEP_CTRL 15 adapts nothing, software mode ends and a RETRAIN with every
       unit frozen restarts the averages. The rule must fire exactly FAIL_HOLD
       cycles after ``A_pol`` of pair 2 goes below 0 again, restart its
       ``A_pol`` and ``A_mse``, and leave its FFE, DFE and gain trim at their
       initial values when they are read back
   * - ``windup_restart``
     - a follower in SILENT with the partner silent and TIMING_TARGET
       nonzero, so that ``D`` is ``-TARGET`` and step 1 winds ``I`` to its
       clamp. The coefficients of every unit are loaded while ``I`` is wound
       up. The restart must come exactly WINDUP_HOLD cycles after the
       frequency first stays wound up in the reference model, STATUS.STEP
       must return to SILENT's first step, TIMING_FREQ must read 0 in the
       reads across the restart, every FFE, DFE and gain-trim coefficient
       read must hold its initial value and every echo and NEXT coefficient
       its loaded one, and the gain code, the phase and CNT_MAXWAIT must be
       kept. The same windup held for 5,096 cycles must not restart the
       schedule in software mode, in TRAINING or for the leader
   * - ``windup_retrain``
     - a follower winding ``I`` to its clamp in SILENT as in
       ``windup_restart``, with FREQ_LIMIT 14, TARGET 90 for both symbol sets,
       no pair in TIMING_PAIRS, and every STEP_CTRL entry LAST with ACQUIRE
       and no unit adapting. The gain code is first raised to 63 in IDLE
       under software control. The model's windup run gives the restart cycle
       W, and a RETRAIN write completes in W - 1, so the retrain acts in W as
       well. Every echo, NEXT, FFE, DFE and gain-trim coefficient read must
       hold its initial value, and the model must reinitialize all five units
       in W. TIMING_FREQ must read the clamp in W - 5, 0 up to W + 3 and then
       the ACQUIRE steps from 0, ``PHI`` must show its four updates from
       W - 3 to W, and the gain code must stay at 63
   * - ``windup_maxwait``
     - the same windup with a TIMERS write that completes in W - 1 and lowers
       MAXWAIT to the count of the model's maxwait timer in W, rounded down
       to units of 256 cycles, so that the timer expires in W. The timer starts on
       the entry to SILENT and ``I`` is wound a few cycles later, so no fixed
       MAXWAIT expires in W. The echo and NEXT coefficients must keep their
       loaded values, the FFE, DFE and gain trim must be reinitialized, and
       CNT_MAXWAIT and STICKY.MAXWAIT must show one expiry
   * - ``collapse_restart``
     - a leader in TRAINING with the PAM5 slicer forced, MSE_SHIFT 6 and
       steps that adapt nothing: step 8 for 512 cycles, then steps 9 and 10
       (LAST) with COLLAPSE. COLLAPSE_STEP is 10, FAILING 2,048,
       FFE_ALT_PRE_INIT 0.6875 and FFE_ALT_POST_INIT -0.1875. Three pairs
       carry the LEVELS signal at unity gain and are good from step 9 on. The
       fourth, drawn from the seed, carries zeros, so it fails on ``A_sig``
       whatever its FFE start. Markers below the used LSB are loaded into FFE
       taps 0, ``P-1`` and ``P+1``, DFE tap 0 and the gain trim of every pair.
       The rule must fire for that pair alone exactly FAILING cycles after
       step 9 starts, STATUS.STEP must read 9 up to that cycle and 10 after
       it, and the pair must read the second start (``P-1`` and ``P+1`` at
       the two registers, the main tap at FFE_MAIN_INIT, the other FFE and
       DFE taps 0, the gain trim at GAIN_INIT) while the other pairs keep
       their markers. With SLOW at 2,048 and FAILING at 65,535 the second
       firing comes 2,048 cycles later, MSE of the pair must read below its
       maximum in the cycle before it and the maximum in the cycle after it,
       and the pair must be back at the first start. COLLAPSE_START must
       show the start bits after each firing. The rule must not fire in
       2,560 cycles of software mode, nor in 2,560 cycles with FREEZE.FFE
       set, and every marker must still read back after them. A RETRAIN
       write that completes in the cycle before the third firing must win,
       with STATUS.STEP at the leader's first TRAINING step, COLLAPSE_START 0
       and the pair at the first start. The silent pair then takes the LEVELS
       signal, the status goes OK in step 9 with OK_HOLD 256, and
       MSE_OK_PAM5 is written to 0 so that no pair is good and none is
       failing. The rule must not fire in the next 2,560 cycles, and the
       status must stay OK. Last, a follower in step 9 must not fire
   * - ``holdoff_pause``
     - the same link with every unit frozen, OK_HOLD 1024 and a RETRAIN, then
       four isolated rail samples on pair 2 during the hold. The good run
       pauses for the 15 held-off cycles of each, and the status must go OK in
       exactly the cycle given by the start of the run in the reference model,
       OK_HOLD and the hold-offs of the rail samples seen at the ADC port
   * - ``sustained_overload``
     - leader in DATA at 0 m with the partner's signal at 32 times its level:
       30 episodes of 200 cycles, then a run without a break. A monitor of the
       ADC port predicts the hold-offs, the overloaded rule, the rail steps, the
       gain code and the compensations. CNT_OVERLOAD, CNT_RAIL_STEP and the gain
       code must match it. The status must stay OK through the episodes and
       drop in exactly the cycle that the overloaded rule gives in the run
       without a break. Coefficients of pair 0 read twice in one hold-off must
       not change, except the gain trim by its compensations
   * - ``drift_echo``, ``drift_next``, ``drift_ffe``, ``drift_dfe``,
       ``drift_gain``
     - one unit adapting alone at its finest usable step with a zero-mean
       error independent of the regressor; every coefficient equals the sum
       of its updates and stays within the drift bound of the specification

MSE gate tests
--------------

Each gate test runs a follower in DATA under a schedule step with GATE and LAST
set, the timing loop held and the gain loop off, and reads coefficients of every
pair over APB to see which units adapt. The scoreboard checks each of these
reads against the reference model, so the cycle in which a pair is gated is
checked bit for bit, and the test checks which units moved against the rule of
the specification.

Except in ``gate_change``, the ADC port carries the levels -256 and +256 plus a
constant offset of 3 to 6 LSB per pair, the gain trim is at 1.0 and MSE_SHIFT is
4. The slicer error is then exactly the offset in every symbol, so a pair that
does not adapt holds ``A_mse`` at exactly ``offset**2 * 256``, and you can write
that value to MSE_GATE. No unit can remove the offset, so a pair that adapts
keeps moving every unit instead of settling. A unit counts as moved when one of
its probed coefficients (echo and NEXT taps 0 and 1, FFE taps 2, 3, 5 and 6,
DFE taps 1 to 3 and the gain trim) differs from its first read at either of two
later reads, 150 and 300 cycles on. The second read keeps a random walk that is
back at its start from counting as held. A monitor takes from the reference
model the cycles in which each pair was gated and, among them, the cycles in
which its ``A_mse`` equalled MSE_GATE.

.. list-table:: MSE gate tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``gate_equal``
     - MSE_GATE written with the ``A_mse`` of the pair with offset 5: that pair
       and the pair above it keep their FFE, DFE and gain trim while the pairs
       below adapt, and the tied pair's ``A_mse`` stays at MSE_GATE. MSE_GATE
       one higher opens the tied pair
   * - ``gate_zero``
     - MSE_GATE = 0 holds the FFE, DFE and gain trim of every pair while echo
       and NEXT adapt
   * - ``gate_max``
     - all ones written to MSE_GATE read back as 0x7FFF_FFFF and open every
       pair in DATA. In the follower's TRAINING, 64 RETRAIN writes restart
       ``A_mse`` at its maximum, and every pair is gated in exactly the 64
       cycles that hold it and keeps its gain trim over the restarts
   * - ``gate_software``
     - with MSE_GATE = 0 and GATE in the running step, ADAPT_CTRL.SOFTWARE lets
       the FFE, DFE and gain trim of every pair adapt while STATUS.STEP stays at
       the step, and clearing it gates them again
   * - ``gate_freeze``
     - with the gate open a frozen FFE holds while the DFE and gain trim adapt,
       FREEZE.GLOBAL holds every unit, and with the gate closed a frozen echo
       canceller holds while NEXT adapts
   * - ``gate_holdoff``
     - a 100-cycle rail burst on one pair with the gate open, then with it
       closed: no probed coefficient of the pair and not its ``A_mse`` changes
       in the hold-off while the next pair adapts, the pair adapts again after
       it, and CNT_OVERLOAD counts both bursts
   * - ``gate_change``
     - the 0 m channel with its ideal coefficients: MSE_GATE changed in the
       running step between 0 and its maximum closes and opens the FFE, DFE and
       gain trim of every pair, then 200 rewrites a few cycles apart set it to
       0, the maximum, a random value or within one of a pair's ``A_mse``

``A_mse`` = 0 with MSE_GATE = 0 is not run, because a pair reaches it only with
a zero error, and then no update moves a coefficient whether the pair is gated
or not. On the channel of ``gate_change`` the average changes with the noise in
every cycle, and the seeded run hit no cycle with ``A_mse`` equal to MSE_GATE,
so only ``gate_equal`` and ``gate_max`` cover that case. With a variant of the
reference model that gates only above MSE_GATE, those two tests failed on
mismatches of the soft symbols and the coefficient reads, and the other five
passed.

Unit testbenches
----------------

``dv/unit/dfe`` checks ``bgt_dfe_slicer`` against a serial DFE with random and
directed cases: every tap at its range limits, runs of each level, saturation
at both rails, both symbol sets and switches between them, exact threshold
ties, loads in traffic, reset in mid-traffic, and DFE adaptation with every
step shift, clamps at both limits, loads meeting updates and enable toggling.

``dv/unit/timing`` checks ``bgt_timing`` every cycle against a serial loop
written from the specification: the command, ``PHI``, ``I`` and the four
events, with random residuals, decisions, first DFE taps and FFE taps 3 and
5, modes, reinitializations and loads, wraps in both directions that land
exactly on a code boundary, ``Q`` at both extremes, tap terms of weight 0,
partial weights, ties of ``rnde(I, 8)`` in COAST, both clamps of ``I`` at
random limits, limit 0, a limit lowered under ``|I|``, and reset in traffic.
Five tests aim at the two detector registers: short ACQUIRE and TRACK bursts
after HOLD and COAST (``mode_entries``), a reinitialization or a reset after
lock with a nonzero TARGET, after which the two updates must use ``D = 0``
(``cleared_pipeline``), SCALE, TARGET and the symbol set changed in the cycle
that forms ``D`` (``settings_change``), AFE loads on a running loop and on
cleared registers (``load_pipeline``), and TIMING_PAIRS changed in traffic
(``mask_change``). Two tests aim at the windup clear: ``freq_clear_directed``
checks ``I``, ``PHI`` and the clamp flag after a clear in every mode, with a
reinitialization and with an AFE load in the same cycle, against values
worked out from the specification, and ``freq_clear_random`` drives about 800
clears in traffic.

Coverage
--------

The testbench that ``make test`` builds is the covered one, so CI builds it
once. Verilator builds the top-level testbench and both unit testbenches with
``--coverage-line`` and ``--coverage-user``. Each top-level test writes its own
data file in ``BUILD_DIR/top/coverage``, and each unit testbench writes
``coverage.dat`` in its build folder. A failing test ends in ``$fatal``, which
exits without writing the file, so the cover modules register a DPI hook
(``dv/cover/bgt_cover_exit.cpp``) that writes it from Verilator's exit
callbacks. A test killed by the time-out leaves no data. ``COVERAGE=0`` builds
without coverage, and the mutant targets set it.

``make coverage`` merges the data of the last ``make test`` with
``verilator_coverage``, which also writes the annotated sources and an lcov
file to ``BUILD_DIR/coverage``. It then prints the line and branch coverage of
every RTL file, of every unit and in total against the target of 90%, and the
hit count of every cover point. It runs ``make test`` first when there is no
data. It fails when a test of the last run left no data file, when a line of
the merged data cannot be parsed, when a total is below 90%, when a cover point
is missing from the data or was never hit, and when an exclusion no longer
reads the line it was written for.

Lines and branches
~~~~~~~~~~~~~~~~~~

A line is a source line that one of Verilator's line or branch points lists as
its statements. A branch is one arm of a decision, which Verilator counts in two
ways, and both count here:

* its branch points, for both arms of an ``if`` (the implied ``else``
  included) and both sides of ``?:``,
* its line points filed under ``if``, ``elsif``, ``else`` and ``case``, which
  it makes for the arms of some ``if`` chains (the reset arm of a flop, for
  example) and for every case item, ``default`` included.

Both figures are taken over every instance and both kinds of testbench. A line
or branch is hit when any instance reached it in any test, so a line reached in
pair 0 alone counts as covered. The testbenches, the model and the cover modules
get no line points (``dv/coverage/bgt_coverage.vlt``).

``dv/coverage/exclusions.txt`` lists every excluded file or line range with the
text of its first line and the reason. Only code that cannot be reached by
design is excluded. The bound checkers are excluded as a whole, because they
hold assertions and are not synthesized.

Cover points
~~~~~~~~~~~~

The cover modules in ``dv/cover`` are bound to the RTL units and have their
own file lists (``bgt_cover.f`` for the top level, ``bgt_cover_dfe.f`` and
``bgt_cover_timing.f`` for the unit testbenches). Hits are added up over the
instances and the testbenches. Every point must be hit at least once.

.. list-table:: Cover points
   :header-rows: 1

   * - Module, bound to
     - Cover points
     - Event
   * - ``bgt_ffe_cover``, ``bgt_ffe``
     - ``ffe_sat_high``, ``ffe_sat_low``
     - FFE output saturated at the upper and at the lower rail
   * - ``bgt_ffe_cover``
     - ``ffe_clamp``
     - an FFE or gain-trim update clamped
   * - ``bgt_dfe_cover``, ``bgt_dfe_slicer``
     - ``sum_sat_high``, ``sum_sat_low``
     - canceller sum ``y`` saturated at the upper and at the lower rail
   * - ``bgt_dfe_cover``
     - ``dfe_clamp``
     - a DFE update clamped
   * - ``bgt_dfe_cover``
     - ``training_set``, ``pam5_set``
     - slicer on the training and on the PAM5 symbol set
   * - ``bgt_pair_cover``, ``bgt_pair``
     - ``echo_clamp``, ``next_clamp``
     - an echo or NEXT update clamped
   * - ``bgt_pair_cover``
     - ``illegal_tx_code``
     - an illegal TX code replaced by 0
   * - ``bgt_pair_cover``
     - ``deskew_cg.delay.value[0]`` to ``[8]``
     - every deskew value
   * - ``bgt_bank_cover``, ``bgt_coef_bank`` and ``bgt_cancel_bank``
     - ``load_clamp``
     - an APB load clamped to the coefficient range
   * - ``bgt_bank_cover``
     - ``load_with_update``
     - an APB load of a tap in the cycle in which the LMS engine updates it
   * - ``bgt_seq_cover``, ``bgt_seq``
     - ``phase_cg.leader``, ``phase_cg.follower``
     - all twelve phase changes for each role
   * - ``bgt_seq_cover``
     - ``step_cg.started.step[0]`` to ``[15]``
     - every schedule step started
   * - ``bgt_seq_cover``
     - ``step_cg.follower_silent``, ``follower_training``, ``leader_training``
     - every step of the reset schedule followed by the next one in the same
       phase (0 to 2, 3 to 7 and 8 to 14)
   * - ``bgt_seq_cover``
     - ``status_ok``, ``status_not_ok``
     - Loc_rcvr_status going OK and going NOT_OK
   * - ``bgt_seq_cover``
     - ``maxwait_expiry``, ``windup_restart``, ``retrain_command``,
       ``retrain_counted``
     - a maxwait expiry, a windup restart, a RETRAIN write and a counted
       retrain
   * - ``bgt_seq_cover``
     - ``holdoff_start``, ``overload_counted``
     - an overload hold-off starting and an overload counted
   * - ``bgt_seq_cover``
     - ``agc_mode_cg.mode``
     - every gain loop mode
   * - ``bgt_timing_cover``, ``bgt_timing``
     - ``timing_mode_cg.mode``
     - every timing loop mode
   * - ``bgt_timing_cover``
     - ``wrap_phase_forward``, ``wrap_phase_backward``
     - ``PHI`` wrapping forward and backward through 0
   * - ``bgt_timing_cover``
     - ``wrap_exact_forward``, ``wrap_exact_backward``
     - a forward wrap that lands on exactly 0 and a backward wrap that leaves
       exactly 0, at the boundary of the clock cycle
   * - ``bgt_timing_cover``
     - ``slip_forward``, ``slip_backward``, ``command_limit``,
       ``frequency_clamp``
     - command slips both ways, a command limit and a frequency clamp
   * - ``bgt_regs_cover``, ``bgt_apb_regs``
     - ``error_unmapped_read``, ``error_unmapped_write``,
       ``error_read_only_write``, ``error_partial_strobe``,
       ``error_coef_address``
     - each PSLVERR case: an unmapped read and write, a write to a read-only
       register, a write with a strobe bit low and READ or LOAD with an
       invalid COEF_ADDR
   * - ``bgt_regs_cover``
     - ``wait_coef_rdata``, ``wait_coef_command``
     - a COEF_RDATA read and a COEF_CMD write held while BUSY

Cost of coverage
~~~~~~~~~~~~~~~~

Both top-level testbenches below were built at the same time with 2 build jobs
each, on a machine that ran a load of 23 to 28 on 8 cores, so the wall times
say little. The build is dominated by the object that holds the test tasks
(``Vbgt_tb_top___024root__0.cpp``), which has no coverage points, and its
compile time did not change. Verilator's own conversion took four times longer.
The six tests were run side by side on the two builds, one job each, with the
same channel files.

.. list-table:: Cost of the covered build
   :header-rows: 1

   * - Build or run
     - Without coverage
     - With coverage
   * - Top-level testbench build, wall time
     - 3,738 s
     - 3,155 s
   * - Compile of the test-task object, compiler CPU time
     - 15.1 min
     - 14.4 min
   * - Verilator conversion, wall time
     - 63 s
     - 252 s
   * - Generated C++
     - 116 files, 80.4 MB
     - 198 files, 101.7 MB
   * - ``ideal_0m``, ``snr_50m``, ``echo_cancel_0m``, ``coef_access``,
       ``reg_map``, ``drift_echo``
     - 272 s
     - 317 s (16% more, 10% to 27% per test)

The whole covered suite took 8,297 s of test time on 3 test jobs (2,822 s of
``make test`` wall time) under the same load. The 64 tests that
``dv/tests/bgt_test_times.txt`` also lists took 5,912 s, against 3,085 s there
on a less loaded machine, so most of that difference is load.

Coverage results
~~~~~~~~~~~~~~~~

The figures below come from the ``make coverage`` stage of the last
clean-clone ``.ci/run`` of the current design, in which every test wrote its
data, every cover point was hit and ``make coverage`` passed all 121 of its
checks.

.. list-table:: Coverage per unit (``make coverage``)
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``agc``
     - 80 of 80
     - 36 of 37
   * - ``common``
     - 44 of 44
     - 18 of 18
   * - ``dfe``
     - 108 of 118
     - 35 of 45
   * - ``echo``
     - 54 of 61
     - 20 of 25
   * - ``ffe``
     - 127 of 130
     - 41 of 41
   * - ``regs``
     - 388 of 390
     - 224 of 225
   * - ``seq``
     - 184 of 184
     - 83 of 86
   * - ``timing``
     - 157 of 159
     - 53 of 57
   * - ``top``
     - 54 of 54
     - 17 of 17
   * - ``txhist``
     - 27 of 32
     - 6 of 11
   * - Total
     - 1,223 of 1,252 (97.7%)
     - 533 of 562 (94.8%)

Of the 29 missed branches, 22 are arms that end in a ``return`` in the
functions of ``bgt_dfe_lms``, ``bgt_dfe_slicer``, ``bgt_cancel_lms``,
``bgt_timing`` and ``bgt_tx_history``. The tests run those functions, but
Verilator 5.052 never counts such an arm (a small case with a ``return`` in each arm
reads 0 in every arm), so they stay in the figures as missed. Four more
are the hold of a saturating counter at its maximum: the AGC rail run, the
step timer and the minwait and maxwait timers. Two are the implicit else of
the timing detector's two registers, whose load enable is always set, so they
cannot be reached, and one is a 16-bit event counter stopping at its maximum,
which no test drives that far. Nothing but the checkers is
excluded.

Formal proofs
-------------

The SymbiYosys proofs in ``dv/formal`` cover what simulation misses most
easily: ordering, symbols lost or repeated, wraps that must be counted once,
and progress within a bound. Each proof has a harness that instantiates the
unit with free inputs, starts every trace in reset and lets reset assert again
at any time. The properties are immediate assertions in the harness, and each
has a concurrent twin in the unit's bound checker, so it is also checked in
every simulation that builds that checker.

You run every proof with ``make formal``. It runs two at a time, gives each
150 s, and prints one PASS or FAIL line per proof with its engine and time.
A proof passes only when its log ends in ``DONE (PASS)`` with the line of its
method (``successful proof by k-induction``). A missing tool, a time-out, an
undecided induction or a log without that line is a failure. The whole run
takes under a minute on two cores.

Every proof is unbounded. The depth below is the induction depth, and the base
case covers the same number of cycles from reset.

.. list-table:: Formal proofs
   :header-rows: 1

   * - Proof
     - Property
     - Checker twin
     - Engine, depth
     - Size and assumptions
   * - ``deskew mapping``
     - every output lane carries the input symbol that the delay held in the
       previous cycle names, across any change of the delay and with odd
       delays. When a delay held for at least ``(r + 1) / 2`` cycles rises by
       ``r``, the last ``r`` symbols sent are sent again.
     - ``a_symbol``, ``a_repeat``
     - smtbmc yices, 10
     - full size, delay 0 to 8 (the register block clamps it)
   * - ``deskew order``
     - with each input symbol labelled with its index, both lanes and
       successive cycles carry consecutive labels while the delay is held,
       and a change from ``k`` to ``k'`` moves the next label by
       ``1 + k - k'``, so every symbol leaves once and in order
     - ``a_symbol``, ``a_repeat``
     - smtbmc yices, 10
     - full size, labels modulo 4096
   * - ``timing_command``
     - the command steps by at most one code, up when the gap to ``PHI`` is 1
       to 64 and down when it is 65 to 127, and the limit event follows the
       gap. Each slip event matches a wrap of the command, and the command
       unwrapped by the counted slips equals the command stepped one code at
       a time. While ``PHI`` is held, the distance to it falls by one code in
       every cycle, so the command reaches it within 64 cycles.
     - ``a_command_step``, ``a_command_up``, ``a_command_down``,
       ``a_slip_forward``, ``a_slip_backward``, ``a_limit_event``,
       ``a_slip_turns``, ``a_settle``
     - smtbmc yices, 3
     - full fraction width, ``PHI`` cut loose from the loop (any value in any
       cycle)
   * - ``regs_counter lanes``, ``regs_counter single``
     - the count equals the number of events since the last clear, the
       clearing cycle included, stopped at 65535. It never falls without a
       clear and holds 65535 until a clear.
     - ``a_count_step``, ``a_no_wrap``, ``a_clear_keeps_events``,
       ``a_saturate``
     - smtbmc yices, 2
     - 16 bits, two events and one event per cycle
   * - ``apb``
     - ``pready`` is low in reset. ``pslverr`` is high only in the last cycle
       of a transfer, and ``prdata`` is zero for writes and failed transfers
       and outside the access phase of a read. A transfer waits only for a
       COEF_RDATA read or a COEF_CMD write while BUSY, and never more than
       two cycles. Out of reset, ``pready`` is high outside the access
       phase. A cycle without a successful write changes no configuration
       output, and no load, retrain or coefficient request follows it.
     - ``a_ready_low_in_reset``, ``a_error_on_completion``,
       ``a_prdata_zero``, ``a_prdata_idle``, ``a_ready_idle``,
       ``a_wait_allowed``, ``a_wait_while_busy``,
       ``a_wait_bound``, ``a_config_stable``, ``a_no_pulse``,
       ``a_request_read``, ``a_request_load``
     - smtbmc yices, 6
     - full register block behind ``bgt_reset_sync``, requester assumed to
       follow the APB4 rules
   * - ``dfe range``
     - every stored DFE tap stays in its range, so every used tap is within
       -8191 to 8191, with loads, reinitializations and LMS updates
     - ``a_stored_range``, ``a_used_rounding``
     - smtbmc yices, 2
     - 5 taps
   * - ``dfe lookahead``
     - soft symbols, decisions, errors, saturation flags and residuals of
       ``bgt_dfe_slicer`` equal those of a serial DFE that decides symbol by
       symbol
     - ``a_soft``, ``a_decision``, ``a_error``, ``a_sat_flag``,
       ``a_residual``
     - smtbmc bitwuzla, 6
     - 5 taps, used taps cut loose within -8191 to 8191 (the range that
       ``dfe range`` proves)

Note the limits of the DFE proof. The serial reference reuses the design's
rounding, saturation and slicer (``bgt_dfe_candidate``), and it forms the terms
that the specification reads in the early cycle one cycle ahead, as the
specification groups the sum. The proof therefore shows the candidate
selection, the chaining of the two symbols and the alignment of taps and
decisions, and the unit testbench and the checker cover the serial sum at full
width.

Gate-level checks
-----------------

Two checks run the netlists of ``make synth`` in Icarus Verilog with the IHP
cell models of the PDK (``sg13g2_stdcell.v`` and ``sg13g2_udp.v``, compiled
with ``-gno-specify``, so every cell has zero delay). The six block netlists
of ``BUILD_DIR/syn`` are compiled together as the whole design, and both
targets stop with a message when one of them is missing. Neither target runs
in CI.

``make gate_sim`` replays one top-level test into the netlist. It builds the
top-level testbench (in ``BUILD_DIR/gate/dv`` unless ``GATE_DV_BUILD`` names
another build) and runs ``GATE_TEST`` (default ``smoke``, seed ``GATE_SEED``
1) with ``+PORT_RECORD=<file>``. The recorder (``dv/tb/bgt_tb_port_record.svh``)
then takes the scoreboard's place. It is the scoreboard with its check
functions extended, so the run and its verdict are unchanged, and it writes
the input ports of every cycle and, for every output bit that the scoreboard
checks in that cycle, the value that the reference model expects. A trace is
only taken from a run that passed. ``dv/gate/bgt_gate_replay.v`` drives the
recorded inputs into ``bgt_top`` one cycle per line, 1 ns after the rising
clock edge, and compares the checked bits of every output at the falling edge,
where the scoreboard samples them. A bit that is X or Z where the model
expects a value is a mismatch. The testbench prints the first 40 mismatches,
a closing count and PASSED or FAILED, and the make rule prints the compile and
run times and the peak memory.

The testbench reaches the block only through its ports, and the AFE, channel
and partner react to the block's outputs. The replay is therefore exact only
while the netlist matches the model, which is all that the check needs,
because any mismatch already fails it. Bits that the scoreboard does not check
(the AFE ports before the first reset, PRDATA in the access phase of a read in
reset) are not compared.

``make gate_reset`` starts the netlist with every net at X, holds ``rst_n``
low for 5 cycles with the clock running and the inputs idle, and releases it.
The checks follow the reset section of the specification.

.. list-table:: Reset check
   :header-rows: 1

   * - Cycles
     - Outputs
     - Required
   * - every cycle in reset
     - PREADY, RX valid, soft symbols, decisions, DAC words, Loc_rcvr_status
     - zero
   * - in reset, from the second clock edge
     - ``dsp_afe_phase``, ``dsp_afe_gain``
     - 0 and 32
   * - 32 cycles after the release
     - every output, the APB response included
     - no X or Z bit

The AFE output registers have no reset, so they are not checked before the
second edge.

Both targets cap the compile and the run at ``GATE_MEMORY_GB`` of virtual
memory, 20 GB by default, because the compile of the whole design (2.1
million cells) peaks near 17 GB. The README gives the result of the last
``make gate_reset`` and the commit of its netlists.

The README also gives the result of the last ``make gate_sim`` of ``smoke``
(seed 1, 233 cycles). Icarus needs about 18 s per cycle of the netlist, so a
longer test is out of reach of one run. The recorder and the replay testbench were
also run against the RTL: the smoke trace replayed into the RTL in Verilator
gave no mismatch, and the same trace with one expected bit inverted gave
exactly one.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one RTL line each,
drawn once with ``shuf`` across the units by ``dv/scripts/bgt_mutants.py``
(half on control lines) and given a fault from a fixed operator list, with the
test that should catch it named before any run. ``make mutants`` runs every
row against its check, ``make mutants_unit`` only the rows caught by a unit
testbench and ``make mutants_top`` only the top-level rows. ``MUTANT_IDS``
(for example ``MUTANT_IDS=4,6``) selects rows, in the order given.

The table is committed before any run. A row leaves it only if it does not
build or its line is gone, and later draws only add rows. A row's test may be
changed to a faster test that kills it, and the fault itself is not changed.
The script looks for the old text at the recorded line, or else at the line of
the file that holds it, nearest to the recorded number if there are several,
and prints where it applied the fault. A build error or a wall-clock time-out
is not a kill. A failure of the testbench's cycle watchdog is.

.. list-table:: Test column of the mutant table
   :header-rows: 1

   * - Form
     - Check
   * - ``unit:NAME``
     - the unit testbench in ``dv/unit/NAME``
   * - ``top:NAME``
     - the top-level test ``NAME`` with its seed from ``bgt_test_list.txt``
   * - ``eqy:MODULE``
     - an eqy proof that ``MODULE`` behaves the same with and without the
       fault, so that no test can catch it. A module of the same name in
       ``dv/mutants`` is read as well, to set parameters as the parent does

Shared builds
~~~~~~~~~~~~~

The rows of one testbench are built once. The script copies the tree and
rewrites each row's line so that the faulty expression is taken when the
plusarg ``+BGT_MUTANT`` equals the row's number, and the original expression
otherwise::

  assign far_end_restart = ((bgt_mutant_pkg::active == 32'd6) ? (seq_sts_far_end_step) : (!seq_sts_far_end_step));

The select is the innermost parenthesised expression around the change, or
else the right-hand side of its assignment or return. The package that reads
the plusarg is placed ahead of ``bgt_pkg`` in the copy. The rewritten copy is
built once, every named test is run on it with no row selected and must pass,
and then each row's test is run with its row selected. Each row therefore runs
its test on exactly its own fault, and the product tree never holds the
select. A row whose line cannot be rewritten this way (a parameter, for
example) is built in a copy of its own, and so is every row if the shared build
fails.

``make mutants`` and ``make mutants_top`` build the top-level copy with the
C++ compiler at ``-O0`` and reuse the channel files of ``make test`` in
``BUILD_DIR/top`` when they are up to date. ccache is not needed.

Build cost
~~~~~~~~~~

The figures below were measured with 2 build jobs and 2 test jobs on a shared
machine that ran about 12 jobs on 8 cores.

.. list-table:: Testbench build and run times
   :header-rows: 1

   * - Build or run
     - Time
   * - Top-level testbench, ``-Os``, empty cache, one row per build
     - 994 s (980 s for a row that changes the model class header)
   * - Top-level testbench, ``-O1``, empty cache
     - more than 22 minutes (stopped)
   * - Top-level testbench, ``-O0``, empty cache
     - 360 s
   * - Shared top-level copy with every row, ``-O0``, empty cache
     - 277 s (285 and 335 s in two other runs)
   * - Top-level tests at ``-O0`` against ``-Os``
     - 4 to 15 times longer (``adapt_each_unit`` 988 s against 106 s)
   * - Timing unit testbench, ``-Os``, one row per build
     - 130 to 143 s
   * - Shared timing unit copy with 5 rows, with the unmutated run
     - 124 s

CI runs ``make mutants``, which covers the rows of both ``make mutants_unit``
and ``make mutants_top``. From an empty build folder, with the channel files of
``make test`` present, those two targets took 134 s and 493 s (291 s of it the
build) in a run with five unit rows, against about 690 s for those five rows
when each was built on its own. The times of ``make mutants`` in the
clean-clone runs of ``.ci/run`` are given under Results below.

At ``-O0`` the build is about three times faster and the tests several times
slower, which pays when the tests are short. Each row's test is therefore the
shortest test that kills it, found by running the short tests against each row
on the shared binary.

Results
~~~~~~~

The rows below were run on the current design with ``make mutants``. Every
named test passed on the shared copy with no row selected.

.. list-table:: Mutant results
   :header-rows: 1

   * - Row
     - File
     - Check
     - Other check on this design
     - Outcome
     - Test or proof time
   * - 1
     - ``bgt_top.sv``
     - ``smoke``
     -
     - killed
     - 0 s
   * - 2
     - ``bgt_regs_counter.sv``
     - ``smoke``
     - ``counter_timing``, killed
     - killed
     - 1 s
   * - 3
     - ``bgt_coef_bank.sv``
     - ``apb_rules``
     - ``coef_access``, killed
     - killed
     - 4 s
   * - 4
     - ``bgt_apb_regs.sv``
     - ``apb_rules``
     -
     - killed
     - 1 s
   * - 5
     - ``bgt_timing.sv``
     - timing unit testbench
     -
     - killed
     - 0 s
   * - 6
     - ``bgt_seq_status.sv``
     - ``adapt_clamps``
     - ``partner_silent``, killed
     - killed
     - 9 s
   * - 7
     - ``bgt_regs_config.sv``
     - eqy at ``bgt_regs_config``
     -
     - equivalent
     - 46 s
   * - 8
     - ``bgt_timing.sv``
     - timing unit testbench
     -
     - killed
     - 0 s
   * - 9
     - ``bgt_agc.sv``
     - ``reg_map``
     - ``counter_events``, killed
     - killed
     - 19 s
   * - 10
     - ``bgt_seq.sv``
     - ``overload_coast``
     -
     - killed
     - 4 s
   * - 11
     - ``bgt_seq.sv``
     - ``illegal_codes``
     - ``freeze_restarts``, killed
     - killed
     - 2 s
   * - 12
     - ``bgt_regs_decode.sv``
     - ``illegal_codes``
     -
     - killed
     - 9 s
   * - 13
     - ``bgt_timing.sv``
     - timing unit testbench
     -
     - killed
     - 0 s
   * - 14
     - ``bgt_ffe.sv``
     - ``ffe_saturation``
     - ``full_scale_0m``, survived
     - killed
     - 4 s
   * - 15
     - ``bgt_seq_status.sv``
     - ``illegal_codes``
     - ``maxwait``, killed
     - killed
     - 1 s
   * - 16
     - ``bgt_ffe.sv``
     - ``ffe_saturation``
     - ``full_scale_0m``, survived
     - killed
     - 5 s
   * - 17
     - ``bgt_timing.sv``
     - timing unit testbench
     -
     - killed
     - 0 s
   * - 18
     - ``bgt_round_even.sv``
     - ``adapt_clamps``
     - ``adapt_each_unit``, stopped after about 6 minutes of its 16 without a failure
     - killed
     - 7 s
   * - 19
     - ``bgt_ffe_update.sv``
     - ``adapt_clamps``
     -
     - killed
     - 4 s
   * - 20
     - ``bgt_dfe_lms.sv``
     - ``adapt_clamps``
     -
     - killed
     - 14 s
   * - 21
     - ``bgt_regs_coef_access.sv``
     - ``apb_rules``
     - ``coef_access``, killed
     - killed
     - 2 s
   * - 22
     - ``bgt_regs_config.sv``
     - ``reg_map``
     -
     - killed
     - 8 s
   * - 23
     - ``bgt_seq.sv``
     - ``illegal_codes``
     - ``freeze_restarts``, killed
     - killed
     - 1 s
   * - 24
     - ``bgt_ffe.sv``
     - ``ffe_saturation``
     - ``full_scale_0m``, survived
     - killed
     - 4 s
   * - 25
     - ``bgt_timing.sv``
     - timing unit testbench
     -
     - killed
     - 0 s
   * - 26
     - ``bgt_agc.sv``
     - ``maxwait``
     - ``partner_silent``, stopped before its end
     - killed
     - 19 s
   * - 27
     - ``bgt_seq_average.sv``
     - eqy at ``bgt_seq_average_set``
     - waived
     - equivalent
     - 49 s
   * - 28
     - ``bgt_round_even.sv``
     - ``adapt_clamps``
     - ``reg_map``, survived, because the gain-step compensation does not use
       ``bgt_round_even``
     - killed
     - 1 s
   * - 30
     - ``bgt_regs_config.sv``
     - ``reg_map``
     -
     - killed
     - 8 s
   * - 31
     - ``bgt_timing.sv``
     - ``unit:timing``
     -
     - killed
     - 67 s build share

The README gives the time and outcome of ``make mutants`` in the last
clean-clone ``.ci/run``. Row 28 survives ``reg_map``, because the gain-step
compensation does not use ``bgt_round_even``, so its check is
``adapt_clamps``, which kills it.
Another run of ``make mutants``, on a table with 23 top-level rows (row 29
among them), took 686 s: 124 s for the timing unit rows, 95 s for the two eqy
proofs and 467 s for the top-level rows (277 s build, about 90 s for the eight
named tests with no row selected, about 85 s for the 23 rows, on 2 test jobs).
The table has 22 top-level rows. The top-level test times are at ``-O0``. The
other check column gives a test that was also run against the row on the same
design and shared binary. Row 18 was not left to finish ``adapt_each_unit``,
which takes about 16 minutes at ``-O0``, so that check says nothing about it.

Rows 14, 16 and 24 survived ``full_scale_0m``, which reads no saturation
counter. Row 14 also sets the FFE saturation flag at exactly 32767, row 16
drops it at the lower rail and row 24 at the upper rail. ``ffe_saturation``
targets them and catches all three.

Row 7 turns ``>`` into ``>=`` in the clamp of the FFE main-tap initial value,
and a written value equal to ``FFE_COEF_MAX`` is then clamped to the same
value, so the row cannot be caught. eqy proves ``bgt_regs_config`` equivalent
with and without it.

Row 27 changes only the printed argument of an elaboration-time ``$error`` in a
generate branch whose condition is false for every instance. eqy proves
``bgt_seq_average_set`` (``dv/mutants``), which instantiates the three
averages with the parameters of ``bgt_seq``, equivalent with and without it.
The other check column reads waived, because an eqy run at ``bgt_seq``
(19,080 partitions) did not finish.

Row 29 is not in the table, because its line is gone from the gain-step
compensation. Row 31 comes from a separate draw of one datapath row
(``bgt_mutants.py draw --count 1 --seed 2``). It turns the arithmetic shift in
the timing loop's step rounding into a logical one.

Row 10 makes the follower's timing loop coast when it is held and not when it
acquires, in a hold-off. ``overload_coast`` targets it and catches it with a
phase port mismatch against the model.
