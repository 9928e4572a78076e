Ingest
------

The ingest unit (``sdm_ingest``) is the slave of the input stream. It takes
one transfer per cycle with TREADY held high, keeps the samples of active
channels in 32 FIFOs of 32 words, marks overflow gaps and loss of signal on
the stored words, and hands one word per pop to the sample scheduler.

All 32 FIFOs share one ``sdm_ram_1r1w`` of 1,024 words of 26 bits
(``ingest_word_t``), which maps to eight ``fakeregfile_128x64`` macros. The
word of channel c at FIFO slot s is at address 32c + s. Each channel's read
pointer, write pointer and count (0 to 32) are flops, so a channel's FIFO
state is never read from the RAM. Simulation reads ``rtl/ingest/ingest.f``
with the macro models, and lint and elaboration read
``rtl/ingest/ingest_syn.f``, which adds the macro black boxes.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``i_s_axis_tvalid``
     - in
     - 1
     - Transfer valid.
   * - ``o_s_axis_tready``
     - out
     - 1
     - Equal to ``i_rst_n``.
   * - ``i_s_axis_tdata``
     - in
     - 32
     - I in bits 11:0, Q in bits 27:16. Other bits are ignored.
   * - ``i_s_axis_tuser``
     - in
     - 5
     - Channel.
   * - ``i_active``
     - in
     - 32
     - Channel enabled in the active configuration.
   * - ``i_flush``
     - in
     - 32
     - One-cycle pulse that empties the channel's FIFO and resets its LOS
       state. Given on add, remove and restart.
   * - ``i_los_power``
     - in
     - 32 x 16
     - ``LOS.POWER`` of each channel.
   * - ``i_los_timeout``
     - in
     - 32 x 16
     - ``LOS.TIMEOUT`` of each channel, 64-cycle units, 0 disables.
   * - ``o_nonempty``
     - out
     - 32
     - The channel's FIFO holds a word.
   * - ``o_backlog``
     - out
     - 32
     - The channel's FIFO holds two words or more.
   * - ``i_pop_valid``
     - in
     - 1
     - Pop one word of ``i_pop_ch``. The FIFO must not be empty.
   * - ``i_pop_ch``
     - in
     - 5
     - Channel to pop.
   * - ``o_word_valid``
     - out
     - 1
     - High exactly ``POP_LATENCY`` (3) cycles after a pop.
   * - ``o_word``
     - out
     - 26
     - The popped word (``ingest_word_t``), valid with ``o_word_valid``.
   * - ``o_word_par_err``
     - out
     - 1
     - The popped word failed its RAM parity check.
   * - ``o_overflow_evt``
     - out
     - 32
     - One-cycle pulse when a sample is dropped at a full FIFO.
   * - ``o_los_status``
     - out
     - 32
     - LOS by timeout, one flop per channel.
   * - ``o_los_evt``
     - out
     - 32
     - One-cycle pulse when LOS by timeout starts.

``POP_LATENCY`` is declared in ``sdm_ingest_pkg``.

Write path
~~~~~~~~~~

A transfer in cycle t of channel c is taken when c is active in cycle t.
Other transfers are discarded at once. The sample then passes five stages
and reaches its FIFO in cycle t+5:

#. Input register.
#. I^2 and Q^2, two 12x12 multiplies alone in their stage.
#. I^2 + Q^2, and the read of the channel's block state and threshold.
#. The block sum.
#. The comparison with ``LOS.POWER``.

In cycle t+5 the sample is stored when all of the following hold:

* c is still active in cycle t+5.
* No flush of c came in cycles t+1 to t+5, and no reset.
* The count of c at the start of cycle t+5 is below 32.

A stored sample raises ``o_nonempty[c]`` from cycle t+6, and a pop from
cycle t+6 on can return it. When the count is 32 the sample is dropped.
``o_overflow_evt[c]`` pulses in cycle t+6, and the next sample stored for
c carries ``gap`` = 1. The count is judged before a pop of the same cycle,
so a pop does not make room for the sample that reaches the FIFO in that
cycle. This keeps the write from ever meeting a read of the same word.

Pop path
~~~~~~~~

A pop in cycle t reads the word at the channel's read pointer. The word
leaves on ``o_word`` in cycle t+3 with ``o_word_valid`` high, and
``o_nonempty`` and ``o_backlog`` show the new count from cycle t+1. The
RAM parity check of the word is passed on as ``o_word_par_err``. Nothing
writes the ingest RAM with inverted parity, so this flag shows a real
upset only.

LOS by power
~~~~~~~~~~~~

Each active channel cuts its samples into blocks of 16. A sample counts
when it was taken in its transfer cycle and not removed by a flush or
reset, including samples later dropped at a full FIFO or found inactive in
cycle t+5. Flush and reset start a new block. For block sum S of
I^2 + Q^2 over the 16 samples, the block power is floor(S / 4096), the mean
in units of the 12-bit input squared and shifted right by 8. It is compared
with ``LOS.POWER`` as read in cycle t+2 of the block's last sample.

* A block power below ``LOS.POWER`` sets the channel's LOS flag, and a power
  at or above it clears the flag. ``LOS.POWER`` = 0 never sets it.
* The flag changes when the block's last sample reaches the FIFO. That
  sample is stored with the old flag, and the next stored sample carries
  the new one in ``los``.
* Flush and reset clear the flag.

I^2 + Q^2 needs 24 bits (the square of -2048 included) and S needs 28, so
the block power always fits 16 bits.

LOS by timeout
~~~~~~~~~~~~~~

A prescaler gives a tick every 64 cycles. It is cleared by reset, so the
first tick falls in the 64th cycle after reset. Each channel counts the
ticks since its last sample, saturating at 65535.

* A taken transfer of c in cycle t clears the count and
  ``o_los_status[c]`` at the end of cycle t+1. A flush of c clears them
  too, and both stay clear while c is inactive.
* Otherwise, at a tick with ``LOS.TIMEOUT`` not zero and the count at or
  above it, ``o_los_status[c]`` is set and ``o_los_evt[c]`` pulses in the
  next cycle. The count stops while the status is set.
* At any other tick the count goes up by one.

The status therefore rises between TIMEOUT x 64 + 3 and TIMEOUT x 64 + 66
cycles after the channel's last transfer, never earlier than the interface
specification allows. Lowering ``LOS.TIMEOUT`` below the present count
declares LOS at the next tick.

Stops
~~~~~

A taken transfer of c in cycle t ends a stop when c has had a transfer
since it was last flushed or inactive, ``LOS.TIMEOUT`` of c is not zero in
cycle t+1, and, as read in cycle t+1 before the clear, either
``o_los_status[c]`` is set or the tick count is 2 or more. The sample then sets the channel's discontinuity mark in cycle t+1,
so it is stored with ``gap`` set, exactly like the first sample stored
after an overflow. Nothing else happens at ingest, and no sticky bit is
set here.

Two ticks are at least 65 cycles, 1.6 sample periods at 14 Msample/s, so a
stop of three samples or more is always marked and a stop of one or two
can be. The regular spacing of a channel's samples (41 cycles) never
reaches it. The tick count does not depend on the value of
``LOS.TIMEOUT``, but a timeout of 0 turns the stop mark off along with LOS
by timeout.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Sample of channel c reaches a full FIFO while c is popped
     - The sample is dropped and marked as overflow.
   * - Flush and pop of the same channel in one cycle
     - The popped word is delivered, then the FIFO is empty.
   * - Flush and transfer of the same channel in one cycle
     - Samples transferred before the flush are dropped. The transfer of
       the flush cycle is kept when the channel is active then and in its
       write cycle.
   * - ``i_active`` falls without a flush
     - Samples of the channel that reach the FIFO from then on are
       discarded. Stored words stay until a flush.
   * - Sample arrival and a tick that would start LOS by timeout
     - The arrival wins and LOS does not start.
   * - A sample that ends a stop and the store of an earlier sample of
       the same channel in one cycle
     - The mark is set and stays for the sample that ends the stop.
   * - Reset
     - TREADY is low. Counts, pointers, flags, block state, the prescaler
       and every sample and pop in flight are cleared. The RAM keeps its
       contents, which are never read before they are written again.

Timing
~~~~~~

Every pipeline stage holds at most one carry-propagate add with a 2:1 mux
(stage 4 also masks the old sum to zero at the start of a block).
The multiplies have registered inputs and outputs. The block state is a
flop array that is read in stage 3 and written at the end of stage 4, so a
sample one cycle behind another of its channel takes the block sum and
position from stage 4 instead of from the array. The pop address is
formed from ``i_pop_ch`` in the pop cycle, through a 32:1 mux of the read
pointers, so ``i_pop_ch`` should come from a register.

Assertions
~~~~~~~~~~

* No pop of an empty FIFO.
* Every count stays within 0 to 32, and write pointer minus read pointer
  equals the count.
* No store into a full FIFO.
* TREADY is low in reset.
* ``o_word_valid`` follows every pop after exactly 3 cycles.

Verification
~~~~~~~~~~~~

``dv/ingest/tb_ingest.sv`` holds a cycle model of the rules above, with a
queue of expected words per channel. The testbench compares every output
in every cycle: each popped word and its parity flag, ``o_nonempty``,
``o_backlog``, ``o_overflow_evt``, ``o_los_status``, ``o_los_evt`` and
TREADY. The pop side is a round-robin popper that keeps 20 cycles between
pops of one channel and stalls for up to 1,500 cycles at random. Flushes come with
``i_active`` changes in the same cycle, one cycle before and one cycle
after, and alone. Every LOS by timeout whose ``LOS.TIMEOUT`` did not change
while the channel was idle is also checked against the bound given above.
Each run ends by checking that the scenario reached its
cases (overflows, gap words, flushes with samples in flight, LOS set and
cleared, blocks exactly at and one below the threshold, timeouts, resets
and transfers in the first cycle after reset), and fails otherwise.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``ingest_traffic``
     - 400,000 cycles, 0.78 transfers per cycle over 32 channels with
       same-channel bursts of up to 60 samples, inactive channels, random
       amplitudes and thresholds, silent periods, resets in mid-traffic.
   * - ``ingest_traffic_seed2``
     - The same on a second seed.
   * - ``ingest_traffic_long``
     - 4,000,000 cycles of the same, outside CI (kind ``long``).
   * - ``ingest_los``
     - 300,000 cycles of 16-sample blocks of exact power k^2 (k = 1 to 8)
       against thresholds of k^2 and k^2 + 1, silent periods around the
       timeout and timeout changes.
