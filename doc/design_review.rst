Design review
=============

The table holds every failing case found in the architecture and its
specification, with its severity, the fix in the specification or the reason
for none, and the test or run that covers it. The tests are described in the
test plan. A test listed in ``dv/tests/known_failures.txt`` is called a listed
known failure here, and it covers no case.

.. list-table:: Findings
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Loc_rcvr_status was evaluated only in the joint and data phases, but PHY
       control leaves the follower's silent phase only on OK, so start-up hung
       for both roles.
     - high
     - Phase codes follow the PHY control states (IDLE, SILENT, TRAINING,
       DATA), status is evaluated in SILENT, TRAINING and DATA, and the fail
       path is held during the follower's blind echo step.
     - ``startup_leader_0m``, ``startup_follower_0m`` and
       ``startup_follower_50m`` reach OK under the PHY-control model, and
       ``role_change_full_scale`` takes one link through a leader, a follower
       and a second leader start-up and is not a listed known failure.
       ``startup_follower_100m`` is a listed known failure.
   * - 2
     - PHY control has one TRAINING state, so the leader could not tell when
       the far end started and when to move from echo to equalizer training.
     - high
     - Far-end detection (residual power above a threshold for a hold time)
       advances the leader's TRAINING schedule.
     - ``startup_leader_0m`` and ``startup_leader_50m`` (partner silent for
       2,000 and 12,000 cycles), ``partner_silent``. ``startup_leader_100m``
       (30,000 cycles) is a listed known failure.
   * - 3
     - The leader set its gain on its own echo; at 0 m the partner then clipped
       the ADC on most symbols, every rail hit restarted the hold-off, and the
       gain loop was held off as well, so the port never trained.
     - high
     - The AFE gain loop is never held off, runs again (down only) when the
       second signal appears, steps down on sustained rail hits, and its
       target band leaves room for PAM5 peaks; the gain trim compensates each
       step.
     - The gain loop and its compensation run in every start-up test and in
       ``counter_events`` (rail steps). ``full_scale_0m`` runs 0 m near full
       scale with loaded coefficients, and ``full_scale_startup_leader`` and
       ``full_scale_startup_follower`` start up near full scale.
   * - 4
     - The overload hold-off started at the ADC and ended before the last
       update that a clipped sample corrupts; MSE was not held, so a 64-symbol
       burst could cause a retrain; timing froze instead of coasting.
     - medium
     - The rail flag travels with the sample, the hold-off starts at the slicer
       and lasts FFE span plus DFE span plus the error delay, MSE holds and
       timing coasts.
     - ``overload_burst`` (hold-off bit, no update of the pair during the
       hold-off, one overload counted, no status drop) and the sequencer checker's
       assertion of no enable during a hold-off.
   * - 5
     - maxwait ran from leaving IDLE and was never re-armed, so it either fired
       on every cycle or only once, and each restart wiped learned state.
     - high
     - maxwait runs in SILENT and TRAINING while the status is NOT_OK, counts,
       flags, restarts the schedule with the coefficients it has, and re-arms.
       See also case 16.
     - ``maxwait`` (expiries at maxwait intervals in SILENT and TRAINING, none
       after a replug in DATA).
   * - 6
     - A silent partner looked like a perfect link: the leader's MSE fell and
       its status stayed OK.
     - high
     - Signal presence per pair (an average of ``a**2``) is required for OK
       and its absence drops the status.
     - ``partner_silent``.
   * - 7
     - An asynchronous reset stepped the phase command by many codes, off the
       clock edge, on the follower whose clock it steers.
     - high
     - The AFE slews by at most one code per cycle the shorter way, and the AFE
       outputs come from flops without reset that change only on clock edges.
     - ``reset_roles`` and the AFE model's step check in the start-up tests.
       ``follower_reset_50m`` resets the follower in DATA with every
       interpolator step checked, writes a register in cycle 0 and starts
       again to DATA. ``follower_reset`` is a listed known failure, because
       its start before the reset stalls in step 7 with its stimulus.
   * - 8
     - A role change on the same edge as leaving IDLE was deferred, and a
       one-cycle illegal phase code in DATA cold-reset the port.
     - medium
     - The role is taken in the cycle in which the phase leaves IDLE; illegal
       codes keep the last legal phase and are counted.
     - ``phase_orders`` (role and phase on the same edge), ``phase_illegal``.
       ``role_change_full_scale`` changes the role on the edge that leaves
       IDLE and retrains from leader to follower and back to leader, and it
       is not a listed known failure.
   * - 9
     - The detector mean scales with ``E[a**2]``, so a fixed timing target
       locked at another phase in DATA, and MSE thresholds moved.
     - medium
     - Target, detector scale and thresholds have one value per symbol set.
     - ``data_transition_50m``: the command stays within 1.5 codes of the
       partner's clock over 4,096 cycles after the change to DATA and the
       status stays OK. ``data_transition`` (0 ppm, halved schedule) and
       ``data_transition_full_scale`` (+150 ppm) check the same.
   * - 10
     - With the FFE first, the echo at the canceller starts ``P`` symbols
       earlier and lasts 15 longer; a window fixed at the AFE latency missed
       the precursor part and failed 45 dB at 0 m.
     - high
     - The FFE cursor is a design parameter and the window start is derived
       from it (``AFE_ECHO_LATENCY - FFE_CURSOR``); the specification states
       the covered span.
     - ``echo_cancel_0m`` (ideal loaded coefficients, 45 dB target) and
       ``echo_edge`` (echo ending at the far edge of the window).
   * - 11
     - 14 of 24 coefficient bits left about 2 dB of margin at 0 m, and
       final-gear updates were near one LSB.
     - medium
     - A per-pair output shift keeps the 14 used bits on the echo level, and
       the used bits are rounded.
     - ``echo_cancel_0m`` prints the coefficient-quantization share, and
       ``adapt_residual`` measures the residual echo with adapted
       coefficients. ``adapt_all_0m`` measures it too but is a listed known
       failure (its SNR against the MMSE figure).
   * - 12
     - A 1.5 times SER ratio cannot be resolved without enough errors.
     - medium
     - The 100 m SER run sets its noise so the floating-point SER is
       ``1e-4`` to ``1e-3`` and prints both error counts.
     - ``ser_100m``, with a ratio of 1.11 in the short run of ``make test``
       and 0.99 over 10**6 symbols per pair under ``make -C dv long``.
   * - 13
     - IDLE and the maxwait restart reinitialized frozen coefficients.
     - medium
     - A frozen coefficient changes only by an APB load.
     - ``adapt_freeze``, ``freeze_restarts`` (cold IDLE restart, RETRAIN and a
       maxwait expiry in TRAINING) and the checkers' freeze assertions.
   * - 14
     - The training slicer used -1, 0, +1, but a 1000BASE-T partner trains
       with -2, 0, +2, so the gain trim settled at half scale and PAM5 frames
       were lost with the status OK.
     - high
     - The training symbol set is -2, 0, +2 and the test partner sends those
       levels; ``E[a**2]``-scaled registers are per symbol set.
     - ``training_symbols``: the partner sends -2, 0, +2 and the training
       slicer decides them.
   * - 15
     - The follower kept the OK it earned in SILENT while its own echo was
       still uncancelled in TRAINING, so the leader entered DATA too early.
     - high
     - The follower's status goes NOT_OK on entry to TRAINING and qualifies
       again after echo acquisition; the start-up target is measured there.
     - The drop on entry to TRAINING is built and checked by the sequencer
       checker. ``startup_follower_0m``, ``startup_follower_50m`` and
       ``full_scale_startup_follower`` measure the start-up at the second OK.
       ``startup_follower_100m`` is a listed known failure.
   * - 16
     - A receiver that failed in TRAINING after its first OK was never
       restarted, because maxwait had stopped for good.
     - high
     - maxwait runs whenever the status is NOT_OK in SILENT or TRAINING; on
       expiry in TRAINING the block asks PHY control to return through IDLE
       and reinitializes unfrozen coefficients.
     - ``maxwait`` (expiries in TRAINING reinitialize the unfrozen units,
       ``freeze_restarts``).
   * - 17
     - Repeated clipping every few dozen symbols kept the hold-off running, so
       the MSE froze at its good value and a dead link stayed OK.
     - high
     - Overload that lasts longer than a programmed time (longer than a
       64-symbol burst) counts as a failing pair and drops the status.
     - The overloaded rule is built and checked by the sequencer checker, and
       ``sustained_overload`` predicts the drop from the ADC port and sees it
       in the same cycle.
   * - 18
     - The leader held its cancellers while the gain trim and FFE ahead of them
       adapted, so a trim change left a large echo error and wrong decisions.
     - high
     - Echo and NEXT keep adapting from the residual error while the gain
       trim and DFE acquire, so they follow the changes ahead of them.
     - Step 12 of the reset schedule; ``startup_leader_0m``,
       ``startup_half_gain``.
   * - 19
     - A pair whose ADC clipped froze its averages at good values, so the
       status could go OK with the ADC saturated.
     - medium
     - The good run counter pauses while the hold-off of a counted pair is
       active, so the status cannot go OK on frozen averages (case 50 replaced
       the earlier rule, which held the pair not good), and going NOT_OK wins
       over going OK in one cycle.
     - Sequencer checker (``a_status_rise``, ``a_status_next``,
       ``a_holdoff_no_rise``).
   * - 20
     - A maxwait expiry neither forced NOT_OK nor restarted the run counters,
       so the status could go OK on reinitialized filters.
     - medium
     - An expiry forces NOT_OK and every schedule restart restarts the good and
       failing runs.
     - ``maxwait``, sequencer checker (``a_expiry_not_ok``).
   * - 21
     - RETRAIN in the follower's TRAINING reset the timing loop, whose TRAINING
       steps do not acquire again, so the follower's transmit slid by more than
       a UI.
     - medium
     - RETRAIN keeps the timing loop and the gain code; only a cold IDLE entry
       reinitializes them.
     - ``freeze_restarts``, sequencer checker (``a_timing_reinit``).
   * - 22
     - Rail steps counted samples, so one 64-symbol burst stepped the gain down
       for good in DATA.
     - medium
     - A rail step needs RAIL_LIMIT rail samples in three windows in a row.
     - ``overload_burst`` (no step), ``counter_events`` (a sustained rail
       step).
   * - 23
     - The gain loop stepped while the gain trim was frozen, so the frozen
       cancellers no longer matched the FFE output.
     - medium
     - A frozen gain trim (or FREEZE.GLOBAL) stops every gain step, rail steps
       included.
     - Sequencer and gain-loop checkers (``a_agc_frozen``).
   * - 24
     - Maxwait expired only on equality, so a lowered MAXWAIT waited for the
       counter to wrap, and MAXWAIT = 0 reinitialized every cycle.
     - medium
     - Expiry on at least MAXWAIT * 256, a 24-bit stopping counter, 0 turns
       the timer off.
     - ``maxwait``, sequencer checker (``a_maxwait_expiry``).
   * - 25
     - A restart and a pending gain step met, leaving the gain trim and the
       code out of step.
     - low
     - A load or cold restart discards a step of that cycle and every pending
       compensation.
     - Gain-loop checker, ``dv/model`` smoke cases.
   * - 26
     - STATUS read 0 after reset although GAIN_CODE shows 32.
     - low
     - Reset value 0x2000_0000.
     - ``reg_map``, ``reg_header``.
   * - 27
     - A compensation clamp and two update clamps could count three in one
       cycle.
     - low
     - The compensation clamp counts with the even symbol.
     - ``adapt_clamps``, FFE checker.
   * - 28
     - The lock-point formula held only for four timing pairs and SCALE 16.
     - low
     - The general formula is in the specification.
     - Documentation only.
   * - 29
     - Several rules were ambiguous at the ports: one failing counter or one
       per pair, the compensation during a hold-off, a restart against the
       averages' hold, the AFE write against the loop update, STATUS.STEP in
       IDLE, STICKY at a stopped counter, STATUS_HOLD against a forced drop.
     - low
     - Each is stated in the specification or the interface document.
     - The reference model and the RTL follow the same text; every top-level
       test compares them.
   * - 30
     - PHY control could take the follower's drop on entry to TRAINING as a
       link failure.
     - low
     - The interface states that only a drop in DATA is a link failure.
     - Testbench PHY-control model in ``startup_follower_50m`` and
       ``full_scale_startup_follower``.
   * - 31
     - The averages restarted on entry to DATA, so the status dropped about
       2,000 cycles after every entry to DATA.
     - high
     - The averages restart only on entry to SILENT or TRAINING, at an expiry
       and at RETRAIN.
     - ``startup_leader_0m`` enters DATA and keeps OK.
   * - 32
     - The follower's timing loop has no lock point while the FFE adapts: the
       FFE precursor taps hold the first precursor near zero at every phase,
       so a detector with TARGET 0 keeps the sign of the first postcursor and
       the phase keeps moving.
     - high
     - The detector subtracts the DFE's first taps and adds the FFE taps next
       to the main tap, each weighted by the decisions (cases 35 and 36).
     - ``startup_follower_50m`` and ``full_scale_startup_follower`` lock and
       reach DATA with no decision error; timing unit testbench.
   * - 33
     - With the FFE main tap fixed at tap 4 and the leader's phase fixed, a
       pair whose pulse peaks near tap 3 cannot be equalized; pair 0 stays
       near 7 dB at 50 m in the block and in the double-precision model.
     - high
     - Partly fixed. The double-precision model showed that the eye is closed
       at the start of acquisition where two samples at the pulse peak are
       nearly equal, and that an FFE adapting on such decisions falls into a
       state of least output power. The leader's FFE is held in step 12
       while the DFE and gain trim acquire (case 42). A main-tap position per
       pair does not help, because the starting delay moves with it.
     - ``startup_leader_0m`` and ``startup_leader_50m`` pass.
       ``startup_leader_100m`` is a listed known failure, so the case is not
       covered at 100 m.
   * - 34
     - The far-end flag was set by the leader's own uncancelled echo, so the
       leader left its echo steps at their minimum length.
     - medium
     - The far-end run counts only in steps with EXIT_FAR_END.
     - ``startup_leader_0m`` (far end set after the partner starts),
       sequencer checker (``a_far_end_next``).
   * - 35
     - With only the DFE's first taps subtracted, the FFE re-nulls the first
       precursor at any phase, so the loop still has no restoring force and a
       nonzero TARGET makes the phase slew. A study at -150 ppm lost lock in 3
       of 6 runs at 0 m.
     - high
     - The FFE taps next to the main tap enter the detector
       (``T = d[1] - c[P-1] + c[P+1]``). They are the FFE's own state, so only
       the phase can balance them. A study with this term locked in 72 of 72
       runs at 0, 50 and 100 m, +150 and -150 ppm, four starting phases.
     - Timing unit testbench (``tap_weights``, ``first_tap_extremes``);
       ``startup_follower_50m``.
   * - 36
     - The first-tap term kept pulling when the decisions stopped following
       the partner. With the partner lost in DATA it moved the phase by about
       121 codes and wound ``I`` before the status dropped, and the follower's
       step 3, with its echo uncancelled, moved the phase by about 38 codes.
     - high
     - Each term is weighted by the square of the decision that ``z`` pairs
       it with, so ``D`` is ``-TARGET`` when every decision is 0. Step 3
       coasts, and TRACK is forced to COAST while every counted timing pair
       fails.
     - Model smoke cases of the failing-pair group and timing unit testbench
       (``tap_weights``); sequencer checker (``a_timing_mode``). No
       top-level test runs a follower whose partner goes silent in DATA.
   * - 37
     - The new term had no format, and the unit table did not route ``d[1]``.
     - low
     - Every new node has its format and bound, and the unit table routes
       ``d[1]``, ``c[P-1]`` and ``c[P+1]``.
     - Timing checker bounds.
   * - 38
     - A lowered FREQ_LIMIT did not reach COAST or HOLD, so ``|I|`` could stay
       above it and a checker of ``|I| <= L`` in every cycle would fail.
     - low
     - The specification states that the limit is applied by the ACQUIRE and
       TRACK updates only.
     - Timing unit testbench (``freq_limit``).
   * - 39
     - ``I`` at ``2**-16`` code per cycle left the integrator a few
       thousandths of a code per cycle off in TRACK, because the integral
       steps fell below one LSB, and COAST then drifted by about 48 codes in
       20,000 cycles.
     - medium
     - ``I`` carries 8 more fraction bits (s32, ``2**-24`` code per cycle).
     - Timing unit testbench (``coast_rounding``).
   * - 40
     - A pair in TIMING_PAIRS but not in STATUS_PAIRS (an open pair) forced the
       loop to coast for ever, and the rule was undefined in IDLE.
     - medium
     - Only pairs in both masks count, and the rule applies in SILENT,
       TRAINING and DATA, also in software mode.
     - Model smoke cases (status mask, IDLE); sequencer checker.
   * - 41
     - One pair stuck at 6 dB kept the loop coasting, so the phase of the
       other pairs drifted with the frequency error and they failed in turn
       (follower at 0 m, seen at the top level).
     - high
     - COAST is forced only while every counted timing pair fails. A follower
       whose timing has lost every pair in TRAINING recovers only through
       IDLE, which the specification states.
     - Model smoke cases of the failing-pair group, ``startup_follower_0m``
       and ``startup_follower_50m``.
   * - 42
     - Where the leader's fixed phase puts two nearly equal samples at a
       pair's pulse peak, the FFE adapting in step 12 on decisions that did
       not yet follow the partner fell into a state of least output power.
     - high
     - The FFE is held in step 12 and starts in step 13.
     - ``startup_leader_0m`` and ``startup_leader_50m`` pass. The
       double-precision model with the leader schedule
       (``bgt_double_model.py --lms leader``, which ``make -C dv channels``
       runs at each cable length for ``make test``) reached OK at 76,800
       symbols at 0 m and 123,904 at 50 m in a run of the script alone.
   * - 43
     - A follower stalls in step 7 with every pair below 12 dB, as the start-up
       study records at -150 ppm, and maxwait expires after 262,144 cycles. The
       expiry reinitializes the FFE, DFE and gain trim, so steps 6 and 7 gate
       the FFE at its main tap alone and the DFE at 0, not the values trained
       in SILENT that the schedule text relies on. A partner that shapes as the
       reset SHAPER does (taps 96 and 32) leaves a first postcursor of a third
       of the cursor before any cable loss, which alone holds the slicer SNR at
       or below ``10 * log10(1 + 9)`` = 10 dB at the best gain trim. No pair
       can then pass MSE_GATE (about 12 dB), every later expiry repeats the
       same start, and the follower recovers only when PHY control takes the
       port through IDLE. A RETRAIN write in the follower's TRAINING ends the
       same way.
     - high
     - Taken into the specification. In Timers, replace "In TRAINING every unfrozen coefficient is
       reinitialized as well, whatever CTRL.WARM_RESTART says, because the
       filters that failed to train are then better started afresh." by "In
       TRAINING every unfrozen coefficient is reinitialized as well, whatever
       CTRL.WARM_RESTART says, except that the follower keeps its FFE, DFE and
       gain trim. Its TRAINING steps gate these units by MSE_GATE, and from
       their initial values no pair reaches the gate." In Restarts, replace
       "every unfrozen unit is reinitialized," by "every unfrozen unit is
       reinitialized, except the FFE, DFE and gain trim in the follower's
       TRAINING,".
     - ``freeze_restarts`` checks that a follower keeps its FFE, DFE and gain
       trim over a maxwait expiry in TRAINING, the reference model's smoke
       cases check both roles at an expiry and at RETRAIN in each phase, and
       the sequencer checker asserts the reinitialization of every unit. A
       later qualification after such a restart is not covered by a test.
   * - 44
     - A rail sample of a timing pair on the port in cycle ``s`` holds the
       pair off in cycles ``s + 7`` to ``s + 21``, and the loop coasts in those
       cycles. The detector sums of the same cycles carry the clipped symbols,
       but the update at the end of cycle ``c`` uses ``D[c - 2]``, so
       ``D[s + 20]`` and ``D[s + 21]`` reach the ACQUIRE or TRACK updates at
       the end of cycles ``s + 22`` and ``s + 23``, after the hold-off has
       ended. The coasts in ``s + 7`` and ``s + 8`` discard clean values
       instead.
     - medium
     - Taken into the specification. In Schedule, replace "to COAST when the mode is ACQUIRE or
       TRACK and the overload hold-off of any pair in TIMING_PAIRS is active"
       by "to COAST when the mode is ACQUIRE or TRACK and the overload hold-off
       of any pair in TIMING_PAIRS was active in cycle ``c - 2`` (both as held
       in ``c - 2``), because the update at the end of cycle ``c`` uses
       ``D[c - 2]``". In Overload hold-off, replace "and the timing loop
       coasts if the pair is in TIMING_PAIRS" by "and the timing updates at
       the end of cycles ``c + 9`` to ``c + 23``, which use the detector sums
       of these cycles, coast if the pair is in TIMING_PAIRS".
     - ``overload_coast`` and ``sustained_overload`` compare the phase and
       frequency with the reference model in every cycle, whose smoke cases
       check the coast two cycles after the hold-off starts and ends and a
       change of TIMING_PAIRS during it. The sequencer checker asserts the
       delayed coast.
   * - 45
     - In step 6 one pair reaches 11 dB while the other three stay at 6 to
       8 dB. No pair passes MSE_GATE, so by the gate's own reason none of the
       decisions follow the partner yet, but the 11 dB pair is not failing
       (MSE_FAIL_TRAINING is about 10 dB). TRACK is therefore not forced to
       COAST, and the loop steers from the decisions of all four pairs. The
       start-up study shows the outcome: 3 of 6 followers at -150 ppm stalled
       in step 7 with every pair below 12 dB and the frequency at
       -FREQ_LIMIT, which only an ACQUIRE or TRACK update can reach.
     - medium
     - Not taken. The proposed rule was to replace, in Schedule, "and every
       such pair is failing in cycle ``c``" by "and every such pair is failing
       in cycle ``c`` or, in a step with GATE set and outside software mode,
       has ``A_mse`` at or above MSE_GATE in cycle ``c``". Over the 192
       followers at 0 and 50 m it freed 6 of the 14 start-ups that stall in
       step 7 and one that made decision errors in DATA. It also made a
       start-up that passes without it stall in step 7 (50 m, nominal level,
       +150 ppm, channel seed 3, phase 16, pair 0 at 8.6 dB and the others at
       25 to 28 dB). Of the 4 stalls with the frequency at FREQ_LIMIT, 3 stay
       at the limit with the rule, because the loop still steers from the
       gated pairs once one pair passes the gate. Run again with another
       stimulus, three times each, the eight start-ups whose outcome the rule
       changed pass or fail alike with and without it (20 of 24 pass), and
       three of the four failures wind up to FREQ_LIMIT without it. A fix
       must not create a new failure, so the specification is unchanged.
     - The start-up study run with and without ``--gate-coast`` (test plan,
       Start-up study) over every phase, channel seed, level and offset of the
       follower at 0, 50 and 100 m with the reset registers. No leader point
       was run, because the leader's timing mode is always HOLD and the rule
       cannot change it.
   * - 46
     - A leader at 100 m whose pairs converge (the start-up study has them at
       17 to 22 dB) keeps one pair at 17 dB. That pair is never good below
       MSE_OK_TRAINING (about 18 dB) and never failing above MSE_FAIL_TRAINING
       (about 10 dB), so the status stays NOT_OK until maxwait expires after
       262,144 cycles (524,288 symbols), past the 300,000-symbol target, and
       the expiry trains again from the initial values. The previous 15 dB
       threshold qualified the same pair, and the text's "settles near 20 dB"
       does not hold for it.
     - medium
     - None yet, because every 100 m start-up fails first on a pair near
       6 dB (case 33), so no passing 100 m point can set the threshold. The
       specification states the limit: it replaces "A 100 m pair, which settles near 20 dB, can still qualify." by
       "Note that a 100 m pair that converges settles at 17 to 22 dB in the
       start-up study. A pair that settles below MSE_OK_TRAINING is neither
       good nor failing, so the port waits for a maxwait expiry, which comes
       after the start-up target."
     - Not covered. ``startup_leader_100m`` is a listed known failure on
       pair 0.
   * - 47
     - The text says that the pairs at 0 and 50 m enter DATA well above 18 dB
       because they adapt through the hold. In the start-up study's 18 dB
       points a follower at 0 m near full scale (+150 ppm) entered DATA with a
       pair at 19.1 dB and made 3 decision errors on it, which fails the
       study's own pass rule at 0 m.
     - low
     - Taken into the specification. Replace "so at 0 and 50 m the pairs enter DATA well above 18 dB, where
       PAM5 would still make a few decision errors per thousand symbols." by
       "so at 0 and 50 m most pairs enter DATA well above 18 dB, where PAM5
       would still make a few decision errors per thousand symbols. Note that
       a pair can still enter DATA near 19 dB and make PAM5 decision errors,
       as 1 of 6 followers at 0 m near full scale did in the start-up study."
     - The start-up study's 18 dB points (``make -C dv study``), which
       ``make test`` does not run.
   * - 48
     - A follower pair whose equalizer settles on the negated partner symbols
       one symbol off has an MSE as low as a right pair (24 to 27 dB), so
       Loc_rcvr_status qualifies it and the port decides the negated symbols
       in DATA. The start-up study shows it in 3 of 48 followers at 50 m and
       +150 ppm.
     - high
     - A polarity average ``A_pol`` of the decision times the two samples
       under the main tap and tap ``P-1``. A pair is good only with ``A_pol``
       above 0 and failing below 0, and a pair below 0 for FAIL_HOLD cycles
       has its FFE, DFE and gain trim started again.
     - ``polarity_negated``, and the decision check at every rise of the
       status in the start-up tests.
   * - 49
     - A negated pair that the polarity rule only kept from qualifying was
       never started again: maxwait keeps the follower's FFE, DFE and gain
       trim, adaptation keeps the negated state, and with WARM_RESTART set
       IDLE keeps them too, so the follower never links.
     - high
     - The negated-pair rule reinitializes the FFE, DFE and gain trim of
       that pair alone after FAIL_HOLD cycles below 0, in any phase but IDLE
       and outside software mode, and restarts its ``A_pol`` and ``A_mse``.
     - ``polarity_negated``.
   * - 50
     - A follower near full scale at 0 m that qualified in SILENT takes about
       one rail sample every 1,600 cycles on one pair in TRAINING. Each one
       held the pair not good for the 15 cycles of its hold-off, so the one
       good run counter restarted long before OK_HOLD (8,192 cycles) and the
       status waited for a maxwait expiry, after the start-up target.
     - high
     - The good run counter pauses in a cycle in which the hold-off of a
       counted pair is active, and the hold-off no longer makes a pair not
       good. The status cannot go OK in a paused cycle.
     - ``holdoff_pause`` and ``sparse_rail_full_scale``.
   * - 51
     - A summed FFE start (tap ``P-1`` at 1.25) proposed against the closed
       eye has two nearly equal weights at other arrival phases, so it moves
       the closed-eye phase instead of removing it, and it starts the timing
       detector's tap term at -1.25 per pair, which winds the follower's
       frequency to FREQ_LIMIT in SILENT.
     - high
     - Not taken. The start-up study of the test plan ran it: the same
       leader pairs stay near 6 dB with both starts.
     - The start-up study (``make -C dv study``), not in ``make test``.
   * - 52
     - The OK rule said that every counted pair has been good in each of the
       last OK_HOLD cycles, but with the pause a pair that was not good only
       in a paused cycle does not restart the run, so a model written from
       that sentence disagrees with the counter.
     - low
     - The rule counts the last OK_HOLD cycles in which it did not pause, and
       the text says that no pair is checked in a paused cycle.
     - ``holdoff_pause``.
   * - 53
     - POLARITY was listed as read-only in the register map but not among
       the read-only registers of the transfer rules, so the outcome of a
       write was not stated.
     - low
     - POLARITY is in the list, so a write completes with PSLVERR.
     - ``reg_map``.
   * - 54
     - A follower near full scale at 0 m winds ``I`` to FREQ_LIMIT in SILENT
       step 1, while its FFE adapts on decisions that do not yet follow the
       partner, and keeps it there through step 2. Its pairs stay between 6
       and 11 dB, so some are not failing and TRACK does not coast, and no
       rule brings ``I`` back, so no first OK comes.
     - high
     - The windup restart. When ``|I|`` has stayed above seven eighths of its
       limit for WINDUP_HOLD cycles in the follower's SILENT, the SILENT
       schedule restarts with ``I``, the detector registers and every pair's
       FFE, DFE and gain trim at their initial values, and the phase kept.
     - ``windup_restart`` and ``windup_full_scale``. The start-up study with
       and without the rule over the followers at 0 and 50 m (test plan,
       Start-up study).
   * - 55
     - From step 10 on, the leader's echo and NEXT cancellers adapt from a
       residual that holds the partner's signal. At shift 8 their
       misadjustment keeps every pair near 6 to 7 dB through step 12, so the
       gain trim and DFE acquire on decisions that do not follow the partner,
       and a pair that starts from a closed eye falls into the state of least
       output power in step 13 (``closed_eye_leader_50m``,
       ``closed_eye_leader_50m_afe2``).
     - high
     - Steps 10 and 12 adapt the cancellers at shift 10. Step 11, 64
       units long, adapts the gain trim at shift 8 with the cancellers at
       shift 8, so that most of the gain trim's change comes before the
       cancellers slow down. In the start-up study 29 of 48 leaders at 0 and
       50 m pass, against 16 of 48 with the shift 8 schedule. Shift 10 in
       steps 10 to 12 alone (26 of 48) stalled ``startup_leader_50m``,
       ``role_change`` and ``role_change_full_scale``. The gain trim in a step 11 of 16 units
       (27 of 48) stalled ``role_change``, and of 32 units (31 of 48) it
       stalled ``role_change``, which halves every step, and left
       ``startup_snr_0m`` without a settled reference, so neither was
       taken.
     - ``closed_eye_leader_50m`` and ``closed_eye_leader_50m_afe2`` reach
       DATA, and every leader test that passes with the shift 8 schedule
       passes with this one. The start-up study (test plan, Start-up study).
       At 0 m after a follower start this schedule alone does not suffice.
       ``closed_eye_restart_0m_leader`` passes with the collapse restart
       (case 58).
   * - 56
     - The sequencer checker's assertion that a windup restart keeps the echo
       and NEXT coefficients took the windup restart alone. A RETRAIN write
       that completes one cycle before the windup restart acts in the same
       cycle and, as specified, reinitializes the cancellers too, so the
       assertion stopped a correct simulation.
     - medium
     - The assertion excepts a retrain acting in the same cycle, and a second
       assertion requires the cancellers to be reinitialized then. The other
       windup, reinitialization and restart assertions were read against a
       coincident retrain and a coincident maxwait expiry and needed no
       change. The interface states both outcomes.
     - ``windup_retrain`` and ``windup_maxwait``.
   * - 57
     - The finest used LSB of an echo or NEXT coefficient was ``2**-11``
       level. Rounding 272 coefficients to it leaves about ``1e-5`` level
       squared, which is less than 45 dB below an echo plus NEXT weaker than
       about 0.55 level rms at the FFE output. Eight draws at 0.36 to 0.53
       level rms with ideal coefficients gave 41.4 to 44.7 dB, and an echo of
       0.65 level rms adapted from the residual stopped at 44.3 dB.
     - medium
     - The output shift ranges from -4 to 3, with the estimate rounded once to
       the ``2**-11`` level of the canceller sum below 0, and CANCEL_SHIFT has
       three-bit fields. The residual target states the weakest echo for which
       it holds, 0.3 level rms at the FFE output, where the rounding of ``f``
       and ``y`` alone leaves the residual about 45 dB down.
     - ``echo_cancel_weak``, ``echo_cancel_strong``, ``adapt_residual_weak``
       and the sweep of the test plan (Weak echoes).
   * - 58
     - A leader whose fixed phase puts two nearly equal samples at the pulse
       peak of a pair keeps that pair near 6 dB: at 0 m after a follower
       start, pair 1 at +0.51 UI stays near 6.4 dB and no OK comes within
       300,000 symbols (``closed_eye_restart_0m_leader``). The decisions
       follow the larger sample, the DFE takes the wrong symbol and the FFE
       forms a difference filter, and no rule starts the pair again.
     - high
     - The collapse restart. In the leader's step 14, a counted pair that
       stays failing for FAILING cycles or short of good for SLOW cycles,
       while the status is NOT_OK, has its FFE, DFE and gain trim started
       again from its other FFE start (taps ``P-1`` and ``P+1`` at 0.75 and
       -0.25), and the schedule goes back to step 12. Blind errors for the
       acquisition (Sato, constant modulus, stop-and-go, a reliability gate)
       were studied and freed none of the reported pairs.
     - ``closed_eye_restart_0m_leader`` and ``collapse_restart``. The
       start-up study (test plan, Collapse restart of the leader).
   * - 59
     - The first text of the collapse restart let it fire on a port whose
       status was already OK. A pair that settled near 17.5 dB was restarted
       after SLOW cycles, its ``A_mse`` at the maximum then drops the status
       FAIL_HOLD cycles later, and if PHY control had entered DATA in
       between, the port counted a retrain and went back through IDLE.
     - high
     - The rule acts only while the status held in the cycle is NOT_OK.
     - ``collapse_restart``.
   * - 60
     - The first text restarted the firing pair's status failing run. With a
       FAILING hold below FAIL_HOLD and the status OK, a pair that stays
       failing is restarted again and again and never drops the status.
     - medium
     - The firing keeps the pair's failing run, as the negated-pair rule
       does, and the rule needs the status NOT_OK (case 59).
     - ``collapse_restart``.
   * - 61
     - A hold of 0 fired the rule in the first cycle of its condition by the
       run-counter rule, while the cycle model took 0 as off, and no value
       turned one condition off alone.
     - medium
     - A hold of 0 turns its own condition off.
     - ``collapse_restart``.
   * - 62
     - The CANCEL_SHIFT layout changed from two-bit fields at ``4p`` to
       three-bit fields at ``8p``, and new registers were added, while ID
       still read 0x4247_5402. Software that wrote the old layout, such as
       0x0000_FFFF for every shift 3, gets shifts of -1 and 0 without notice.
     - medium
     - ID reads 0x4247_5403, and the CANCEL_SHIFT row names the old layout.
     - ``reg_map`` and ``reg_header``.
   * - 63
     - The step shifts are common to the four pairs, so lowering them by
       ``-S`` is not defined when the pairs' shifts differ, and with shifts
       of 3 and -4 on one port the pair at 3 would adapt 128 times faster
       than intended.
     - low
     - Lower by the largest ``-S`` of the unit's pairs and keep their shifts
       within one of each other.
     - ``adapt_residual_weak``, whose pairs take -3 and -4.
   * - 64
     - The rounding noise of an estimate below shift 0 was given as
       ``2**-22 / 12``, but ``rnd`` rounds ties up, which leaves up to 1.5
       times that and a mean of up to ``2**-13`` level.
     - low
     - The text gives the bound and the mean. Both are far below the 0.3
       level rms budget of the residual target.
     - The weak-echo sweep of the test plan.
   * - 65
     - With the FFE frozen the collapse restart still toggled ``ALT``,
       restarted the averages and sent the schedule back to step 12 every
       FAILING plus 24,576 cycles, and ``ALT`` no longer matched the taps.
     - low
     - The rule does not act for a pair whose FFE is frozen.
     - ``collapse_restart``.
   * - 66
     - COLLAPSE_STEP can name any step, and a step with GATE holds the pair
       that fired for good, because its ``A_mse`` starts at the maximum.
     - low
     - The specification states which steps COLLAPSE_STEP must name.
     - Not covered by a test; it is a rule for the register's user.
