Synthesis and timing
====================

We synthesize and time the RTL with the stock OpenROAD flow scripts on the
ASAP7 PDK and its SRAM macros, at 600 MHz (1,667 ps). Every run uses the same
design config (``syn/config.mk``), the same constraints
(``syn/constraints.sdc``) and the configuration struct chosen by the file list,
so a unit synthesized alone sees exactly the widths it has in the block.

``make synth`` times the whole 8 MB block with the real paths between its
units. Eight full-size slices flat would come to well over two million cells
(one slice is about 150,000 cells and the crossbar alone about a million),
which is more time and memory than a build may take on this machine. The
flow is therefore hierarchical at the slice:

* The full-size ``mxl_slice`` is synthesized once (``make synth-slice``). Its
  area is the one the area requirement is stated for.
* ``syn/slice_model.tcl`` loads that netlist, buffers it as the report step
  does, and writes its timing model at the slow corner with OpenSTA's
  ``write_timing_model`` and an abstract LEF of a plain floorplan
  (``make slice-model``).
* ``mxl_top`` is synthesized with every other unit in place and the eight
  slice instances taken as that model (``make synth-block``). Paths that enter
  or leave a slice are timed against the model's setup, hold and
  clock-to-output arcs, so the ports of the slice need no budget.

The flow's SystemVerilog frontend refuses to black-box a module with type
parameters, which every slice has. In the block run the slice source is
therefore replaced by ``syn/mxl_slice_shell.sv``, a module with the slice's
parameters and ports that holds one ``mxl_slice_model`` cell. The shell must
be kept to the slice's port list by hand.

Every unit can still be synthesized alone for a quick check, with the port
budgets below.

Running
-------

The flow is found through ``FLOW_HOME``. Results, reports and logs go to
``$(BUILD)/syn`` (``build/syn`` by default), one flow variant per unit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Result
   * - ``make synth``
     - Full-size slice, its model, then the whole block, and the summary
       table with the area ratio of the slice and the timing of the block
   * - ``make slice-model``
     - The slice, then its timing model and abstract view in
       ``$(BUILD)/syn/slice_model``
   * - ``make synth-block``
     - The slice and its model, then ``mxl_top`` with the eight slices as
       the model
   * - ``make synth-UNIT``
     - One unit alone (``slice``, ``ingress``, ``xbar``, ``mem_port``,
       ``ctrl``, ``excl``, ``prefetch``, and for early checks ``rob`` and
       ``secded``)
   * - ``make synth-layout``
     - Synthesis of the layout build (``rtl/mxl_layout.f``) for its cell count
   * - ``make pnr``
     - The layout build through the stock flow to the final report

Each synthesis run writes ``$(BUILD)/syn/UNIT.rpt``. ``syn/summary.py`` reads
it and fails if a section is missing or a line does not parse. It exits with
status 2 when a unit has negative setup slack or the slice is over its area
limit. A unit target lets that pass so that the next unit still runs, and the
summary at the end of ``make synth`` then fails. A unit that the flow refuses
stops ``make synth``, and ``make -k synth`` goes on with the others. The worst
paths in full are in ``$(BUILD)/syn/logs/asap7/mxl/UNIT/mxl_report.log``.

``make pnr`` checks the routed layout in ``syn/signoff.tcl`` and
``syn/summary.py --signoff``: every net routed, no router DRC violation, and no
negative setup or hold slack at either corner.

Settings
--------

* The frontend is slang (``SYNTH_HDL_FRONTEND = slang``) with
  ``SYNTH_ARGS = -noabc``. The flow defines ``SYNTHESIS``, so the RAM
  wrappers tile every array over 4,096 bits onto ``fakeram7_*`` and
  ``fakeregfile_*`` macros. The macros are taken from their Liberty files as
  blackboxes.
* Timing is reported at the slow corner (``CORNER = WC``, 0.63 V, 100 C). The
  fast corner is loaded as well (``CORNERS = WC BC``) for hold in layout.
* Before timing, the report step buffers and sizes nets for slew and
  capacitance (``repair_design``), as the flow does after placement. Without
  it a fan-out to a row of macros reads as several nanoseconds.
* Synthesis timing has no wires, so its slack is optimistic. It is still the
  right place to find paths with too many logic levels.
* Macro area is the LEF outline of each macro. Cell area is every other
  instance, including flops.

Constraints
-----------

One clock, ``clk``, is defined on ``clk_i`` with a period of 1,667 ps. Every
other port gets the same budget, because a unit taken alone does not know
which of its ports are registered on the far side.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Reason
   * - Input delay, maximum
     - 500 ps
     - 30% of the cycle on the driving side
   * - Input delay, minimum
     - 40 ps
     - Fastest driving flop at the fast corner
   * - Output delay, maximum
     - 500 ps
     - 30% of the cycle on the receiving side
   * - Output delay, minimum
     - -20 ps
     - Hold time of the receiving flop
   * - Input driver, output load
     - ``BUFx2``, 4 fF
     - A small driver and a few gate inputs on the far side
   * - ``rst_ni``
     - false path
     - Asserted asynchronously and released through ``mxl_rst_sync``

The reset net has no buffers until placement, so before placement we time data
pins only. ``syn/data_pins_only.tcl`` turns recovery and removal checks off
for the synthesis report and for the floorplan and global placement steps of
the layout. They are back on from the resizing step, where the reset net is
buffered.

Results
-------

Figures are at the slow corner, before placement. A unit whose worst path
starts at an input port is limited by the 500 ps input budget, so the worst
register-to-register slack is given as well.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Figure
     - Make target
   * - Slice cell area at most 20% of its macro area
     - 5.8% (23,911 um2 of cells, 411,287 um2 in 158 macros)
     - ``make synth-slice``
   * - Slice setup slack at 1,667 ps
     - -585.1 ps, from ``req_valid_i`` to the tag macro addresses (register
       to register -172.3 ps). An earlier revision, before the quota,
       dueling, scrubber, poison and maintenance-walk logic, had +23.3 ps.
     - ``make synth-slice``
   * - Ingress with its ROB, setup slack
     - +107.8 ps (input to register +307.6 ps)
     - ``make synth-ingress``
   * - ROB alone, setup slack
     - -398.2 ps (register to register +103.1 ps), on a revision before the
       ROB arrival register
     - ``make synth-rob``
   * - Memory port, setup slack
     - +389.5 ps
     - ``make synth-mem_port``
   * - Control with its counters, setup slack
     - +281.5 ps (register to register +621.5 ps), 22,119 cells in
       3,208 um2 with 3,821 flops, and one ``fakeregfile_128x64`` for the
       counters
     - ``make synth-ctrl``
   * - Exclusive monitor, setup slack
     - +370.1 ps
     - ``make synth-excl``
   * - Prefetcher, setup slack
     - +80.4 ps (register to register +367.9 ps), 9,971 cells
     - ``make synth-prefetch``
   * - SECDED decoder between registers, setup slack
     - +756.0 ps
     - ``make synth-secded``
   * - Crossbar, setup slack
     - +260.3 ps (register to register +847.1 ps), with the memory limit
       raised to 8,192 bits (see below)
     - ``make synth-xbar SYNTH_MEMORY_MAX_BITS=8192``
   * - Whole block, setup slack with the slices as their model
     - Not measured yet (see below)
     - ``make synth``
   * - Layout build, cells after synthesis (flow limit about 40,000)
     - 286,993 cells with 41,423 flops and 247 macros (missed, see Layout
       build)
     - ``make synth-layout SYNTH_HIERARCHICAL=1 SYNTH_MEMORY_MAX_BITS=8192``
   * - Layout build, setup slack
     - -635.3 ps (register to register)
     - ``make synth-layout SYNTH_HIERARCHICAL=1 SYNTH_MEMORY_MAX_BITS=8192``
   * - Layout routed with no DRC and no negative slack at WC and BC
     - Not run
     - ``make pnr``

The slice has 112 ``fakeram7_2048x39`` macros for the data halves, 8
``fakeram7_256x256`` for the tags and 38 register-file macros, of which ten
hold the response queue. Its 181,205 cells are counted after
``repair_design``. Synthesis of the slice took 7 minutes with a peak of
0.6 GB on an idle machine and 22 minutes on a loaded one, and synthesis of
the layout build 15 minutes with a peak of 1.8 GB.

The data-macro chip enables had failed by 153.6 ps, driven through one gate
with a fan-out of 57, and now leave flops registered per row of macros. The response data had reached
``rsp_o`` straight from the SECDED correction, and now leaves the slice from
the response queue's output register.

The layout build is seven times the flow's limit of about 40,000 cells, so
``make pnr`` has not been started (see Layout build).

The flow refused the crossbar while each write-data FIFO at a slice input
held 16 flits of 292 bits (4,672 bits) in flops, over the flow's limit of
4,096 bits. The FIFOs now hold 8 flits (2,336 bits), and the crossbar has not
been synthesized since. With the limit raised to 8,192 bits for one trial
(``make synth-xbar SYNTH_MEMORY_MAX_BITS=8192``), the crossbar came to 996,096
cells and 137,084 um2, with 186,256 flops. That is seven times the cell area of
a slice. Its worst path is the response arbiter output ``rsp_o``, which the
ROB uses in the same cycle (see the layout build case below).

With every per-partition counter in flops, the control unit came to 38,823
cells with 6,737 flops (``make synth-ctrl``). Keeping the 48-bit values in a
register file and only the low parts in flops removed 16,704 cells and 2,916
flops.

Block run
---------

The block flow has not yet run to its report. What ran, on a revision
earlier than the current RTL:

* ``syn/slice_model.tcl`` on a full-size slice netlist wrote a timing model
  with 2,083 pins and an abstract view of 1,040 by 1,040 um. The model run
  took about 11 minutes on a loaded machine, most of it ``repair_design``.
* The block run read the RTL with the slice shell and elaborated
  without error. Its synthesis ran for 46 minutes on a loaded machine, at
  about 2 GB, into technology mapping, and was stopped there. No block
  netlist, timing or report exists yet.

The model holds the slow corner only, so the block run loads that corner
alone and reports setup. Hold between slices and the other units is left to
the layout flow. The abstract view has an outline and pin names but no pin
shapes, which is enough for synthesis and timing and not for placement.

Known failing paths
-------------------

These are the worst path families at the slow corner. Each must be fixed in
the RTL. Register names are those of the flattened netlist.

.. list-table::
   :header-rows: 1
   :widths: 10 22 22 10 36

   * - Unit
     - Start
     - End
     - Slack
     - Logic on the path
   * - Slice
     - ``req_valid_i``
     - tag macro ``addr_in``
     - -585.1 ps
     - S0 source choice, which now also weighs the maintenance source, the
       hold of lines waiting behind a range operation and the scrubber,
       then the tag RAM address (27 levels).
   * - Slice
     - ``cfg_i`` (partition table)
     - tag macro ``wd_in``
     - -325.0 ps
     - Way mask, quota and insertion policy of the partition into the tag
       row written in S3 (29 levels). The broadcast is registered in the
       control unit, so the 500 ps input budget is pessimistic here, but no
       exception is taken.
   * - Slice
     - register
     - register
     - -172.3 ps
     - Register to register inside the slice pipeline, not yet broken down.

The ingress path of the earlier table (ROB arrival logic and the crossbar's
port-side arbiter in one cycle, -468.9 ps) is gone, because the ROB now
registers each response on arrival.


Crossbar size
-------------

The crossbar was rebuilt with two-flit queues per pair, so we give its size
at full scale before and after. The earlier figure was taken with the
memory limit raised, because one write-data queue then held 4,672 bits.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 16 20

   * - Crossbar, full size
     - Cells
     - Cell area
     - Flops
     - Setup slack
   * - Queues sized to the round trip (16-flit write data)
     - 996,096
     - 137,084 um2
     - 186,256
     - +260.3 ps
   * - Two-flit queues
     - 247,688
     - 35,170 um2
     - 48,976
     - +322.8 ps (register to register +856.4 ps)

Both rows come from ``make synth-xbar``, the first with
``SYNTH_MEMORY_MAX_BITS=8192``. The worst path of the second is the port-end
queue state through the port arbiter to ``rsp_o``, which the ROB registers
on entry.

The ingress was synthesized again after the ROB began registering each
response on entry (``make synth-ingress``). The path from ``rsp_i`` now ends
in that register (input to register +213.7 ps). The worst path then ran from
the B trackers' pending counts through the B arbiter into the tracker lists
at -36.1 ps. The lists now take a new tracker's head from the list tail
instead of the granted ID, which removes the ID compare from that path, and
the ingress has not been synthesized since.


Layout build
------------

The layout build is the block that ``make pnr`` places and routes. It has
two slices of 64 sets by 16 ways from the same configuration struct
(``MxlLayoutCfg``, chosen by ``+define+MXL_LAYOUT`` in ``rtl/mxl_layout.f``)
and one memory port. The line size, data and address widths, ways and
partitions are those of the full build. Only counts are cut:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Field
     - Full build
     - Layout build
     - Bound on the layout value
   * - ``NumPorts``
     - 4
     - 1
     -
   * - ``NumSlices``, ``NumMemPorts``, ``NumSets``
     - 8, 4, 1,024
     - 2, 1, 64
     -
   * - ``MaxTxns``, ``RobLines``
     - 64, 32
     - 8, 8
     -
   * - ``NumMshrs``, ``NumWbb``, ``NumWpt``
     - 48, 16, 32
     - 8, 8, 8
     - ``NumWbb`` at least 8
   * - ``ReplayDepth``
     - 16
     - 4
     - at least 4
   * - ``WdataPortLines``
     - 16
     - 8
     - ``XbarReqDepth + 4`` or more, a power of two
   * - ``MemWrDepth``
     - 32
     - 8
     -
   * - ``NumStreams``, ``NumExcl``
     - 16, 16
     - 4, 4
     - ``NumStreams`` at least 4
   * - ``PwrGroupWays``
     - 2
     - 4
     - ways per data macro
   * - RAM wrapper flop limit (``mxl_ram_pkg``)
     - 4,096 bits
     - 1,024 bits
     -

The bounds come from the tests that the layout build runs and from the
design itself:

* With four write-back entries the watermark case of
  ``test-mem_port_layout`` cannot hold ten writes at the port.
* With two streams ``test-prefetch_layout`` cannot train its three-stream
  and interleaved cases.
* S0 admits a new request only while the replay queue has room for every
  fresh request in S1 to S3, so four entries is the least that still lets
  traffic through.
* One-flit crossbar queues fail the streaming checks of ``test-xbar_layout``,
  so the crossbar keeps two flits per pair.

Every array behind ``mxl_ram_sp`` or ``mxl_ram_1r1w`` is a macro in the
layout build. The remaining flops are control state and the queues built
on ``mxl_fifo``.

Cell count
~~~~~~~~~~

Every run below is ``make synth-layout SYNTH_HIERARCHICAL=1
SYNTH_MEMORY_MAX_BITS=8192``. The hierarchy is kept so that
``syn/stat_units.py`` can list the cells per unit from the Yosys
statistics. The first row is the configuration with two ports, 16 MSHRs and
16 ROB lines per port. Each later row adds the reductions named in it.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 12 18

   * - Configuration
     - Cells
     - Flops
     - Macros
     - Setup slack
   * - Two ports, 16 MSHRs, 16 bursts and ROB lines per port
     - 398,397
     - 57,980
     - 249
     - -828.3 ps
   * - 8 MSHRs, 8 bursts and ROB lines, 8 write-data lines per port, 4
       exclusive reservations
     - 354,998
     - 53,039
     - 253
     - -762.0 ps
   * - One port, 8 write-pending entries, 4 replay entries, 8 writes per
       slice at the memory port
     - 286,993
     - 41,423
     - 247
     - -635.3 ps

The last row is the current RTL. Its cells per unit, summed over the
instances, are:

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Unit (instances)
     - Cells
     - Flops
     - Share
   * - Slices (2)
     - 206,521
     - 26,588
     - 72%
   * - Ingress with ROB and prefetcher
     - 31,025
     - 5,083
     - 11%
   * - Crossbar
     - 16,199
     - 3,765
     - 6%
   * - Control
     - 15,616
     - 2,859
     - 5%
   * - Memory port
     - 12,763
     - 2,508
     - 4%
   * - Exclusive monitor
     - 2,671
     - 452
     - 1%
   * - Maintenance engine and top level
     - 2,198
     - 168
     - 1%
   * - Total
     - 286,993
     - 41,423
     -

One slice is about 103,000 cells. Per slice, the largest parts are:

* the pipeline with its tables, 38,300 cells, of which the S3 decision
  takes 8,400, quota counting 5,100, the tag array with its row update
  4,200 and the replay queue 3,600,
* the miss side, 28,500 cells, of which the MSHR file takes 12,700 and the
  memory-side beat queue and pull logic 8,600,
* the data side, 23,500 cells, of which the SECDED decoders and per-row
  macro commands take 10,300 and the data-store scheduler 8,900,
* the error-record merger, 13,000 cells with 1,950 flops. Five source
  queues of four 61-bit records and one owed record per error kind are
  flops.

The worst path runs from the registered partition table in the control unit
through the quota and way-mask checks of S3 into the data-store booking and
the response-queue space (50 levels).

What would shrink it
~~~~~~~~~~~~~~~~~~~~

The counts have reached the bounds that the layout tests allow, so the rest
must come from the slice logic. These changes, none of them made, would
each remove several thousand cells from the two slices:

* The error-record merger's queues at two records each (``ErrDepth``),
  about 600 flops a slice, or its queued records in one RAM.
* The memory-side beat queue (four 289-bit beats) in ``mxl_ram_1r1w``, at
  the cost of two cycles ahead of the W channel.
* Quota counts and dueling selectors per partition in a register file
  rather than flops, with the compare done on the one partition that a
  request names.
* The MSHR file, about 1,950 flops a slice. Its lines and sets are
  searched and stay in flops, but the fields read only by index (targets,
  responses, merge state) could go into a register file.

Fallback
~~~~~~~~

The build stays far over the flow's limit, so ``make pnr`` has not been
run. The fallback that the requirements allow is layout unit by unit from
the same configuration and constraints. The ingress with its ROB, the
crossbar, the memory port, the control unit, the exclusive monitor and the
maintenance engine are each under 40,000 cells. One slice is not, and at
about 103,000 cells it is also past the 60,000 cells that the flow can route
on this machine. The slice's own units are each under 40,000 cells (the
pipeline, the miss side, the data side and the error-record merger), so they
are the units of the fallback, with their ports budgeted by
``syn/constraints.sdc``.
