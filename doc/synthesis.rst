Synthesis and timing
====================

The design is synthesized with the stock OpenROAD flow (ORFS) for the
ASAP7 platform and timed with OpenSTA at the slow corner on the
synthesized netlist. Nothing of the flow is copied into the repository.
The flow reads its config and SDC from ``syn/`` and writes everything
under ``build/synth``.

Running it
----------

``make synth`` runs ``sdm_top`` at full size. ``FLOW_HOME`` must point to
the ORFS ``flow`` directory. ``make synth SYNTH_TOP=<top>`` runs any other
build of ``rtl/builds.txt`` from the same config and SDC, which is how the
units are timed one by one. The target is not part of CI.

The target takes these steps.

#. ``syn/flist.py`` expands the build's file lists into one ordered list
   of sources, with the macro stubs in place of the models.
#. The ORFS ``synth`` step reads them with the slang frontend and maps
   them to the RVT cells at the slow corner. The context RAMs come out as
   macro instances, because the stubs are black boxes with the names of
   the platform macros.
#. ``syn/sta.tcl`` loads ``1_synth.odb`` into OpenROAD, reads the SS
   Liberty files of the standard cells and of every macro in use, applies
   the SDC and writes ``sta.txt`` beside the flow's reports.
#. ``scripts/synth_report.py`` prints the summary below from the flow's
   ``synth_stat.txt`` and from ``sta.txt``.

Settings
--------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Setting
     - Value
   * - Frontend and options
     - ``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``, flat
   * - Corners
     - ``CORNER = WC`` (SS, 0.63 V, 100 C), ``CORNERS = WC BC``
   * - Macros
     - The eight platform macros of ``sdm_ram_pkg`` in
       ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``
   * - Adders
     - ``ADDER_MAP_FILE`` empty, so adders go to the generic map
   * - Memory check
     - ``SYNTH_MEMORY_MAX_BITS = 32768``
   * - Clock
     - ``core_clock`` on ``i_clk``, 1,739 ps (575 MHz), ideal
   * - Input and output delay
     - 521.7 ps late (30 % of the period) and 20 ps early on every data
       port
   * - Reset
     - ``i_rst_n`` is a false path

The memory check of the flow also counts arrays that are kept in flops on
purpose, such as the carrier's 1024 x 29 sin/cos table and the register
unit's channel configurations, so its limit is raised above the largest
of them. The RAM wrapper still sends every RAM of more than 4,096 bits to
macros.

The reset is unbuffered until placement builds its tree, so only data
pins are timed here. The reset port is a false path and its fanout is not
timed.

What it reports
---------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Figure
     - Source
   * - Cells and area
     - Yosys ``stat`` with the Liberty areas, macros included
   * - Macros
     - Macro instances by master, checked against the count in the
       database
   * - Setup WNS and TNS
     - OpenSTA, slow corner, every path group
   * - Hold WNS
     - OpenSTA, slow corner, for information only
   * - Endpoints per unit
     - Every endpoint with less than 200 ps of setup slack, one path each,
       grouped by the instance of the unit that captures it, with the
       worst paths printed

The report script fails when a report file or section is missing, when
no clock is defined, when a line cannot be parsed, or when the two macro
counts disagree. A run that meets timing still prints the endpoints under
200 ps, because placement, wires and the clock tree will take a share of
that slack. Hold is not meaningful before clock tree synthesis, and the
negative hold slack seen at unit ports comes from the 20 ps early input
delay.

Results
-------

RESULTS_PLACEHOLDER
