Bourget-DSP specification
=========================

Bourget-DSP is the receive and cancellation DSP of one 1000BASE-T port. It
runs on one clock at 62.5 MHz and handles two symbols per pair in every cycle
on each of the four pairs. This document defines the arithmetic of every node
exactly, symbol by symbol, so that a serial reference model can be written from
it and compared bit for bit with the two-parallel hardware. The ports, the
registers and their timing are defined in the interface document
(``doc/interface.rst``).

Conventions
-----------

Symbol indices
~~~~~~~~~~~~~~

Every stream is indexed by a symbol index ``i``. The cycles after reset are
numbered from 0 (see `Reset`_). Symbol ``i`` is carried in cycle ``i div 2``
on lane ``i mod 2``, so lane 0 holds the earlier (even) symbol and lane 1 the
later (odd) one.

* ``x_p[i]`` is the ADC sample of pair ``p`` on the ADC port.
* ``t_p[i]`` is the checked TX code of pair ``p`` (see `TX check and shaper`_).
  A TX code on the port in the same cycle and lane as ``x_p[i]`` has the same
  index.
* ``y_p[m]``, ``a_p[m]`` and ``e_p[m]`` are the soft symbol, the decision and
  the slicer error of output symbol ``m``.

Every stream is zero at negative indices, because all state is reset to zero
(the FFE main tap and the gain trim excepted, see `Reset`_). This includes the
FFE output: ``f[m]`` is zero for ``m < 0``, although the formula below would
reach the samples ``x[0]`` to ``x[3]`` through the precursor taps.

Operators
~~~~~~~~~

All arithmetic is on integers of unbounded width unless a width is given.

* ``rshift(v, s)`` is the arithmetic right shift ``floor(v / 2**s)``.
* ``rnd(v, s) = rshift(v + 2**(s-1), s)`` rounds half up (towards plus
  infinity on a tie). It is used in the datapath.
* ``rnde(v, s)`` rounds to nearest with a tie going to the even result, so
  ``rnde(-v, s) = -rnde(v, s)`` and a tie carries no bias. It equals
  ``rshift(v + 2**(s-1) - 1 + b, s)`` where ``b`` is bit ``s`` of ``v``, and
  ``rnde(v, 0) = v``. It is used for every adaptive update (LMS steps, the
  gain-trim compensation and the timing loop).
* ``sat(v, w)`` limits ``v`` to ``[-2**(w-1), 2**(w-1) - 1]``. It is used at
  two nodes only, the FFE output and the canceller sum, which gives both the
  soft symbol ``y`` and the residual ``r``.
* ``clamp(v, lo, hi)`` limits a coefficient to its range. It is used only when a
  coefficient is written.

Number formats
--------------

A format ``sW.F`` is a signed two's-complement word of ``W`` bits with ``F``
fraction bits, ``uW.F`` an unsigned one. "Level units" means units of the PAM5
level spacing, so the five levels are -2, -1, 0, +1 and +2.

.. list-table:: Formats of every node
   :header-rows: 1

   * - Node
     - Format
     - Unit of one LSB
     - Range or bound
   * - ADC sample ``x``
     - s10.0
     - ADC LSB
     - -512 to 511
   * - TX code ``t``, decision ``a``
     - s3.0
     - level
     - -2 to +2
   * - Shaper taps ``s0``, ``s1``
     - u7.0, s7.0
     - DAC LSB
     - 0 to 127, -64 to 63
   * - DAC word ``u``
     - s10.0
     - DAC LSB
     - at most 382 in magnitude, never saturates
   * - FFE coefficient, stored ``C``
     - s20.18
     - ``2**-18``
     - ``|C| <= 2**19 - 33``
   * - FFE coefficient, used ``c``
     - s14.12
     - ``2**-12``
     - ``|c| <= 8191``
   * - FFE product ``x * c``
     - s24.12
     - ``2**-12`` ADC LSB
     - ``|x c| <= 512 * 8191 < 2**22``
   * - FFE accumulator ``s``
     - s28.12
     - ``2**-12`` ADC LSB
     - ``|s| <= 16 * 512 * 8191 < 2**26``
   * - Gain trim, stored ``G``
     - u20.16
     - ``2**-16``
     - ``0 <= G <= 2**20 - 9``
   * - Gain trim, used ``g``
     - u16.12
     - ``2**-12``
     - 0 to 65535
   * - Gain product ``s * g``
     - s44.24
     - ``2**-24`` ADC LSB
     - ``|s g| < 2**42``
   * - FFE output ``f``
     - s16.8
     - level / 256
     - saturated, counted
   * - Echo and NEXT coefficient, stored ``W``
     - s24
     - see below
     - ``|W| <= 2**23 - 513``
   * - Echo and NEXT coefficient, used ``w``
     - s14
     - ``2**(S-11)`` level
     - ``|w| <= 8191``
   * - Echo sum ``sum_k t w``
     - s22
     - ``2**(S-11)`` level
     - ``<= 128 * 2 * 8191 < 2**21``
   * - NEXT sum over three filters
     - s23
     - ``2**(S-11)`` level
     - ``<= 144 * 2 * 8191 < 2**22``
   * - Echo estimate ``E``
     - s25.11
     - level / 2048
     - ``< 2**24``
   * - NEXT estimate ``N``
     - s26.11
     - level / 2048
     - ``< 2**25``
   * - DFE coefficient, stored ``D``
     - s20.17
     - ``2**-17`` level
     - ``|D| <= 2**19 - 33``
   * - DFE coefficient, used ``d``
     - s14.11
     - level / 2048
     - ``|d| <= 8191`` (4 levels)
   * - Canceller sum before rounding ``v``
     - s28.11
     - level / 2048
     - ``< 2**18 + 2**24 + 2**25 + 12 * 2**14 < 2**26``
   * - Soft symbol ``y``, residual ``r``
     - s12.8
     - level / 256
     - saturated, counted
   * - Slicer error ``e``
     - s12.8
     - level / 256
     - ``-1536 <= e <= 1535``, because ``a`` is the level nearest ``y``

The guard bits are the difference between a node's width and the width that
its bound needs. The FFE product, the FFE accumulator, the gain product and the
canceller sum have one guard bit each. Every other unsaturated node is exactly
as wide as its bound needs, so no node can wrap.
The checkers assert each bound in simulation.

Coefficient words
~~~~~~~~~~~~~~~~~

Every adaptive coefficient is stored wider than it is used. The used value is
the stored value rounded once, ``used = rnd(stored, drop)``, with ``drop`` = 10
for echo and NEXT, 6 for FFE and DFE, and 4 for the gain trim. Every stored
coefficient has a symmetric range (the gain trim a range from zero) chosen so
that this rounding can never leave the used width. A coefficient that is written
(an APB load, an LMS update or a gain compensation) is first clamped to its range.

.. list-table:: Coefficient ranges
   :header-rows: 1

   * - Unit
     - Stored
     - Range
     - Drop
     - Used
   * - Echo, NEXT
     - s24
     - ``-8388095 .. 8388095``
     - 10
     - s14
   * - FFE
     - s20
     - ``-524255 .. 524255``
     - 6
     - s14
   * - DFE
     - s20
     - ``-524255 .. 524255``
     - 6
     - s14
   * - Gain trim
     - u20
     - ``0 .. 1048567``
     - 4
     - u16

TX check and shaper
-------------------

A TX code on the port is a 3-bit two's-complement value. The codes 3, -3 and -4
are illegal. An illegal code is replaced by 0 and counted (one count per
symbol) in the pair's illegal-code counter. The checked code ``t_p[i]`` feeds
the DAC shaper and the TX history of the pair.

The DAC word of symbol ``i`` is::

    u_p[i] = s0 * t_p[i] + s1 * t_p[i-1]

with ``s0`` and ``s1`` the shaper taps of the SHAPER register, common to all
pairs. Because ``|s0| <= 127`` and ``|s1| <= 64``, ``|u| <= 382`` and the word
cannot overflow. The TX history holds ``t_p`` for the cancellers of its own pair
and of the other three pairs.

FFE and gain trim
-----------------

The FFE cursor position ``P`` is the design parameter ``FFE_CURSOR`` (4). Tap
``k`` weights the sample ``P - k`` symbols after the cursor, so taps 0 to 3 are
precursor taps, tap 4 is the main tap and taps 5 to 15 are postcursor taps::

    s_p[m] = sum(k = 0..15) c_p[k] * x_p[m + P - k]          (s28.12)
    f_p[m] = sat(rnd(s_p[m] * g_p, 24), 16)                   (s16.8)

The FFE output saturation is counted per symbol in the pair's FFE saturation
counter. With ``c = 1.0`` (4096) and ``g = 1.0`` (4096) one ADC LSB becomes one
soft LSB, 1/256 of a level. The main tap ``c_p[P]`` is only ever changed by an
APB load. The gain trim sets the level.

Echo and NEXT cancellers
------------------------

The cancellers see the echo and NEXT as the FFE output shows them. The window of
every canceller starts at ``L0 = CANCEL_WINDOW_START = AFE_ECHO_LATENCY - P =
8 - 4 = 4`` symbols, where ``AFE_ECHO_LATENCY`` is the latency from a TX code
on the TX port to the first ADC sample that its echo reaches (the interface
document gives the AFE contract). The FFE spreads the echo over ``P`` symbols
before that point and 15 - ``P`` after, so the echo response as the cancellers
see it starts at lag ``L0`` and the 128 taps cover the lags 4 to 131 of
``t_p`` relative to the output symbol. An echo response of the line (hybrid,
cable and reflections, with the shaper) is covered in full when it ends within
113 symbols (904 ns) after its first sample. At 100 m the far-end reflection
returns after about 1.03 us and falls partly outside the window, in the
double-precision model as well.

The echo estimate of pair ``p`` uses its own history::

    Ew_p[m] = sum(k = 0..127) t_p[m - L0 - k] * w_p[k]        (s22)
    E_p[m]  = rnd(Ew_p[m] * 2**(SE_p + 4), 4)                  (s25.11)

``SE_p`` is the pair's echo output shift (-4 to 3, register CANCEL_SHIFT). It
selects the weight of one used-coefficient LSB, ``2**(SE_p - 11)`` level, so
that the 14 used bits cover the echo level of the installation. For ``SE_p``
of 0 and above the estimate is exact. Below 0 it is rounded once to the
``2**-11`` level of the canceller sum, which adds at most ``2**-22 / 8`` level
squared of noise and a mean of at most ``2**-13`` level per estimate. Set each
shift to the smallest value at which the largest coefficient of the
installation fits the used range.

The NEXT canceller of pair ``p`` has three filters ``j`` = 0, 1, 2 on the histories of
pairs ``q = (p + 1 + j) mod 4``::

    Nw_p[m] = sum(j = 0..2) sum(k = 0..47) t_q[m - L0 - k] * v_p,j[k]   (s23)
    N_p[m]  = rnd(Nw_p[m] * 2**(SN_p + 4), 4)                           (s26.11)

Each product of a code and a coefficient is a symbol select (0, plus or minus
the coefficient, plus or minus twice the coefficient). No multiplier is used.

DFE, slicer and canceller sum
-----------------------------

For output symbol ``m`` of pair ``p`` (the pair index is dropped below)::

    B[m]    = f[m] * 2**3 - E[m] - N[m] - sum(k = 2..12) d[k] * a[m-k]    (s28.11)
    y[m]    = sat(rnd(B[m] - d[1] * a[m-1], 3), 12)                      (s12.8)
    a[m]    = slice(y[m], mode[m])
    e[m]    = y[m] - 256 * a[m]                                            (s12.8)
    r[m]    = sat(rnd(f[m] * 2**3 - E[m] - N[m], 3), 12)                  (s12.8)

``r`` is the residual, the canceller sum before the DFE terms. It feeds the
echo and NEXT adaptation from the residual error, the residual average of the
sequencer and the timing detector.
The canceller-sum saturation counter counts the symbols where the saturation of
``y`` changed the value. A saturation of ``r`` alone is not counted.

The slicer decides among the five PAM5 levels, or among the three training
levels -2, 0 and +2 that a 1000BASE-T partner sends in training and idle::

    PAM5:      a = +2 if y >= 384;  +1 if 128 <= y < 384;  0 if -128 <= y < 128;
               -1 if -384 <= y < -128;  -2 if y < -384
    Training:  a = +2 if y >= 256;  0 if -256 <= y < 256;  -2 if y < -256

A tie goes to the upper level. ``mode[m]`` is the symbol set in effect in the
cycle in which symbol ``m`` is sliced (cycle ``m div 2 + 8``, see `Pipeline`_).
CTRL.SLICER_MODE selects it: BY_PHASE uses the training set in SILENT and
TRAINING and PAM5 in IDLE and DATA, TRAINING and PAM5 force one set, and the
reserved value acts as BY_PHASE.

Two-parallel lookahead
~~~~~~~~~~~~~~~~~~~~~~

The hardware closes the decision loop once per cycle for both symbols of a
cycle. For the pair of symbols ``2n`` and ``2n+1`` it forms, from registered
state only, five candidates for each symbol::

    Y0[j] = sat(rnd(B[2n]   - d[1] * j, 3), 12)      j = -2..+2
    Y1[j] = sat(rnd(B[2n+1] - d[1] * j, 3), 12)

It selects ``y[2n] = Y0[a[2n-1]]`` with the odd decision of the previous cycle,
held in a register, and then ``y[2n+1] = Y1[a[2n]]`` with the even decision of
the same cycle. The decisions ``a[2n-2]`` and ``a[2n-1]`` are made in the
previous loop cycle, so the terms ``d[2] * a[2n-2]`` of ``B[2n]`` and
``d[2] * a[2n-1]`` and ``d[3] * a[2n-2]`` of ``B[2n+1]`` are added in the loop
cycle from the decision registers. Every other term of ``B`` is registered one
cycle ahead.
In PAM5 mode every candidate index is reachable. In training mode only
``j`` = -2, 0 and +2 are selected. The result equals the serial definition above
exactly, because the regrouped sum is exact at the widths given.

Deskew
~~~~~~

Each pair delays its soft symbols and decisions by its own DESKEW value ``k_p``
(0 to 8 symbols). Output position ``o`` of pair ``p`` carries symbol
``o - k_p``. An odd delay moves symbols from one lane to the other. The pipeline
latency is the same for all pairs, so ``k_p`` is the cable skew alone.

Pipeline
--------

All latencies below are fixed. For the symbol pair ``2n``, ``2n+1``:

.. list-table:: Timeline of one symbol pair
   :header-rows: 1

   * - Cycle
     - Event
   * - ``n``
     - ``x[2n]``, ``x[2n+1]`` and ``t[2n]``, ``t[2n+1]`` on the ports
   * - ``n + 2``
     - DAC words ``u[2n]``, ``u[2n+1]`` on the DAC port (DAC latency 2)
   * - ``n + 2``
     - ``x[2n+5]``, the newest sample that ``f[2n+1]`` needs, on the ADC port
   * - ``n + 3`` to ``n + 6``
     - FFE products, accumulator, gain product, rounding and saturation
   * - ``n + 7``
     - ``f``, ``E`` and ``N`` of both symbols in registers
   * - ``n + 8``
     - early part of ``B`` in registers, decision loop closes in this cycle
   * - ``n + 9``
     - ``y``, ``a``, ``e`` and ``r`` in registers
   * - ``n + 10``
     - ``y[2n]``, ``y[2n+1]`` on the RX port with DESKEW 0 (RX latency 10)

With deskew ``k_p``, RX output lane ``l`` of pair ``p`` in cycle ``q`` carries
symbol ``2(q - 10) + l - k_p``. The ADC-to-soft-symbol latency is 10 cycles, of
which 2 are the FFE precursor span.

The TX history is a shift register. In cycle ``q`` its entry ``h[j]`` holds
``t[2q - 1 - j]`` for ``j`` = 0 to ``TX_HIST_DEPTH - 1`` (160). The depth covers
the canceller window at the canceller pipeline depth and leaves room for the
delayed regressors of the LMS engines.

Coefficient read cycles
~~~~~~~~~~~~~~~~~~~~~~~

A coefficient written at the end of a cycle is seen by every computation from
the next cycle on. For the symbol pair ``2n``, ``2n+1`` each coefficient and
setting is read in one fixed cycle:

.. list-table:: Cycle in which the symbol pair ``2n``, ``2n+1`` reads each value
   :header-rows: 1

   * - Value
     - Cycle
   * - FFE taps ``c[0..15]``
     - ``n + 3``
   * - Gain trim ``g``
     - ``n + 5``
   * - Echo taps ``w[k]`` and NEXT taps ``v[j][k]``
     - ``n + 4``
   * - Echo and NEXT shifts ``SE``, ``SN``
     - ``n + 6``
   * - DFE taps ``d[4..12]``, and ``d[3]`` of the even symbol
     - ``n + 7``
   * - DFE taps ``d[1]`` and ``d[2]`` of both symbols, ``d[3]`` of the odd
       symbol, slicer set
     - ``n + 8``
   * - Shaper taps for ``u[2n]``, ``u[2n+1]``
     - ``n + 1``
   * - Deskew for RX port cycle ``q``
     - ``q - 1``

Adaptation
----------

Every adaptive coefficient is updated by LMS from the error of its own pair. The
updates are defined serially, symbol by symbol, and each update is applied at a
fixed cycle, so that the coefficient that any symbol uses follows from the
coefficient read-cycle table.

Error and update timing
~~~~~~~~~~~~~~~~~~~~~~~

The error of symbol ``m`` is the slicer error ``e[m]`` or, for echo and NEXT
when ADAPT_CTRL.RESIDUAL is set, the residual ``r[m]``. Both are in registers in
cycle ``m div 2 + 9``. Every update that symbol ``m`` makes is computed in that
cycle and written at its end, so it is used by every read from cycle
``m div 2 + 10`` on. The two symbols of a cycle update in symbol order: where both
update the same coefficient (FFE, gain trim, DFE), the odd symbol's update is
applied to the result of the even symbol's update, each with its own clamp.

The error delay of a unit is the distance from a symbol pair to the first
symbol pair that uses its update, and it follows from the coefficient read
cycles.

.. list-table:: Error delay of each unit
   :header-rows: 1

   * - Coefficients
     - First pair that uses the update of pair ``2n``, ``2n+1``
     - Delay
   * - FFE taps
     - ``2n + 14``, ``2n + 15``
     - 7 cycles
   * - Echo and NEXT taps
     - ``2n + 12``, ``2n + 13``
     - 6 cycles
   * - Gain trim
     - ``2n + 10``, ``2n + 11``
     - 5 cycles
   * - DFE taps ``d[4..12]``, and ``d[3]`` of the even symbol
     - ``2n + 6``, ``2n + 7``
     - 3 cycles
   * - DFE taps ``d[1]``, ``d[2]``, and ``d[3]`` of the odd symbol
     - ``2n + 4``, ``2n + 5``
     - 2 cycles

The adaptation mask, the step shifts, the error source and the freeze bits are
read in the same cycle ``m div 2 + 9``. An APB load of a coefficient in the same
cycle as an update of that coefficient wins, and the update is discarded.

Update step
~~~~~~~~~~~

Every update has the form::

    stored <- clamp(stored + sgn * rnde(err * rho * 2**B, u), range)

where ``err`` is the error (s12.8), ``rho`` the regressor of the coefficient,
``u`` the unit's step shift (0 to 31), ``B`` a constant of the unit and ``sgn``
the descent direction of the unit.

Because ``rnde`` is odd, an error that is zero-mean and symmetric about zero
and independent of the regressor gives updates of zero mean at every step
shift. A coefficient then drifts only as a random walk: over ``N`` updates
``delta_i`` the change of the stored value stays within
``5 * sqrt(sum(delta_i**2)) + 1``. The drift tests check this bound at the
finest step of each unit. Round half up would instead add about a quarter of a
stored LSB per update at every shift where ties occur.
A symbol whose updates clamp at least one coefficient of the pair is counted
once in the pair's clamp counter, so the counter grows by at most two per
cycle. The clamp is counted also when a same-cycle load replaces the update.

.. list-table:: Update of each unit for symbol ``m``
   :header-rows: 1

   * - Unit
     - Coefficients updated
     - Regressor ``rho``
     - ``B``
     - ``sgn``
   * - Echo
     - ``W[k]`` for every ``k`` with ``k mod 4 = m mod 4`` (32 per symbol)
     - ``t[m - L0 - k]``
     - 10
     - +1
   * - NEXT
     - ``V[j][k]`` for every ``j`` and every ``k`` with ``k mod 4 = m mod 4``
       (36 per symbol)
     - ``t_q[m - L0 - k]``, ``q = (p + 1 + j) mod 4``
     - 10
     - +1
   * - FFE
     - ``C[k]`` for every ``k`` except the main tap ``P``
     - ``x[m + P - k]``
     - 0
     - -1
   * - Gain trim
     - ``G``
     - ``a[m]``
     - 10
     - -1
   * - DFE
     - ``D[k]`` for ``k`` = 1 to 12
     - ``a[m - k]``
     - 10
     - +1

The signs follow from ``y = f - E - N - sum d a`` and ``f`` growing with every
FFE tap and the gain trim. The gain trim uses the decision as its regressor,
which has the sign of the true gradient ``y / g`` because ``g`` is positive and
``a`` is the level nearest ``y``.

With ``u`` = 10 and shift 0 an echo update moves a used coefficient by
``err * t / 1024`` of its LSB, which is ``mu = 2**(S - 13)`` in level units
with ``S`` the canceller's output shift. Each step of ``u`` halves ``mu``. The
reset schedule's echo and NEXT shifts are chosen for ``S`` of 0 to 3. With a
shift below 0 each update is ``2**-S`` times smaller in level units, so you
must lower the echo and NEXT step shifts of the schedule by ``-S`` to keep its
adaptation times. The step shifts are common to the four pairs, so lower them
by the largest ``-S`` of the unit's pairs and keep those pairs' shifts within
one of each other, so that no pair's step grows more than twofold.

Control
~~~~~~~

The start-up sequencer (see `Start-up sequencer`_) supplies the adaptation mask,
the step shifts and the error source of every update. With
ADAPT_CTRL.SOFTWARE set they come from ADAPT_CTRL and ADAPT_STEP instead. A
unit of pair ``p`` adapts for the symbols whose updates are computed in cycle
``c`` when its mask bit is set, neither its FREEZE bit nor FREEZE.GLOBAL is
set, and the overload hold-off of pair ``p`` is not active, all as held in
cycle ``c``. A frozen coefficient changes only by an APB load.

In a step with GATE set, the FFE, the DFE and the gain trim of pair ``p`` do
not adapt for the symbols whose updates are computed in cycle ``c`` when the
pair's ``A_mse``, as held in cycle ``c``, is at least MSE_GATE. The echo and
NEXT cancellers of the pair adapt as the step says, and the gate changes
nothing else (averages, status, timing detector, gain compensation). The gate
is evaluated per pair in every cycle, so a pair starts to adapt in the cycle
after its ``A_mse`` falls below MSE_GATE and stops again if it rises to it.
MSE_GATE = 0 gates every pair in such a step, and in software mode no update
is gated. The gate keeps a pair whose decisions do not yet follow the partner
from training its equalizer on them, because an FFE that adapts on decisions
with a slicer SNR of 6 to 8 dB falls into the state of least output power and
does not leave it.

Reinitialization and gain steps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A reinitialization of a unit sets every coefficient of the unit, in every pair,
at the end of one cycle: echo, NEXT and DFE to 0, the FFE taps to 0 except the
main tap, which takes FFE_MAIN_INIT, and the gain trim to GAIN_INIT (each as
held in that cycle). In a pair that takes its second start (see `Collapse
restart`_) the FFE taps ``P-1`` and ``P+1`` take FFE_ALT_PRE_INIT and
FFE_ALT_POST_INIT instead. A frozen unit is never reinitialized. The
negated-pair rule of `Loc_rcvr_status`_ and the collapse restart reinitialize
the FFE, DFE and gain trim of one pair alone in the same way.

A step of the AFE gain code by the gain loop is compensated in the gain trim of
every pair, ``AGC_COMP_DELAY`` = 9 cycles after the cycle in which the loop
decided it::

    G <- clamp(rnde(G * K, 16), 0 .. 1048567)

with ``K = GAIN_COMP_UP = 62757`` (``2**(-1/16)`` in u17.16) when the code went
up and ``K = GAIN_COMP_DOWN = 68438`` (``2**(1/16)``) when it went down. A clamp
here counts in the pair's clamp counter together with the even symbol of that
cycle, so the counter still grows by at most two per cycle. The delay matches an
AFE that applies a new code 3 cycles after it is on the port. The compensation
is applied also while the pair's overload hold-off is active, because it is not
an update. While the gain trim is frozen the gain loop makes no step at all (see
`AFE gain loop`_). A compensation that comes due while the gain trim is frozen
is dropped.

Where several writes meet on one coefficient in one cycle, an APB load wins over
a reinitialization, a reinitialization over a gain compensation, and a gain
compensation over an LMS update. A discarded update's clamp is still counted.

Coefficient access
------------------

Every coefficient of every unit of every pair can be read and loaded through the
indirect access registers. A load stores ``clamp(data, range)`` of the addressed
unit. A read returns the stored value, sign-extended to 32 bits (the gain trim
zero-extended). The exact cycles and the outcome of accesses that meet are given
in the interface document.

Reset
-----

The block has one asynchronous active-low reset, ``rst_n``. Its release is
synchronized to ``clk`` by the reset synchronizer wrapper. Every register of the
block is reset except the two AFE output registers and the register that holds
the APB address decode for the access phase. That register loads the decode in
every cycle with ``psel`` high, also in reset, so that a transfer held up through
a reset finds its decode in cycle 0. The others are reset: the datapath delay lines
and pipeline registers to zero, every echo, NEXT and DFE coefficient and every
FFE tap except the main tap to zero, the FFE main tap to 1.0 (stored 262144)
and the gain trim to 3.0 (stored 196608), and the configuration registers to
the reset values of the interface document. While the block is in reset the APB
port answers no transfer (PREADY low), the RX valid is low, the soft symbols and
decisions are zero and the DAC words are zero. No input port is taken in reset.
The ADC samples, TX codes and phase codes of the cycles before cycle 0 count no
event and reach no stream, and the first ones taken are those of cycle 0. The
AFE output registers load the phase command and the gain code on every clock
edge, so they change only on clock edges, also when reset asserts.

Units and their interfaces
--------------------------

Each unit is a module of its own folder under ``rtl/``. Per-pair units sit in
the pair wrapper ``bgt_pair``, which is instantiated four times in ``bgt_top``.
Every module has ``clk`` and the synchronized reset ``rst_n`` (asynchronous
assertion, synchronous release). Tap counts are parameters with the package
values as defaults. The cycles below are those of the symbol pair ``2n``,
``2n+1``. Every unit output is a register, except that ``bgt_seq`` forms its
adaptation control, reinitialization pulses, windup clear, timing and
gain-loop modes, hold-off flags and maxwait, retrain and overload events in
the cycle in which they act, and ``bgt_apb_regs`` forms the next value of
CTRL.SLICER_MODE from the APB write of the cycle.

.. list-table:: Unit boundaries
   :header-rows: 1

   * - Module
     - Inputs
     - Outputs
   * - ``bgt_tx_history``
     - raw TX codes of the pair (cycle ``n``), shaper taps
     - history ``h[0..159]`` (``h[j] = t[2q-1-j]`` in cycle ``q``), DAC words
       (cycle ``n + 2``), illegal-code flags
   * - ``bgt_echo_canceller``
     - own history, echo shift, coefficient request, adaptation control,
       error, reinitialization
     - ``E`` of both lanes (cycle ``n + 7``), coefficient read data
   * - ``bgt_next_canceller``
     - the histories of pairs ``p+1``, ``p+2``, ``p+3`` (mod 4), NEXT shift,
       coefficient request
     - ``N`` of both lanes (cycle ``n + 7``), coefficient read data
   * - ``bgt_ffe``
     - raw ADC samples (cycle ``n``), coefficient request (FFE and gain trim),
       adaptation control, error and decision, reinitialization, initial
       values, gain-step compensation
     - ``f`` of both lanes (cycle ``n + 7``), used ``c[P-1]`` and
       ``c[P+1]``, the update regressors ``x[2n]``, ``x[2n+1]`` and
       ``x[2n+2]`` (cycle ``n + 9``), saturation flags, coefficient read data
   * - ``bgt_dfe_slicer``
     - ``f``, ``E``, ``N`` (cycle ``n + 7``), training-set select, coefficient
       request
     - ``y``, ``a``, ``e``, ``r`` of both lanes (cycle ``n + 9``), used
       ``d[1]``, saturation flags, coefficient read data
   * - ``bgt_deskew``
     - ``y`` and ``a`` (cycle ``n + 9``), deskew value
     - RX soft symbols and decisions (cycle ``n + 10`` plus the delay)
   * - ``bgt_phase_input``
     - ``ctl_dsp_phase``, ``ctl_dsp_role``
     - held phase, held role, illegal-code event
   * - ``bgt_seq``
     - held phase and role, symbol set, ``e``, ``r``, ``a`` of every pair
       (cycle ``n + 9``), ``x[2n]`` to ``x[2n+2]`` of every pair from the FFE
       (cycle ``n + 9``), raw ADC samples (cycle ``n``), sequencer
       configuration, FREQ_LIMIT, ``I``, schedule table, retrain command
     - adaptation control of every pair, reinitialization pulses, timing
       mode, windup clear, gain-loop mode, Loc_rcvr_status, averages,
       status, events
   * - ``bgt_timing``
     - ``r`` and ``a`` of every pair (cycle ``n + 9``), used ``d[1]``,
       ``c[P-1]`` and ``c[P+1]`` of every pair, symbol set, timing mode,
       reinitialization, windup clear, timing configuration, AFE phase and
       its load
     - phase command, ``PHI``, ``I``, slip, limit and clamp events
   * - ``bgt_agc``
     - raw ADC samples (cycle ``n``), gain-loop mode, reinitialization, gain
       configuration, AFE gain and its load
     - gain code, gain-step compensation pulse, rail-step event
   * - ``bgt_apb_regs``
     - APB4, status, event flags, coefficient read data of every unit
     - configuration, coefficient request
   * - ``bgt_reset_sync``
     - ``rst_n``
     - synchronized reset

The coefficient request (``coef_req_t``) is a one-cycle pulse in cycle C1. The
pair wrapper clears its READ and LOAD bits unless the pair and unit match, so a
unit acts on every request it receives (the FFE receives both the FFE and the
gain-trim requests and tells them apart by the unit field). A unit registers the
read value at the end of C1, as 24 bits sign-extended (the gain trim
zero-extended), and holds it. The register block selects among the sixteen
read values in cycle C2.

Start-up sequencer
------------------

The sequencer follows the training phase from PHY control and, for each role
and phase, runs a schedule of steps. A step sets which units adapt, with which
step shifts and error source, what the timing loop and the AFE gain loop do, and
whether Loc_rcvr_status may change. The sequencer also keeps four averages per
pair, the overload hold-off, the minwait and maxwait timers and
Loc_rcvr_status.

Phase and role
~~~~~~~~~~~~~~

The phase input is registered. Codes 4 to 7 are illegal: the block keeps the
last legal phase and counts each cycle that carries an illegal code. The role is
taken in the cycle in which the held phase leaves IDLE and is held until the
next IDLE. Below, "phase" and "role" mean the held values, and "cycle ``c``"
means the values held in that cycle.

The symbol set in cycle ``c`` (``set``, 0 PAM5 and 1 training) is the slicer set
of that cycle (see `DFE, slicer and canceller sum`_). A 1000BASE-T partner sends
only -2, 0 and +2 in training and idle. The test partner sends 0 with
probability 1/2 and each of -2 and +2 with 1/4, so ``E[a**2]`` is 2 in training
as in PAM5 data. The detector scale, the timing target and the status
thresholds are registers per symbol set all the same.

Schedule
~~~~~~~~

The schedule is a table of 16 steps (registers STEP_CTRL and STEP_SHIFT).
SCHED_START gives the first step of each role in SILENT, TRAINING and DATA. A
step lasts at least ``DURATION * 256`` cycles. It ends at the end of the first
cycle in which its step timer has reached that count and, when EXIT_FAR_END is
set, the far-end flag is set. The next step is the following table entry (15
wraps to 0). A step with LAST set lasts until the phase changes, a restart
of the schedule or a collapse restart (see `Collapse restart`_).

The sequencer holds the index of the current step and a copy of its control
word and shifts, taken from the table when the step starts. The step that
applies in cycle ``c`` is the copy held in ``c``. A write to the table
entry of the running step takes effect when a step next starts. The schedule
starts at the first step of the new role and phase at the end of every cycle in
which the phase differs from the phase of the previous cycle, and also after a
maxwait expiry, a windup restart or a retrain command (below). At the end of
the first IDLE cycle
the copy takes the idle step, in which no unit adapts, the timing loop holds,
the gain loop is off and the status is not held. The first cycle of a new phase
therefore still runs the step of the previous phase. The step timer counts the
cycles since the step started, from 0 in the first cycle of the step, and stops
at its maximum.

ADAPT_CTRL.SOFTWARE applies in every phase, IDLE included. In software mode the
status is never held.

In cycle ``c`` the current step (or, with ADAPT_CTRL.SOFTWARE set, ADAPT_CTRL
and ADAPT_STEP) gives:

* the adaptation mask and step shifts of the LMS updates computed in cycle
  ``c`` (see `Control`_), and RESIDUAL, the echo and NEXT error source,
* the timing mode of cycle ``c``, forced to HOLD for the leader, to COAST
  when the mode is ACQUIRE or TRACK and the overload hold-off of any pair in
  TIMING_PAIRS was active in cycle ``c - 2`` (both as held in ``c - 2``),
  because the update at the end of cycle ``c`` uses ``D[c - 2]``, and to COAST when the mode is TRACK, the phase is
  SILENT, TRAINING or DATA, at least one pair is in both TIMING_PAIRS and
  STATUS_PAIRS, and every such pair is failing in cycle ``c`` (see
  `Loc_rcvr_status`_), so that the loop keeps its frequency while the
  decisions may not follow the partner. A single failing pair does not stop
  the loop, because the phase of the other pairs would then drift with the
  frequency error and they would fail in turn. These rules apply in software
  mode as well,
* the gain loop mode: off, on (AGC set), or down only (AGC and AGC_DOWN_ONLY
  set),
* STATUS_HOLD, which keeps Loc_rcvr_status as it is, except where it is
  forced NOT_OK,
* GATE, which holds the FFE, DFE and gain trim of a pair while its MSE is at
  or above MSE_GATE (see `Control`_). It has no field in ADAPT_CTRL.
* COLLAPSE, which lets the collapse restart act (see `Collapse restart`_).
  It has no field in ADAPT_CTRL.

In software mode the schedule, its step timer, the far-end flag and STATUS.STEP
run on as they would without it. STATUS.STEP shows the index of the last step
that started and keeps it in IDLE. Where a step would end in the cycle of a
restart, the restart wins.

Averages
~~~~~~~~

Each pair keeps three exponential averages of squares, each 31 bits wide with
8 fraction bits below the squared soft-symbol LSB (``2**-24`` level squared). For every
symbol ``m`` whose updates are computed in cycle ``c``, in symbol order::

    A_mse <- A_mse + rshift(e[m]**2 * 256 - A_mse, MSE_SHIFT)
    A_sig <- A_sig + rshift(a[m]**2 * 65536 * 256 - A_sig, SIGNAL_SHIFT)
    A_res <- A_res + rshift(r[m]**2 * 256 - A_res, RESIDUAL_SHIFT)

At the end of cycle ``c`` a restart (below) wins over the update. The new value
is a weighted mean of the old value and a square below ``2**31``,
so no average leaves 31 bits or falls below zero. An average does not change in
a cycle in which the pair's overload hold-off is active, nor in IDLE. The averages
restart at the end of the first cycle of SILENT or TRAINING, at a maxwait
expiry, at a windup restart and at a retrain command: ``A_mse`` takes its
maximum (``2**31 - 1``) and
``A_sig`` and ``A_res`` take 0, so an average must settle before it can qualify
the status. Entering DATA keeps the averages, so a link that qualified in
TRAINING does not fail while they settle again. A collapse restart restarts
``A_mse``, ``A_sig`` and ``A_pol`` of its own pair only (see `Collapse
restart`_).
With ``E[a**2] = 2``, ``A_sig`` settles at ``2**25``. A slicer SNR of ``S`` dB
gives ``A_mse = 2**25 * 10**(-S/10)``.

Each pair also keeps a polarity average ``A_pol`` (s21, 8 fraction bits) of the
decision times the two ADC samples that the main tap and tap ``P-1`` weight for
that symbol. For every symbol ``m`` whose updates are computed in cycle ``c``,
in symbol order::

    v[m]  = a[m] * (x[m] + x[m+1])                                     (s13)
    A_pol <- A_pol + rshift(v[m] * 256 - A_pol, 8)

``A_pol`` holds, restarts and waits in IDLE exactly as ``A_sig`` does, and it
restarts at 0. It stays within the range of ``v[m] * 256``. The cable pulse is
positive at the two samples nearest its peak, so the decisions of a pair that
follows the partner correlate positively with ``x[m] + x[m+1]`` whichever of
the two samples the equalizer took as its cursor, and decisions of the
opposite sign make ``A_pol`` negative. The MSE cannot tell such a pair from a
right one.

Overload hold-off
~~~~~~~~~~~~~~~~~

A sample on the ADC port at either rail (-512 or 511) is flagged, and the flag
of pair ``p`` travels with the sample. A rail sample of pair ``p`` on the port
in cycle ``c`` makes the hold-off of pair ``p`` active in cycles ``c + 7`` to
``c + 21``. These are exactly the cycles whose updates use a symbol that the
sample reaches through the FFE (the FFE output of symbols ``2c - 4`` to
``2c + 12``) or through the decisions that follow from it in the DFE span. A new
rail sample extends the hold-off. While it is active, no coefficient or gain
trim of the pair is updated, the pair's averages hold, and the timing updates
at the end of cycles ``c + 9`` to ``c + 23``, which use the detector sums of
these cycles, coast if the pair is in TIMING_PAIRS. The AFE gain loop is not held off. Each
cycle in which a pair's hold-off becomes active (active and not active in the
previous cycle) counts one overload in CNT_OVERLOAD of the pair.

A pair whose hold-off has been active in each of the last OVERLOAD_FAIL cycles
is overloaded. This is longer than a 64-symbol burst, which keeps the hold-off
active for 47 cycles.

Run counters
~~~~~~~~~~~~

Several rules below ask whether a condition has held "in each of the last ``H``
cycles". Each such rule keeps a run counter ``R`` that is 0 after reset. At the
end of every cycle ``c``, ``R`` becomes 0 if the counter is restarted in ``c``,
keeps its value if the rule pauses in ``c``, and otherwise becomes ``R + 1``
(stopping at ``2**16 - 1``) when the condition holds in ``c`` and 0 when it
does not. The rule fires in cycle ``c`` when the condition holds in ``c``, the
rule does not pause in ``c``, and ``R + 1 >= max(H, 1)`` with ``R`` as held in
``c``.

Far-end detection
~~~~~~~~~~~~~~~~~

The far-end flag is set at the end of a cycle in which ``A_res`` of every pair
in STATUS_PAIRS has been at least FAR_END_LEVEL in each of the last
FAR_END_HOLD cycles. The rule has one run counter for all counted pairs, and
with STATUS_PAIRS 0 its condition holds in every cycle. The run counter
restarts in every cycle whose step does not
have EXIT_FAR_END set, so only the residual that is left after the echo-training
steps counts, and not the local echo before it is cancelled. With FAR_END_HOLD 0
or 1 the flag can also be set in a step without EXIT_FAR_END. The flag is
cleared by every restart of the schedule, which wins over setting it in the same
cycle. It lets the
leader leave its echo-training steps when the follower starts to transmit.

Loc_rcvr_status
~~~~~~~~~~~~~~~

Loc_rcvr_status is evaluated in SILENT, TRAINING and DATA. With ``set`` the
symbol set of cycle ``c``, pair ``p`` is good in cycle ``c`` when
``A_sig >= SIGNAL[set]``, ``A_mse < MSE_OK[set]`` and ``A_pol > 0``, and
failing when ``A_mse > MSE_FAIL[set]``, or ``A_sig < SIGNAL[set]``, or
``A_pol < 0``, or it is overloaded. Only the pairs in STATUS_PAIRS count. With
STATUS_PAIRS 0 the good condition holds in
every cycle and no pair counts as failing.

* The status goes OK at the end of a cycle in which every counted pair has been
  good in each of the last OK_HOLD cycles in which the rule did not pause,
  minwait has elapsed and the step does not hold the status. The rule has one
  run counter, for the condition that every counted pair is good, and it
  pauses in a cycle in which the overload hold-off of a counted pair is active,
  so no pair is checked in such a cycle. The pair in hold-off has its averages
  frozen, so an isolated rail sample does not restart the run, and the status
  cannot go OK in that cycle.
* It goes NOT_OK at the end of a cycle in which some counted pair has been
  failing in each of the last FAIL_HOLD cycles and the step does not hold the
  status. Each pair has its own failing run counter, which runs whether or not
  the pair is in STATUS_PAIRS.
* It is forced NOT_OK in reset, in IDLE, at the restart of the follower's
  TRAINING schedule on entry to TRAINING, at a maxwait expiry, at a windup
  restart and by a retrain command. The
  follower's status therefore qualifies again only after its echo and NEXT
  acquisition, and the start-up time is measured at that second OK.

The good and failing run counters restart in every cycle in which the status is
forced, in IDLE and at every restart of the schedule, and pause in a cycle whose
step holds the status. A forced NOT_OK, and going NOT_OK, win over going OK in
the same cycle. The overloaded rule's run counter
restarts when the pair's hold-off is not active.

A pair whose ``A_pol`` has been below 0 in each of the last FAIL_HOLD cycles
decides the negated partner symbols, and adaptation does not bring it back.
At the end of the cycle in which this rule fires, the FFE, DFE and gain trim of
that pair are reinitialized (each unless frozen), its ``A_pol`` restarts at 0
and its ``A_mse`` at its maximum, and its run counter restarts. The rule has a
run counter per pair, counted whether or not the pair is in STATUS_PAIRS, which
restarts and pauses with the failing run counters. It acts in SILENT,
TRAINING and DATA only, and not while ADAPT_CTRL.SOFTWARE is set, when its
counter restarts. A restart of every average in the same cycle wins over the
pair's own restart, with the same values.

A drop of the status from OK to NOT_OK in DATA counts one retrain in
CNT_RETRAIN. PHY control then takes the port back through IDLE, and the block
retrains from there.

Timers
~~~~~~

The minwait timer holds 0 in IDLE and in the cycle after a retrain command, and
otherwise counts up by one per cycle, stopping at its maximum, so it holds 0 in
the first cycle after the phase leaves IDLE. Minwait has elapsed in a cycle in
which it holds at least ``MINWAIT * 256``.

The maxwait timer ``M`` is 0 after reset. At the end of cycle ``c``, if the
phase of ``c`` differs from that of ``c - 1``, or is neither SILENT nor
TRAINING, or the status held in ``c`` is OK, ``M`` becomes 0. Otherwise, if
MAXWAIT is not 0 and ``M`` holds at least ``MAXWAIT * 256``, the timer expires
and ``M`` becomes 0, and if not ``M`` becomes ``M + 1``. ``M`` is 24 bits wide
and stops at its maximum. MAXWAIT = 0 turns the timer off. An expiry
counts in CNT_MAXWAIT, sets STICKY.MAXWAIT and restarts the schedule of the
current phase at its first step. In SILENT the coefficients are kept. In
TRAINING every unfrozen coefficient is reinitialized as well, whatever
CTRL.WARM_RESTART says, because the filters that failed to train are then
better started afresh, except that the follower keeps its FFE, DFE and gain
trim. Its TRAINING steps gate these units by MSE_GATE, and from their initial
values no pair reaches the gate. Training therefore retries at maxwait intervals and never
stops, and a replug in DATA counts no expiry. Note that a maxwait restart in
TRAINING keeps ``PHI`` and ``I``, and no step of the follower's TRAINING
schedule acquires. A follower whose timing has lost the partner on every pair
in TRAINING stays failing, so its loop keeps coasting, and it recovers only
through IDLE, which PHY control enters when its own link timer expires.

Restarts
~~~~~~~~

The end of a cycle in which the phase becomes IDLE (IDLE in that cycle and
another phase in the previous one) restarts the block: the timing loop and the
gain code take their initial values and every unfrozen unit is reinitialized,
unless CTRL.WARM_RESTART is set, in which case the coefficients, the gain code
and the timing loop are kept. A write of 1 to RETRAIN restarts training in any phase:
every unfrozen unit is reinitialized, except the FFE, DFE and gain trim in the
follower's TRAINING, the status is forced NOT_OK, the minwait
timer and the averages restart, and the schedule of the current phase restarts at
its first step. The timing loop and the gain code are kept, because the
follower's TRAINING steps do not acquire timing again. In DATA the status drop
then takes the port back through IDLE, where the cold restart happens.

The initial values are FFE_MAIN_INIT and GAIN_INIT for the FFE main tap and the
gain trim, FFE_ALT_PRE_INIT and FFE_ALT_POST_INIT for the FFE taps ``P-1``
and ``P+1`` of a pair that takes its second start (see `Collapse restart`_),
0 for every other coefficient, the AFE register's PHASE (with a zero
fraction and a zero integrator) for the timing loop and its GAIN for the gain
code.

Windup restart
~~~~~~~~~~~~~~

In SILENT the follower acquires timing while its FFE adapts on decisions that
do not yet follow the partner. A pair that starts from a closed eye can then
drag ``I`` to its limit, where the decisions of no pair follow the partner and
no other rule brings ``I`` back. The frequency is wound up in cycle ``c`` when
``|I| > 224 * L``, that is, within an eighth of its limit, with ``I`` as held
in ``c`` and ``L`` the FREQ_LIMIT of cycle ``c``. The windup rule has one run
counter and fires when the frequency has been wound up in each of the last
WINDUP_HOLD (4,096) cycles. It acts for the follower in SILENT only and not
while ADAPT_CTRL.SOFTWARE is set. Its counter restarts in every cycle in which
the rule does not act and at every restart of the schedule, its own included.

At the end of the cycle in which the rule fires, the schedule of SILENT
restarts at its first step, the averages restart and the status is forced
NOT_OK, as at a maxwait expiry, and the FFE, DFE and gain trim of every pair
are reinitialized (each unless frozen). The timing loop sets ``I`` to 0 in any
timing mode and clears both detector registers (see `Timing recovery`_). Where
a maxwait expiry or a retrain command comes in the same cycle, both take
effect, so the equalizer is reinitialized as well. ``PHI``, the phase
command, the gain code, the echo and NEXT coefficients and the minwait and
maxwait timers are kept, so the new acquisition starts where the old one
left the phase. No counter counts the restart, but CNT_FREQ_CLAMP shows the
clamps before it and STATUS.STEP the return to the first step.

Note that FREQ_LIMIT must keep the partner's offset below seven eighths of the
limit. A follower locked to a larger offset in SILENT otherwise restarts every
WINDUP_HOLD cycles. The reset value of FREQ_LIMIT puts 150 ppm at 0.61 of the
limit.

Collapse restart
~~~~~~~~~~~~~~~~

The leader's phase is fixed, so a pair whose skew puts two nearly equal
samples at its pulse peak starts with a closed eye. Its decisions then follow
the larger sample, the DFE takes the wrong symbol, and the FFE turns the taps
beside the main tap into a difference filter, so that the output power, the
decisions and the gain-trim updates all shrink and the pair stays near 6 dB.
The collapse restart starts such a pair again from its other FFE start.

Each pair has a start bit ``ALT``. With ``ALT`` clear a reinitialization of
the pair's FFE gives the first start (the main tap alone). With ``ALT`` set it
gives the second start, which adds FFE_ALT_PRE_INIT at tap ``P-1`` and
FFE_ALT_POST_INIT at tap ``P+1`` (0.75 and -0.25 at reset). The second start
moves the pair's cursor about half a symbol later, which opens the eye of a
pulse whose two largest samples are nearly equal. Every reinitialization of a pair's FFE (a
cold restart, a retrain, a maxwait expiry, a windup restart, the negated-pair
rule or this rule) uses ``ALT`` as it stands after the cycle in which it
acts.

The rule has two run counters per pair. The collapse counter runs on the
condition that the pair is failing, and the slow counter on the condition that
it is not good, both as Loc_rcvr_status defines them for the symbol set of the
cycle. The rule acts for a pair in a cycle in which the role is leader, the
phase is TRAINING, the step has COLLAPSE set, ADAPT_CTRL.SOFTWARE is clear,
the status held in the cycle is NOT_OK, the pair is in STATUS_PAIRS and its
FFE is not frozen (neither FREEZE.FFE nor FREEZE.GLOBAL). Both counters of a
pair restart in every cycle in which the rule does not act for it, at every
restart of the schedule and at every collapse restart of any pair. The rule
fires for a pair when its collapse counter reaches FAILING (COLLAPSE_HOLD[15:0],
8,192 cycles at reset) or its slow counter reaches SLOW (COLLAPSE_HOLD[31:16],
32,768 cycles at reset), by the rule of `Run counters`_. A hold of 0 turns its
own condition off. Because the rule needs the status NOT_OK, it never takes a
pair from a port that has qualified, and a pair that stays failing drops the
status after FAIL_HOLD cycles, before the collapse counter fires at its reset
hold.

At the end of a cycle in which the rule fires for one or more pairs, for each
of those pairs:

* ``ALT`` is inverted,
* its FFE, DFE and gain trim are reinitialized from the new start, each unless
  frozen,
* ``A_mse`` takes its maximum and ``A_sig`` and ``A_pol`` take 0,
* its negated-pair run counter restarts, and so does the good run counter of
  the status.

At the end of that cycle the schedule also starts step COLLAPSE_STEP (12 at
reset), taking its copy from the table and its step timer from 0 as at any
step start, and this wins over the end of the current step in the same cycle.
This is not a restart of the schedule: the status, the far-end flag, the
timers and the averages of the other pairs are kept. The step
taken, 12 in the reset schedule, acquires the DFE and the gain trim with the
FFE held, as after the far end first appeared.

``ALT`` of every pair is cleared in reset, at the end of every IDLE cycle and
at every restart of all the averages (the first cycle of SILENT or
TRAINING, a maxwait expiry, a windup restart and a retrain command). Such a
clear wins over the inversion, and a restart of the schedule in the same cycle
wins over the jump to COLLAPSE_STEP, so the pair that fired is reinitialized
from the first start and the schedule starts at the first step of the phase.
Where the negated-pair rule fires for the same pair in the same cycle, both
act and the pair takes the new start. The rule does not count its restarts,
but STATUS.STEP shows the jump and COLLAPSE_START shows ``ALT`` of every pair.

COLLAPSE_STEP must name a leader TRAINING step without GATE from which the
schedule reaches a step with COLLAPSE. A step with GATE would hold the pair
that fired, because its ``A_mse`` starts at the maximum.

Timing recovery
---------------

The follower's sampling phase is steered by a Mueller-Muller detector and a
second-order loop. For the symbols ``2n`` and ``2n+1`` whose updates are
computed in cycle ``c``, with ``r`` the residual and ``a`` the decision::

    z_p[m] = r_p[m] * a_p[m-1] - r_p[m-1] * a_p[m]                     (s15)
    Z[c]   = sum(p in TIMING_PAIRS) (z_p[2n] + z_p[2n+1])                (s18)
    T_p[c] = d_p[1] - c_p[P-1] + c_p[P+1]                                (s16)
    Q[c]   = sum(p in TIMING_PAIRS) T_p[c] * (a_p[2n-1]**2 + a_p[2n]**2) (s21)
    D[c]   = rshift((8 * Z[c] - Q[c]) * SCALE[set], 7) - TARGET[set]    (s20)

``d_p[1]`` is the used first DFE tap of pair ``p``, and ``c_p[P-1]`` and
``c_p[P+1]`` are its used FFE taps on either side of the main tap, each as it
stands in cycle ``c``, that is, with every update written up to the end of
cycle ``c - 1``. ``SCALE`` is u5 (16 is 1.0) and ``TARGET`` s16, one of each per
symbol set. The intermediate ``8 * Z - Q`` is s22 and its product with
``SCALE`` s27.

The mean of ``z`` is ``(h[1] - h[-1]) * E[a**2]`` in units of 1/256 level,
with ``h[1]`` the first postcursor and ``h[-1]`` the first precursor of the
residual in levels. The mean of the ``d_p[1]`` part of ``Q`` cancels ``h[1]``
once the DFE has learned it, so that the detector does not follow the share of
the first postcursor that the FFE leaves to the DFE. What is left is the first
precursor at the slicer input, which the FFE itself drives to zero at any
phase, so it alone gives no lock point. The tap term ``c_p[P+1] - c_p[P-1]``
gives it. It is the FFE's own state, so only the phase can balance it, and it
falls through zero by about 100 to 130 units per code near the phase of best
SNR. The loop therefore locks where the FFE taps next to the main tap balance
the first precursor at the slicer input, and a nonzero TARGET moves that point
so that the tap term ``c_p[P+1] - c_p[P-1]`` summed over the pairs settles
near ``-32 * TARGET / SCALE``. The slope and this offset assume a main tap of
1.0 (``c_p[P] = 4096``) and scale with it, and the main tap must be positive,
because a negative one reverses the sign of the tap term. Note that a nonzero
TARGET still acts when the decisions are all zero, so with the partner silent
it winds ``I`` toward its limit until the status drops. TARGET is 0 at reset.
Every term of ``Q`` is weighted by the square of the decision that ``z`` pairs
it with, so ``D`` falls to ``-TARGET`` when the decisions are all zero, for
example when the partner goes silent. A positive ``D`` means that the sampling
is early.

The loop holds a phase ``PHI`` (u23, 16 fraction bits, in codes of 1/128 UI,
modulo 128 codes) and a frequency ``I`` (s32, ``2**-24`` code per cycle). With
the timing mode of cycle ``c``, and ``L`` the FREQ_LIMIT field of
TIMING_LIMIT (u23, ``2**-16`` code per cycle)::

    ACQUIRE, TRACK:  I'   = clamp(I + rnde(D * 256, KI), -256 * L, 256 * L)
                     PHI' = (PHI + rnde(I, 8) + rnde(D * 256, KP)) mod 2**23
    COAST:           PHI' = (PHI + rnde(I, 8)) mod 2**23
    HOLD:            nothing changes

``I`` carries 8 fraction bits below the phase LSB, because in TRACK the
integral steps are smaller than one phase LSB and a frequency held to
``2**-16`` code per cycle would leave the loop off by a few thousandths of a
code per cycle, which COAST then turns into a drift. The reset value of ``L``
is 4096, a sixteenth of a code per cycle. A clock offset of 150 ppm needs
0.0384 code per cycle, so the limit leaves room for the offset but keeps a bad
start from winding the frequency past the one-code slew of the command. The
limit is applied by the ACQUIRE and TRACK updates only, so after ``L`` is
lowered ``|I|`` can stay above it until the next such update.

The detector is pipelined over two registers, because the detector sum, the
scale and the loop update do not fit one cycle. ``Z[c]`` and ``Q[c]`` are
registered at the end of cycle ``c``. In cycle ``c + 1`` the scaled error
``D[c]`` is formed from them, with ``SCALE`` and ``TARGET`` of the symbol set
held in cycle ``c + 1``, and registered at the end of that cycle. The ACQUIRE
and TRACK updates at the end of cycle ``c + 2`` use it, so in the equations
above the update at the end of cycle ``c`` uses ``D[c - 2]`` together with the
mode, ``KP``, ``KI`` and ``L`` of cycle ``c``. Both registers load in every cycle,
whatever the mode, and are cleared by reset, by a reinitialization of the
loop and by a windup restart (see `Windup restart`_). A cleared sum register
gives ``D = 0`` in the next cycle, not
``-TARGET``, so after a reinitialization in cycle ``c`` the updates at the end
of cycles ``c + 1`` and ``c + 2`` both use ``D = 0``, whatever TARGET is. After
reset the same holds for the first two cycles. The detector adds two cycles to
the loop latency, and the double-precision model has the same delay.

``KP`` and ``KI`` are the acquire or the track gains of TIMING_GAIN. A clamp of
``I`` counts in CNT_FREQ_CLAMP, also when a reinitialization of the loop
or a windup restart replaces that update. A windup restart sets ``I`` to 0 in
place of its update, in every mode, and leaves the update of ``PHI`` as it
is. The leader always holds. With no pair in
TIMING_PAIRS, or SCALE 0, ``D`` is ``-TARGET``.

The phase command ``cmd`` moves toward the integer part of ``PHI`` by at most one
code per cycle. In cycle ``c``, with ``d = (PHI[22:16] - cmd) mod 128`` as held
in ``c``, ``cmd`` steps by +1 at the end of the cycle when ``d`` is 1 to 64 and by
-1 when ``d`` is 65 to 127, modulo 128. A cycle with ``d`` other than 0, 1 and
127 counts in CNT_TIMING_LIMIT. A step from 127 to 0 counts a forward slip in
CNT_SLIP_FWD and a step from 0 to 127 a backward slip in CNT_SLIP_BACK.
``dsp_afe_phase`` is ``cmd`` one cycle later. A write to the AFE register sets
``PHI`` to ``PHASE * 2**16`` at the end of the cycle after the write completes,
in place of the loop's phase update of that cycle. ``I`` takes its update of
that cycle as usual. A reinitialization of the loop in the same cycle wins. The
leader holds ``PHI`` as it is, which is AFE.PHASE after a write or a cold
restart.

AFE gain loop
-------------

The gain loop sets the 6-bit AFE gain code from the peak ADC magnitude. A 15-bit
cycle counter runs freely from 0 after reset, and a window ends in every cycle
in which its low ``w = max(WINDOW, 4)`` bits are all ones, so windows of
``2**w`` cycles follow each other from reset and a change of WINDOW takes effect
at the next such cycle. Over a window the
loop takes the largest magnitude of every sample of every pair (512 for -512)
and counts the rail samples (-512 and 511). In the last cycle of a window, with
the samples of that cycle included, it decides one of:

* with AFE.GAIN_OVERRIDE set: nothing (while the bit is set the code takes
  AFE.GAIN at the end of every cycle),
* with the gain trim frozen (its FREEZE bit or FREEZE.GLOBAL as held in the
  decision cycle): nothing,
* with RAIL_LIMIT not 0 and at least RAIL_LIMIT rail samples in this window and
  in each of the two windows before it: a step down, in any phase and mode,
  counted in CNT_RAIL_STEP (the rail count of a window stops at 255, and the
  run of such windows starts again after each rail step),
* in mode on or down only, with the peak above HIGH: a step down,
* in mode on, with the peak below LOW: a step up,
* otherwise nothing.

A step down at code 0 and a step up at code 63 do nothing and are not
compensated. A rail step at code 0 is still counted. The mode is that of the
decision cycle. The code changes at the end of the decision cycle and is on
``dsp_afe_gain`` from two cycles later. The gain trim compensates each step
``AGC_COMP_DELAY`` cycles after the decision (see `Reinitialization and gain
steps`_). A write to the AFE register sets the code to GAIN at the end of the
cycle after the write completes, without compensation, and so does a cold
restart. Either discards a step decided in that cycle (a rail step is still
counted) and every compensation still pending, so the gain trim and the code
start from their new values together. A compensation due at the end of that
cycle is still applied after an AFE write, and at a cold restart the
reinitialization of the gain trim wins over it. With WINDOW 5 or more, a single
64-symbol burst spans at most two windows, so it never steps the code down. The
target band
LOW..HIGH leaves room above the first signal for the second one and for PAM5
peaks, and the schedule runs the loop again, down only, when the second signal
appears.

Start-up schedule reset values
------------------------------

The reset values of the table give one schedule for both roles at 0, 50 and
100 m. Durations are in units of 256 cycles, shifts are echo, NEXT, FFE, DFE and
gain trim.

.. list-table:: Reset schedule
   :header-rows: 1

   * - Step
     - Used in
     - Adapting
     - Shifts
     - Timing
     - Other
     - Duration
   * - 0
     - follower SILENT
     - gain loop
     -
     - hold
     -
     - 16
   * - 1
     - follower SILENT
     - FFE, DFE, gain trim
     - -, -, 5, 8, 8
     - acquire
     -
     - 32
   * - 2
     - follower SILENT
     - FFE, DFE, gain trim
     - -, -, 7, 9, 9
     - track
     - LAST
     -
   * - 3
     - follower TRAINING
     - gain loop down only
     -
     - coast
     - STATUS_HOLD
     - 8
   * - 4
     - follower TRAINING
     - echo, NEXT from the residual
     - 7, 7
     - coast
     - STATUS_HOLD
     - 8
   * - 5
     - follower TRAINING
     - echo, NEXT from the residual
     - 8, 8
     - coast
     - STATUS_HOLD
     - 8
   * - 6
     - follower TRAINING
     - all five units
     - 8, 8, 7, 9, 9
     - track
     - STATUS_HOLD, GATE
     - 32
   * - 7
     - follower TRAINING
     - all five units
     - 10, 10, 8, 10, 10
     - track
     - LAST, GATE
     -
   * - 8
     - leader TRAINING
     - gain loop
     -
     - hold
     -
     - 16
   * - 9
     - leader TRAINING
     - echo, NEXT from the residual
     - 7, 7
     - hold
     -
     - 32
   * - 10
     - leader TRAINING
     - echo, NEXT from the residual
     - 10, 10
     - hold
     - EXIT_FAR_END
     - 16
   * - 11
     - leader TRAINING
     - gain loop down only, gain trim, and echo, NEXT from the residual
     - 8, 8, -, -, 8
     - hold
     -
     - 64
   * - 12
     - leader TRAINING
     - DFE, gain trim, and echo, NEXT from the residual
     - 10, 10, 5, 8, 8
     - hold
     -
     - 32
   * - 13
     - leader TRAINING
     - all five units
     - 9, 9, 7, 9, 9
     - hold
     -
     - 32
   * - 14
     - leader TRAINING
     - all five units
     - 10, 10, 8, 10, 10
     - hold
     - LAST, COLLAPSE
     -
   * - 15
     - DATA, both roles, and leader SILENT
     - all five units
     - 10, 10, 8, 10, 10
     - track
     - LAST
     -

Shifts not listed are 0 and durations not listed are 0. The follower's timing
loop coasts in steps 3 to 5, because its own echo is not yet cancelled and the
decisions do not follow the partner there. The follower's
blind echo steps (4 and 5) are short, because the partner's signal in the
residual error limits what they can reach. Step 6 then trains every unit from
the slicer error with the status still held. The blind steps leave the slicer
SNR at 6 to 8 dB, so steps 6 and 7 are gated: the echo and NEXT cancellers of
every pair adapt from the slicer error at once, and the FFE, DFE and gain trim
of a pair keep the values trained in SILENT until its MSE is below MSE_GATE.
The cancellers' gradient stays unbiased with a few percent of wrong training
decisions, because the decision errors do not correlate with the local
symbols. The interface document gives the register words.

Every pair has its own arrival phase under the one AFE phase, and a pair that
samples its pulse near half a UI from the peak sees two nearly equal samples,
which close the eye at the start of acquisition. An FFE that adapts on
decisions that do not yet follow the partner then falls into a state of least
output power (the taps next to the main tap near -0.5 to -1, the gain trim at
its limit) or settles on the negated partner symbols, and it does not leave
either state. The leader holds its phase, so such a pair stays closed unless
its equalizer starts again from another start. The FFE is held in step 12 so
that the DFE's first tap can open such an eye first, but this does not free
every such pair, and in the start-up study of the test plan a summed FFE start
(tap ``P-1`` at 1.25) leaves the same pairs in that state. Step 14 therefore
has COLLAPSE set, and a pair that stays failing or stays short of good there
is started again from its other FFE start by the collapse restart, with the
schedule back at step 12. The polarity rule of `Loc_rcvr_status`_ keeps a
negated pair from qualifying and starts its equalizer again, and the windup
restart starts the follower's acquisition again when such a start drags its
frequency to the limit.

From step 10 on, the partner's signal is in the residual from which the
leader's echo and NEXT cancellers adapt, and it leaves a misadjustment noise in
their estimates that grows with their step. In the start-up study, shift 8
holds the slicer SNR of every pair near 6 to 7 dB through step 12, so that the
gain trim and DFE acquire on decisions that do not follow the partner, and a
pair that starts from a closed eye then falls into the state of least output
power in step 13. Steps 10 and 12 therefore adapt the cancellers at shift 10.
The estimates are not scaled with the gain trim, so a change of the gain trim
changes the echo left at the canceller sum, and at shift 10 the
cancellers follow it slowly. The gain trim therefore starts to acquire in
step 11, with the gain loop's down steps and with the cancellers at shift 8,
so that most of its change comes while the cancellers follow it quickly, and
step 12 adapts the DFE with the cancellers at shift 10. The FFE is held in
steps 11 and 12 and starts in step 13.

The status registers reset to MSE_OK_TRAINING = MSE_OK_PAM5 = 0x0008_2000
(about 18 dB) and OK_HOLD = 8,192 cycles, and MSE_GATE to 0x0020_4D5C (about
12 dB). A pair keeps adapting through the hold after it first qualifies, so at
0 and 50 m most pairs enter DATA well above 18 dB, where PAM5 would still make
a few decision errors per thousand symbols. Note that a pair can still enter
DATA near 19 dB and make PAM5 decision errors, as 1 of 6 followers at 0 m near
full scale did in the start-up study. Note also that a 100 m pair that
converges settles at 17 to 22 dB in the start-up study. A pair that settles
below MSE_OK_TRAINING is neither good nor failing. The leader then restarts
it by the collapse restart after SLOW cycles, and the follower waits for a
maxwait expiry, which comes after the start-up target. The follower's first OK in SILENT waits for the same
hold.

Performance targets
-------------------

The block must meet the targets below. A test that measures one of these
figures prints it against its target.

.. list-table:: Performance targets
   :header-rows: 1

   * - Figure
     - Conditions
     - Target
   * - Steady-state slicer SNR on each pair
     - the same channel and noise as the model, at 0 m, 50 m and 100 m
     - within 0.5 dB of a double-precision model of the same architecture
   * - Residual echo plus NEXT
     - steady state on 0 m cable, the ADC's quantization excluded, echo plus
       NEXT of at least 0.3 level rms at the FFE output, and the output
       shifts set by the rule of `Echo and NEXT cancellers`_. Near that
       level the rounding of ``f`` and ``y`` to 1/256 level alone leaves the
       residual about 45 dB below the echo
     - at least 45 dB below the canceller's input echo power
   * - Loc_rcvr_status OK
     - both roles, with 150 ppm between the two clocks
     - within 300,000 symbol periods of training start
   * - Pre-decoder PAM5 symbol error rate
     - over 10**6 symbols per pair at 100 m
     - within 1.5 times the floating-point model's
