Exclusive monitor
=================

``mxl_excl_monitor`` holds the exclusive reservations of the whole block. It
sits beside the crossbar in ``mxl_top`` and sees every write and every
exclusive request in the order each slice input admits them, through one
registered tap per slice from the crossbar. It
answers each exclusive write with a pass or fail verdict, which the slice
holds the write for in its replay queue. Exclusive reads need no answer, and
the slice returns EXOKAY for them on its own.

Every line belongs to exactly one slice, so the admission order at a slice
input is the order that matters for that line. Taps of different slices in
one cycle are for different lines, but they share the table and can concern
the same port and ID. The monitor assumes that lines do not move between
slices while reservations live. The hash mode may change only while the
block is empty, as the interface specification requires.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock and active-low asynchronous reset
   * - ``tap_valid_i[s]``
     - in
     - Slice ``s`` admitted a write or an exclusive in the previous cycle
   * - ``tap_i[s]``
     - in
     - ``excl_tap_t`` of that request (write, excl, port, AXI ID, line)
   * - ``verdict_valid_o[s]``
     - out
     - Verdict for the oldest unanswered exclusive write of slice ``s``
   * - ``verdict_o[s]``
     - out
     - ``excl_verdict_t``, ``pass`` set when the write may complete

There is no backpressure in either direction. The monitor takes one tap per
slice in every cycle, on all slices at once.

Rules
-----

A reservation is a (port, AXI ID) pair and one line. A pair holds at most one
reservation, and the table holds at most ``NumExcl`` (16 in the full build).

- An exclusive read sets the reservation of its pair to its line. An earlier
  reservation of the pair is replaced, and the pair becomes the youngest.
- An exclusive write passes only if its own pair holds its line. A passing
  write then clears every reservation of that line, its own included.
- A failing exclusive write clears only the reservation of its own pair.
- A plain write clears every reservation of its line, whatever its port.

Taps of one cycle are taken in slice order, slice 0 first. A tap sees every
change made by the taps of lower slices in the same cycle. For example, if
slice 0 sets the reservation of a pair to one of its own lines and slice 1
tests an exclusive write of that pair in the same cycle, the write fails.

Replacement is applied once per cycle, after all of that cycle's taps. If
more than ``NumExcl`` reservations remain, the oldest are dropped until
``NumExcl`` remain. Reservations made in the cycle are younger than all
others and are ordered by slice among themselves, so they are never the ones
dropped. A reservation that is dropped at the end of a cycle still counts
for the taps of that cycle. A tap that clears a reservation frees room for
the same cycle's new ones, so a plain write and a new exclusive read in one
cycle do not replace the oldest pair of a full table.

We settle replacement at the end of the cycle because the alternative, an
eviction at each read in slice order, chains up to eight count-and-select
steps through one cycle. Deferring it removes the chain and can only keep a
reservation alive a little longer, never let a write pass after another
write to its line.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Input
     - Taps are registered at the monitor, because they arrive from slice
       inputs across the die.
   * - Compare
     - Every tap is compared with every slot, by line and by pair. Taps are
       also compared with the taps in the update stage and with each other
       by pair.
   * - Update
     - Verdicts, clears, new reservations, slot allocation and replacement
       for the whole cycle of taps. The table and the verdict registers are
       written at the end of this stage.

A verdict leaves the monitor exactly three cycles after its tap. If
``tap_valid_i[s]`` carries an exclusive write in cycle ``n``,
``verdict_valid_o[s]`` is asserted in cycle ``n + 3``. Every stage takes the
taps of all slices in every cycle, so each slice gets its verdicts in the
order of its exclusive-write taps.

The compare stage reads the table before the update stage has written the
taps ahead of it. For a slot rewritten in that cycle, the compare result is
taken from the tap-to-tap comparison instead, and only that result is
registered. The update stage then reads all its matches from flops, and the
loop through the table is the update logic alone. No line comparison sits in
that loop.

Table
-----

The table has ``NumExcl + NumSlices`` slots. Each slot holds a valid bit, the
pair and the line. An age matrix over the slots (one flop per slot pair)
orders them for replacement.

- A new reservation of a pair that already holds a slot rewrites that slot.
- Otherwise it takes a slot that was free at the start of the cycle. The k-th
  such read of the cycle takes the k-th free slot. At most ``NumExcl`` slots
  are valid between cycles, so there are always ``NumSlices`` free ones, and
  allocation never waits for the clears or the replacement of its own cycle.
- The replacement counts, for each kept slot, the kept slots younger than
  it. A slot is dropped when that count plus the cycle's new reservations
  reaches ``NumExcl``.

The compare stage holds ``NumSlices x (NumExcl + NumSlices)`` line and pair
comparators (192 of each in the full build). The loop from the valid bits
back to themselves contains the verdict, the clears, one 24-bit population
count and the replacement compare.

Assertions
----------

The module carries these concurrent assertions.

- Every exclusive-write tap gets a verdict exactly three cycles later, and no
  other verdict is given.
- At most ``NumExcl`` slots are valid, and no two valid slots hold one pair.
- Every new reservation is written to exactly one slot.
- Same-cycle taps of different slices never carry the same line.

Verification
------------

The testbench drives the monitor alone and checks every verdict, and its
cycle, against a C++ model that keeps the reservations as an age-ordered
list and applies the rules above one tap at a time.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Content
   * - Directed
     - Exclusive read then write passes, and a second write fails. A plain
       write from another port in between makes it fail. ``NumExcl + 1``
       pairs replace the oldest. Setting a pair again makes it the youngest.
       Same-cycle taps of two slices for one pair, in both orders. End-of-
       cycle replacement with and without a clear in the same cycle.
   * - Random
     - Four phases of 20,000 cycles with taps on every slice at rates from
       30% to 100%, a few lines per slice and a few IDs, so that pairs and
       lines collide. One phase uses all IDs to force replacement. A reset
       lands in mid-traffic, and every slice taps in the first cycle after
       it. Idle slices drive random tap fields.

``make test-excl`` and ``make test-excl_layout`` run the full and the layout
build at seeds 1, 2 and 3. Both pass with all assertions enabled. A seeded
fault in the forwarding, the same-cycle order, the failed-write clear, the
age update, the slot allocation or the replacement threshold is caught by
the seed-1 run. These faults were tried by hand and are not part of the
mutant table.

In the block, ``top_excl_basic`` and ``top_excl_race`` run exclusives
through the ports against the reference model, and
``slice_exclusive_verdicts`` checks that a slice keeps each verdict until
its exclusive write has used it. ``make synth-excl`` gives +370.1 ps of setup
slack at 600 MHz before placement.

Not yet run on this unit:

- A SymbiYosys proof of the occupancy and pair rules.
- Coverage collection.
