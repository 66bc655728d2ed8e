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

``dsp_afe_phase`` and ``dsp_afe_gain`` come from flops without reset that load
the programmed values on every clock edge, so they change only on clock edges,
also when reset asserts. They hold the reset values of the AFE register from the
first clock edge in reset onwards.

Receive timing
~~~~~~~~~~~~~~

The block never stalls. ``dsp_dec_valid`` rises in cycle 10 and stays high until
the next reset. With deskew ``k_p``, lane ``l`` of pair ``p`` in cycle ``q``
carries the soft symbol and decision of symbol ``2(q - 10) + l - k_p`` (zero
where that index is negative). The DAC words of symbols ``2n`` and ``2n+1`` are
on ``dsp_dac_word`` in cycle ``n + 2``.

Loc_rcvr_status is low until the start-up sequencer is built.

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
     - 0x4247_5401
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0x0000_0000
     - [1:0] SLICER_MODE: 0 BY_PHASE, 1 TRAINING, 2 PAM5, 3 acts as 0 and
       reads back as 3
   * - 0x008
     - STATUS
     - RO
     - 0x0000_0000
     - [1:0] PHASE (last legal phase), [2] ROLE (held role, 1 leader),
       [3] LOC_RCVR_STATUS
   * - 0x00C
     - AFE
     - RW
     - 0x0000_2000
     - [6:0] PHASE command, [13:8] GAIN code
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
     - [4p+1:4p] echo shift ``SE_p``, [4p+3:4p+2] NEXT shift ``SN_p``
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
       [8] RESIDUAL: echo and NEXT adapt from the residual instead of the
       slicer error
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
   * - 0x080 + 4p
     - CNT_CLAMP[p]
     - RO, write clears
     - 0x0000_0000
     - [15:0] symbols of pair ``p`` whose updates clamped a coefficient

Fields not listed read as zero and ignore writes. A read returns the value that
the register holds in the cycle in which the transfer completes. A register
change takes effect in the cycle after the write completes, except where `Timing
of register changes`_ says otherwise. STATUS.ROLE follows ``ctl_dsp_role`` one
cycle later while the held phase is IDLE and keeps the role taken when the phase
left IDLE otherwise.

Counters
~~~~~~~~

Every counter is 16 bits wide, counts every event (up to two per cycle where
both lanes have one) and stops at 65535. A write of any value clears it. When a
clear and events meet in one cycle, the counter takes the number of events of
that cycle, so no event is lost.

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
     - an update of symbol ``2n`` or ``2n+1`` that clamped a coefficient
     - ``n + 10``

A clear written in the same cycle as the count keeps that cycle's events.

Transfer rules
~~~~~~~~~~~~~~

A transfer completes with PSLVERR high, and changes nothing, when:

* the address is not in the map,
* it writes a read-only register (ID, STATUS, COEF_RDATA),
* it writes with any ``pstrb`` bit low,
* it writes READ or LOAD to COEF_CMD while COEF_ADDR names no coefficient.

``prdata`` is zero for writes and for failed transfers. ``pprot`` is ignored.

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
     - ``dsp_afe_phase`` and ``dsp_afe_gain`` from cycle C2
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
       ``2n+1`` are computed in cycle ``n + 9``)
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
