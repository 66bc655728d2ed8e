Design review
=============

The architecture was reviewed before design work against the customer's
requirements and the plan alone. Concrete cases were worked through it, and
only the faults that a case could show were reported. A second reading of the plan added five
more cases. The table keeps each failing case, its severity, the fix now in the
specification, and the test or run that covers it. Where the covering test
belongs to a part that is not built yet, the entry says so; those tests are in
the test plan (``doc/test_plan.rst``).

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
     - Not built yet. Planned: both roles start up under a PHY-control model
       that advances only on Loc_rcvr_status.
   * - 2
     - PHY control has one TRAINING state, so the leader could not tell when
       the far end started and when to move from echo to equalizer training.
     - high
     - Far-end detection (residual power above a threshold for a hold time)
       advances the leader's TRAINING schedule.
     - Not built yet. Planned: leader start-up with the partner silent for
       several different times.
   * - 3
     - The leader set its gain on its own echo; at 0 m the partner then clipped
       the ADC on most symbols, every rail hit restarted the hold-off, and the
       gain loop was held off as well, so the port never trained.
     - high
     - The AFE gain loop is never held off, runs again (down only) when the
       second signal appears, steps down on sustained rail hits, and its
       target band leaves room for PAM5 peaks; the gain trim compensates each
       step.
     - Not built yet. Planned: 0 m, ADC near full scale, both roles. The
       datapath part runs now in ``full_scale_0m`` with loaded
       coefficients.
   * - 4
     - The overload hold-off started at the ADC and ended before the last
       update that a clipped sample corrupts; MSE was not held, so a 64-symbol
       burst could cause a retrain; timing froze instead of coasting.
     - medium
     - The rail flag travels with the sample, the hold-off starts at the slicer
       and lasts FFE span plus DFE span plus the error delay, MSE holds and
       timing coasts.
     - Not built yet. Planned: 64-symbol saturation burst with an assertion of
       no update during the hold-off.
   * - 5
     - maxwait ran from leaving IDLE and was never re-armed, so it either fired
       on every cycle or only once, and each restart wiped learned state.
     - high
     - maxwait runs in SILENT and TRAINING while the status is NOT_OK, counts,
       flags, restarts the schedule with the coefficients it has, and re-arms.
       See also case 16.
     - Not built yet. Planned: non-converging training shows expiries at
       maxwait intervals; a replug in DATA counts none.
   * - 6
     - A silent partner looked like a perfect link: the leader's MSE fell and
       its status stayed OK.
     - high
     - Signal presence per pair (an average of ``a**2``) is required for OK
       and its absence drops the status.
     - Not built yet. Planned: partner goes silent in DATA, status drops.
   * - 7
     - An asynchronous reset stepped the phase command by many codes, off the
       clock edge, on the follower whose clock it steers.
     - high
     - The AFE slews by at most one code per cycle the shorter way, and the AFE
       outputs come from flops without reset that change only on clock edges.
     - Partly: the AFE outputs are built that way now and the reset tests run.
       Planned: follower reset in mid-traffic with the AFE model checking every
       interpolator step.
   * - 8
     - A role change on the same edge as leaving IDLE was deferred, and a
       one-cycle illegal phase code in DATA cold-reset the port.
     - medium
     - The role is taken in the cycle in which the phase leaves IDLE; illegal
       codes keep the last legal phase and are counted.
     - The phase input is built. ``illegal_codes`` checks the held phase and
       the counter. Planned: role and phase changing on the same edge through
       a start-up.
   * - 9
     - The detector mean scales with ``E[a**2]``, so a fixed timing target
       locked at another phase in DATA, and MSE thresholds moved.
     - medium
     - Target, detector scale and thresholds have one value per symbol set.
     - Not built yet. Planned: the follower's command moves by a few codes at
       most at the TRAINING to DATA change.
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
     - ``echo_cancel_0m`` prints the coefficient-quantization share;
       ``adapt_all_0m`` and ``adapt_residual`` measure the residual echo with
       adapted coefficients.
   * - 12
     - A 1.5 times SER ratio cannot be resolved without enough errors.
     - medium
     - The 100 m SER run sets its noise so the floating-point SER is
       ``1e-4`` to ``1e-3`` and prints both error counts.
     - Not built yet (needs adaptation). Planned: the SER target run.
   * - 13
     - IDLE and the maxwait restart reinitialized frozen coefficients.
     - medium
     - A frozen coefficient changes only by an APB load.
     - Partly: ``adapt_freeze`` reads every coefficient back while frozen and
       the checkers assert that a disabled unit changes only by a load.
       Planned: the same through IDLE and restarts, with the sequencer.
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
     - Not built yet. Planned: follower start-up checks the drop on entry to
       TRAINING and measures the second OK.
   * - 16
     - A receiver that failed in TRAINING after its first OK was never
       restarted, because maxwait had stopped for good.
     - high
     - maxwait runs whenever the status is NOT_OK in SILENT or TRAINING; on
       expiry in TRAINING the block asks PHY control to return through IDLE
       and reinitializes unfrozen coefficients.
     - Not built yet. Planned: replug during the follower's TRAINING, port
       returns through IDLE and reaches OK.
   * - 17
     - Repeated clipping every few dozen symbols kept the hold-off running, so
       the MSE froze at its good value and a dead link stayed OK.
     - high
     - Overload that lasts longer than a programmed time (longer than a
       64-symbol burst) counts as a failing pair and drops the status.
     - Not built yet. Planned: sustained clipping after a replug with the gain
       at its lowest code drops the status.
   * - 18
     - The leader held its cancellers while the gain trim and FFE ahead of them
       adapted, so a trim change left a large echo error and wrong decisions.
     - high
     - Echo and NEXT keep adapting from the residual error while gain trim,
       FFE and DFE acquire, so they follow the changes ahead of them.
     - Not built yet. Planned: leader start-up at 0, 50 and 100 m with the
       far-end level needing a trim far from 1.0.
