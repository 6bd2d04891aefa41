Implementation
==============

Both builds are synthesized for ASAP7 with the stock OpenROAD flow scripts, from one flow
configuration (``syn/config.mk``, build chosen by ``SDL_BUILD``) and one constraint file
(``syn/constraint.sdc``). The target is the core clock of 312.5 MHz (3200 ps), which is the
6.25 Gbaud lane rate over the 20-bit PHY interface. Every recovered receive clock runs at
the same nominal rate.

What ``make synth`` runs
------------------------

``make synth`` runs these steps for the large build and then for the small build. Outputs,
logs and reports go to ``$(BUILD)/syn/<build>``. ``FLOW_HOME`` must point to the flow, and
``SYN_CORES`` (2 by default) is passed to it as ``NUM_CORES``.

- The flow's ``synth`` step. Yosys reads the file list ``rtl/sdl.f`` through the slang front
  end with ``SYNTHESIS`` defined, runs the generic pass without abc (``SYNTH_ARGS =
  -noabc``), maps to the slow-corner (SS) cells with abc at the 3200 ps target and writes
  ``1_synth.odb``. The flow refuses any inferred memory over 4,096 bits.
- ``syn/timing.tcl`` in OpenROAD. It loads ``1_synth.odb`` with the WC Liberty files and
  the flow's copy of the SDC, and it writes ``summary.txt`` with the cell count, the area
  and the worst setup slack of each clock, ``setup_paths.rpt`` with the 20 worst endpoints,
  ``tns.rpt``, ``drv.rpt`` and ``crossings.rpt``.

Before placement the resets are not buffered, so recovery and removal checks are turned off
and only data pins are timed. There are no wire parasitics yet. The target fails when the
flow fails, when the timing script fails, or when a line of the summary is missing. A
negative slack does not fail it. It is printed in the summary table.

RAM mapping
-----------

Every array over 4,096 bits sits behind ``sdl_ram_1rw`` or ``sdl_ram_1r1w``. Under
``SYNTHESIS`` these wrappers tile the array from the platform's macros, and smaller arrays
stay flip-flops. Simulation uses the behavioral model of each wrapper, which the mapping
does not touch.

- ``sdl_ram_1rw`` picks among the fifteen one-port macros (``fakeram7_*`` and ``fakeram_*``).
  ``sdl_ram_1r1w`` picks among the three ``fakeregfile_*`` macros, with both clocks on
  ``clk`` and the write mask tied high.
- The wrapper picks the macro whose tiling has the least placed area, counting the 2 um
  halo on each side that ``MACRO_PLACE_HALO`` reserves.
- Columns of macros share the address and split the data, and unused data bits are tied
  low. Rows of macros are selected by the upper address bits, and a register holding the
  row of the last read selects the read data.

The macro views do not say that the output holds through a write or an idle cycle, as it
does in the behavioral model. Read data is valid only in the cycle after a read, which is the only cycle in
which ``sdl_vcb_store`` and ``sdl_rtx_retry`` use it. A caller that keeps read data longer
must register it itself. The register file macros do not specify a read of the address
written in the same cycle, so a caller mapped to them must not rely on getting the old
data.

``sdl_ram_2clk`` (elastic buffer storage) has an unregistered read on a second clock, which
no macro offers, so it always stays flip-flops. Under ``SYNTHESIS`` it stops elaboration
above 4,096 bits.

The arrays over 4,096 bits and their macros are:

.. list-table::
   :header-rows: 1

   * - RAM
     - build
     - instances
     - depth x width
     - macro
     - tiles (rows x columns)
   * - TX VC buffer
     - large
     - 8
     - 64 x 144
     - ``fakeram7_64x21``
     - 1 x 7
   * - RX VC buffer
     - large
     - 8
     - 128 x 144
     - ``fakeram7_128x64``
     - 1 x 3
   * - data retry buffer
     - large
     - 1
     - 512 x 72
     - ``fakeram_512x8``
     - 1 x 9
   * - TX VC buffer
     - small
     - 2
     - 64 x 72
     - ``fakeram7_64x25``
     - 1 x 3
   * - RX VC buffer
     - small
     - 2
     - 128 x 72
     - ``fakeram7_64x25``
     - 2 x 3
   * - data retry buffer
     - small
     - 1
     - 256 x 36
     - ``fakeram_256x64``
     - 1 x 1

This gives 89 macros in the large build and 19 in the small build. The deskew FIFOs, the
data and broadcast holding buffers, the broadcast retry buffer, the retry descriptors and
the elastic buffers are all under 4,096 bits and stay flip-flops.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - clock
     - port
     - period
   * - ``clk``
     - ``clk``
     - 3200 ps
   * - ``rx_clk_<l>``
     - ``rx_clk[l]``, one per lane
     - 3200 ps

Each lane's ``rx_data`` bits and ``rx_rst_n`` are constrained to that lane's receive clock,
and every other input and every output to ``clk``. The external share of a port path is 20%
of the period.

.. list-table::
   :header-rows: 1

   * - ports
     - maximum
     - minimum
   * - inputs
     - 640 ps
     - 50 ps
   * - outputs
     - 640 ps
     - 0 ps

``rst_n`` and ``rx_los`` are asynchronous, and they carry a delay to ``clk`` only so that
every port is constrained.

The receive clocks are asynchronous to ``clk``. No clock groups are declared, so any
crossing that is not covered by an exception below is timed as if the clocks were
synchronous, and ``crossings.rpt`` lists it. These are the only exceptions:

.. list-table::
   :header-rows: 1

   * - exception
     - paths
     - reason
   * - ``set_max_delay`` 3200 ps and ``set_false_path -hold``
     - into the first stage (``meta``) of every ``sdl_sync``
     - The launch and capture clocks are unrelated, so hold has no meaning there. The setup
       side is limited to one period rather than cut, so that the bits of a Gray pointer
       reach the synchronizer within one destination clock of each other.
   * - ``set_max_delay`` 3200 ps and ``set_false_path -hold``
     - from the ``sdl_ram_2clk`` storage of each elastic buffer to ``clk``
     - An entry is read only after its write pointer has passed ``sdl_sync``, at least two
       ``clk`` edges after it was written, so the entry is stable when it is sampled. One
       period keeps the read path short all the same.
   * - ``set_false_path``
     - into the flip-flops of every ``sdl_reset_sync``
     - Resets assert asynchronously and are released by these two flip-flops. The
       synchronized reset they drive is timed as usual once it is buffered.

The exceptions find their cells by instance name (``*_sync.meta*``, ``*u_eb.u_storage.*``,
and ``u_core_reset``, ``u_rx_reset`` and ``u_eb_reset_sync``), so a new synchronizer must be
named ``u_<name>_sync``. The SDC stops with an error when one of these patterns matches no
cell. ``syn/timing.tcl`` checks up to 64 paths to each endpoint between two clocks (1,416
paths in the large build and 354 in the small build) and counts any that neither ends in a
synchronizer nor starts in elastic buffer storage as an unexpected crossing.

Results
-------

These figures were measured by ``make synth``. Area is the LEF footprint of the cells,
without halo or utilization. Slack is the worst setup slack at the slow corner before
placement, with ideal clocks and no wires.

.. list-table::
   :header-rows: 1

   * - build
     - standard cells
     - cell area (um2)
     - macros
     - macro area (um2)
     - worst slack ``clk`` (ps)
     - worst slack ``rx_clk_<l>`` (ps)
     - unexpected crossings
   * - large
     - 261,480
     - 33,871
     - 89
     - 13,704
     - +1623
     - +2006 to +2037
     - 0
   * - small
     - 77,114
     - 10,450
     - 19
     - 2,118
     - +1844
     - +2110
     - 0

The large build was last synthesized before the latest changes to ``sdl_rtx`` (the idle
frame numbers, FULL on an idle link and the output stage), and its row is from that run.
The small build row is from a run that includes them.

No setup path fails in either build, so there is no failing path to pipeline. The worst
path of the large build runs from the frame grant register of ``sdl_mac`` into the prefetch
registers of a TX VC buffer in ``sdl_vcb``. Synthesis of the large build takes about 31
minutes, most of it in abc, and the small build about 6 minutes.

Limits of these figures:

- The slack has no wire delay and no clock skew. It is a check of logic depth, not a
  sign-off figure, and ``make pnr`` gives the one that counts.
- The reset nets are not yet buffered (one drives about 8,000 pins in the large build), so
  ``drv.rpt`` lists their slew. They reach only reset pins, which are not timed here.
- The mapped wrappers are not simulated by ``make test``, which runs the behavioral models.
