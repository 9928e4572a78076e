RAM wrappers
------------

Every RAM of the block is reached through one of two wrappers.
``sdm_ram_1r1w`` has one read port and one write port, and ``sdm_ram_1p``
has one port that either reads or writes in a cycle. Both take the
parameters ``DEPTH`` (words, 2 or more) and ``WIDTH`` (data bits) and store
one even parity bit beside every word. The address width is
``$clog2(DEPTH)``.

A read has a latency of two cycles. The address is given in cycle t, and
``o_rdata`` and ``o_rpar_err`` are valid in cycle t+2, driven from a
register. They hold the last word read until the next read returns.
``o_rpar_err`` is high when the stored word and its
parity bit disagree. A write with ``i_wpar_flip`` high stores the inverted
parity bit, so a later read of that word reports a parity error until the
word is written again normally. This is how parity errors are injected.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 16 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock. The wrappers have no reset.
   * - ``i_we``
     - in
     - 1
     - Write. In ``sdm_ram_1p`` it selects a write when ``i_en`` is high.
   * - ``i_waddr``
     - in
     - address
     - Write address (1R1W only).
   * - ``i_wdata``
     - in
     - ``WIDTH``
     - Write data.
   * - ``i_wpar_flip``
     - in
     - 1
     - Store inverted parity with this write.
   * - ``i_re``
     - in
     - 1
     - Read (1R1W only).
   * - ``i_raddr``
     - in
     - address
     - Read address (1R1W only).
   * - ``i_en``
     - in
     - 1
     - Access enable (one-port only). A read is ``i_en`` with ``i_we`` low.
   * - ``i_addr``
     - in
     - address
     - Address of the access (one-port only).
   * - ``o_rdata``
     - out
     - ``WIDTH``
     - Read data, two cycles after the read.
   * - ``o_rpar_err``
     - out
     - 1
     - Parity error of that read.

Where accesses meet
~~~~~~~~~~~~~~~~~~~

* In ``sdm_ram_1r1w`` a read of the address that is written in the same
  cycle returns the old word. A read in the next cycle returns the new
  word. The rule holds for flops and macros alike, see Read during write
  below.
* In ``sdm_ram_1p`` a write in cycle t is returned by a read from cycle t+1.
* An address at or above ``DEPTH`` is not allowed. An assertion checks it
  when ``DEPTH`` is not a power of two.
* The contents are never reset. In simulation they start random (parity bit
  included), so a read of a word that was never written returns noise and
  reports a parity error about half of the time.

Flops or macros
~~~~~~~~~~~~~~~

An array of at most 4,096 bits, counted as DEPTH x (WIDTH + 1), is built
from flops. Its read register takes the word at the end of the address
cycle and the wrapper output register one cycle later, so the latency is
the same as for a macro. A larger array maps to ASAP7 macros, register files for
``sdm_ram_1r1w`` and single-port SRAMs for ``sdm_ram_1p``. The macro read
output is registered once more in the wrapper, where the parity is also
checked. The macros in use are listed below with their LEF outlines.

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 16 22

   * - Macro
     - Used by
     - Words
     - Bits
     - Outline (um)
   * - ``fakeregfile_32x46``
     - 1R1W
     - 32
     - 46
     - 6.08 x 16.80
   * - ``fakeregfile_64x64``
     - 1R1W
     - 64
     - 64
     - 8.36 x 28.00
   * - ``fakeregfile_128x64``
     - 1R1W
     - 128
     - 64
     - 8.36 x 33.60
   * - ``fakeram_32x46``
     - one-port
     - 32
     - 46
     - 6.08 x 11.20
   * - ``fakeram7_128x64``
     - one-port
     - 128
     - 64
     - 16.72 x 21.60
   * - ``fakeram7_256x32``
     - one-port
     - 256
     - 32
     - 8.36 x 42.00
   * - ``fakeram7_256x256``
     - one-port
     - 256
     - 256
     - 33.25 x 84.00
   * - ``fakeram7_2048x39``
     - one-port
     - 2048
     - 39
     - 20.33 x 166.60

The wrapper tiles one macro shape in depth and width with a generate
block. For each shape of the right kind we count the tiles,
ceil(DEPTH / words) x ceil((WIDTH + 1) / bits), and multiply by the outline
grown by a 2 um placement halo on every side. The shape with the smallest
total wins, and a tie goes to the shape listed first. The rule lives in
``sdm_ram_pkg::pick_shape``. Some examples:

.. list-table::
   :header-rows: 1
   :widths: 20 14 40 26

   * - Wrapper
     - DEPTH x WIDTH
     - Macros
     - Tiles (rows x columns)
   * - 1R1W
     - 1024 x 26
     - ``fakeregfile_128x64``
     - 8 x 1
   * - 1R1W
     - 200 x 70
     - ``fakeregfile_128x64``
     - 2 x 2
   * - 1R1W
     - 32 x 130
     - ``fakeregfile_32x46``
     - 1 x 3
   * - one-port
     - 48 x 100
     - ``fakeram_32x46``
     - 2 x 3
   * - one-port
     - 512 x 31
     - ``fakeram7_256x32``
     - 2 x 1
   * - one-port
     - 256 x 250
     - ``fakeram7_256x256``
     - 1 x 1

The low address bits go to every macro of a row and the high bits pick the
row. Only the addressed row is enabled. The row of a read is registered
with the read and selects the row output ahead of the wrapper register.
Bits above WIDTH + 1 in the last column are written as zero and never
read. The register-file write mask is held open, because whole words are
always written.

Organisation of the context RAMs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every RAM of ``sdm_top`` as synthesized is listed below. Bits include the
parity bit. Footprints are the LEF outlines grown by the 2 um halo, which
is what the tiling rule compares.

.. list-table::
   :header-rows: 1
   :widths: 30 10 14 28 18

   * - RAM
     - Wrapper
     - Words x bits
     - Mapping
     - Footprint (um2)
   * - Ingest FIFOs (``u_fifo_ram``)
     - 1R1W
     - 1024 x 27
     - 8 ``fakeregfile_128x64``
     - 3,718
   * - AGC context
     - 1R1W
     - 32 x 135
     - 3 ``fakeregfile_32x46``
     - 629
   * - Timing input, lowpass and decimator lines
     - 1R1W
     - 3 of 32 x 609
     - 42 ``fakeregfile_32x46``
     - 8,806
   * - Farrow context
     - 1R1W
     - 32 x 161
     - 4 ``fakeregfile_32x46``
     - 839
   * - Timing loop context
     - 1R1W
     - 32 x 152
     - 4 ``fakeregfile_32x46``
     - 839
   * - Interpolant FIFOs
     - 1R1W
     - 256 x 51
     - 2 ``fakeregfile_128x64``
     - 929
   * - Status mirror
     - 1R1W
     - 32 x 329
     - 8 ``fakeregfile_32x46``
     - 1,677
   * - Output FIFO
     - 1R1W
     - 64 x 97
     - 2 ``fakeregfile_64x64``
     - 791
   * - Equalizer FFE taps
     - one-port
     - 32 x 817
     - 18 ``fakeram_32x46``
     - 2,758
   * - Equalizer delay lines
     - one-port
     - 32 x 1473
     - 33 ``fakeram_32x46``
     - 5,056
   * - Carrier loop context
     - one-port
     - 32 x 247
     - 6 ``fakeram_32x46``
     - 919
   * - Carrier coarse context
     - one-port
     - 32 x 271
     - 6 ``fakeram_32x46``
     - 919
   * - Monitor level and slip contexts
     - one-port
     - 32 x 513, 32 x 191
     - 17 ``fakeram_32x46``
     - 2,605
   * - Recovery history
     - one-port
     - 32 x 346
     - 8 ``fakeram_32x46``
     - 1,226
   * - Detector statistics
     - one-port
     - 32 x 135
     - 3 ``fakeram_32x46``
     - 460
   * - Output hold-back
     - one-port
     - 2048 x 84
     - 3 ``fakeram7_2048x39``
     - 12,452
   * - Equalizer error, carrier rotator, recovery control
     - one-port
     - 32 x 115, 44, 39
     - flops
     - 

That is 167 macros in all. The coarse context holds x(n-1), x(n-2),
x_m(n-1), R1, R3 and the fourth-power line L (carrier datapath
specification, Context). Its row, the monitor's and the recovery
history's follow from the wrappers' rule and the macro's footprint, and
they were not taken from a synthesis run. The recovery history took its
eighth macro for the average of R3_FREQ (recovery datapath
specification, Search of 512-QAM behind an echo), whose 33 bits did not
fit in the 10 columns the seventh left free. We compared each RAM against every macro of its
kind and against flops, and we keep the present rule for the following
reasons.

* Almost every context RAM is 32 words deep, one word per channel. The
  32-word macros use every row, so they need 3.3 um2 (one-port) or 4.6 um2
  (1R1W) of footprint per stored bit column. The next deeper shapes leave
  half or more of their rows empty and need 6.2 to 17.8 um2. Flops need
  about 9 um2 per column (32 ``DFFHQNx1`` cells) before the read mux, so
  they lose by a factor of two to three above a few hundred bits.
* Fewer, larger macros would cut the count but not the area. The
  equalizer delay lines would take 6 ``fakeram7_64x256`` instead of 33
  ``fakeram_32x46``, at 2.2 times the footprint. The three timing lines
  would take 30 ``fakeregfile_64x64`` instead of 42 register files, at 1.35
  times the footprint. The 32-word macros are also the shortest (11.2 and
  16.8 um), so they can sit in rows beside the unit that owns them.
* Timing does not separate the shapes. Every macro has the same Liberty
  clock-to-output (218 ps) and setup (50 ps). What differs is the logic
  around the macro. Tiling in width adds nothing to the read path, while
  tiling in depth adds a row mux, which only the ingest FIFOs (8 rows) and
  the interpolant FIFOs (2 rows) have. The parity tree is set by the word
  width, not by the shape. In the full-design run no path into or out of
  a macro failed once the flow had buffered the netlist. Before that, the
  one address net of the 50 equalizer macros (250 fF) gave the worst
  paths of the design, so a RAM tiled this wide should take its address
  and enable from registers with no other loads.
* The hold-back is the only deep RAM. Three ``fakeram7_2048x39`` use 84 of
  117 columns and beat 24 ``fakeram7_256x32`` by 9 % in footprint and by 21
  macros.
* The three arrays kept in flops hold about 6,300 bits together. As
  32-word macros they would save about 1,000 um2 by the footprints per
  column above but add 5 macros of under 4,096 bits each, so the
  threshold stays.

``fakeram7_64x256`` is not in the macro table, because it never has the
smallest footprint for a RAM of this design.

The largest arrays that are not RAMs at all are the pending and active
channel configurations in the register unit, two copies of 32 x 361 bits
in flops (about 6,700 um2 of flops). The active copy must stay in flops
because every stage selects its fields directly. The pending copy is only
read by APB and by the apply, so it could become 8 ``fakeregfile_32x46``
(1,677 um2), provided the apply of several channels in one cycle is
serialized. We have not made that change.

Timing
~~~~~~

The parity bit is formed from ``i_wdata`` in the write cycle, ahead of the
macro or flop input. A wide word adds an XOR tree of log2(WIDTH) levels to
the write data path, so write data should come from a register or a short
path. On the read side the macro clock-to-output, the row select and the
parity tree share one cycle ahead of the wrapper register.

Synthesis and simulation
~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis sees every macro as a black box. ``rtl/macros/stubs.f`` lists
empty ``(* blackbox *)`` modules with the macro ports, and a synthesis or
elaboration file list reads it in place of the models. Simulation reads
``rtl/macros/macros.f``, our own behavioral models. The models start from
random contents and drive random data on every cycle without a read, so a
wrapper that used the macro output at the wrong time would fail its test.
The models are never used for synthesis.

Read during write
~~~~~~~~~~~~~~~~~

The LEF and Liberty views of the register files do not state which word a
read returns when the same cycle writes the same address. The 1R1W wrapper
therefore never lets the array answer such a read. A write is held for one
cycle in a write buffer (address, word with parity, parity flip) and
reaches the array in the next cycle. A read of the buffered address takes
the buffered word and its flip, registered and selected ahead of the output
register, and ignores the array output. A read of any other address finds
every earlier write already in the array. The rule seen at the ports is
unchanged: the old word in the cycle of a write, the new word from the next
cycle on. The cost is a buffer of ``WIDTH`` + 2 bits and the address, a
forwarded copy of ``WIDTH`` + 1 bits, an address comparator and a 2:1
select beside the parity tree. The write data now reaches the array from a
register, which shortens the write path. The 1R1W RAMs of ``sdm_top`` store
2,779 bits per address in all, so the buffers and copies add about 5,600
flops, or about 1,600 um2 at the flop area used above. ``make synth`` has
not been run since the change.

We first looked at which instances read a word in the cycle it is written,
with an assertion that fired on a same-address read and write, on the unit
and top-level tests (a temporary change, not committed).

* The status mirror of the register unit (``u_regs.u_mirror``) does it in
  every top-level test that reads status, up to about 2,000 times per run
  (``top_acq_batch``, ``top_acq``, ``top_reset``, ``top_throughput``,
  ``toprec_mix``). An APB read of a channel's status word meets the symbol
  side's write of the same channel's entry. The register unit samples the
  entry's valid bit in the same cycle, so it relies on the old word.
* The timing RAMs (``u_decim_ram``, ``u_lowpass_ram``) fired only in the
  first cycle of simulation, before the reset, while the strobes were
  still random. No other instance fired, and the ``topmodel`` tests saw
  none (these ran only partly before their time-outs on a loaded machine).
* The ingest FIFOs cannot do it, because a write needs a channel that is
  not full and a read one that is not empty, and the two pointers of a
  channel are equal only when it is one or the other.

A first version forwarded the write data to a same-cycle read, which
returned the new word. It failed ``regs_mirror``, because the mirror then
paired the new word with the valid bit from before the write, so we kept
the old-word rule and moved the write instead.

The wrapper proofs of ``make formal`` (``doc/formal.rst``) use macro models
that return an arbitrary word when a read meets a write, and on every cycle
without a read, so they show that no read depends on the macro in that
case. The wrapper also asserts that the array never sees a read of the
word it writes, unless the read is forwarded.

Verification
~~~~~~~~~~~~

``dv/ram/tb_ram.sv`` runs 15 wrapper instances side by side, each with
random traffic and a scoreboard that knows every word written. The
instances cover flops and every macro shape, tiling in depth and in width,
and depths that are not a power of two. The scoreboard checks every read
of a written word, including reads in the cycle of a write to the same
address and in the cycle after it, and reads of words written with
inverted parity. Reads of words never written are not compared. Their
parity errors are counted instead, and the test fails if they are all
clean or all bad, since that would show contents that are not random. The
test also checks the shape that the tiling rule picks for each instance
against the examples worked by hand. It fails if any instance sees too few
cases of each kind.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``ram_random_seed1``
     - 60,000 cycles of random traffic on all 15 instances, seed 1
   * - ``ram_random_seed2``
     - The same on seed 2
