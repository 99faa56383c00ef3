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
     - 4.8% (19,706 um2 of cells, 408,478 um2 in 148 macros)
     - ``make synth-slice``
   * - Slice setup slack at 1,667 ps
     - -231.0 ps on the current RTL, all but one endpoint the data-macro
       chip enables driven through one gate. The best figure, -100.4 ps
       (register to register -50.8 ps), came from an earlier revision.
     - ``make synth-slice``
   * - Ingress with its ROB, setup slack
     - -468.9 ps (register to register +43.9 ps)
     - ``make synth-ingress``
   * - ROB alone, setup slack
     - -398.2 ps (register to register +103.1 ps)
     - ``make synth-rob``
   * - Memory port, setup slack
     - +389.5 ps
     - ``make synth-mem_port``
   * - Control with its counters, setup slack
     - +475.9 ps (register to register +598.5 ps), 38,823 cells in
       5,567 um2
     - ``make synth-ctrl``
   * - Exclusive monitor, setup slack
     - +370.1 ps
     - ``make synth-excl``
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
``fakeram7_256x256`` for the tags and 28 register-file macros. Its 151,361
cells are counted after ``repair_design``. Synthesis of the slice took 7
minutes with a peak of 0.6 GB, and synthesis of the layout build 15 minutes
with a peak of 1.8 GB. The layout build figures were taken from an earlier
revision of the slice and memory port than the other figures.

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
     - ``u_data.rd_half_q``
     - ``rsp_o``
     - -100.4 ps
     - Half select of the macro outputs, SECDED decode and correction, then
       the response data straight to the port with no register (25 levels).
   * - Slice
     - ``u_sched.ds_wr_half_o``
     - data macro ``addr_in``
     - -50.8 ps
     - Read or write address mux after the register, fanned out to 56 macros
       per half (7 levels). Wires will add to it after placement.
   * - Ingress, ROB
     - ``rsp_i`` (response tag)
     - ``u_rob.ram_pipe_q``, ROB RAM ``ren_in``
     - -468.9 ps
     - Arriving tag compared with every slot, 32-way start arbiter, 32:1
       piece mux, bypass compare, ``take``, then the RAM read enable
       (31 levels). The ROB uses about 1.6 ns of the cycle from its input, so
       little is left for the crossbar's response arbiter that drives
       ``rsp_i`` in the same cycle.
   * - Layout build
     - ``u_xbar...u_rsp_fifo.count_o``
     - ``u_ingress.u_rob.ram_pipe_q``
     - -516.0 ps
     - The case above seen whole: response FIFO state, the crossbar's
       port-side arbiter and the ROB arrival logic in one cycle (39 levels).

