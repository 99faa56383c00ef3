Slice ordering models
=====================

The slice orders same-line requests, owns each line in exactly one place and
replays what it cannot finish. We checked these rules in two Murphi models
before the slice RTL was written. The message model follows requests, fills and
write-backs as messages between the slice, two requesters and memory. The
pipeline model follows one set through S0 to S4 and the data stages cycle by
cycle. Both run under rumur with ``make model``, which is not part of CI.

Running the models
------------------

``make model`` builds in ``build/model``. Each model is translated by rumur
(Debian package ``rumur``), compiled with ``gcc -O2 -mcx16 -lpthread`` and run
with a limit of 300 seconds. A missing rumur, a crash or a time-out fails the
target. Idle table entries are undefined so that they do not multiply states.

The pipeline model has four constants that select the plan as first written
(``false``) or the adopted rule (``true``):

.. list-table::
   :header-rows: 1

   * - Constant
     - Rule when true
   * - ``BOOK_AFTER_SAME_WAY``
     - A request's data-store access (read, merge read, merge write, victim
       read) is booked after every older access to the same half of the same
       way.
   * - ``BOOK_FILL_AFTER_SAME_WAY``
     - The same for fill writes.
   * - ``CLOSE_MERGE_AT_INSTALL``
     - An MSHR takes no more writes once its merge buffer has been read for
       the install.
   * - ``HOLD_MATCHED_WPT``
     - A write-pending entry whose B has returned is released only after every
       request that matched it has left S4.

``make model`` runs the message model and the pipeline model with all rules
adopted, which must pass. It then runs three plan variants, each with one or
two constants set to ``false``, and passes only if each reports its expected
violation. A run can also set a size constant of the model
(``OTHER_REQUESTS=1`` in ``model/model.mk``).

Results
-------

The message row is from one ``make model`` on a shared two-core allocation,
before S4 was added, when the whole target took 9 minutes. The pipeline rows
are from the five-stage model, each run alone with the options and constants
of its ``make model`` rule on a machine loaded to about 40 jobs on eight
cores. Their time is the CPU time, because the wall-clock time was five to ten
times longer. State counts repeat exactly from run to run.

.. list-table::
   :header-rows: 1

   * - Run
     - Constants changed
     - Threads
     - States
     - Rules fired
     - Time
     - Result
   * - message
     - none
     - 2
     - 7,221,128
     - 21,883,978
     - 223 s
     - pass
   * - pipeline
     - ``OTHER_REQUESTS=1``
     - 2
     - 159,904
     - 340,672
     - 56 s
     - pass
   * - pipeline_plan_fill
     - ``BOOK_AFTER_SAME_WAY``, ``BOOK_FILL_AFTER_SAME_WAY``
     - 1
     - 294,762
     - 582,830
     - 33 s
     - victim read returns stale data
   * - pipeline_plan_merge
     - ``CLOSE_MERGE_AT_INSTALL``, ``OTHER_REQUESTS=1``
     - 1
     - 82,478
     - 152,946
     - 9 s
     - install lost a merged write
   * - pipeline_plan_wpt
     - ``HOLD_MATCHED_WPT``, ``OTHER_REQUESTS=1``
     - 1
     - 166,060
     - 348,580
     - 77 s
     - every request completes (liveness) violated

A state is 256 bits in the message model and 536 bits in the pipeline model.
About half of the message model's time is the liveness pass after the search.
The message model has less than a factor of 1.4 of margin on the five-minute
limit, so any addition to it needs a cut elsewhere. A plan variant stops at its
first violation, so its state count is only what was searched up to that point.

Message model
-------------

The model (``model/message.m``) holds one set with one way and two lines of
that set, L and M, so that allocating one evicts the other. The slice handles
each request, fill and B as one atomic step. Everything between the slice and
its neighbours is a message that can be delayed.

* Two requesters with two request slots each, and the maintenance engine with
  one clean by address. A requester issues its slots in order and they reach
  the slice in that order, as through one crossbar FIFO.
* Requests: read, partial write and full-line write with the allocate hint, to
  L or M.
* Two MSHRs, a one-entry WBB, a two-entry write-pending table and a replay
  queue with room for every source.
* Memory holds a version per line. A read samples memory when it returns, a
  write is applied to memory at some point before its B, and transactions of
  different lines complete in any order. Any fill may return SLVERR.
* Start states: the way empty, or holding L clean or dirty. L and M are
  symmetric, so M is never cached at the start.

Data is a counter of write versions. A write takes the next version of its line
when it arrives at the slice, and a read or clean records the version current
at its arrival. The model checks:

* every read returns exactly the version recorded at its arrival, unless it
  gets SLVERR
* a clean completes only when memory holds at least the version recorded at its
  arrival
* a line is in at most one of a dirty valid way, an MSHR, the WBB or the
  write-pending table, and a clean valid copy never coexists with its MSHR
* no two MSHRs hold one line, and a reserved way always has its allocating
  MSHR
* at most one memory transaction per line is outstanding
* a clean cached line equals memory unless its write-back is in flight, and
  once every request has completed and nothing is pending, each line's dirty
  copy or memory equals its last version
* a fill, B or response that the receiving entry does not expect is an error
* a state with no rule enabled before every request completes is a deadlock,
  and every request must be able to complete from every state (liveness).

We confirmed that the checks fire on a copy of the model in which reads merged
into an MSHR after a write had merged (a read returned a stale version). On an
earlier version with one outstanding request per requester, dropping the
write-pending check broke ownership, and completing a clean at once broke the
clean check.

The model passes.

Pipeline model
--------------

The model (``model/pipeline.m``) advances the slice by one clock per rule. Each
rule chooses the new request offered to S0, at most one memory event (fill half,
W accepted, write-back B, write-through B) and, when S4 holds a read, the victim
way. It contains:

* S0 to S4 with the source priority of the architecture (MSHR completion work,
  replay queue, new requests), and D0 to D2 as a 12-cycle reservation table with
  one read and one write per cycle, never to the same half
* one set with two ways, line A in one way and line C in the other, and line B
  not cached, with requests going to A and B
* one MSHR with a two-half merge buffer, one WBB entry, one write-pending entry
  and a replay queue
* two same-set requests, each a read or a partial write of half 0 or half 1,
  and two read hits to other sets, which book data-store reads but pass the
  same-set interlock
* start states with A in either way, A clean or dirty, and B's write-back
  waiting for its B or not.

Only the stalls the architecture states are modelled: the same-set interlock,
the idle S0 slot when S4 writes the tag row, pinning of matched MSHR and WBB
entries until the request leaves S4, the replay of a read that reaches S4 after
its fill began forwarding, a younger write held in S0 while an older read of its
line has not passed SECDED, and a younger request held in S0 while an older
write to its line has not updated the data store.

Each data-store read is checked against the version the line had when its
request was decided in S4. The model also checks that an installed line holds
every merged write when its MSHR is released, ownership as in the message model,
that every line equals the model once the pipeline is empty, and liveness.

With all four constants true the model passes.

Counterexamples
---------------

Each counterexample below is a directed test of the slice testbench, run as
``make test-slice_NAME``. Cycle numbers are those of the five-stage model's
trace. A request that enters S0 in cycle n is in S4 in cycle n+4 when it issues
at once.

``victim_read_after_partial_write``
   This trace is from the four-stage model, in which S3 decided. With S4
   added, the miss leaves S0 a cycle later behind the write, and the same
   fault needs a third other-set read hit ahead in the read port, which is
   past the size the model searches in five minutes (see below). Line A is
   clean in way 0. In cycles 2 and 3 two read hits to other sets enter
   S0, and from S3 they take the read port for cycles 6 to 9. In cycle 4 a
   partial write to half 0 of A enters S0. In S3 in cycle 7 it marks A dirty and
   books its merge read for cycle 10 and its write for cycle 13. In cycle 8 a
   read of B, which misses in the same set, enters S0. In S3 in cycle 11 it
   takes way 0 as victim, moves A to the WBB and books the victim reads for
   cycles 12 and 13. In cycle 12 the victim read of half 0 returns A without the
   write, and the WBB sends that to memory. The write lands in cycle 13 in a way
   now reserved for B. The acknowledged write is lost.

   Stimulus: keep the data-store read port busy with other-set read hits for
   four cycles, send a partial write to a line, then a miss in its set whose
   victim is that line, all within about eight cycles. Check memory for the
   written bytes after the write-back.

``victim_read_after_fill``
   Line A is dirty in way 0. Two other-set read hits enter S0 in cycles 2 and 3
   and take the read port for cycles 7 to 10. A read of B enters S0 in cycle 4.
   In S4 in cycle 8 it reserves way 0, moves A to the WBB and books the victim
   reads for cycles 11 and 12. The first fill half of B arrives in cycle 9 and
   is written in the first free write slot, cycle 10. In cycle 11 the victim
   read returns B's data, which is written back to A's address.

   Stimulus: set the memory model to its shortest read latency, fill the read
   port with other-set read hits, and miss on a line whose victim is dirty.
   Check A in memory after the write-back.

``write_merge_after_install``
   Line A is clean in way 0. A read of B enters S0 in cycle 2. In S4 in cycle 6
   it reserves way 0 and opens an MSHR. A partial write to half 0 of B enters S0
   in cycle 7 and matches the MSHR. Fill half 0 arrives in cycle 9 and half 1 in
   cycle 10, and each is copied from the merge buffer to an install write. The
   write reaches S4 in cycle 11, finds the MSHR still held by its own match and
   merges into the buffer, which is no longer read. The MSHR is released with
   the write acknowledged, and the array holds the old half.

   Stimulus: a read miss, then a partial write to the same line timed so that it
   is in S1 to S3 when the fill returns, with the memory model's shortest read
   latency. Read the line back.

``write_pending_b_during_lookup``
   Line B's write-back waits for its B in the write-pending table. A partial
   write to B enters S0 in cycle 8 and matches the entry as it leaves S0. The B
   arrives in the same cycle and the entry is freed, with nothing waiting on it.
   In S4 in cycle 12 the write enters the replay queue to wait for that B,
   which never comes again. The write, and every later request to B, waits
   forever.

   Stimulus: a dirty eviction of a line, then a read or write of that line timed
   so that the write-back's B returns while the request is in S1 to S4. Check
   that the request completes within a bound.

The exclusive write that waits for its monitor verdict has the same exposure if
the verdict returns before the write reaches the replay queue. The model does
not contain exclusives, so that half of the last case is not checked here.
``slice_exclusive_verdicts`` covers it in the slice testbench.

Rules settled by the models
---------------------------

The architecture was silent on the points below. The models use these rules,
and the specification takes them over.

* The slice input fixes the order of same-line requests. A read returns the
  data of the last write to its line that arrived at the slice before it.
* A cleaned line stays valid and clean in its way while its write-back is in
  the WBB or the write-pending table. The line is then in at most one of a
  dirty valid way, an MSHR, the WBB or the write-pending table, and its clean
  copy equals the write-back data.
* A lookup checks the MSHRs first, then the WBB, then the write-pending table,
  then the tags. A write to a line being cleaned therefore waits for the B.
* A request that is replayed and blocks again keeps its place ahead of younger
  requests to its line in the replay queue.
* A replay entry is woken by the release of the entry it waits for, not by the
  arrival of the B or the fill. An entry that joins the queue in the cycle of
  the release is woken.
* The CAM result of a request is taken in the cycle it leaves S0. S4 acts on
  that result and on the current state of the matched entry.
* Every access to a half of a way, including merge writes, victim reads and
  fill writes, is booked after the last access already booked for that half of
  that way. Accesses to other sets are not ordered by this rule.
* A merge write is booked at least three cycles after its merge read, after
  SECDED in D2.
* An MSHR closes to write merging when its merge buffer is first read for the
  install, which is when the first fill half arrives. A write that reaches S4
  later replays and then hits. The slice closes it to read merging at the same
  point.
* A write-pending entry whose B has returned is held until every request that
  matched it has left S4, and is released at the end of that cycle.
* A read that matches a WBB entry whose victim data is not complete is served
  when the data is complete, and the entry does not give up its W until every
  such read has been served.
* The memory port accepts a write-back's W only while a write-pending entry is
  free.
* A read miss that finds every candidate way reserved fetches without
  allocating. A full-line write with the allocate hint that finds no victim
  goes to memory like a partial write miss.
* S3 marks every same-set request as a possible tag writer, so S0 idles in the
  cycle each one is in S4.

What the models leave out
-------------------------

The message model leaves out ECC errors and the poison table, partitions, way
masks and quotas, the prefetcher, exclusives, maintenance other than clean by
address, write responses with errors, NRU, and more than one way. Data is one
version per line, so a partial write is modelled as a new version of the whole
line.

The pipeline model offers S0 one new request per cycle, chosen freely among
those not yet sent. The slice's input queue, which lets a request of another
set and port pass one held by the same-set interlock, therefore needs no
state of its own in the model: a passed request is one sent later. The two
same-set requests keep their order, as in the queue.

The pipeline model leaves out the following:

* A second other-set read hit in the passing run. With S4 added, the run with
  two reached about 600,000 states and its liveness pass did not finish in 15
  minutes, so the passing run (``make model``, run ``pipeline``) has one. The
  plan variant whose counterexample needs the read port backed up for four
  cycles (``pipeline_plan_fill``) keeps two, and the other variants run with
  one. The adopted rules are therefore proved with at most two other-set
  half reads ahead in the read port.
* The variant without ``BOOK_AFTER_SAME_WAY`` alone. With two other-set read
  hits it passed its search without a violation, because the extra stage
  delays the miss behind the partial write by one more cycle, and with
  three the search passed 450,000 states in seven minutes without reaching
  it. It is no longer run, and ``victim_read_after_partial_write`` in the
  slice testbench covers the rule.
* A third same-set request. With three, the search passed 1.6 million states in
  90 seconds without finishing, so we cut it to two. Ordering among three
  same-set requests in the replay queue is covered only by the message model.
* ECC errors. The SECDED stall is modelled, but no error is injected, so a
  clean-line invalidation behind a read is not checked.
* Full-line writes, stashing, the scrubber, maintenance, the prefetcher and
  exclusives.
* NRU state. The victim is any unreserved way, invalid ways first, which covers
  every NRU outcome.
* Quota, threshold and free-entry counts of other sets. Other-set traffic is
  read hits only, so the rule that counts an older allocation in S4 as taken
  has nothing to act on.
* The critical half. Fills return half 0 first.
* A lower bound on memory latency. A fill can return in the cycle after its
  miss leaves S4, which is how ``victim_read_after_fill`` is reached.
