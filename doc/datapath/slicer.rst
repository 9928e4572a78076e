Slicer
------

The slicer (``sdm_slicer``) takes the slicer input q on the common grid and
returns the hard decision a and the error e = q - 512 a for every
constellation. It keeps no state, so the same module serves every channel
and the decision depends only on q and the modulation. The result leaves
exactly 3 cycles after the input, with the tag passed through unchanged.

We first decide each axis on its own to the nearest odd level and clamp it
to the outer level of the modulation. This is the whole decision for the
square constellations. For the cross constellations a point whose two
levels both fall in a removed corner is then moved to the nearest valid
point.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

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
     - Synchronous reset, active low. Clears the valid pipeline only.
   * - ``i_valid``
     - in
     - 1
     - The inputs of this cycle are a slicer job.
   * - ``i_mod``
     - in
     - 3
     - Modulation (``mod_e``).
   * - ``i_q_i``, ``i_q_q``
     - in
     - 16
     - Slicer input q, signed, odd level 2k+1 at (2k+1) x 512.
   * - ``i_tag``
     - in
     - ``TAG_W``
     - Passed to ``o_tag`` unchanged. ``TAG_W`` is a parameter.
   * - ``o_valid``
     - out
     - 1
     - ``i_valid`` delayed by 3 cycles.
   * - ``o_tag``
     - out
     - ``TAG_W``
     - ``i_tag`` of the same job.
   * - ``o_dec_i``, ``o_dec_q``
     - out
     - 6
     - Decision a as the signed odd level, -31 to +31.
   * - ``o_err_i``, ``o_err_q``
     - out
     - 16
     - Error e, signed.

The inputs should come straight from a register, because the first stage
works on them before its own register.

Decision
~~~~~~~~

Each axis is decided alone.

::

   a = 2 trunc(q, 10) + 1                        -63 to +63
   a = clamp(a, -L, L)

L is the outer level of the modulation and C the largest level kept on
both axes of a cross constellation.

.. list-table::
   :header-rows: 1
   :widths: 24 14 14

   * - Modulation
     - L
     - C
   * - QPSK
     - 1
     - none
   * - 16-QAM
     - 3
     - none
   * - 32-QAM
     - 5
     - 3
   * - 64-QAM
     - 7
     - none
   * - 128-QAM
     - 11
     - 7
   * - 256-QAM
     - 15
     - none
   * - 512-QAM
     - 23
     - 15
   * - 1024-QAM
     - 31
     - none

For a cross constellation, a point with ``|a_I| > C`` and ``|a_Q| > C``
lies in a removed corner. The nearest valid point then has one of its two levels
moved to C with its sign kept, and it is the axis with the smaller
magnitude of q that moves. With ``m_I = |q_I|`` and ``m_Q = |q_Q|``
(17 bits):

* If m_I < m_Q, a_I becomes C times the sign of a_I.
* If m_I > m_Q, a_Q becomes C times the sign of a_Q.
* If m_I = m_Q, a_Q moves when q_I >= 0, and a_I moves when q_I < 0.

This gives the nearest valid point in Euclidean distance. For a point in a
removed corner, with ``x = |q_I| / 512`` and ``y = |q_Q| / 512``, moving I
costs less than moving Q exactly when x < y, whatever the two corner
levels are.

The error is then formed per axis.

::

   e = sat(q - 512 a, 16)

The saturation is part of the record format but cannot act, because a has
the sign of q on each axis (q = 0 decides to +1), so ``|e|`` is at most
32256.

Tie rule
~~~~~~~~

A tie is a q at the same distance from two or more valid points. The
decision is the nearest valid point with the largest I, and among those the
one with the largest Q. In per-axis terms a q exactly on a boundary
(a multiple of 1024) goes to the level above it, and the corner rule above
gives the same choice on the diagonal m_I = m_Q. The testbench checks this
rule against a search over every point of the constellation.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - Per-axis levels with the clamp, magnitudes of q. Registered.
   * - 1
     - Corner test, magnitude compare and corner move. Registered.
   * - 2
     - Error and saturation. Registered as the outputs, read in cycle 3.
