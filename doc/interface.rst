Sinhalite-DEMOD interface specification
=======================================

The block demodulates 32 single-carrier QAM channels. Samples arrive from the
channelizer on an AXI4-Stream slave, one channel per transfer, and leave as
symbol records on an AXI4-Stream master towards the FEC bank. Software
configures the channels, applies configuration and reads status through an
APB4 slave, and is told of events by a level interrupt. Everything runs on
one clock with one synchronous active-low reset.

This document specifies everything that can be seen at the ports. The
arithmetic behind the records is in the datapath specification
(``doc/datapath.rst``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - The only clock, 575 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``i_s_axis_tvalid``
     - in
     - 1
     - Input sample valid.
   * - ``o_s_axis_tready``
     - out
     - 1
     - High whenever the block is out of reset. Low during reset.
   * - ``i_s_axis_tdata``
     - in
     - 32
     - I in bits 11:0, Q in bits 27:16, both two's complement. Other bits
       are ignored.
   * - ``i_s_axis_tuser``
     - in
     - 5
     - Channel number.
   * - ``o_m_axis_tvalid``
     - out
     - 1
     - Output record valid.
   * - ``i_m_axis_tready``
     - in
     - 1
     - Backpressure from the FEC bank.
   * - ``o_m_axis_tdata``
     - out
     - 96
     - Output record, see below.
   * - ``i_apb_psel``
     - in
     - 1
     - APB4 select.
   * - ``i_apb_penable``
     - in
     - 1
     - APB4 enable.
   * - ``i_apb_pwrite``
     - in
     - 1
     - APB4 write.
   * - ``i_apb_paddr``
     - in
     - 14
     - Byte address. Bits 1:0 are ignored.
   * - ``i_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``i_apb_pstrb``
     - in
     - 4
     - Byte strobes of a write.
   * - ``i_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``o_apb_pready``
     - out
     - 1
     - Ready, in the third cycle of the access phase. Low during reset.
   * - ``o_apb_prdata``
     - out
     - 32
     - Read data.
   * - ``o_apb_pslverr``
     - out
     - 1
     - Error response.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, active high.

Input stream
------------

Each transfer carries one complex sample of the channel named in TUSER.
Every channel runs at a fixed 14 Msample/s, which is 0.779 transfers per
clock in aggregate. The channelizer cannot be stalled, so TREADY is high in
every cycle out of reset and a transfer happens whenever TVALID is high.

A sample is kept only when its channel is active (enabled in the active
configuration). Samples of other channels are discarded. Each channel has a
FIFO of 32 samples. When a sample arrives for a full FIFO it is dropped, the
channel's ``OVERFLOW`` sticky bit is set, and the next sample that is stored
carries a discontinuity mark. The mark makes the channel's records invalid
with the gap flag set until the channel has re-acquired (see the event
table). A channel's FIFO is emptied when the channel is added or removed.

Loss of signal (LOS) is declared for a channel when its short-window input
power falls below ``LOS.POWER``, or when no sample of the active channel has
arrived for ``LOS.TIMEOUT`` x 64 cycles. The short window is a block of
16 consecutive samples of the channel. At the end of each block the mean
of I^2 + Q^2 over the block, in units of the 12-bit input squared and
shifted right by 8, is compared with ``LOS.POWER``. LOS by power starts
with the first sample stored after a block below the threshold and ends
with the first sample stored after a block at or above it. It travels
in-band with the samples. The second sets the channel's ``LOS`` status bit and its
``LOS`` sticky bit directly, because no sample is there to carry it, and it
makes bits 3, 4 and 6 (lock and valid) of the channel's ``STATE`` register
read 0 and bit 7 (LOS) read 1 until a sample of the channel arrives again.

A stop of a channel's samples is handled like an overflow. The first
sample of an active channel that arrives after 2 or more 64-cycle ticks
without one (a stop of three samples or more at 14 Msample/s is always
caught) carries the discontinuity mark, whether or not LOS by timeout was
declared, unless ``LOS.TIMEOUT`` is 0, which turns the mark off with the
timeout. The records from it on are invalid with the gap flag set
until the channel has re-acquired. The first sample after the channel is
added is never marked. The channel's ``OVERFLOW`` sticky bit is set by the
mark, because the symbol side sees one kind of discontinuity. It is set
when the symbol side decides the record that the marked sample reaches,
at least 121 cycles and at most one symbol period plus 150 cycles after
that sample's transfer (up to 219 cycles at 7 Msym/s and 668 cycles at
1 Msym/s in simulation with 32 channels).

Output stream
-------------

Every T/2 pair of interpolants of an active channel yields exactly one
record, valid or not. Records of one channel leave in the order of their
symbols. Records of different channels interleave in no fixed order. The
master obeys the AXI4-Stream rules: once TVALID is high it stays high, with
TDATA unchanged, until TREADY is high.

TREADY may be low in any cycle. Records then wait in the output FIFO of 64
records, the symbol and sample pipelines stop behind it, and samples wait
in the input FIFOs. With 32 channels at 7 Msym/s the block absorbs the
following patterns with no input overflow:

* TREADY low on 10% of cycles at random,
* random stalls of 1 to 300 cycles that hold TREADY low on 10% of cycles,
* stalls of up to 1,400 cycles in a row, where each stall and the ready
  time after it are at most 10% low.

A stall of 1,600 cycles at that load fills the input FIFOs, and one of
2,000 cycles overflows them, with the outcome given under Input stream.

The record is 96 bits.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``EQ_I``
     - Equalized, derotated in-phase coordinate, signed. Odd level 2k+1 is
       at (2k+1) x 512.
   * - 31:16
     - ``EQ_Q``
     - Equalized quadrature coordinate, same scale.
   * - 37:32
     - ``DEC_I``
     - Hard decision, in-phase, as the signed odd level (-31 to +31).
   * - 43:38
     - ``DEC_Q``
     - Hard decision, quadrature.
   * - 59:44
     - ``ERR_I``
     - Error ``EQ_I - DEC_I x 512``, signed, saturated to 16 bits.
   * - 75:60
     - ``ERR_Q``
     - Error ``EQ_Q - DEC_Q x 512``.
   * - 80:76
     - ``CH``
     - Channel number.
   * - 81
     - ``VALID``
     - The decision may be used. Set only in TRACK after lock qualification
       and when no event is flagged on the record or within the hold-back
       window after it.
   * - 82
     - ``CARRIER_LOCK``
     - Carrier loop in NARROW or TRACK.
   * - 83
     - ``TIMING_LOCK``
     - Timing loop locked (the in-band timing lock flag of the on-time
       interpolant).
   * - 84
     - ``EQ_DD``
     - The equalizer ran one of its TRACK modes on this symbol (gated,
       multimodulus, DD or fine). 0 is CMA or frozen.
   * - 85
     - ``GAP``
     - Set from a discontinuity or LOS until the channel has re-acquired.
   * - 86
     - ``CYCLE_SLIP``
     - A cycle slip was detected on this symbol.
   * - 87
     - ``QUAD_JUMP``
     - A quadrant jump was detected on this symbol.
   * - 95:88
     - reserved
     - Zero.

The decision of a valid record equals the transmitted symbol up to one
rotation by a multiple of 90 degrees. The rotation is fixed for the lock
and changes only across a flagged cycle slip or quadrant jump. Resolving
the rotation is the FEC's job.

A cycle slip or a quadrant jump clears ``VALID`` on the record that carries
its flag and on every record of the channel still held when it is detected
(up to 64 records before it). The lock stays qualified, so the records
after it are valid again, and their rotation may differ from that of the
valid records before it by 90 degrees per slip.

Each record is held back by 64 records of its channel before it leaves.
When an event is detected, every record still held for that channel and the
records after it up to re-qualification leave with ``VALID`` clear. A
record leaves when the channel's 64th later record arrives, or when the
channel is removed, so every record leaves and the output of a channel lags
its input by 64 symbols plus the pipeline latency.

Register access
---------------

The APB4 slave inserts two wait states in every access, reads and writes
alike: ``o_apb_pready`` is high in the third cycle of the access phase.
The status words come from a RAM, and the fixed count keeps every access
alike.
Registers are 32 bits wide and word aligned. A write honours the byte
strobes. An access to an unmapped address, a write to a read-only register
and a read of a write-only register complete with ``o_apb_pslverr`` high and
change nothing. A status read whose mirror word fails its parity check also
completes with ``o_apb_pslverr`` high. Reserved bits read as zero and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - Reads 0x5D4D0100.
   * - 0x004
     - ``CTRL``
     - RW
     - Bit 0 ``IRQ_EN``, the global interrupt enable. Reset 0.
   * - 0x008
     - ``CH_ACTIVE``
     - RO
     - Bit n is the enable of channel n's active configuration.
   * - 0x00C
     - ``APPLY``
     - WO
     - Bits 4:0 ``CH``, bit 8 ``RESTART``. Requests that channel CH's
       pending configuration be copied to its active configuration. Every
       write requests an apply, whatever its byte strobes, and a byte whose
       strobe is low is taken as 0. A write with ``PSTRB`` 0 thus applies
       channel 0 without ``RESTART``, and one with only byte 1 strobed
       applies channel 0 with the ``RESTART`` bit it carries.
   * - 0x010
     - ``APPLY_PENDING``
     - RO
     - Bit n is set from an apply request for channel n until the copy is
       made.
   * - 0x014
     - ``IRQ_SUMMARY``
     - RO
     - Bit n is set when channel n has a sticky bit set whose event is
       enabled in ``IRQ_EVENT_EN`` and the channel is enabled in
       ``IRQ_CH_EN``.
   * - 0x018
     - ``IRQ_CH_EN``
     - RW
     - Per-channel interrupt enable. Reset 0.
   * - 0x01C
     - ``IRQ_EVENT_EN``
     - RW
     - Per-event interrupt enable, bits as in the sticky register. Reset 0.
   * - 0x020
     - ``PARITY_INJECT``
     - RW
     - Bits 4:0 ``CH``, bits 11:8 ``RAM``, bit 16 ``ARM``. While ARM is set,
       the next write of channel CH's word in context RAM number RAM stores
       inverted parity, and ARM clears. RAM numbers are listed in the
       datapath specification. Reset 0.
   * - 0x024
     - ``STATS_WINDOW``
     - RW
     - Bits 23:0, symbols per detector statistics window. Reset 4096.
   * - 0x028
     - ``TIMING_LOOP``
     - RW
     - Bits 4:0 ``KP`` and bits 12:8 ``KI`` as right shifts, bits 7:5
       ``KP_TRACK`` and bits 15:13 ``KI_TRACK``, the extra shifts used
       while the channel shows timing lock, bits 31:16 ``RUNAWAY``, the
       integrator limit.
   * - 0x02C
     - ``EQ_STEP``
     - RW
     - Right shifts: bits 3:0 CMA step, 7:4 DD step of the FFE, 11:8 DD step
       of the DFE, 15:12 leakage. Bits 31:16 ``TAP_BOUND``. A DD step field
       of 0 selects the modulation's default. Reset 0x7000C008.
   * - 0x030
     - ``EQ_DIVERGE``
     - RW
     - Bits 15:0, the error power limit, in units of 2^16 LSB^2 of the
       common grid on which odd level 1 is 512. Each job compares
       trunc(sr^2 + si^2, 16) of the equalizer's stored error s with it.
       Bits 31:16, the jobs in a row above the limit that declare
       divergence (0 turns this check off). Jobs that run the equalizer
       in FREEZE hold the count, which are those in HOLD and RESTART and
       those in SETTLE, ACQ and NARROW of a re-acquisition that keeps the
       equalizer. Every other job counts.
   * - 0x034
     - ``AGC_LOOP``
     - RW
     - Right shifts: bits 3:0 DC loop, 7:4 I/Q gain loop, 11:8 I/Q phase
       loop, 15:12 AGC loop. Bits 18:16 ``GEAR``, the most by which each
       shift grows with the channel's age in samples.
   * - 0x038
     - ``HIT_DETECT``
     - RW
     - Bits 7:0 short-window to long-term error power ratio, UQ4.4. The
       ratio also sets the burst detector's limit, 12 times the ratio in
       mean error powers over three symbols, and 0 turns both tests off.
       Bits 15:8 outer-error threshold, UQ3.5 level spacings. Bits 19:16
       outer errors needed.
   * - 0x03C
     - ``AGC_TRACK``
     - RW
     - Right shifts used in place of the ``AGC_LOOP`` shifts while the
       channel is in TRACK: bits 4:0 DC loop, 12:8 I/Q gain loop, 20:16
       I/Q phase loop, 28:24 AGC loop. A value above 22 acts as 22, and
       0 leaves the loop on its geared ``AGC_LOOP`` shift.
   * - 0x040 to 0x04C
     - ``PROFILE0`` to ``PROFILE3``
     - RW
     - Carrier loop gains as right shifts: bits 4:0 ACQ Kp, 9:5 ACQ Ki,
       14:10 NARROW Kp, 19:15 NARROW Ki, 24:20 TRACK Kp, 29:25 TRACK Ki.
       ``PROFILE1`` resets to the gains recommended for channels that
       acquire with the CPD (0x16440C81), the others to those recommended
       for the PD (0x16430861).
   * - 0x050
     - ``EQ_ANCHOR``
     - RW
     - Bits 4:0 ``SHIFT``, the right shift s of the equalizer's phase
       anchor turn. 0 selects the modulation's default, 1 to 30 are used
       as s, and 31 turns the anchor off. Bit 8 ``SPIKE`` selects the
       FFE's reset taps, the RRC start taps when 0 and tap 8 alone when 1.
       Reset 0.
   * - 0x054
     - ``LEVEL_STEP``
     - RW
     - The AGC's level-step detector: bits 7:0 ``UP``, UQ2.6, and bits
       15:8 ``DOWN``, UQ0.8, the ratios of a block's mean power to the
       AGC target outside which the block counts, and bits 19:16
       ``COUNT``, the blocks of 16 symbols in a row that make a step (0
       turns the detector off). Reset 0x00026680 (+3.0 dB, -4.0 dB, 2
       blocks).
   * - 0x058
     - ``EQ_PHASE``
     - RW
     - The equalizer's DD phases after TRACK entry. Bits 11:0 ``GATED``
       and bits 23:12 ``DWELL``, both in units of 16 symbols, bits 27:24
       ``FINE``, the extra right shift of both DD steps in the fine
       phase, and bits 31:28 ``MMA``, the length of the multimodulus
       phase of 1024-QAM in units of 2,000 symbols. A field of 0 selects
       the modulation's default. All ones turns the phase off: ``GATED``
       0xFFF skips the gated phase (and the multimodulus phase with it),
       ``DWELL`` 0xFFF never steps down to the fine phase, ``FINE`` 15
       adds no shift and ``MMA`` 15 never starts the multimodulus phase.
       The multimodulus phase runs on 1024-QAM only, for 16,000 symbols
       at the default. Reset 0.

Reset values of the global registers not given above are listed in the
register header ``include/sdm_regs.h`` and the register package
``rtl/regs/sdm_regs_pkg.sv``, which a test keeps equal.

Sticky status
~~~~~~~~~~~~~

``STICKY[n]`` at 0x100 + 4n holds channel n's sticky event bits. Writing 1
to a bit clears it. A bit is set by its event whatever the enables say.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Set when
   * - 0
     - ``LOCK``
     - Lock is qualified and records become valid.
   * - 1
     - ``LOSS_OF_LOCK``
     - MER falls below ``MER_LOSS`` in TRACK outside the equalizer's
       gated phase, or a lock window of the fourth-power lock detector
       fails in TRACK.
   * - 2
     - ``FALSE_LOCK``
     - The lock detector or the ring occupancy shows a 45 degree false
       lock in NARROW or TRACK.
   * - 3
     - ``PHASE_HIT``
     - The fast, burst, single-symbol, drift or lag detectors of the
       monitor see a phase hit in TRACK.
   * - 4
     - ``LOS``
     - Loss of signal starts.
   * - 5
     - ``OVERFLOW``
     - An input sample is dropped at a full FIFO, or the symbol side
       reaches a discontinuity mark, which a drop or a stop of the samples
       leaves (see Input stream).
   * - 6
     - ``ALIAS``
     - The frequency the carrier loop applies (``LOOP_FREQ`` plus the mean
       of its proportional step) disagrees by Rs/8 or more at lock
       qualification with the coarse estimate, or on a cross constellation
       with the frequency that the coarse resolver picks about the loop, or
       lies outside ``FREQ_LIMIT``, or the loop integrator has been held at the edge
       of its search window for 512 symbols. Lock is refused, or a qualified lock is dropped and
       acquired again. The next window is centred on the coarse estimate,
       or after a held integrator on the next offset of the frequency
       search.
   * - 7
     - ``STARVATION``
     - A detector statistics window ends with no active symbol. In ACQ or
       NARROW this is a failed attempt, and the channel then uses the
       modulation's default ``TAU`` and ``RING_W`` until it passes through
       INIT again.
   * - 8
     - ``DIVERGENCE``
     - The equalizer diverges.
   * - 9
     - ``RUNAWAY``
     - The timing integrator reaches its limit.
   * - 10
     - ``SAMPLE_PARITY``
     - A sample-side context word fails parity.
   * - 11
     - ``SYMBOL_PARITY``
     - A symbol-side context word fails parity.
   * - 12
     - ``RESTART``
     - Failed attempts escalate to a full channel restart.
   * - 13
     - ``CYCLE_SLIP``
     - A cycle slip is detected.
   * - 14
     - ``QUAD_JUMP``
     - A quadrant jump is detected.
   * - 15
     - ``LEVEL_STEP``
     - The AGC detects a step of the input level.

``o_irq`` is high while ``CTRL.IRQ_EN`` is set and ``IRQ_SUMMARY`` is not
zero.

Per-channel configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

Channel n's pending configuration occupies 0x400 + 0x40n to 0x430 + 0x40n.
All 13 words are RW, and offsets 0x34, 0x38 and 0x3C of every channel are
unmapped. The reset values of the words, which are also the recommended
settings where no symbol rate or input level enters, are listed under
Recommended settings below. Software writes the
pending copy at any time. It has no effect until it is applied.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``CFG``
     - Bit 0 ``ENABLE``. Bits 3:1 ``MOD`` (0 QPSK, 1 16-QAM, 2 32-QAM,
       3 64-QAM, 4 128-QAM, 5 256-QAM, 6 512-QAM, 7 1024-QAM). Bits 5:4
       ``RATE_PLAN`` (0 halfband x2, 1 pass-through, 2 halfband /2; 3 is
       treated as 1). Bits 7:6 ``PROFILE``. Bits 9:8 ``ACQ_DET`` (0 PD,
       1 CPD, 2 DD; 3 is treated as 0). Bit 10 ``SCURVE``. Bits 12:11
       ``SCURVE_DET``.
   * - 0x04
     - ``NCO_INC``
     - Nominal timing increment, UQ4.28 input samples per T/4.
   * - 0x08
     - ``TAU``
     - Bits 15:0 ``TAU_ACQ``, bits 31:16 ``TAU_NARROW``, each UQ6.10 in
       units where the odd levels are 1, 3, 5 and so on. 0 selects the
       modulation's default.
   * - 0x0C
     - ``RING_W``
     - Eight CPD ring-class weights of 4 bits, UQ1.3, class k in bits
       4k+3:4k. 0 selects the modulation's default set (0x44444444 for
       256-QAM, 0x11111118 for 512-QAM, 0x22222228 for the others). Any
       other value is used as given, and a zero weight removes its class
       from the detector.
   * - 0x10
     - ``MER_THR``
     - Bits 15:0 ``MER_LOCK``, bits 31:16 ``MER_LOSS``, dB in UQ8.8. A
       field of 0 selects the modulation's default (see Recommended
       settings).
   * - 0x14
     - ``DWELL``
     - Bits 15:0 ``DWELL``, symbols at or above ``MER_LOCK`` to qualify
       lock. In TRACK lock is qualified only after max(``DWELL``, 1,024)
       such symbols in a row, because the DD equalizer is still converging
       before that and a 90 degree carrier step there can go unflagged. A
       value below 1,024 therefore sets only the steady ACQ symbols of
       diagonal lock, the ACQ bound of 4 x ``DWELL``, and the MER check
       that ends the gated equalizer phase (1024-QAM at the defaults).
       A ``DWELL`` below 256 is not supported, because diagonal lock can
       then be false and the channel need not acquire.
       Bits 31:16 ``SETTLE``, symbols in SETTLE. The first window is
       centred on the coarse estimate at the end of the first SETTLE, and
       the estimate needs about 4,096 symbols to settle. Below that the
       first window can miss the carrier, which costs failed attempts
       and acquisition time but qualifies no lock.
   * - 0x18
     - ``TIMEOUT``
     - Bits 19:0 first attempt timeout in symbols. Bits 27:24 the most
       doublings of it. Bits 31:28 failed attempts before a full restart.
   * - 0x1C
     - ``FREQ_STEP``
     - Frequency step between attempts, carrier units.
   * - 0x20
     - ``FREQ_WINDOW``
     - Search window half-width, carrier units. Values above 2^30 (Rs/4)
       act as 2^30. A carrier outside the window holds the loop integrator
       at its edge, which ends the attempt (``ALIAS``) at the earliest
       after 512 symbols and moves the window to the next search offset.
   * - 0x24
     - ``FREQ_LIMIT``
     - Bits 15:0, the largest accepted magnitude of the frequency the
       carrier loop applies, in input-rate units (Fs / 2^18, about 53.4
       Hz). It is judged at lock qualification and on every job of a
       qualified lock. The active copy holds it in carrier units (see
       Frequency limit below).
   * - 0x28
     - ``SCURVE_PHASE``
     - Bits 15:0, the fixed phase in S-curve mode, one turn is 2^16.
   * - 0x2C
     - ``LOS``
     - Bits 15:0 ``POWER``, bits 31:16 ``TIMEOUT`` in units of 64 cycles
       (0 disables the timeout and the stop mark).
   * - 0x30
     - ``OCC``
     - Bits 7:0 ring occupancy radius, UQ3.5 level spacings. Bits 15:8
       occupancy needed, UQ0.8 (0 turns the occupancy check off).

Software computes the timing and carrier words as follows, with the input
rate Fs = 14 Msample/s and the symbol rate Rs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Symbol rate
     - Rate plan and increment
   * - 3.5 < Rs <= 7 Msym/s
     - ``RATE_PLAN`` 0, ``NCO_INC`` = round(2^28 x 2Fs / 4Rs)
   * - 1.75 <= Rs <= 3.5 Msym/s
     - ``RATE_PLAN`` 1, ``NCO_INC`` = round(2^28 x Fs / 4Rs)
   * - 1 <= Rs < 1.75 Msym/s
     - ``RATE_PLAN`` 2, ``NCO_INC`` = round(2^28 x Fs / 8Rs)

A frequency f in carrier units is round(2^32 x f / Rs), two's complement,
which is the phase step per symbol in turns. ``COARSE_FREQ`` and
``LOOP_FREQ`` read the channel's carrier offset itself, not the correction,
so a carrier above its nominal frequency reads positive. ``FREQ_STEP``,
``FREQ_WINDOW``, ``COARSE_FREQ`` and ``LOOP_FREQ`` are in carrier units.
``FREQ_LIMIT`` is in input-rate units, round(2^18 x f / Fs), so that one
value holds at every symbol rate. For 350 kHz it is 6554.

Frequency limit
~~~~~~~~~~~~~~~

The register unit converts ``FREQ_LIMIT`` into carrier units from the
channel's own ``NCO_INC`` and ``RATE_PLAN``, and the active copy holds the
converted limit, which the carrier compares with the frequency its loop
applies. With p the rate plan (3 taken as 1) and

* B = floor(``NCO_INC`` / 2^14) when ``NCO_INC`` < 2^30, and B = 65535
  otherwise,

the limit in carrier units is min(2^32 - 1, ``FREQ_LIMIT`` x B x 2^(p+1)).
The increment table gives Fs / Rs = ``NCO_INC`` x 2^(p-27), so this is
2^14 x ``FREQ_LIMIT`` x Fs / Rs with the increment truncated to 16 bits.
Every rate of the table has B >= 2^14, so the converted limit lies below
the exact one by less than 2^-14 of it (21 Hz at 350 kHz). A channel whose
``NCO_INC`` is 0 gets a limit of 0.

A write of ``CFG``, ``NCO_INC`` or ``FREQ_LIMIT`` starts the conversion of
the channel's pending words, which takes four cycles, and a copy waits
while a conversion of its channel is in flight. APB writes are at least
four cycles apart, so the conversion delays a copy only when one of these
words is written after the ``APPLY`` request.

``FREQ_STEP`` and ``FREQ_WINDOW`` stay in carrier units, relative to Rs.
The step between attempts must stay inside the loop's pull-in range and
the window must cover the error of the coarse estimate. Both scale with the
symbol rate, because the loop gains are shifts per symbol and the
estimator measures the phase step per symbol, so their recommended values
(Rs/64 and Rs/32) are the same word at every rate and are the reset
values. In input-rate units they would depend on the symbol rate again.

Recommended settings
~~~~~~~~~~~~~~~~~~~~

The targets are measured at these settings. Every word that does not
depend on the symbol rate or on the channelizer's level resets to its
recommended value, so software only writes ``CFG``, ``NCO_INC`` and
``LOS.POWER``.

The channelizer's nominal level is 400 LSB rms per complex sample (-14.2
dBFS), and the AGC's reset gain takes it to within 0.4 dB of the target
of every modulation. The input range is 200 to 800 LSB rms (-6 to +6 dB
about the nominal level). Over it a channel at these settings raises no
``RUNAWAY`` or ``DIVERGENCE`` event and reaches TRACK as it does at the
nominal level, whatever its constellation. Above 800 LSB rms the 12-bit
input clips the peaks of 256- and 1024-QAM. Below 1.75 Msym/s the range of 32-QAM and the
larger constellations starts at 300 LSB rms, because their quietest
16-sample blocks there lie 18 to 21 dB below the mean power and would fall
under the recommended ``LOS.POWER`` at lower levels.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Word
     - Reset
     - Recommended setting
   * - ``CFG``
     - 0x00000000
     - Enable, modulation and rate plan of the channel. ``ACQ_DET`` PD
       with ``PROFILE`` 0, or CPD with ``PROFILE`` 1.
   * - ``NCO_INC``
     - 0x00000000
     - From the symbol rate, see the table above.
   * - ``TAU``
     - 0x00000000
     - The modulation's defaults.
   * - ``RING_W``
     - 0x00000000
     - 0, the modulation's default weights. Used by the CPD only.
   * - ``MER_THR``
     - 0x00000000
     - 0, the modulation's defaults, ``MER_LOCK`` = 25 - 3 (8 - log2 M) dB
       and ``MER_LOSS`` 3 dB lower for M points (table below).
   * - ``DWELL``
     - 0x10000400
     - ``DWELL`` 1,024 symbols, ``SETTLE`` 4,096 symbols.
   * - ``TIMEOUT``
     - 0x92009C40
     - First timeout 40,000 symbols, at most 2 doublings, full restart
       after 9 failed attempts in a row. On a square constellation the
       search then tries every offset up to +-8 ``FREQ_STEP`` (+-0.156
       Rs), and on a cross constellation two windows centred on the
       lag-3T/2 frequency estimate (the second on the loop frequency when
       the first misses on 32- or 128-QAM) and the offsets from +-2 up to
       +-4 ``FREQ_STEP``, before the coarse estimate is taken again.
   * - ``FREQ_STEP``
     - 0x04000000
     - Rs/64, the first search offset. Later offsets double it on a
       square constellation and grow by it on a cross constellation.
   * - ``FREQ_WINDOW``
     - 0x08000000
     - Rs/32 either side of the window centre.
   * - ``FREQ_LIMIT``
     - 0x0000199A
     - 6554 (350 kHz), the largest carrier offset (300 kHz) with 50 kHz of
       margin, at every symbol rate.
   * - ``SCURVE_PHASE``
     - 0x00000000
     - Used in S-curve mode only.
   * - ``LOS``
     - 0x00100000
     - ``TIMEOUT`` 16 (1,024 cycles, about 25 missing samples).
       ``POWER`` 1/512 of the block power at the channelizer's nominal
       level, which is 1 at 400 LSB rms. At 1 Msym/s a 16-sample block can
       hold a single inner point, which for 1024-QAM carries 1/341 of the
       mean power, so a higher threshold trips on live data. The reset
       value 0 turns LOS by power off.
   * - ``OCC``
     - 0x00000010
     - Radius 0.5 spacing, occupancy check off. At the MER of NARROW a
       window of 32 outer decisions cannot separate a 45 degree false lock
       from a correct lock, and the fourth-power lock detector finds it
       instead (datapath specification, lock and quality monitor).

Each field of ``MER_THR`` is resolved on its own when the pending copy
is applied. A field of 0 takes the value of the table below for the
pending ``MOD``, and any other value is used as given. The active copy
holds the resolved values, so every unit that uses the thresholds sees
them and a later change of ``MOD`` takes its defaults with the apply that
makes it. A read of ``MER_THR`` returns the pending copy as written, 0 for
a field left at its reset value. The last column is the word that sets
both fields to the defaults explicitly, which ``include/sdm_regs.h`` gives
as ``SDM_MER_THR_QPSK`` to ``SDM_MER_THR_QAM1024``.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20

   * - Modulation
     - ``MER_LOCK``
     - ``MER_LOSS``
     - ``MER_THR``
   * - QPSK
     - 7 dB
     - 4 dB
     - 0x04000700
   * - 16-QAM
     - 13 dB
     - 10 dB
     - 0x0A000D00
   * - 32-QAM
     - 16 dB
     - 13 dB
     - 0x0D001000
   * - 64-QAM
     - 19 dB
     - 16 dB
     - 0x10001300
   * - 128-QAM
     - 22 dB
     - 19 dB
     - 0x13001600
   * - 256-QAM
     - 25 dB
     - 22 dB
     - 0x16001900
   * - 512-QAM
     - 28 dB
     - 25 dB
     - 0x19001C00
   * - 1024-QAM
     - 31 dB
     - 28 dB
     - 0x1C001F00

Per-modulation defaults
~~~~~~~~~~~~~~~~~~~~~~~

A channel configured with ``CFG``, ``NCO_INC`` and ``LOS.POWER`` alone must
acquire and track at every constellation and rate. So every setting whose
right value depends on the constellation either takes the modulation's
default from a constant table when its field is 0, or has no register and
comes from such a table directly.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Setting
     - Per-modulation value
   * - ``MER_THR``
     - A field of 0 is resolved at apply from the table above
       (``sdm_regs_pkg``), so the active copy holds the value.
   * - ``TAU``
     - A field of 0 is resolved by the carrier for every job, from the
       table of the datapath specification (``sdm_carrier_pkg``).
   * - ``RING_W``
     - 0 is resolved by the carrier for every job (``sdm_carrier_pkg``).
   * - ``EQ_ANCHOR.SHIFT``
     - 0 is resolved by the equalizer at issue (``sdm_eq_pkg``), 14 for
       every modulation today.
   * - ``EQ_PHASE.GATED``, ``EQ_PHASE.DWELL`` and ``EQ_PHASE.MMA``
     - A field of 0 is resolved by the recovery controller for every job
       (``sdm_recovery_pkg``, table in the datapath specification).
   * - ``EQ_PHASE.FINE``
     - 0 is resolved by the equalizer at issue (``sdm_eq_pkg``).
   * - ``EQ_STEP`` DD steps (bits 7:4 and 11:8)
     - 0 is resolved by the equalizer at issue (``sdm_eq_pkg``), with a
       step scaled to the constellation's energy.
   * - AGC target and reset gain, CMA modulus, PD gain, outer levels,
       lock-detector and drift thresholds
     - No register. Constant tables of the AGC, equalizer, carrier and
       monitor packages.

``TAU``, ``RING_W``, ``EQ_ANCHOR`` and ``EQ_PHASE`` are resolved where
they are used rather than at apply. The configuration does not change
between applies, so the effect is the same, and each table stays with the
unit whose datapath specification gives it. The two global registers could
not be resolved at apply in any case, because one value serves channels of
every modulation.

The following settings have one reset value for every constellation,
because the unit already scales its input by the modulation or because
the field is relative.

* ``AGC_LOOP`` and ``AGC_TRACK``: the AGC normalizes its error by the
  modulation's target.
* ``TIMING_LOOP``: the detector's shift S makes up for each constellation's
  mean power, so its gain is within 1.3 dB across modulations.
* ``PROFILE0`` to ``PROFILE3``: the PD's gain is scaled by the modulation.
* ``HIT_DETECT``: the ratio compares the channel's short-window error power
  with its own long-term average, and the outer-error threshold is in level
  spacings.
* ``OCC``: the radius is in level spacings, and the check is off at reset.

``EQ_STEP`` needs more care, because every gradient of the equalizer
scales with the mean symbol energy on the common grid (2 for QPSK, 170 for
256-QAM and 682 for 1024-QAM in odd-level units). One DD shift would adapt
QPSK about 85 times (19 dB) slower than 256-QAM and 1024-QAM 4 times
faster. The equalizer therefore moves the CMA and leakage shifts by
constants of the modulation, and its DD step fields reset to 0, which
selects each modulation's own step. The reset value 0x7000C008 thus serves
every constellation.

Applying configuration
~~~~~~~~~~~~~~~~~~~~~~

A write to ``APPLY`` sets the channel's ``APPLY_PENDING`` bit. The copy
from pending to active is made at the first cycle in which the channel has
no job in flight in either pipeline and no frequency limit conversion in
flight, which is always within 100 cycles of the request while the channel
runs at its nominal rate. ``APPLY_PENDING``
then clears.

An add also waits until every record held back for an earlier removal of
the channel has left. Those records take the output slots that no arriving
record uses, at most one every two cycles, and only while the output FIFO
has more than 32 free entries. With TREADY high the wait is about
128 / (1 - L) cycles for 64 held records, where L is the share of the
287.5 million output slots per second that the other channels' records
take. With the other 31 channels at 7 Msym/s, an add requested just after
the removal's copy was made 499 to 535 cycles after its request, with
TREADY high and with TREADY low on 10% of cycles at random. While TREADY
is held low the wait has no bound.

* A copy that turns ``ENABLE`` from 0 to 1 adds the channel. Its FIFOs are
  emptied, every unit of both pipelines starts it from reset values, and
  its recovery controller starts in INIT.
* A copy that turns ``ENABLE`` from 1 to 0 removes the channel. Samples for
  it are discarded from the cycle after the copy, its FIFOs are emptied,
  and its held records leave as invalid records through free output slots.
* A copy with ``RESTART`` set restarts an enabled channel as if added. It
  has no effect on a channel that is disabled before and after the copy.
* Any other copy changes settings in place. The new values are used from
  the channel's next job on. A change of ``MOD``, ``RATE_PLAN`` or
  ``NCO_INC`` without ``RESTART`` is allowed but leaves the loops to pull
  in from their present state.

Status
~~~~~~

Channel n's status occupies 0xC00 + 0x40n to 0xC2C + 0x40n, read-only,
and offsets 0x30 to 0x3C of every channel are unmapped.
The symbol pipeline writes it as each of the channel's symbols completes.
An entry that has not been written since reset or since the channel was
added reads as the reset values (all zero, ``STATE`` INIT).

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``STATE``
     - Bits 2:0 state (0 INIT, 1 SETTLE, 2 ACQ, 3 NARROW, 4 TRACK, 5 HOLD,
       6 RESTART). Bit 3 carrier lock. Bit 4 timing lock. Bit 5 equalizer
       in a TRACK mode (the record's ``EQ_DD``). Bit 6 records valid. Bit 7 LOS. Bits 15:8 failed attempts
       since the last lock. Bits 2:0 and 15:8 are the state and count that
       the symbol's job decides, which the channel's next job starts from.
       Bits 3 to 7 are the flags of that symbol's own record (bit 6 before
       any invalidation in the hold-back). So a read next to a change of
       state can show NARROW with bit 3 clear, from the job that moved
       ACQ to NARROW.
   * - 0x04
     - ``MER``
     - Bits 15:0, MER in dB, UQ8.8.
   * - 0x08
     - ``COARSE_FREQ``
     - Coarse frequency estimate, carrier units.
   * - 0x0C
     - ``LOOP_FREQ``
     - Carrier loop integrator, carrier units.
   * - 0x10
     - ``DET_SYMBOLS``
     - Symbols in the last complete statistics window.
   * - 0x14
     - ``DET_ACTIVE``
     - Of those, symbols on which the detector was active.
   * - 0x18
     - ``DET_SUM``
     - Sum of the detector outputs, signed.
   * - 0x1C
     - ``DET_SUMSQ_LO``
     - Sum of squares of the detector outputs, bits 31:0.
   * - 0x20
     - ``DET_SUMSQ_HI``
     - Bits 63:32.
   * - 0x24
     - ``SLIPS``
     - Bits 15:0 cycle slips, bits 31:16 quadrant jumps, both saturating.
   * - 0x28
     - ``RELOCKS``
     - Bits 15:0 re-acquisitions, bits 31:16 full restarts, both
       saturating.
   * - 0x2C
     - ``OCCUPANCY``
     - Bits 7:0 ring occupancy of the last window, UQ0.8.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Requests
     - Outcome
   * - APB write of a pending word and an apply copy of the same channel in
       the same cycle
     - The copy takes the value before the write. The write lands in the
       pending copy only.
   * - Two ``APPLY`` writes to one channel before the copy
     - One copy is made. ``RESTART`` is the OR of the two requests.
   * - Apply copy and a job of the channel
     - Cannot meet. The copy waits for a cycle with no job in flight and
       the schedulers issue no job of the channel in that cycle.
   * - W1C write and a new event on the same bit in the same cycle
     - The bit stays set. The event wins.
   * - Status read and a mirror write of the same channel in the same cycle
     - The read returns the value before the write. Each 32-bit word is
       read whole, but two words of one channel can come from different
       symbols.
   * - Removal and records in flight or held back
     - Every record in flight for the channel is still produced, marked
       invalid. Held records leave invalid before any record of a later
       add of the same channel.
   * - Input sample and removal in the same cycle
     - The sample is kept (the copy acts from the next cycle) and then
       discarded when the FIFO is emptied.
   * - ``PARITY_INJECT`` armed and no write of that word follows
     - ARM stays set. Software can clear it by writing 0.
   * - ``PARITY_INJECT`` armed for a channel while an ``APPLY`` with
       ``RESTART`` of that channel is pending
     - A job still in flight can take the injection, for a RAM of either
       pipeline. ARM then clears and no parity event is raised, because
       the restart's first job uses reset values in place of the word. An
       injection armed after ``APPLY_PENDING`` has cleared raises its
       parity event.
   * - Sample-side restart from the symbol side and an apply of the same
       channel
     - The apply copy happens first when both are due. A restart that is
       still pending when the channel is removed is dropped.

Reset
-----

While ``i_rst_n`` is low, ``o_s_axis_tready``, ``o_apb_pready``,
``o_m_axis_tvalid`` and ``o_irq`` are low, so no port accepts a transfer
while the logic behind it is in reset. In the first cycle after
``i_rst_n`` rises every port works. Reset leaves every register at its
reset value, every channel disabled (pending and active), every FIFO empty
and every status entry reading its reset values. RAM contents are not
cleared and are never used before they are written.

A per-channel restart resets every unit of the channel in both pipelines
at one interpolant boundary. Every record of the channel that is held or in
flight when the restart lands leaves invalid, and so does every later
record until lock is qualified again.

* An ``APPLY`` with ``RESTART`` lands at the copy (see Applying
  configuration). In the cycle after the copy the channel's FIFOs are
  emptied and its interpolant count starts again at 0, so interpolant 0 of
  the new life is the first one computed from samples accepted after the
  copy. Every record of the channel that leaves the hold-back from the
  cycle after the ``APPLY`` write on is invalid. Between the write and the
  copy these are the records pushed out by the jobs that were in flight at
  the write, which the copy waits for. After the copy the record of the
  first job of the new life marks every record then held invalid, itself
  included (the records of the old life, at most 64). While the channel's
  input is stopped, its held records stay in the hold-back and leave
  invalid as the records of the new life arrive. Records that left the
  hold-back before the write keep their ``VALID`` bit, even when the output
  FIFO or a low ``TREADY`` delays them past the copy.
* When the recovery controller escalates after failed attempts, the job
  that escalates raises ``RESTART`` and marks every record then held
  invalid, its own included. The restart lands within 16 records of that
  job, and the records in between are invalid because the channel waits in
  RESTART.
* A parity error in a symbol-side context word restarts the channel in the
  same way, with ``SYMBOL_PARITY`` raised on the job that finds it.

Events and detection latency
----------------------------

Each event is detected within the number of symbols below, counted from the
first symbol it affects, under the stated condition. The bound of every
event that invalidates records is below the 64-record hold-back, so no
record affected by such an event leaves valid. The lock detector's
verdicts are the exception, because they judge a whole window. They back
up the fast detectors against a lock that drifts away slowly. Cycle slips and quadrant
jumps invalidate records as described under Output stream but start no
re-acquisition. The measured latency and the false-alarm rates
at 30 and 35 dB of every detector of the monitor are tabled in the
datapath specification (lock and quality monitor, Detector figures).

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Event
     - Latency
     - Condition and action
   * - LOS by power
     - 16 symbols
     - At any rate. Two blocks of 16 input samples span 16 symbols at
       7 Msym/s and fewer at lower rates. HOLD with the loops frozen, then
       re-acquire with the equalizer and frequency kept.
   * - LOS by timeout
     - programmed
     - ``LOS.TIMEOUT`` x 64 cycles after the last sample. Status and
       sticky bits only, since no record is produced.
   * - Overflow (gap)
     - 1 symbol
     - Records invalid with ``GAP`` set, re-acquire with the equalizer and
       frequency kept.
   * - Stop of samples
     - 1 symbol
     - Counted from the first sample after the stop, which carries the
       discontinuity mark. As overflow.
   * - Phase hit of 45 degrees
     - 59 symbols
     - 256-QAM at 30 dB Es/N0 or better, in at least 99.99% of hits, which
       keeps the 4 symbols of the equalizer's leading taps within the
       hold-back. Re-acquire with the equalizer kept.
   * - Phase hit of 90 degrees
     - 30 symbols
     - For the hits that the monitor catches on their transient. Which
       share of them it catches depends on the constellation and the
       Es/N0, and is given in the datapath specification (lock and
       quality monitor, Measured turns and false alarms). At the Es/N0 of
       a symbol error rate of 1e-6 the transient is as large as the noise
       and few hits are caught. Raised as a phase hit, with the same
       action. A missed hit is a defect (README, known issues).
   * - Level step (AGC)
     - 48 symbols
     - A step of the input level by 6 dB up or down, at any symbol rate and
       for every constellation, in SETTLE, ACQ, NARROW or TRACK once the
       AGC has settled. Counted from the step at the AGC's input to the
       sample that carries the event. Re-acquire with the equalizer and
       frequency kept in TRACK, restart the present attempt otherwise,
       with no failed attempt counted. A loss of lock declared within the
       64 records before the step joins the same re-acquisition and is
       not counted either.
   * - Level step (drift detector)
     - 51 symbols
     - A step of the input level by 6 dB up or down while tracking, in at
       least 99.99% of steps on 16-QAM and 64- to 1024-QAM. 32-QAM reaches
       99.67%, and QPSK has not been analysed. Raised as a phase hit, and
       a backup to the AGC's detector. A
       slow frequency ramp that the loop follows with a lag of under 3.5
       degrees is not bounded (README, known issues).
   * - Loss of lock (MER)
     - 48 symbols
     - A MER that falls to 3 dB or more below ``MER_LOSS``. Re-acquire at
       the next frequency step, timeout doubled up to its cap.
   * - Loss of lock and false lock (lock detector)
     - 2 lock windows
     - A phase that leaves the lock for good is judged at the end of the
       first lock window that it fills, at most 2,047 symbols (16,383 for
       the cross constellations) after it leaves. Re-acquire as above.
       A sudden loss is a phase hit and is caught by the fast detectors.
   * - Equalizer divergence
     - 48 symbols
     - Reset to the reference tap, CMA, re-acquire.
   * - Timing runaway
     - 1 symbol
     - Sample-side restart, re-acquire.
   * - Sample-side parity
     - 1 symbol
     - Sample-side restart, re-acquire.
   * - Symbol-side parity
     - 0 symbols
     - The record is invalid, the channel's symbol side restarts.
   * - Frequency alias
     - at lock qualification
     - Back to acquisition at the coarse estimate. No record is valid
       before qualification.
   * - Cycle slip
     - 2 symbols
     - Flag on the channel's next record, a count, and that record and the
       held records invalid (see Output stream). No re-acquisition by
       itself.
   * - Quadrant jump
     - 64 symbols
     - Raised once the loop has settled for 63 symbols at the new quadrant.
       Flag, count and held records invalid as for a cycle slip. No
       re-acquisition.
