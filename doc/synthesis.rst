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
     - 496,887 cells with 224 macros and 85,092 flops, with the memory limit
       raised to 8,192 bits for the crossbar FIFOs
     - ``make synth-layout SYNTH_MEMORY_MAX_BITS=8192``
   * - Layout build, setup slack
     - -837.7 ps (register to register)
     - ``make synth-layout SYNTH_MEMORY_MAX_BITS=8192``
   * - Layout routed with no DRC and no negative slack at WC and BC
     - Not run
     - ``make pnr``

The slice has 112 ``fakeram7_2048x39`` macros for the data halves, 8
``fakeram7_256x256`` for the tags and 38 register-file macros, of which ten
hold the response queue. Its 181,205 cells are counted after
``repair_design``. Synthesis of the slice took 7 minutes with a peak of
0.6 GB on an idle machine and 22 minutes on a loaded one, and synthesis of
the layout build 15 minutes with a peak of 1.8 GB. The layout build figures were taken from an earlier
revision of the slice and memory port than the other figures.

The data-macro chip enables had failed by 153.6 ps, driven through one gate
with a fan-out of 57, and now leave flops registered per row of macros. The response data had reached
``rsp_o`` straight from the SECDED correction, and now leaves the slice from
the response queue's output register.

The layout build is more than twelve times the flow's limit of about 40,000
cells, so ``make pnr`` has not been started. Its counts must come down before
a layout run is worth its time.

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


Crossbar and layout build size
------------------------------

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

The layout build was broken down per module with
``make synth-layout SYNTH_HIERARCHICAL=1 SYNTH_MEMORY_MAX_BITS=8192``, which
keeps the hierarchy in the Yosys statistics
(``$(BUILD)/syn/reports/asap7/mxl/layout/synth_stat.txt``). Counts are summed
over the instances of a unit and exclude macros.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit (instances)
     - Cells
     - Flops
     - Share
   * - Slices (2)
     - 252,861
     - 38,914
     - 54%
   * - Crossbar
     - 131,700
     - 24,814
     - 28%
   * - Ingress ports with their ROBs (2)
     - 56,591
     - 9,548
     - 12%
   * - Memory port
     - 18,499
     - 3,572
     - 4%
   * - Control
     - 6,945
     - 1,571
     - 1%
   * - Exclusive monitor
     - 4,385
     - 658
     - 1%
   * - Total
     - 470,994
     - 79,080
     -

These figures are from the RTL before the crossbar rework. Inside each slice
the largest items were:

* the write-back buffer's data RAM, 8 by 512 bits, 21,775 cells of flops,
* the NRU array, 2,048 bits, 10,810 cells of flops,
* the MSHR file's own logic, 18,816 cells (its data is already in macros),
* the replay queue, 6,928 cells, and the decision logic, 7,159 cells,
* the memory-side beat queue, 6,476 cells.

The RAM wrappers build every array of up to 4,096 bits from flops, which
caught both the write-back data and the NRU bits at the layout sizes. In the
layout build the limit is now 1,024 bits, so both go into macros. The
crossbar's two-flit queues take it from 131,700 cells towards a quarter of
that, as at full size.

The layout build has not been synthesized again since these changes, so its
new total is not yet measured. By the figures above it stays far over the
flow's limit, because the two slices alone come to well over 150,000 cells
once their two flop arrays are macros. Reaching the limit needs the slice
reductions listed above and fewer MSHRs in the layout build. Until then the
fallback that the requirements allow is to lay out unit by unit from the
same configuration and constraints. In the layout build the ingress with its
ROB, the memory port, the control unit and the exclusive monitor are each
under 40,000 cells, and the crossbar is expected to be after its rework,
while one slice is not.

The ingress was synthesized again after the ROB began registering each
response on entry (``make synth-ingress``). The path from ``rsp_i`` now ends
in that register (input to register +213.7 ps). The worst path then ran from
the B trackers' pending counts through the B arbiter into the tracker lists
at -36.1 ps. The lists now take a new tracker's head from the list tail
instead of the granted ID, which removes the ID compare from that path, and
the ingress has not been synthesized since.
