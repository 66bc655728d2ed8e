Bourget-DSP interface
=====================

This document gives everything that can be seen at the ports of ``bgt_top``:
the signals and their timing, the contract that the analog front end (AFE) must
meet, the APB4 register map, and the outcome of every case where two requests
meet on one register or resource. The arithmetic behind the ports is defined in
the specification (``doc/specification.rst``), whose symbol-index conventions
are used here.

Ports
-----

All signals are synchronous to the rising edge of ``clk`` except ``rst_n``.
Per-pair buses are packed as ``[pair][lane][bit]``, pair 0 to 3 and lane 0 (the
earlier symbol) and 1.

.. list-table:: Ports of bgt_top
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 62.5 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``adc_dsp_sample``
     - in
     - 4 x 2 x 10
     - ADC samples, two's complement
   * - ``pcs_dsp_tx_code``
     - in
     - 4 x 2 x 3
     - TX PAM5 codes from the PCS, two's complement, -2 to +2
   * - ``dsp_dac_word``
     - out
     - 4 x 2 x 10
     - DAC words after the partial-response shaper
   * - ``dsp_dec_soft``
     - out
     - 4 x 2 x 12
     - soft symbols, s12.8 in level units, deskewed
   * - ``dsp_dec_symbol``
     - out
     - 4 x 2 x 3
     - PAM5 hard decisions, -2 to +2, deskewed
   * - ``dsp_dec_valid``
     - out
     - 1
     - soft symbols and decisions valid
   * - ``dsp_afe_phase``
     - out
     - 7
     - sampling-phase command, 1/128 UI per code, cyclic
   * - ``dsp_afe_gain``
     - out
     - 6
     - AFE gain code
   * - ``ctl_dsp_role``
     - in
     - 1
     - 1 leader, 0 follower
   * - ``ctl_dsp_phase``
     - in
     - 3
     - training phase: 0 IDLE, 1 SILENT, 2 TRAINING, 3 DATA, 4 to 7 illegal
   * - ``dsp_ctl_loc_rcvr_status``
     - out
     - 1
     - Loc_rcvr_status, 1 OK
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address, bits 1 and 0 ignored
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error

Reset and the first cycle
~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` may assert at any time. The block leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises. The cycle that follows that edge is cycle
0 of the specification: the samples and codes on the ports in cycle 0 are
symbols 0 and 1, and an APB transfer can complete in cycle 0. While the block is
in reset, ``pready`` is low, ``dsp_dec_valid`` is low, the soft symbols,
decisions and DAC words are zero, ``dsp_ctl_loc_rcvr_status`` is low, and every
register holds its reset value.

An APB transfer that is in its access phase when ``rst_n`` asserts does not
complete in reset, and a write in it has no effect. If the requester keeps the
transfer up through the reset, it completes in cycle 0 or later on the reset
values of the registers. A requester that is reset with the block must start the
transfer again.

These outcomes hold when ``rst_n`` asserts at least the ``rst_n``-to-``pready``
delay plus the requester's setup time before a rising edge of ``clk``. Because
``pready`` is cleared through a flop with an asynchronous clear, a later
assertion can let the requester sample ``pready`` high at that edge while the
registers are already cleared. It then takes a write that had no effect as
done, or a read that mixes old and reset bits. Where ``rst_n`` can assert that
close to an edge, the requester must be idle or be reset with the block.

``dsp_afe_phase`` and ``dsp_afe_gain`` come from flops without reset that load
the phase command and the gain code on every clock edge, so they change only on
clock edges, also when reset asserts. In reset the command and the code hold the
reset values of the AFE register (phase 0, gain 32), and the ports show them
from the second clock edge in reset onwards. A reset in traffic can therefore
move ``dsp_afe_phase`` by many codes in one cycle, which the AFE absorbs by its
own slew limit.

Receive timing
~~~~~~~~~~~~~~

The block never stalls. ``dsp_dec_valid`` rises in cycle 10 and stays high until
the next reset. With deskew ``k_p``, lane ``l`` of pair ``p`` in cycle ``q``
carries the soft symbol and decision of symbol ``2(q - 10) + l - k_p`` (zero
where that index is negative). The DAC words of symbols ``2n`` and ``2n+1`` are
on ``dsp_dac_word`` in cycle ``n + 2``.

``dsp_ctl_loc_rcvr_status`` is the status register of the sequencer (see the
specification, Loc_rcvr_status), low in reset. The follower's status drops on
entry to TRAINING and qualifies again after its echo acquisition, so PHY control
must treat only a drop in DATA as a link failure.

AFE contract
------------

The AFE is outside the block. The block's arithmetic assumes the following.

* The ADC samples each pair twice per cycle, on lane 0 and lane 1, at the
  interpolator position, and delivers the samples of one cycle together.
* The interpolator moves toward ``dsp_afe_phase`` by at most one code per
  cycle, the shorter way round, forward when both ways are 64 codes. A step
  from 127 to 0 is +1/128 UI. A new position applies to both samples of a
  cycle, 2 to 4 cycles after the command is on the port.
* The AFE gain is ``2**((code - 32) / 16)`` times its nominal gain, about
  0.376 dB per code, and applies to the samples of a cycle 2 to 4 cycles after
  the code is on the port.
* The echo and NEXT paths are causal with a latency of ``AFE_ECHO_LATENCY`` = 8
  symbols from TX port to ADC port: the TX code of symbol ``i`` reaches no ADC
  sample before ``x[i + 8]``. Because the DAC word of symbol ``i`` leaves the
  block 4 symbols after index ``i``, the AFE and line may add no less than 4
  symbols from the DAC port to the ADC port.

Registers
---------

The APB4 slave decodes ``paddr[11:2]``. Every transfer completes with no wait
state except the two cases in `Wait states`_.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4247_5403
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0x0000_0000
     - [1:0] SLICER_MODE: 0 BY_PHASE, 1 TRAINING, 2 PAM5, 3 acts as 0 and
       reads back as 3; [4] WARM_RESTART: IDLE keeps the coefficients, the
       gain code and the timing loop
   * - 0x008
     - STATUS
     - RO
     - 0x2000_0000
     - [1:0] PHASE (last legal phase), [2] ROLE (held role, 1 leader),
       [3] LOC_RCVR_STATUS, [7:4] STEP (current schedule step), [8] FAR_END,
       [15:12] HOLDOFF (overload hold-off active, one bit per pair),
       [22:16] PHASE_CMD (``cmd``), [29:24] GAIN_CODE
   * - 0x00C
     - AFE
     - RW
     - 0x0000_2000
     - [6:0] PHASE: initial phase of the timing loop, and the phase that the
       leader holds; [13:8] GAIN: initial gain code; [16] GAIN_OVERRIDE: the
       gain code is GAIN and the gain loop is off. A write sets ``PHI`` and
       the gain code (see `Timing of register changes`_)
   * - 0x010
     - SHAPER
     - RW
     - 0x0000_2060
     - [6:0] MAIN tap ``s0`` (unsigned), [14:8] POST tap ``s1`` (signed)
   * - 0x014
     - DESKEW
     - RW
     - 0x0000_0000
     - [4p+3:4p] delay of pair ``p`` in symbols; a written value above 8 is
       stored as 8
   * - 0x018
     - CANCEL_SHIFT
     - RW
     - 0x0000_0000
     - [8p+2:8p] echo shift ``SE_p``, [8p+6:8p+4] NEXT shift ``SN_p``, each
       two's complement, -4 to 3. ID version 0x02 has two-bit fields at 4p
       and 4p+2 instead
   * - 0x020
     - COEF_ADDR
     - RW
     - 0x0000_0000
     - [6:0] TAP, [9:8] FILTER, [13:12] PAIR, [18:16] UNIT
   * - 0x024
     - COEF_WDATA
     - RW
     - 0x0000_0000
     - [23:0] value to load, two's complement for every unit (a negative
       gain-trim value loads as 0)
   * - 0x028
     - COEF_RDATA
     - RO
     - 0x0000_0000
     - [31:0] value read, sign-extended (gain trim zero-extended)
   * - 0x02C
     - COEF_CMD
     - RW
     - 0x0000_0000
     - write [1:0]: 1 READ, 2 LOAD, 0 and 3 no operation; read [0] BUSY
   * - 0x030
     - CNT_ILLEGAL_PHASE
     - RO, write clears
     - 0x0000_0000
     - [15:0] cycles with an illegal phase code
   * - 0x034
     - FFE_MAIN_INIT
     - RW
     - 0x0004_0000
     - [19:0] initial stored value of the FFE main tap, two's complement,
       clamped to the FFE range when written
   * - 0x038
     - GAIN_INIT
     - RW
     - 0x0003_0000
     - [19:0] initial stored value of the gain trim, clamped to its range when
       written
   * - 0x03C
     - RETRAIN
     - WO
     - 0x0000_0000
     - write [0] = 1: restart training (see the specification, Restarts);
       reads 0
   * - 0x040 + 4p
     - CNT_ILLEGAL_TX[p]
     - RO, write clears
     - 0x0000_0000
     - [15:0] illegal TX codes of pair ``p``
   * - 0x050 + 4p
     - CNT_FFE_SAT[p]
     - RO, write clears
     - 0x0000_0000
     - [15:0] FFE output saturations of pair ``p``
   * - 0x060 + 4p
     - CNT_SUM_SAT[p]
     - RO, write clears
     - 0x0000_0000
     - [15:0] canceller-sum saturations of pair ``p``
   * - 0x070
     - ADAPT_CTRL
     - RW
     - 0x0000_0000
     - [4:0] MASK: bit 0 echo, 1 NEXT, 2 FFE, 3 DFE, 4 gain trim;
       [5] AGC: gain loop on; [6] AGC_DOWN_ONLY;
       [8] RESIDUAL: echo and NEXT adapt from the residual instead of the
       slicer error; [10:9] TIMING_MODE: 0 HOLD, 1 ACQUIRE, 2 TRACK, 3 COAST
       (forced to COAST on an overload hold-off, or while every counted timing
       pair fails, as the specification states);
       [31] SOFTWARE: these fields and ADAPT_STEP replace the schedule's
   * - 0x074
     - ADAPT_STEP
     - RW
     - 0x0000_0000
     - step shifts: [4:0] echo, [9:5] NEXT, [14:10] FFE, [19:15] DFE,
       [24:20] gain trim
   * - 0x078
     - FREEZE
     - RW
     - 0x0000_0000
     - [4:0] per unit as in MASK, [31] GLOBAL
   * - 0x07C
     - STICKY
     - RW1C
     - 0x0000_0000
     - [0] MAXWAIT, [1] RETRAIN, [2] RAIL_STEP, [3] TIMING_LIMIT,
       [4] FREQ_CLAMP, [11:8] OVERLOAD per pair; each is set at the end of
       the cycle in which its counter counts the event, also when the counter
       has stopped at 65535, and cleared by writing 1
   * - 0x080 + 4p
     - CNT_CLAMP[p]
     - RO, write clears
     - 0x0000_0000
     - [15:0] symbols of pair ``p`` whose updates clamped a coefficient
   * - 0x090
     - CNT_SLIP_FWD
     - RO, write clears
     - 0x0000_0000
     - [15:0] forward slips of the phase command (127 to 0)
   * - 0x094
     - CNT_SLIP_BACK
     - RO, write clears
     - 0x0000_0000
     - [15:0] backward slips of the phase command (0 to 127)
   * - 0x098
     - CNT_TIMING_LIMIT
     - RO, write clears
     - 0x0000_0000
     - [15:0] cycles in which the phase command was slew-limited
   * - 0x09C
     - CNT_FREQ_CLAMP
     - RO, write clears
     - 0x0000_0000
     - [15:0] clamps of the timing-loop frequency
   * - 0x0A0
     - CNT_RAIL_STEP
     - RO, write clears
     - 0x0000_0000
     - [15:0] gain-code steps down on rail samples
   * - 0x0A4
     - CNT_MAXWAIT
     - RO, write clears
     - 0x0000_0000
     - [15:0] maxwait expiries
   * - 0x0A8
     - CNT_RETRAIN
     - RO, write clears
     - 0x0000_0000
     - [15:0] drops of Loc_rcvr_status in DATA
   * - 0x0B0 + 4p
     - CNT_OVERLOAD[p]
     - RO, write clears
     - 0x0000_0000
     - [15:0] overload hold-offs of pair ``p``
   * - 0x0C0 + 4p
     - MSE[p]
     - RO
     - 0x7FFF_FFFF
     - [30:0] ``A_mse`` of pair ``p``
   * - 0x0D0 + 4p
     - SIGNAL[p]
     - RO
     - 0x0000_0000
     - [30:0] ``A_sig`` of pair ``p``
   * - 0x0E0 + 4p
     - RESIDUAL[p]
     - RO
     - 0x0000_0000
     - [30:0] ``A_res`` of pair ``p``
   * - 0x0F0 + 4p
     - POLARITY[p]
     - RO
     - 0x0000_0000
     - [31:0] ``A_pol`` of pair ``p``, sign-extended
   * - 0x100
     - TIMING_GAIN
     - RW
     - 0x0005_9CA4
     - [4:0] KP_ACQUIRE (4), [9:5] KI_ACQUIRE (5), [14:10] KP_TRACK (7),
       [19:15] KI_TRACK (11)
   * - 0x104
     - TIMING_TARGET
     - RW
     - 0x0000_0000
     - [15:0] TARGET for PAM5, [31:16] TARGET for training, two's complement
   * - 0x108
     - TIMING_SCALE
     - RW
     - 0x0000_1010
     - [4:0] SCALE for PAM5, [12:8] SCALE for training (16 is 1.0)
   * - 0x10C
     - TIMING_PHASE
     - RO
     - 0x0000_0000
     - [22:0] ``PHI``
   * - 0x110
     - TIMING_FREQ
     - RO
     - 0x0000_0000
     - [31:0] ``I`` (``2**-24`` code per cycle)
   * - 0x114
     - TIMING_LIMIT
     - RW
     - 0x0000_1000
     - [22:0] FREQ_LIMIT, the clamp of the timing-loop frequency ``I`` in
       ``2**-16`` code per cycle
   * - 0x120
     - AGC_CTRL
     - RW
     - 0x0000_1008
     - [3:0] WINDOW (window of ``2**max(WINDOW, 4)`` cycles), [15:8]
       RAIL_LIMIT (0 turns rail steps off)
   * - 0x124
     - AGC_BAND
     - RW
     - 0x0140_00A0
     - [9:0] LOW (160), [25:16] HIGH (320), peak magnitudes
   * - 0x140
     - SCHED_START
     - RW
     - 0x0F8F_0F30
     - first step of: [3:0] follower SILENT, [7:4] follower TRAINING,
       [11:8] follower DATA, [19:16] leader SILENT, [23:20] leader TRAINING,
       [27:24] leader DATA
   * - 0x144
     - TIMERS
     - RW
     - 0x0400_0004
     - [15:0] MINWAIT, [31:16] MAXWAIT, in units of 256 cycles
   * - 0x148
     - STATUS_HOLD
     - RW
     - 0x0800_2000
     - [15:0] OK_HOLD, [31:16] FAIL_HOLD, in cycles
   * - 0x14C
     - HOLD_TIMES
     - RW
     - 0x0100_0400
     - [15:0] FAR_END_HOLD, [31:16] OVERLOAD_FAIL, in cycles
   * - 0x150
     - AVERAGE
     - RW
     - 0x00FF_088A
     - [3:0] MSE_SHIFT, [7:4] SIGNAL_SHIFT, [11:8] RESIDUAL_SHIFT,
       [19:16] STATUS_PAIRS, [23:20] TIMING_PAIRS
   * - 0x160
     - MSE_OK_PAM5
     - RW
     - 0x0008_2000
     - [30:0] MSE_OK for PAM5 (about 18 dB)
   * - 0x164
     - MSE_FAIL_PAM5
     - RW
     - 0x0010_3000
     - [30:0] MSE_FAIL for PAM5 (about 15 dB)
   * - 0x168
     - MSE_OK_TRAINING
     - RW
     - 0x0008_2000
     - [30:0] MSE_OK for training (about 18 dB)
   * - 0x16C
     - MSE_FAIL_TRAINING
     - RW
     - 0x0033_3000
     - [30:0] MSE_FAIL for training (about 10 dB)
   * - 0x170
     - SIGNAL_PAM5
     - RW
     - 0x0080_0000
     - [30:0] SIGNAL for PAM5 (a quarter of ``E[a**2]``)
   * - 0x174
     - SIGNAL_TRAINING
     - RW
     - 0x0080_0000
     - [30:0] SIGNAL for training
   * - 0x178
     - FAR_END_LEVEL
     - RW
     - 0x0019_0000
     - [30:0] FAR_END_LEVEL (about 0.1 level squared)
   * - 0x17C
     - MSE_GATE
     - RW
     - 0x0020_4D5C
     - [30:0] MSE_GATE, the ``A_mse`` at and above which a step with GATE
       holds the pair's FFE, DFE and gain trim (about 12 dB)
   * - 0x180
     - COLLAPSE_HOLD
     - RW
     - 0x8000_2000
     - [15:0] FAILING, [31:16] SLOW, the holds of the collapse restart in
       cycles (0 turns the condition off)
   * - 0x184
     - COLLAPSE_STEP
     - RW
     - 0x0000_000C
     - [3:0] STEP, the step that the schedule starts at a collapse restart
   * - 0x188
     - FFE_ALT_PRE_INIT
     - RW
     - 0x0003_0000
     - [19:0] initial stored value of FFE tap ``P-1`` in the second start,
       two's complement, clamped to the FFE range when written
   * - 0x18C
     - FFE_ALT_POST_INIT
     - RW
     - 0x000F_0000
     - [19:0] initial stored value of FFE tap ``P+1`` in the second start,
       two's complement, clamped to the FFE range when written
   * - 0x190
     - COLLAPSE_START
     - RO
     - 0x0000_0000
     - [3:0] ``ALT`` of each pair (1: the second FFE start)
   * - 0x200 + 8s
     - STEP_CTRL[s]
     - RW
     - see below
     - [4:0] MASK, [5] AGC, [6] AGC_DOWN_ONLY, [8] RESIDUAL,
       [10:9] TIMING_MODE, [11] STATUS_HOLD, [12] EXIT_FAR_END, [13] LAST,
       [14] GATE, [15] COLLAPSE, [31:16] DURATION (units of 256 cycles)
   * - 0x204 + 8s
     - STEP_SHIFT[s]
     - RW
     - see below
     - step shifts as in ADAPT_STEP

The reset values of STEP_CTRL and STEP_SHIFT are those of the specification's
reset schedule:

.. list-table:: Reset values of the schedule
   :header-rows: 1

   * - Step
     - STEP_CTRL
     - STEP_SHIFT
   * - 0
     - 0x0010_0020
     - 0x0000_0000
   * - 1
     - 0x0020_021C
     - 0x0084_1400
   * - 2
     - 0x0000_241C
     - 0x0094_9C00
   * - 3
     - 0x0008_0E60
     - 0x0000_0000
   * - 4
     - 0x0008_0F03
     - 0x0000_00E7
   * - 5
     - 0x0008_0F03
     - 0x0000_0108
   * - 6
     - 0x0020_4C1F
     - 0x0094_9D08
   * - 7
     - 0x0000_641F
     - 0x00A5_214A
   * - 8
     - 0x0010_0020
     - 0x0000_0000
   * - 9
     - 0x0020_0103
     - 0x0000_00E7
   * - 10
     - 0x0010_1103
     - 0x0000_014A
   * - 11
     - 0x0040_0173
     - 0x0080_0108
   * - 12
     - 0x0020_011B
     - 0x0084_154A
   * - 13
     - 0x0020_001F
     - 0x0094_9D29
   * - 14
     - 0x0000_A01F
     - 0x00A5_214A
   * - 15
     - 0x0000_241F
     - 0x00A5_214A

Fields not listed read as zero and ignore writes. A read returns the value that
the register holds in the cycle in which the transfer completes. A register
change takes effect in the cycle after the write completes, except where `Timing
of register changes`_ says otherwise. STATUS.ROLE follows ``ctl_dsp_role`` one
cycle later while the held phase is IDLE and keeps the role taken when the phase
left IDLE otherwise.

Counters
~~~~~~~~

Every counter is 16 bits wide, counts every event (up to two per cycle where
both lanes have one) and stops at 65535. A write of any value that completes at
the end of cycle C0 clears it at the end of C0. The events counted at the end of
C0 are kept, so the counter then holds the number of events of C0 and no event
is lost.

An event is counted in a fixed cycle, and a read that completes in a later cycle
includes it.

.. list-table:: Cycle in which an event is counted
   :header-rows: 1

   * - Counter
     - Event
     - Counted at the end of cycle
   * - CNT_ILLEGAL_TX
     - illegal code of symbol ``2n`` or ``2n+1`` on the TX port
     - ``n + 1``
   * - CNT_FFE_SAT
     - saturation of ``f[2n]`` or ``f[2n+1]``
     - ``n + 7``
   * - CNT_SUM_SAT
     - saturation of ``y[2n]`` or ``y[2n+1]``
     - ``n + 9``
   * - CNT_ILLEGAL_PHASE
     - illegal code on ``ctl_dsp_phase`` in cycle ``q``
     - ``q + 1``
   * - CNT_CLAMP
     - an update of symbol ``2n`` or ``2n+1`` that clamped a coefficient, or
       a gain compensation that clamped, in cycle ``c`` (``c = n + 9`` for an
       update)
     - ``c + 1``
   * - CNT_SLIP_FWD, CNT_SLIP_BACK, CNT_TIMING_LIMIT
     - a step or limit of ``cmd`` decided in cycle ``c``
     - ``c + 1``
   * - CNT_FREQ_CLAMP
     - a clamp of ``I`` in the loop update of cycle ``c``
     - ``c + 1``
   * - CNT_RAIL_STEP
     - a rail step decided in cycle ``c``
     - ``c + 1``
   * - CNT_MAXWAIT
     - an expiry at the end of cycle ``c``
     - ``c``
   * - CNT_RETRAIN
     - the status goes NOT_OK at the end of cycle ``c`` with the phase of
       ``c`` DATA
     - ``c``
   * - CNT_OVERLOAD
     - a hold-off active in cycle ``c`` and not in ``c - 1``
     - ``c``

Transfer rules
~~~~~~~~~~~~~~

A transfer completes with PSLVERR high, and changes nothing, when:

* the address is not in the map,
* it writes a read-only register (ID, STATUS, COEF_RDATA, MSE, SIGNAL,
  RESIDUAL, POLARITY, TIMING_PHASE, TIMING_FREQ, COLLAPSE_START),
* it writes with any ``pstrb`` bit low,
* it writes READ or LOAD to COEF_CMD while COEF_ADDR names no coefficient.

``prdata`` is zero except in the access phase (``psel`` and ``penable`` high)
of a read that does not fail, where it shows the register's value in that
cycle, also while a COEF_RDATA read is held by BUSY. Out of reset, ``pready``
is high in every cycle outside the access phase. ``pprot`` is ignored.

Coefficient access
~~~~~~~~~~~~~~~~~~

COEF_ADDR names one coefficient. UNIT is 0 echo (TAP 0 to 127), 1 NEXT (FILTER
0 to 2, TAP 0 to 47), 2 FFE (TAP 0 to 15), 3 DFE (TAP 0 to 11 for taps 1 to
12) and 4 gain trim (TAP 0). FILTER must be 0 for every unit but NEXT. NEXT
filter ``j`` of pair ``p`` is driven by pair ``(p + 1 + j) mod 4``.

Let a write of READ or LOAD to COEF_CMD complete at the end of cycle C0.

* LOAD stores ``clamp(COEF_WDATA, range)`` at the end of cycle C1. Every
  computation made in cycle C2 or later uses the new value. The specification
  lists the cycle in which each coefficient is read for a given symbol pair,
  which fixes exactly which symbols see the new value. Every soft symbol on the
  RX port from cycle C1 + 12 onwards uses it, whatever the deskew.
* READ captures the coefficient as it is held in cycle C1 and places it in
  COEF_RDATA at the end of cycle C2.
* BUSY is high in cycles C1 and C2 and low from C3.

Wait states
~~~~~~~~~~~

While BUSY is high, a read of COEF_RDATA and a write to COEF_CMD are held with
``pready`` low until the cycle in which BUSY is low, and then complete. The
wait is decided by address and direction alone, so a COEF_CMD write that will
fail (a partial strobe, an invalid COEF_ADDR) waits first and then completes
with PSLVERR. Every other transfer, including a read of COEF_CMD, completes
without a wait state.

Timing of register changes
~~~~~~~~~~~~~~~~~~~~~~~~~~

Let the write complete at the end of cycle C0.

.. list-table:: When a configuration change is seen
   :header-rows: 1

   * - Register
     - First use
   * - CTRL.SLICER_MODE
     - symbols sliced in cycle C1 and later (symbols ``2n``, ``2n+1`` are
       sliced in cycle ``n + 8``)
   * - AFE
     - ``PHI`` and the gain code are set at the end of C1, so ``dsp_afe_gain``
       shows GAIN from C3 and ``dsp_afe_phase`` starts to move toward PHASE
       in C4, one code per cycle. GAIN_OVERRIDE acts from C1
   * - RETRAIN
     - the restart happens at the end of C1
   * - Schedule registers
     - at the next start of a step, so a step that starts at the end of C1 or
       later takes the new entry, and one that starts at the end of C0 the old
   * - Every other sequencer, timing and gain register
     - from C1
   * - SHAPER
     - DAC words on the port from cycle C2
   * - DESKEW
     - the RX port from cycle C2: lane ``l`` of pair ``p`` in cycle ``q``
       carries symbol ``2(q - 10) + l - k``, with ``k`` the value held in cycle
       ``q - 1``. Lowering the delay skips symbols and raising it repeats them,
       once, at the change.
   * - CANCEL_SHIFT
     - estimates of symbols ``2n``, ``2n+1`` use the shift held in cycle
       ``n + 6``
   * - ADAPT_CTRL, ADAPT_STEP, FREEZE
     - updates computed in cycle C1 and later (the updates of symbols ``2n``,
       ``2n+1`` are computed in cycle ``n + 9``), and the timing and gain-loop
       modes of C1 and later
   * - ``ctl_dsp_phase``, ``ctl_dsp_role``
     - a phase on the port in cycle ``q`` is held from cycle ``q + 1`` and
       selects the slicer set of the symbols sliced from cycle ``q + 1``

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table:: Outcome where requests meet
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two coefficient commands
     - one at a time: the second write to COEF_CMD waits until BUSY is low
   * - LOAD and READ of one coefficient
     - in command order; a READ after a LOAD returns the loaded value
   * - COEF_ADDR or COEF_WDATA written while BUSY
     - allowed; the command in flight uses the values captured when it was
       written
   * - Counter cleared while it counts
     - the counter takes the events of that cycle
   * - LOAD and an LMS update of one coefficient in one cycle
     - the load wins and the update is discarded; a clamp of the discarded
       update is still counted
   * - READ of an adapting coefficient
     - the value held in cycle C1
   * - DESKEW changed in traffic
     - as in the table above, one skip or repeat per pair at the change
   * - Illegal code on ``ctl_dsp_phase``
     - the last legal phase is kept and CNT_ILLEGAL_PHASE counts the cycle
   * - STICKY bit set and cleared in one cycle
     - the bit stays set
   * - AFE written while the timing loop or gain loop runs
     - the write sets ``PHI`` and the code at the end of C1 and the loops go on
       from there; a gain step decided in C1 is discarded, and its
       compensation is not applied
   * - Coefficient load, reinitialization, gain compensation and LMS update
       of one coefficient in one cycle
     - the load wins, then the reinitialization, then the compensation
   * - RETRAIN acting in the cycle in which the phase becomes IDLE
     - every unfrozen unit is reinitialized, whatever WARM_RESTART says
   * - RETRAIN acting in the cycle in which the phase changes to SILENT,
       TRAINING or DATA
     - the schedule starts at the first step of the new phase, and the
       restart of RETRAIN applies as well
   * - RETRAIN acting in the cycle of a maxwait expiry
     - both act: the expiry is counted and sets STICKY.MAXWAIT, and every
       unfrozen unit is reinitialized, in SILENT too
   * - RETRAIN acting in the cycle of a windup restart
     - both act: every unfrozen unit is reinitialized, the echo and NEXT
       cancellers too, and the timing loop clears ``I`` and its detector
       registers as the windup restart says
   * - A maxwait expiry in the cycle of a windup restart
     - both act: the expiry is counted and sets STICKY.MAXWAIT, and the FFE,
       DFE and gain trim are reinitialized while the cancellers are kept
   * - A collapse restart in the cycle of a restart of the schedule (the
       first cycle of TRAINING, a maxwait expiry or RETRAIN)
     - both act: the pair is reinitialized from the first start, every
       start bit is cleared, and the schedule starts at the first step of the
       phase instead of COLLAPSE_STEP
   * - A collapse restart and the negated-pair rule for one pair in one cycle
     - both act, and the pair is reinitialized once from its new start
   * - A collapse restart in the cycle in which the current step would end
     - the schedule starts COLLAPSE_STEP
