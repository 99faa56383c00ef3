Architecture
============

mixite-llc is built from eight 1 MB slices behind a crossbar. Four ingress
units turn AXI4 bursts into line requests and hash each line to the one
slice that may hold it. Each slice owns its tags, data, miss handling and
write-backs, and two slices share each AXI4 memory manager. A control unit
holds the registers and broadcasts the configuration. Everything runs on one
600 MHz clock.

The visible behaviour is fixed by the interface specification. This note
says how the RTL delivers it and why the pieces are shaped as they are.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Module
     - Count
     - Job
   * - ``mxl_ingress``
     - 4
     - AXI4 subordinate. Accepts AR, AW and W, splits bursts into line
       pieces, hashes, gathers write data per line, reserves response space
       and sends pieces to the crossbar. Contains its ``mxl_rob``.
   * - ``mxl_prefetch``
     - 4
     - Stream prefetcher beside each ingress port, trained on the read
       pieces it sends.
   * - ``mxl_rob``
     - 4
     - Response reorder. 32 line slots, per-ID read order, R beat formatting
       for narrow and WRAP bursts, one B per write burst.
   * - ``mxl_xbar``
     - 1
     - 4-by-8 request and write-data networks, 8-by-4 response network,
       credits, round-robin arbitration with aging.
   * - ``mxl_excl_monitor``
     - 1
     - Exclusive reservations, fed by taps from every slice input. Sits
       beside the crossbar.
   * - ``mxl_slice``
     - 8
     - Tag pipeline, replay queue, tag and NRU arrays, victim choice, data
       store with SECDED, MSHR file, write-back buffer and write-pending
       table, write-data buffer. The pipeline sits between a data side
       (``mxl_slice_data``) and a miss side (``mxl_slice_miss``).
   * - ``mxl_mem_port``
     - 4
     - AXI4 manager for slices 2k and 2k + 1. Reads first, writes drained
       between watermarks and by age.
   * - ``mxl_ctrl``
     - 1
     - APB4 registers, partition table, configuration broadcast, error log,
       interrupt, counters.
   * - ``mxl_rst_sync``
     - 1
     - Reset synchronizer.

Common cells sit beside the units: FIFOs, skid buffers, the aging round-robin
arbiter, SECDED encode and decode, and the RAM wrappers ``mxl_ram_sp`` and
``mxl_ram_1r1w``, which map arrays over 4,096 bits onto ASAP7 macros and
carry their own simulation models.

Every macro input comes from a flop, through buffers at most. A caller
whose commands or write data come from logic sets the wrapper's ``CmdReg``,
and the wrapper then registers them once per macro row in the macro build.
In ``mxl_ram_1r1w`` that keeps the two-cycle read, because the macro's word
is passed to the output in the cycle it arrives. With ``CmdReg``,
``mxl_ram_sp`` takes a write's data in the cycle after its command, and its
read data is valid three cycles after the command. ``make macro-inputs``
checks the rule on the synthesized units.

What passes between units
-------------------------

All of these are structs of ``mxl_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Struct
     - Path
     - Contents
   * - ``line_req_t``
     - ingress to slice
     - Opcode (read, write, prefetch), line address, source port, response
       tag (ROB slot or write-burst tracker), critical half, byte mask,
       partition, allocate hint, exclusive flag and AXI ID.
   * - ``wdata_t``
     - ingress to slice
     - One flit per line half that has a strobe set, half 0 first, with
       strobes. The slice pairs flits with write requests in order per port.
   * - ``rsp_t``
     - slice to ROB
     - A read half (data, half index, response) or a write acknowledgement,
       with the response tag.
   * - ``mem_req_t``, ``mem_wbeat_t``, ``mem_rsp_t``
     - slice and memory port
     - Line read or write with source (MSHR or write-back) and index. The
       port pulls write beats from the slice and routes R and B back by ID.
   * - ``excl_tap_t``, ``excl_verdict_t``
     - slice input and monitor
     - Registered tap of every write and exclusive admitted, and a pass or
       fail verdict per exclusive write in tap order.
   * - ``maint_cmd_t``
     - engine to slice
     - Line operation or set walk, with its operands.
   * - ``maint_req_t``, ``maint_status_t``
     - control and engine
     - One operation at a time with a valid and ready handshake (a start,
       a way-disable walk with its new ways, or a trim of one partition),
       and the engine's busy, done, write-back error, trim and power state.
   * - ``cfg_bcast_t``
     - control to all
     - Registered copy of every configuration field.
   * - ``event_t``, ``err_t``
     - slice to control
     - Counter events with partition, and error records.

Address map
-----------

The interface specification gives the fields of an address and both slice
hashes. Because the fold reads only bits above the slice field, a slice
rebuilds a victim's address from its tag, set and slice number. Every width,
the layout build's 27-bit tag included, is derived from the configuration
struct.

Ingress and reorder
-------------------

Each port holds up to 64 burst descriptors, reads and writes together, each
alive until its last R beat or its B. The splitter walks a burst in beat
order and cuts a new line piece wherever the line changes. A FIXED burst is
cut at every beat. Each read piece gets its own ROB slot, so a WRAP burst
that leaves a line and wraps back into it returns its beats in order.

A read piece issues only once its ROB slot is reserved and the crossbar
has a credit for its slice. Slots are reserved in issue order, so the oldest
piece of every ID always holds one and the ROB always drains. A write burst
takes its B tracker at AW acceptance, and a write piece issues once its data
is gathered. A slice therefore never waits for a port, and a master that
stalls R or B stops only its own port.

Accepted bursts wait in two queues per port, AR and AW, each with room for
all 64 (``mxl_ingress_queue``). Reads wait there for ROB slots and writes for
their W beats, so ``ar_ready`` and ``aw_ready`` follow only the count of
outstanding bursts, whatever the memory latency and whether R or B is taken.
The ROB keeps its 32 slots. Each queue is a 1R1W register-file RAM behind
five head entries in flops:

- An entry goes straight to the head entries while nothing waits in the RAM,
  and to the RAM otherwise, so order is kept.
- Every RAM input leaves a register. The read command is registered, and the
  five head entries cover that cycle, the two-cycle read and a pop in the
  same cycle, so a queue that has spilled into the RAM still pops once per
  cycle.
- The RAM read is decided without the pop of its cycle. The pop comes from
  the splitter and the issue decision, and in the block run a path through
  both into the read pointer was too long for one cycle.
- At the layout build's 8 bursts the array is under the RAM threshold and
  the wrapper keeps it in flops.

The ROB keeps the order of its slots per ID and releases a piece to R once
it and every older piece of its ID are complete. Different IDs interleave at
piece boundaries. The data buffer is a 1R1W RAM of 64 half-line entries.
Each response is registered on entry to the ROB. The start arbiter sees only
head slots whose first half is stored, and a half that arrives for a head
slot while no slot is ready starts that slot itself and goes from the
arrival register straight to the R register.

B is sent when every piece of the burst is acknowledged, with the worst
response. Write trackers are taken from a free list and kept in a list per
ID, and any list head whose burst is complete may send its B, so a write
waiting on memory holds back only the later writes of its own ID.

The write side reports each finished piece to the trackers one cycle after
its last W beat. The report carries the tracker, a last-piece flag and one
bit that says whether the piece has any strobe set. A piece without strobes
is dropped at the port and never acknowledged, so the tracker does not count
it.

Two flags are kept beside the counts they summarize, so that the widest
choices of the ROB start from registers. Each tracker has a flag for a zero
pending count, which feeds the 64-way B arbiter, and each slot a flag for a
one-beat piece, which ends a piece that the start arbiter picks without
going through its beat count.

The ingress and the prefetcher are hard blocks of the layout build, so
neither has a path from an input port to an output port without a register
between them. The ingress registers the enable that the top raises once
every slice has initialized, so its ready outputs follow the enable one
cycle later. The AR queue bypass runs from the AXI port into registers of
the ingress and stays inside the block.

We keep the longest ingress paths short enough for the block run, which maps
the splitter, the queues and the ROB each on their own:

- The AR channel has a splitter of its own beside the one of the queue head.
  The AXI inputs then reach neither the queue pop nor the credit check of a
  queued burst.
- The splitter keeps its beat counts less one, so a new burst enters with
  its AxLEN and no incrementer. A piece ends inside its line when its beats
  after the first are no more than the line holds after the first beat,
  which is a compare of counts rather than a sum of byte addresses.
- The ROB reads the descriptor of the slot that its start arbiter grants
  through the one-hot grant, not its index.

Crossbar
--------

Each network is built from two-flit queues with credits. At each slice
input the request and write-data networks have one queue per source port,
and at each port end the response network has one queue per slice. A flit is
held in one place per stage: the sender's output register, the midpoint
register, then its queue. The request and response networks have their
register stage at the midpoint because a slice can be about 2 mm from a
port. Credits come back through a register at the receiving end and one at
the midpoint.

Each slice input picks one port per cycle by round-robin, and a head that has
waited past the aging limit wins first. The winning request goes to the
slice straight from the port choice, and its credit goes back when the slice
takes it. A request that arrives at an empty queue is offered in the same
cycle and bypasses the queue. The slice takes every request into its
arrival register before it decides on it, so the port choice ends at a
register and the request takes no more cycles than through the queue alone.
Write data also goes to the slice straight from its queue head. A request or
write-data grant that the slice has not taken is held so that the offer stays
stable. Each port end picks one slice
per cycle the same way. A response that arrives at an empty port-end queue is
offered to the arbiter in the same cycle and enters the queue only if it
loses. The choice is registered on entry to the ROB, which always takes it,
so the response leaves the crossbar unregistered and the ROB's slot logic
starts from that register.

A pair of one port and one slice has two credits and a credit round trip of
five cycles, so it carries 0.4 flits per cycle in the write-data and response
networks. A request or response that bypasses its queue returns its credit a
cycle earlier, so the request network carries up to 0.5 requests per cycle.
No test measures the response rate of one pair. One port sending every line
to one slice therefore runs below full rate. We accept
that because the hash sends consecutive lines of a port to different slices.
One port at 30 bytes per cycle loads each response pair with about 0.12
beats per cycle and each request pair with about 0.06 requests per cycle.
Four ports at 115 bytes per cycle load each slice's data store to about 0.45
beats per cycle and each port end to about 0.9 flits per cycle, and those
two are the real limits.

Queues sized to the credit round trip for every pair would take about
186,000 flops at full size, seven times the cell area of a slice. The
two-flit queues are flops, because up to four ports can push into the
queues of one slice input in a cycle and the register-file macros have one
write port.

Exclusive monitor
~~~~~~~~~~~~~~~~~

Every line belongs to one slice, and the slice input fixes the order of that
line's requests. Each slice input sends a registered tap of every write and
every exclusive it admits to one central monitor, which answers every
exclusive write with a verdict three cycles after its tap. An exclusive
write waits in the replay queue for its verdict, and later requests to its
line follow it there. The slice keeps each verdict until the exclusive write
it belongs to has taken it from the replay queue, because a verdict can
return before its request has left S4. The exclusive-monitor note describes
the unit and its rules.

Slice
-----

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Source arbitration, same-set interlock, CAM of the poison table and
       replay queue. The chosen set is registered as the tag and NRU
       command.
   * - S1
     - Tag and NRU macro access from the registered command. The registered
       line goes to the miss side, which searches the MSHRs, write-back
       buffer and write-pending table. The stage is merged from the
       registered older-source and younger-source candidates.
   * - S2
     - Second cycle of the tag and NRU RAMs. The stage takes the miss side's
       registered search results, and the miss side registers the state of
       the matched MSHR.
   * - S3
     - Parity check, tag compare, hit way, hazard result, victim choice, and
       the checks that need only the row and registered configuration: way
       mask less disabled and reserved ways, quota headroom, MSHR threshold
       and free entries. The matched MSHR's state decides here whether a
       read or write may join it.
   * - S4
     - Decision (hit, merge, allocate, replay or drop) from the registered
       S3 results, tag and NRU write commands registered, data-store
       operations booked.
   * - S5
     - Maintenance passes only: the registered pass decision writes the row,
       moves a victim to the write-back buffer and books its reads.
   * - D0, D1
     - Data macro access, with the command registered per row of macros.
   * - D2
     - SECDED check and correction, response into the response queue's
       output register.

Sources in priority order: MSHR completion work, replay queue, maintenance,
new requests from the crossbar (demand, then prefetch), scrubber.

S0 picks its stage and lookup line from the older sources first, then from the
new request whenever one is offered, then from the scrubber, which only goes
while no new request waits unless its visit has waited an interval. The new request's own checks (same-set
interlock, data-store queries, write data, replay room, line hold) therefore
decide only whether S0 issues. Every macro input of the pipeline leaves a
flop: the tag RAM wrapper registers the command once per pair of tag macros,
the NRU array has a command register per group of 256 sets (two macros), and
the tag and NRU write rows are registered with their commands. Only a
request that issues reads the rows.

The S4 decision combines registered bits. S3 reduces the row to the hit way,
the victim and its state, the allowed ways, and whether a prefetch miss can
allocate or a dirty victim must wait for a write-back entry. From the
request's own registered fields S3 also takes every branch that needs no
row: it sorts the request into one-hot classes (behind a replay entry of its
line, write-pending match, MSHR match, write-back match, waiting for its
verdict, failed exclusive write, or decided by the lookup) and registers them
with the event a replay in that class would wait for, and it picks the way a
scrub visit books from the row's valid and parity bits. The matched MSHR's
view also arrives in S3, so a read that may join the MSHR, a write that may
merge into it and the way and fill result of a tag pass are registered with
the classes, as are the way an ECC invalidate clears and the hit and victim
ways in one-hot form. S4 then decides each action from one class and a few
lookup bits, a few gates from its registers, and the index of an MSHR target
or merge is picked by the registered match alone. A maintenance
pass is decided from the same registers in S4, and its decision is registered
and acts in S5, because its way choices (scope, quota trim, one dirty victim)
are too deep to reach the row write and the data-store booking in one cycle.
S0 leaves the cycle behind a pass empty, so S4 is empty while the pass is in
S5.

The maintenance pass and the next MSHR completion are offered to S0 from
registers in the pipeline, a cycle after their sources offer them, and S0
reads the data-store queue's room of the previous cycle less the op booked in
that cycle, which is never more than the room it has. The takes of the pass,
the completion and a port's write data leave from registers a cycle after S0
takes them. Each source holds its offer until it sees the take, and the
registered copy is cleared in the cycle of the take and in the next, so S0
never takes an offer twice. A pass or completion costs two cycles more than
it would with a direct offer and take, and a completion behind another
waits two cycles between them.

New requests enter through an input queue at the slice input. Its ready is
asserted while the queue and its arrival register together hold fewer
requests than the queue has entries, the arrays are initialized and the
verdict table has a free number. These are all registered state, so the
crossbar never waits on the S0 choice. Every request is first taken into the
arrival register, and nothing decides on it before that, so the crossbar's
port choice ends at a register of the slice. While the queue is empty S0
takes the request straight from the arrival register, and an idle request
loses no cycle. A request in the arrival register that S0 does not take goes
into a free entry in the next cycle. The ready keeps that entry free,
because the arrival register cannot refuse its request. The request then
reaches registers only: the tag and NRU commands, the S1 registers and,
through the CAMs of the poison table and the replay queue, the S1 stage. The
miss side's search and every take of S0 leave from registers.

The queue offers S0 one request from a head register. Requests of one port
keep their order, because a port's write data is consumed in order, and
requests of one set keep their order, which keeps the order of every line.
Requests of different ports and sets carry no order in the slice, as in the
replay queue. The head register is loaded in every cycle in which it is
empty, its request leaves or its request gives way. It takes the oldest
entry that no older entry of its set or port holds back and whose set is not
in S1 to S3 (nor, when the head leaves, the leaving request's own set). A
head gives way to such an entry when its set will still be held by the
same-set interlock, when a waiting range line holds its line, or when an ECC
retry holds its set. It stays queued and keeps its age. Other holds (a
data-store query, missing write data) last a few cycles and keep the head.
Without this, the requests of several ports to one set (streams whose
addresses differ only above the set bits) would wait one behind the other at
five cycles each while the sets behind them stood free.

The queue ages its entries, so that a head whose set is held again and again
is not passed without end. Each entry counts the younger requests that S0
takes while it waits. Once an entry has been passed four times, no entry
younger than it may become the head until it has left. The count of a
leaving head is applied before the next head is chosen in the same cycle, so
no request is ever passed more than four times. Older entries still go
ahead of an aged entry, so it waits at most for the entries that were
already older than it and for four younger ones.

An entry that gives way to a waiting range line or an ECC retry is marked
and neither counts passes nor holds younger entries back. Those holds last
as long as a memory access, and hits of other lines must go on meanwhile
(review case Q4). The mark is cleared when the entry is next the head, so
it counts again once the hold has ended.

``make formal-slice_inq`` proves the bound in two parts, the first with four
entries and four sets, the second with three entries and two sets. The
first part needs no assumption on the environment, and it counts passes
outside range and retry holds as the queue does. While a
request waits, S0 takes at most ``Depth - 1 + 4`` other requests, the older
ones that were already in the queue and the four younger ones that may pass
it. The second part assumes that no set is held for more than two cycles in
a row and that S0 takes a free head in the cycle it is offered. The holds of
one set may come back after a single free cycle, and other sets may be held
in the meantime. Some request then leaves within every eight cycles while
any waits. Together, every request leaves within ``(Depth + 4) * 8 + 1``
cycles of its handshake, 57 cycles at three entries. That sum is not proved
as one property, and ``make formal-sim-slice_inq`` checks it in simulation
of the proof harness.

The full build has eight entries, and the layout build, with one source port,
has two, which it uses in order. The write-data lines of a port bound the
depth, because a port's data can reach the slice ahead of every write request
still between the ingress and S0. The arrival register counts against the
depth, so two entries are the fewest that take a request in every cycle. An
exclusive write takes its verdict number at the handshake, because its
verdict returns three cycles after the crossbar's tap and can arrive while
the write still waits in the queue. Numbers are handed out in order, like
the verdicts, but are used out of order, so the queue takes no request while
the next number is still held by its exclusive write, even if other numbers
are free.

Pipeline blocks
~~~~~~~~~~~~~~~

The pipeline (``mxl_slice_pipe``) only connects two units, and each of them
is a hard block of the layout build.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Unit
     - Contents
   * - ``mxl_slice_intake``
     - S0 with the input queue, the replay queue, the ECC retry queue, the
       poison table and the scrubber, the S1 registers, the tag and NRU
       arrays, the exclusive verdict table and the quota counts
   * - ``mxl_slice_back``
     - The S1 merge, the S2 to S4 registers, the S3 lookup with the dueling
       selectors, the S4 decision, and the maintenance pass decision with
       its S5 registers

The tag and NRU arrays sit with S0 because their single command register
takes both the S0 read and the S4 or S5 write. The new request then reaches
only registers of its own block, and the decisions of the back end reach the
arrays' write registers. The quota counts sit there too, because the
scrubber's recount reaches them in the cycle of the S4 visit.

Every signal from the intake to the back end starts at registers of the
intake: the S1 stage, the arrays' output registers (the tag parity is taken
after them), the verdict and the quota answer for the request in S3, and the
trim check. The intake follows the line, source and valid bit of S2 to S4
from its own S1 registers for the S0 interlock, and the verdict number of a
request through S1 to S3. A verdict that arrives while its write is in S3 is
no longer counted in that cycle, and the write replays until the verdict
table shows it.

The back end returns the partitions of S2 and S3, the S4 stage, and the S4
and S5 decisions, which end in registers of the intake. The tag row of a
write is held in a register of the back end, and the tag array writes it
from there. The miss side registers the view of the MSHR matched by the
request in S2, named by its own registered search or, for a tag pass, by
the MSHR that the back end's S2 register carries. S3 folds the view into the
decision registers, so no input of the back end reaches one of its outputs
in the same cycle.

Write data
~~~~~~~~~~

Write flits wait in the write-data buffer until their request is decided.
The buffer gives every source port its own ``WdataPortLines`` line slots
(16). That covers every write request of the port that can still be between
the ingress and S0: the ingress's two-entry request queue and output skid,
the crossbar's request credits, and the slice's input queue of eight with its
arrival register, 13 in all. An elaboration check holds the count within the
slots. The pipeline reads each port's line-ready flag from a register, so S0
takes a port's complete lines at most every third cycle, while the flits of
a line take two. A flit that finds no free slot of its port is refused, and it can only
be waiting for slots held by requests the slice has already taken from that
port. One port's data therefore never waits behind another's, and the ports
cannot deadlock through the buffer.

Hazards
~~~~~~~

The decision in S4 must agree with the tables read in S0, and nothing may
loop from S4 back into S3 in the same cycle. We keep that with these rules:

- A request stays in S0 while an older request to the same set is in S1 to
  S4, or a maintenance pass of the set is in S5. Every tag, NRU, MSHR and
  write-back change made in S4 or S5 is then visible to it, including a
  victim just moved to the write-back buffer and a way just reserved.
- The tag RAM has one port, and its read and write commands are registered
  for the same cycle. S3 registers whether S4 may write the tag row,
  conservatively for any request that might, and S0 issues nothing in the
  cycle that request is in S4 or a maintenance pass is in S5. The write
  reaches the macros a cycle after S4, and the next lookup of the set reads
  them a cycle after that.
- A request searches the miss side's three tables in S1, with the line of
  its S1 register. The miss side registers the result, so the pipeline reads
  it in S2, but it is the state of the S1 cycle. No older request to the set
  acts in S4 or S5 after the request has left S0, so the search sees the
  same entries of its line as a search in S0 would. S3 reads the matched
  entry's state as it stands at the start of S3, which the miss side
  registers from the entry's next state in S2, and S4 acts on it. The
  interlock keeps every change of that entry out of the S3 cycle except a
  fill beat, which the next rule covers.
- An MSHR, write-back or write-pending entry matched by a request in S0 to
  S4 is not freed or reused until that request leaves S4. A write-pending
  entry whose B has come back is released at the end of the cycle in which
  the last request that matched it leaves S4. That request, if it replays to
  wait for the B, is woken by the release instead of waiting for a B that
  has already come. The miss side pins the entry of the request in S2 from
  its own registered result, and the pipeline pins those of S3 and S4. A
  release reaches the replay queue one cycle after the entry is freed.
- An MSHR closes to merging when the first fill beat arrives, which is
  when its merge buffer is first read for the install. A read or write
  reaching S3 after that replays, then hits, or fetches again if the fill
  did not install. Merged bytes that miss the install would otherwise be
  lost. A first beat that arrives while the request is in S3 is not seen,
  and the request still joins the MSHR in S4. Its event cannot start before
  the cycle after S4, because the fill engine's event queue has no bypass
  and a request matching the MSHR in S4 holds the start. A failed response
  is logged a cycle after it arrives, so that a read that joins a prefetch
  in that cycle still makes the prefetch's failed fill a logged one.
- Quota, MSHR-threshold and free-entry checks in S3 count an older
  allocation still in S4 as taken, whether or not it allocates, and a
  write-back entry taken by a maintenance pass in S5.
- A younger write to a line waits in S0 while an older read of that line has
  not finished its SECDED check, because that check may invalidate the line.
- A younger request to a line waits while an older write to it has not
  updated the data store.
- Every request to a set waits while a partial write to a clean line of that
  set has not passed its data check, or while a write retry of that set is
  pending (see ECC below).
- Every data-store access to one half of one way of one set is booked after
  all older accesses to it, victim reads, fills and stash writes included.
  Without this a victim read booked into an earlier free slot could
  overtake an older read-modify-write or fill and send wrong data to memory.
  Accesses to other sets are not ordered by this rule.

S0 checks the two data-store rules against two maps that the data side
registers, with one bit per query group of sets. One map marks the groups
with a read or scrub queued or in D0 to D2, and the other those with an
unchecked partial write to a clean line. A set's group is its number with
the upper bits folded into the low six by exclusive or, so the layout build
has one set per group and the full build 16. The data side computes each
map a cycle ahead from its op queue, the booking of that cycle and the
accesses in D0 and D1, which move on to D1 and D2. An access issued in that
cycle is counted through its op, which is still queued or is the booking.
Every source in S0 reads the bits of its own set, and no set is sent to the
data side, so the data block has no path from an input to an output.

A bit may be set while no access of its set is pending, but never the
reverse. An op that leaves the queue still counts for one cycle, and the
sets of one group hold each other. Either only makes a request wait. Reads
wait only for partial writes, so a stream of reads is never held by the
maps.

Replay queue
~~~~~~~~~~~~

A request that cannot proceed enters the replay queue with the event it waits
for: a busy MSHR, a write-back or write-pending match, no free MSHR or
write-back entry, a set held by maintenance, or an exclusive verdict. A new
request to a line already in the queue or earlier in the pipeline follows it
in, and entries of one line leave in arrival order. A replayed request that
blocks again keeps its place ahead of younger requests to its line. An entry
is woken by the release of the entry it waits for, not by the arrival of a B
or fill, and an entry that joins the queue in the cycle of that release is
woken too. S0 admits a new request only while the queue has room for every
new request in S0 to S4, so the pipeline never stalls on a full queue.

An ECC retry never takes a replay slot. It stays at the head of the retry
queue until one of its passes completes, and goes again if it must wait.
Replayed writes to its set wait for it, so a retry that needed room in a full
queue could deadlock the slice (slice test ``replay_full_behind_ecc_retry``).
An assertion checks that an offered replay entry is taken within 256 cycles
while no MSHR or write-back entry waits on memory.

Tags and replacement
~~~~~~~~~~~~~~~~~~~~

A tag entry is valid, dirty, partition (4 bits), tag (21 bits) and one parity
bit, 28 bits. The 16 entries of a set form one 448-bit row, written whole
because the macros have no write mask, so every tag write is a
read-modify-write of the row in S4. The NRU state sits in a separate 1R1W
array with two bits per way: the reference bit, and a prefetched bit set when
a prefetch fills the way. The same-set interlock makes both arrays' writes
visible to the next lookup of the set without a bypass.

Victim candidates are the ways of the partition's mask, less disabled ways
and ways reserved by MSHRs of the set. The mask and whether the quota is zero
are read for the request in S2, like the quota check, and registered. At
quota only the partition's own lines are candidates, and with none the
request does not allocate. An invalid candidate goes first, then the
lowest-numbered candidate with its reference bit clear. If every candidate
is referenced, their bits are cleared and the lowest is taken.

Set dueling runs per partition and per slice (``mxl_duel``). A few leader
sets always insert normally (reference bit set on fill) and a few always
insert at low priority (bit clear), and a saturating counter per partition,
moved by demand misses in the leader sets, picks the policy of the other
sets. The policy is read in S3 and registered with the lookup. The counter
starts 64 above its midpoint, so the other sets insert at low priority until
the low leaders show a clear excess of misses. Without the prefetcher a
stream's misses fall evenly on both kinds of leader, and the fitting class's
few extra misses in the normal leaders would move a counter that started at
the midpoint too little to outweigh that noise.

Under dueling a prefetch fill is low priority in every set but the normal
leaders. A stream covered by the prefetcher makes few demand misses, and
those fall evenly on both kinds of leader, so the counter then wanders
around its midpoint. If prefetch fills followed the counter, whether a
stream line was inserted low or normal would be decided by where the counter
happened to stand, and the fitting class would lose the hits that low
insertion keeps. The normal leaders still insert prefetches normally, so that
they measure what normal insertion costs.

Quota counts (``mxl_quota``) follow the S4 and S5 tag writes: one addition
for a new line in a victim way, and one removal for every valid entry that
the write clears or replaces. Removals are counted by partition a cycle
later, which only delays them. The at-quota answer for a request is
computed in S2 and counts the requests in S3 and S4 of the same partition as
allocations. The trim check of a maintenance pass compares the count of the
pass's partition with a registered copy of that partition's quota, because
it feeds the pass decision in S4. A walk holds its partition while its
passes are in flight, which an assertion checks.

The counts, their recount shadows and the dueling selectors are flops rather
than a register file with one read-modify-write a cycle, for these reasons
(the selectors are held back by the last one only):

- A register-file read takes two cycles from a registered address. S0 has no
  registered partition, because a new request can come straight from the
  crossbar, so a count read for the request would arrive in S3, a cycle
  after the at-quota check.
- One cycle can change the counts of several partitions. An S4 allocation
  adds to its own partition and removes a victim of another, a walk pass
  can clear lines of every partition in its row, and a scrub recount row
  adds the entries of up to 16 partitions, once a cycle at the shortest
  scrub interval. A register file with one write port updates one
  partition a cycle.
- Together they hold 512 bits in the layout build and 640 at full size,
  under the flop limit of the RAM wrappers (1,024 and 4,096 bits), so a
  wrapper would build them from flops as well.

Each partition instead has one sum a cycle, of the entries that leave it or
that a recount row adds. The two never meet, because a recount row comes
from a scrub visit, which neither allocates nor removes a line.

A demand hit on a line whose prefetched bit is set clears that bit and
leaves the reference bit as it is. Later hits set the reference bit. Without
this, the single demand read of each prefetched stream line would mark it as
reused and low-priority insertion would protect nothing.

Allocation
~~~~~~~~~~

A miss that allocates writes its new tag into the victim way as valid in its
S4 tag write. The MSHR match takes precedence over the tag hit while the MSHR
lives, so no lookup reads the line's data before the fill is written.
Set-and-way sources (scrubber, walks) skip ways reserved by a live MSHR. A
valid dirty victim moves to the write-back buffer in the same pass, with two
data reads. The install then needs no further tag pass unless writes merged
(dirty bit) or the fill failed (invalidate).

Data store
~~~~~~~~~~

Each slice has two single-port arrays, one per line half, each of 16,384
words of 256 data bits and 10 check bits. In one cycle the store reads one
array, writes one, or reads one while writing the other. An access takes two
cycles from address to registered data. The arrays are addressed by way and
then set (word address ``way * 1024 + set``), so each 2,048-word macro holds
exactly two ways. A pair of disabled, walked ways can then be switched off
without touching the others, and there is one power-down output per pair.

The scheduler hands each half its command (chip enable, write enable and
address) a cycle before the access. The RAM wrapper registers it once per row
of macros, and only in the row it selects, so every chip enable and address
leaves a flop that drives the seven macros of one row. A read command comes
from the access being issued, and a write command from the check in D2 that
loads the data-store write register, whose data reaches the macros a cycle
after its command.

S4 books data-store cycles in a reservation table under the ordering rule
above. A read hit reads the critical half, then the other. A full-line write
writes both halves, and a partial write is a read-modify-write of each half
it touches, and its merge write is booked at least three cycles after its
merge read, once D2 has corrected the old data. Fills take free write slots
ahead of new work, because an MSHR frees only after its fill is in the
array.

The miss side offers one fill access at a time and moves on only when the
data side takes it, and the data side takes a fill only in the cycle it
issues it. The data side is a hard block of the layout, so its fill ready is
decided from registers alone. It does not wait for an offer, and a fill is
taken in a cycle in which valid and ready are both asserted:

- An offer that was not taken stays offered, so the fill of the last cycle
  names the set, way, merge buffer and port of this cycle's fill. The ready
  then applies the checks of the issue rules to it. The miss side asserts
  that it holds such an offer (``a_fill_held_until_taken``).
- After a cycle without a refused offer, the next offer can be any fill. The
  ready is then asserted only while the op queue holds no read, write, scrub
  or victim move, no merge write is in D0 to D2 and every port has response
  room. Otherwise a new fill is checked exactly one cycle later.
- An install is checked as if it merged written bytes, because a write may
  merge into its half while it waits.

The scheduler has two issue lanes, so that one half can be read while the
other is written:

- The head lane takes every kind of access, in booking order.
- The write lane takes a fill half, a full write half of the head op, or a
  full half of a write booked right behind the head op. It issues only beside
  a head-lane read hit, read from the write-back buffer or victim read.
- For the op behind the head, the write lane takes the first half of a
  full-line write. Of a partial write that touches both halves and covers one
  of them, it takes the covered half, even when that is the second half in
  booking order, and the read-modify-write of the other half follows in the
  head lane. A read-modify-write never goes in the write lane, because it
  reads the store when it issues and writes it from D2, so it would meet the
  head read in one cycle or the head write in the other.
- A read reaches the macro when it issues and a write reaches it from D2,
  three cycles later. A head-lane read therefore waits while a write of
  either lane to its half is in D2, or to its place is in D0 to D2.
- A write half of the head op issues once the victim read of that half has
  issued or issues in the same cycle, so the victim is read before the new
  data lands. A stash write with a dirty victim then issues in two cycles,
  one per half.
- The write lane never takes an access of the op behind the head to the set
  and way of the head op, and a fill waits for older booked work on its way,
  so every access to one half of one way of one set keeps its booking order.
- The last half of the op behind the head goes in the write lane only if it
  is a full half and the head access is a victim read. That op is then
  finished, and it leaves the op queue in the cycle the head leaves it, so
  the head lane never sees it. Otherwise the last half stays in the head
  lane.
- A write-lane access that carries an acknowledgement, a hit event or a
  write-data slot release issues only beside a victim read, which carries
  none of them. D2 then gives at most one response beat, one hit event and
  one slot release per cycle, and the response queue books one entry per
  cycle.

The data-store write data has a register of its own, apart from the one that
feeds the write-back buffer and the merge buffer, because a victim read and a
write-lane write can leave D2 in the same cycle. The two lanes never write
the data store in the same cycle, since the head access beside a write-lane
access only reads, and the write-data buffer and fill RAM ports keep one
user per cycle.

Response queue
~~~~~~~~~~~~~~

Responses leave the slice from a queue per destination port, held in one
1R1W RAM with ``RspQueueDepth`` (64) entries per port, the most read beats
one port's reorder buffer can have outstanding. Each cycle the queue
reads the head of one port that has a response and a crossbar credit,
round-robin over the ports, so a port without credit never holds up the
others. A response whose port has nothing queued and has a credit skips the
RAM and goes straight into the output register, so an idle read gains no
cycle from the queue.

A response beat books its queue entry when its access is issued to the data
store, and gives it back when it leaves the slice or is dropped in D2, so D2
never waits. When every entry of a port is booked, the scheduler holds the
next access that answers that port, and the accesses queued behind it, until
an entry frees. Responses to one port keep the order of D2, while responses
to different ports can leave in any order.

MSHR file
~~~~~~~~~

48 entries per slice, each with line address, set, reserved way (or none),
kind, critical half, lists of read targets and merged writes, and a 64-byte
merge buffer with a byte mask in a 1R1W RAM. Memory returns the critical half
first, and the fill path forwards each half to the read targets as it arrives
before writing the merged line into the array.

- Reads merge into a pending read miss while no write has merged. After a
  write merges, later reads wait in the replay queue, because they must see
  the write and the earlier reads must not.
- Any number of writes merge into a pending allocating read miss until its
  first fill beat. Their bytes accumulate in the merge buffer, each merge
  reading the half first when an earlier merge has written it, and the byte
  mask is the union of their strobes. The fill path acknowledges every
  merged write once both halves are installed, one a cycle in arrival order,
  and the MSHR's tag pass then marks the line dirty.
- The entry keeps the response target of its oldest unacknowledged merged
  write. Later ones go to a store shared by the slice (``mxl_mshr_wlist``,
  ``NumMergeTargets`` entries, twice the MSHR count) and are linked in
  arrival order from a head and tail in the entry, so that a few hot lines
  can take many writes without every MSHR paying for them. Each
  acknowledgement refills the entry's target from the list head, which keeps
  the store's read out of the path to the data pipeline. A write that
  would need a store entry while fewer than two are free replays. Two are
  kept back because S3 sees the count left by the S2 cycle, and a merge into
  another MSHR may take one in the S3 cycle.
- When the fill fails, the tag pass turns the MSHR into a write-through of
  the merge buffer, and its B is passed on to every listed write in order.
- A full-line write with the allocate hint that misses is stashed, allocating
  without a fetch.
- A read miss that finds every candidate way reserved fetches without
  allocating, and a stash that finds no victim goes to memory like a partial
  write miss.
- A partial write miss, and any write miss without the allocate hint, goes
  to memory with its strobes through an MSHR and takes that write's B.
- If the fill fails, merged writes leave as one write-through with their
  strobes and each takes its response.
- Everything else that meets a busy MSHR waits in the replay queue.

Write-back buffer and write-pending table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write-back buffer holds 16 dirty victims per slice with their data in a
1R1W RAM. An entry frees once its W beats are accepted, and its line moves to
a 48-entry address-only write-pending table until its B. The buffer then
covers the W transfer, a few tens of cycles, and the table covers the
160-cycle memory round trip. The memory port pulls the W beats of a
write-back only while a write-pending entry is free, so the line always has
somewhere to go. Every lookup searches both.

- A lookup checks the MSHRs first, then the buffer, then the table, then
  the tags.
- A read that matches a buffer entry is served from it and does not
  allocate. If the victim data is not yet complete, the read is served once
  it is, and the entry does not give up its W until every such read has
  been served.
- A write that matches a buffer entry, and any request that matches the
  table, waits for the B.

A line cleaned by maintenance stays valid and clean in its way while its
write-back is in the buffer or the table, so a write to it waits for the B.
A line is therefore in at most one of a dirty valid way, an MSHR, the buffer
or the table, a clean copy in a way equals any write-back of it in flight, and
memory never sees two transactions for one line at once.

Miss side boundary
~~~~~~~~~~~~~~~~~~

The miss side (``mxl_slice_miss``) is a hard block of the layout build. No
input reaches one of its outputs in the same cycle, so each of its paths fits
one port budget alone. The outputs below leave from registers, as do the
entry views, tag passes, fill work, data reads, memory requests and
maintenance outputs.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Outputs
     - Register holds
     - Used in
   * - ``mshr_cam_hit_o``, ``mshr_cam_idx_o``, ``mshr_reserved_o``,
       ``wbb_cam_hit_o``, ``wbb_cam_idx_o``, ``wpt_cam_hit_o``,
       ``wpt_cam_idx_o``
     - Search of the S1 line (``cam_valid_i`` marks a request in S1)
     - S2
   * - ``mshr_free_o``, ``wbb_free_o``, ``wpt_free_o``
     - Entries freed in the cycle before
     - Replay queue
   * - ``mb_held_o``
     - Held flag of the half named in D1, with that cycle's allocation and
       merge-buffer write applied
     - D2
   * - ``wbb_rd_poison_o``
     - Poison bits of the entry read in D0
     - D2, through one more register
   * - ``mshr_view_*_o``
     - State of the MSHR matched in S2, after that cycle's updates
     - S3
   * - ``mshr_err_valid_o``, ``mshr_err_o``, ``wb_err_valid_o``,
       ``wb_err_o``
     - Error record of a failed memory return (an MSHR's a cycle after the
       return)
     - Error-record merger, one cycle later
   * - ``mem_wbeat_valid_o``, ``mem_wbeat_o``
     - The beat queue's waiting entry, or else its RAM output register
     - Memory port

The search reads the S1 line and the pipeline's pins in the same cycle,
which leaves an input-to-register path in the block. None of these
registers adds a cycle to a read hit.

ECC and scrubbing
~~~~~~~~~~~~~~~~~

A correctable error is corrected on the way out, and a scrub pass is queued
to rewrite the word. Every error action returns through the pipeline as an
operation of its own, which reads the tag again and acts only if the way
still holds the same line in the same state. An uncorrectable error on a
clean line invalidates it and the request replays as a miss. A partial write
whose merge read finds an uncorrectable half of a clean line is dropped
without a response, the invalidating pass re-checks the tag, and the write
is retried as a miss that completes with OKAY. Meanwhile every other request
to the set waits, as the hazard rules state. On a dirty line a read gets
SLVERR and a partial write to that half is dropped with SLVERR.
A dirty victim with an uncorrectable half is written back with that half's
strobes clear, and the line and half enter an 8-entry poison table. The
write-back entry carries the same poison bits. A read of a poisoned half
gets SLVERR, and a write of the whole half or an invalidate clears the
entry. A full table is logged as an uncontained error. Tag parity is checked
on every pass that reads a set. A bad entry drops out of the compare, and
the pass logs one record for the set and rewrites the row with every bad
entry cleared.

The scrubber (``mxl_scrub``) visits the valid ways of every set at the
programmed interval as the lowest-priority source and skips ways reserved by
MSHRs. A visit is a tag pass whose S4 books the first such way from where the
last visit of its set stopped and reports it back, so an empty set costs one
pass. The result of a visit is known four cycles after S0, and the same-set
interlock keeps a set to one visit in flight, so the scrubber works on eight
sets at a time in slots. Sets are handed to the slots in order, and a slot
whose set is finished takes the next set in the cycle of its S4 result. The
next visit is chosen a cycle ahead, so S0 reads its set and first way from
registers.

Visits fall due through a credit count of at most two. The second credit
means a visit has waited a whole interval, and such a visit takes the new
request's place in S0, but not in two cycles running.

Each scrub pass also recounts the quota counts. The first visit of a set in
a pass adds the set's valid entries per partition to a shadow count, and
every later tag write in a set already counted updates the shadow as it
updates the count. A set is counted once it has been handed out in the pass
and its first visit has been decided, which the scrubber answers from its
slots for the set of each tag write (S4, or S5 for a maintenance pass). When
the last set's first visit is done, and before set 0 is handed out again,
the shadow replaces the counts. Entries with bad parity are never removed
from a count, so a count stays high, never low, until then. A scrub rewrite
is one read-correct-write of both halves
booked as a single operation, ordered as a write to its line. The data store
writes a half back only when it was corrected, and a fill of the way waits
behind the booked scrub, so the rewrite never lands on a line that replaced
the one it checked. An uncorrectable clean half leaves an invalidate-only
entry in the ECC retry queue, and an uncorrectable dirty half enters the
poison table.

The poison table (``mxl_poison``) is searched in S0 with the other tables,
and its halves travel with the request into the data-store operation and the
MSHR read target, so a read gets SLVERR whether it is served from the array,
the write-back buffer or a fill. A half enters a cycle after D2 of the
victim read.

The data side sends the retry and the poison entry to the intake from
registers, so the SECDED check never reaches a port of its block. Both
arrive a cycle after D2, and the holds that rest on them begin in that
cycle:

- The retry queue counts the retry it takes in that cycle in its set
  queries, so every source in S0 waits for it as for a queued one. The maps
  of the data side cover the access until it leaves D2.
- The poison search in S0 also matches the half being inserted. A clear
  decided by S4 in the cycle of the insert is younger than the check, so it
  applies after the insert.
- The data side counts its registered retry against the retry queue's room,
  which does not show it yet.

Memory ports
------------

Each port serves two slices through one 256-bit AXI4 manager. Reads go
first. Writes (write-backs and write-throughs) wait in a queue per slice and
drain from the high watermark down to the low one, whenever no read waits,
when the oldest has waited past the write age, and at once while maintenance
waits on write-backs. IDs are ``{slice, source, index}`` and unique per
outstanding transaction, so memory may answer in any order. The watermark
count runs from the cycle the port accepts a write from its slice, and a
write's age runs from then until memory takes its last W beat. Once the
oldest write is past the write age, the port holds new reads until that
write's data is accepted, which also covers a memory that serves R ahead of
W on a shared data path.

Each slice reaches its port over these channels:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Signals
     - Direction
     - Use
   * - ``mem_rd_req_valid_o``, ``mem_rd_req_o``, ``mem_rd_req_ready_i``
     - slice to port
     - Read miss of one line, a two-beat WRAP burst from the critical half
   * - ``mem_wr_req_valid_o``, ``mem_wr_req_o``, ``mem_wr_req_ready_i``
     - slice to port
     - Write-back or write-through of one line
   * - ``mem_wpull_i``
     - port to slice
     - One write's beats wanted, in the order of the slice's writes
   * - ``mem_wbeat_valid_o``, ``mem_wbeat_o``, ``mem_wbeat_ready_i``
     - slice to port
     - W beats, half 0 first
   * - ``mem_rsp_valid_i``, ``mem_rsp_i``
     - port to slice
     - R beats and B responses, routed by ID

The ready of each request channel is the room of its own queue at the port,
two reads or ``MemWrDepth`` writes per slice, and it comes from the queue's
count register. A full write queue therefore never holds back a read miss,
and the port keeps no path from an input to an output. In the slice, the read and the write on offer wait in registers of
their own, and each is reloaded only while it is empty, so no ready reaches
the miss side's request picks. The port takes reads from its two slices in
turn and writes likewise.

Write rate
~~~~~~~~~~

A port keeps W busy while writes wait. A write-back holds its write-pending
entry, which names it on AW and B, from the cycle the slice offers it until
its B returns, about 175 cycles against a 160-cycle memory. One line every
two cycles on W then needs about 88 writes outstanding per port. In the
full build each slice therefore has 48 write-pending entries and the port
takes up to 48 outstanding writes per slice (``MemWrDepth``). With 32 of
each, W could be busy in at most about 73% of its ready cycles. The layout
build keeps 8 of each, which covers a round trip of about 30 cycles.

The port queues the slice of every issued AW in an eight-entry W order queue
until that write's last beat has left. The first beat of a write reaches W
about nine cycles after its AW is issued (the pull, the source read and the
beat queue), so four entries would leave gaps on W.

The W beats of a write are read from the merge buffer or the write-back
buffer once the port has pulled the write, and wait in a 16-entry beat queue
in a 1R1W RAM. The RAM's command and write data come from registers, so a
beat takes three cycles from the decision to read it to the RAM's output
register. Sixteen entries cover the seven cycles from a pop to the beat that
refills its entry.

The offer to the port is the oldest of two waiting entries in flops, and the
RAM's output register while both are empty. Up to three beats are read
ahead, counting the entries, which covers the three-cycle read, so an
unstalled port takes a beat every cycle. A read about to land moves a beat
still waiting in the output register into the entries. The entries always
have room for it, so a beat the port refuses is never read again. The port
alternates its W turns between its two slices, and a slice then sees W
ready for two cycles in every four.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Case
     - Result
     - Make target
   * - One slice, W ready every other cycle
     - 64 beats in 128 cycles
     - ``make test-slice_write_beats_alternate_ready``
   * - One slice, W ready two cycles in four
     - 64 beats in 128 cycles
     - ``make test-slice_write_beats_paired_ready``
   * - Two modelled slices streaming writes to a 160-cycle memory, W ready
       every cycle, at random half the cycles, and 512 of every 1,024
     - W in 100% of ready cycles with each pattern
     - ``make test-mem_port``
   * - One slice streaming full-line allocating writes that each evict a
       dirty line, 160-cycle memory, W ready two cycles in four
     - W in 100% of ready cycles (896 beats, seeds 1 to 3)
     - ``make test-slice_write_back_rate``

Returns
~~~~~~~

R and B are always accepted, because fill data lands in the MSHR
merge buffer and B only frees a table entry. The return path to a slice
takes one R beat or one B per cycle, so a B that arrives with an R beat for
the same slice waits in a per-slice queue and goes one cycle later, or later
still behind further R beats.

Prefetcher
----------

Each ingress port has an ``mxl_prefetch`` with 16 stream entries trained on
the read pieces that the port has sent. The ingress taps its registered
request output, so training sees exactly the pieces sent and in their order,
and writes never reach it. An access next to a stream's last line, ascending
or descending, confirms it. A confirmed stream issues prefetches for lines up
to the programmed distance ahead of demand, ahead of the port's demand
pieces but never three in a row, and never ahead of a demand piece that has
already lost two cycles to prefetches. A prefetch carries the
training request's partition and needs no ROB slot. The slice drops a
prefetch that hits a way, MSHR or write-back entry, that finds the MSHR count
at or past the threshold, or whose partition is at quota. Prefetch fills
set the prefetched bit and follow the insertion rules of the slice.

An entry holds a valid and a confirmed bit, the direction, the last demand
line, the number of lines prefetched beyond it (8 bits, compared with
``PF_CTRL.DISTANCE``), the partition and a 4-bit recency rank. The next line
to prefetch is the last line plus that count plus one, so no second address
is kept per entry.

- Training takes three cycles. The piece is registered, then the lines
  above and below it are formed and registered, and then every entry is
  compared with the three lines for equality only and the matching entry,
  or the first empty or least recently used one, is updated in the same
  cycle. Consecutive pieces of one
  stream therefore always see each other's update.
- Issue is a three-stage pipeline with its own handshake. A round-robin
  pick among confirmed entries with room counts the line as sent at once,
  the next stage adds the count to the last line (with the carry that
  marks a line past the end of the address space), and an output register
  holds the request until the ingress takes it. An entry that training
  writes in a cycle is not picked in that cycle.
- A prefetch of a resident line costs a lookup in its slice. When four
  ports stream over resident data whose lines fall in the same sets, those
  lookups wait behind the same-set interlock with the demand pieces and cut
  the hit bandwidth from 127 to 101 bytes per cycle. Every prefetcher
  therefore keeps a 6-bit balance, raised by two for each prefetch that
  allocates in any slice (the slices' prefetch events, summed and
  registered in the top level) and lowered by one for each prefetch that
  its port sends. At zero it sends one request per 32 cycles, enough to
  notice when its prefetches start to allocate again.
- The ingress takes a prefetch into a one-entry register together with its
  hashed slice. From there it issues ahead of any read or write piece once
  its slice has a request credit, and a new prefetch is taken in the same
  cycle. The prefetch leaves on the same request register as demand pieces,
  with the prefetch opcode and no ROB slot. While ``PF_CTRL.ENABLE`` is 0
  the ingress drops the prefetch it holds and any it takes.
- The ingress holds its prefetch for one cycle after two prefetch grants in
  a row, and takes no new one in that cycle. Demand of a stream that hits
  takes every other request cycle, and a prefetcher held to one request
  every other cycle, or to the cycles demand left idle, only kept level
  with it. Every cycle it lost to a slice without credit was then lost for
  good, and demand settled on lines whose fills were still in flight. The
  limit sits in the ingress because only the ingress sees when a prefetch
  that waited for its credit leaves (review case H5). The grants of the
  last two cycles are kept in a register, so ``pf_ready_o`` still depends
  only on registers and the slice credits.
- A prefetch also waits until the credit of the port's last prefetch to its
  slice has returned, so prefetches alone never take a slice's last credit.
  One bit per slice marks a prefetch that holds a credit, with the number of
  older requests queued ahead of it, because credits return in the order
  sent through the crossbar's input FIFOs. Requiring every credit of the
  slice free instead cut the prefetch coverage of the miss-bandwidth run to
  about 20%, because a demand stream rarely leaves a slice with both credits.
- Two saturating counters count the cycles that the head read piece and the
  head write piece have lost to prefetches: a cycle in which a prefetch is
  sent in their place, and one in which they wait for a credit while a
  prefetch holds a credit of a slice that has none left. At two, no prefetch
  is sent until that piece leaves. The read counts any slice without credit,
  not only its own, which keeps the address hash off the counter and off
  the AR bypass path. A credit that a prefetch holds can still cost a piece
  up to four cycles when another demand piece of the port takes the slice's
  other credit, because a credit is usable again only in the fifth cycle
  after it was taken.
- The ingress reports every send on ``pf_sent_o``, its registered grant,
  which is high in the cycle that the prefetch is on the crossbar request
  output. The prefetcher counts the requests that the ingress has taken and
  not yet sent (at most two) and lowers its balance on each send. It offers
  requests at full rate while the balance is larger than that count, so
  every request it offers leaves with a balance above zero. Otherwise it
  offers one only when none waits in the ingress and 30 cycles have passed
  since the last send. The ingress needs at least two more cycles from the
  handshake to the send, so sends at a zero balance stay at least 32 cycles
  apart however long a credit is withheld. ``pf_sent_i`` reaches only
  flops, so ``pf_valid_o`` still comes from registers.

Maintenance engine
------------------

Address-range operations are sent line by line to the owning slices and pass
through the pipeline like requests, so they order with requests to the same
line. Partition, set-and-way and all operations, way-disable walks and trims
are set walks run by every slice in parallel. A range of more lines than the
cache holds is also run as a set walk, because stepping its lines one per
cycle would take far longer than visiting every set. A set pass waits for
every MSHR holding a way of its set and blocks new allocation in the set until
it has passed. Dirty lines are cleaned through the write-back buffer.

Each slice records its occupied write-back and write-pending entries when an
operation starts, and again after its last set pass. The operation completes
when both sets of entries and every write-back it started have their B. The
second record catches a dirty line of the scope that traffic evicted while
the walk was elsewhere. Completion sets the status bit and may raise the
interrupt. Only one operation runs at a time.

The engine sends every slice a Begin step, then the lines of a range to
their owning slices, then an End step, through a four-entry queue in each
slice. The slice's walk source (``mxl_slice_walk``) offers one pass at a time
to S0. A set pass acts on the ways of its scope with one tag-row write. Clean
lines of an invalidate go together, and one dirty line per pass moves to the
write-back buffer as a victim. The pass is repeated 15 cycles later while
dirty lines remain, while a way of the scope is reserved by an MSHR or while
no buffer entry is free. A range line is repeated in the same way while
older requests of its line sit in the replay queue or its miss is pending,
and new requests to that line wait in S0 meanwhile. Recorded buffer entries
are followed by index into the write-pending entry reserved when they are
sent, and are released by their B.

The engine turns a range into a walk in the first cycle after it starts, when
``LAST - FIRST`` reaches the cache's line count, and sends the range with the
Begin step. The walk's S4 decision rebuilds the line address of every way from
its tag and compares it with both bounds from the walk's registers, so only
lines of the range enter the pass's scope. An invalidating range walk clears
the poison-table entries of the range with one compare per entry in the pass
of the last set, after which no line of the range is left cached.

Way disable first removes the way from allocation, then walks it with clean
and invalidate, then marks it off. ``pwr_down_o`` of a pair of ways rises
only when both are off. A walked way stays out of allocation until the wake
time has passed after its disable bit clears. The engine holds every walked
way, not only the waking ones, so that its hold output comes from registers.
A walked way whose bit is still set is disabled in any case. The engine also
reads the hash mode and the disable bits of its slice commands a cycle late,
from registers, for the same reason. A partition-table write that shrinks a mask or a
quota starts a trim walk, which cleans and invalidates the partition's lines
outside the new mask and, per slice, past the new quota.

An invalidate or clean-and-invalidate of scope all holds prefetching off.
Control sets a hold flop when it accepts the start and clears it when the
engine reports done, and the configuration broadcast carries ``pf_enable``
low while it is set. The ingress ports and prefetchers then drop their
streams and the held prefetch, and the slices drop a prefetch in the S3
lookup. The broadcast is low from the second cycle after the start's APB
access, while the engine offers its Begin step to the slices in the sixth
cycle and the first set pass enters S0 in the ninth, so a prefetch that was
decided before the hold has its MSHR before the walk can reach its set. A
prefetch that left its port earlier reaches the lookup within the input
queue's bound, long before a walk of every set ends. ``a_walk_all_holds_prefetch``
in the top checks that the broadcast is low whenever the engine runs such an
operation.

The control unit issues operations to the engine one at a time. A start is
held until the engine takes it, and a shrinking partition-table write sets a
pending bit for its partition, which is issued as a trim once the engine is
idle, lowest partition first. The engine raises busy in the cycle after it
takes an operation and keeps it at least one cycle. It pulses done in the
last busy cycle of an operation or way-disable walk, and never for a trim.
Control registers the engine's status once, and ``MAINT_STATUS.BUSY`` covers
the pending bits, the held request and the cycles until busy is seen.

Events and error records
------------------------

Every slice sends hit, miss, eviction, prefetch and prefetch-hit events with
their partition to the control unit. Hit events of reads and of partial
writes to clean lines are sent after the data check, some cycles after the
lookup, because the check can still turn the hit into a miss and the piece
must count once. The data side merges them with the pipeline's events and
sends the result from a register, a cycle after S3.

The control unit registers the events of all slices, then sums them per
partition and kind (0 to 8 in a cycle) into a register. Each sum is added to
a small low part held in flops, and the full 48-bit counters live in a
128-word register file (one word per partition and kind, three words of
each partition unused). A fold service walks the 80 counters in turn, one
per cycle:

- F0 reads the counter's RAM word.
- F1 takes the low part and restarts it from the current sum.
- F2 adds the low part to the lower 24 bits of the word.
- F3 adds the carry to the upper 24 bits and writes the word back.

A counter read takes the RAM read port in the APB setup phase, and the
service skips that cycle. Because a read holds the port for at most one
cycle in three, every counter is folded at least once in 120 cycles, so a
10-bit low part (8 bits in the layout build) cannot overflow even when all
slices report one partition in every cycle. The read takes the zero flag and
any low part that a fold in flight has removed but not yet written, adds the
live low part in the first access cycle, and adds the total to the RAM word
in the second. No add in these paths is wider than 32 bits. A read whose
setup phase fell in reset answers 0 at once, which is what reset leaves in
every counter.

A zero flag per counter marks a word that has not been written since reset
or the last clear. Reset and clear set every flag, empty the low parts and
drop the folds in flight, so the RAM itself is never cleared and may start
with any contents.

Error records leave a slice through one output register, so the merger has
no path from an input to an output and can be a hard block of its own. The
sources, lowest first, are:

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Source
     - Unit
     - Kinds
   * - 0
     - S3 tag lookup
     - 5
   * - 1
     - Data check
     - 0, 1, 2, 3
   * - 2
     - MSHR file (memory R and B)
     - 6, 7
   * - 3
     - Write-pending table (memory B)
     - 8
   * - 4
     - Poison table
     - 4

Every source sends its record from a register of its own, a cycle after it
detects the error, so the records of a slice reach the merger in the order
they were detected. Only records detected in one cycle meet there.

Of the records reported in one cycle, the one from the lowest source is
registered and sent in the next cycle. Every other one is owed by its kind.
An owed kind has a 16-bit count and the fields of its latest owed record.
Owed records are sent, lowest kind first, in cycles in which no source
reports. Kind 5 is never owed, so it has no slot.

No queue depth would avoid owing records, because the output drains one
record a cycle and each source can report in every cycle. As many as four
sources report in one cycle (the MSHR file and the write-pending table share
the memory response). An owed count saturates like the log's counts.

An owed slot keeps only the fields that the log records for its kind, as
the interface specification lists them. The set is rebuilt from the
line, except for kind 5, and the response of kinds 0 to 5 from the kind.
Assertions check both rules on every record that comes in, and they check
that every record pushed has been sent, is in the output register or is
counted as owed. The interface specification gives what software sees of
this.

Control
-------

The control unit answers an APB access with one wait state, and a counter
read with two. It registers its configuration again before broadcasting it,
so ``cfg_o`` follows a register write one cycle after the edge that
completes the access.
Allocations see a new partition table or way-disable value from the fourth
cycle after the access.

Reset
-----

Reset clears every control register and table, and the slices then clear
their tag and NRU arrays one set per cycle while the subordinate ports stay
closed. The interface specification gives what the ports show meanwhile.

Budgets
-------

Idle read hit latency
~~~~~~~~~~~~~~~~~~~~~

The target is 16 cycles from AR handshake to first R beat.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Cycle
     - Step
     - Register at the end
   * - 0
     - AR handshake, AR queue bypassed, split, hash, ROB slot, issue choice
     - Ingress output register (``xbar_req_valid_q``)
   * - 1
     - Request network to the midpoint
     - Request midpoint register (``req_mid_valid_q``)
   * - 2
     - Slice-input queue bypass, port choice
     - Input queue's arrival register (``arrive_valid_q``)
   * - 3
     - Input queue bypass, S0 source choice
     - S1 registers (``s1_valid_q``) and the tag and NRU commands
   * - 4
     - S1, tag and NRU macro access, search of the miss side's tables
     - S2 register (``s2_valid_q``)
   * - 5
     - S2, second cycle of the macros
     - S3 register (``s3_valid_q``)
   * - 6
     - S3 compare, hit way and row checks
     - S4 register (``s4_valid_q``)
   * - 7
     - S4 decision, booking into the empty op queue, access issued
     - D0 register (``stage_valid_q[0]``) and the RAM command register
   * - 8
     - D0, macro read of the critical half
     - D1 register (``stage_valid_q[1]``)
   * - 9
     - D1
     - D2 register (``stage_valid_q[2]``) and the RAM read-data register
   * - 10
     - D2, SECDED correction, response queue RAM bypassed
     - Response queue output register (``bypass_valid_q``)
   * - 11
     - Response network to the midpoint
     - Response midpoint register (``rsp_mid_valid_q``)
   * - 12
     - Response network to the port end, port-end queue bypassed, port
       arbitration
     - ROB arrival register (``rsp_valid_q``)
   * - 13
     - ROB slot logic, data RAM bypassed
     - R register (``queue_filled_q``)

The first beat is valid in cycle 14 and is taken there, so the 14 rows are
the 14 cycles that ``make test-top_perf_latency`` measures at best. A read
that meets prefetches of its own stream waits behind them at the ingress for
up to two cycles more, and one more in its slice when a prefetch's
allocation writes the tags in the cycle of its lookup, or up to four when a
prefetch of its own set is taken just ahead of it and the same-set interlock
holds the set. ``make test-top_prefetch_demand_wait`` with
``TOP_PLUSARGS=+read_gap=0`` gives 20 cycles at worst on seeds 1 to 16.

Every queue on the path is bypassed when it is empty. A read burst that finds
the port's AR queue (``u_ar_fifo``) empty is split in its handshake cycle
and issues then if the ROB has a free line and every slice has a request
credit for the port. Requiring every credit keeps the address hash off the
issue decision, which starts at the AR input. A burst that cannot issue at
once waits in the queue and issues a cycle later. A response that
finds its port-end queue (``u_rsp_fifo``) empty is offered to the port's
arbiter as it leaves the midpoint register, and enters the queue only if it
loses. The table leaves two cycles of the 16 for an idle hit, so a
register added on this path must be taken out elsewhere.

Hit bandwidth
~~~~~~~~~~~~~

The target is 115 bytes per cycle from four ports and 30 from one. A slice
reads at most one half, 32 bytes, per cycle. Four ports each taking one beat
per cycle load the eight slices to about half their rate on average, and each
port's response input to its full rate. The R channel and the response
network input of a port must therefore sustain one beat per cycle across
piece and burst boundaries, and the ROB bypass must not insert bubbles.
``make test-top_perf_hit_bw`` and ``make test-top_perf_hit_bw_one`` measure
the two figures, which the README gives.

Miss bandwidth
~~~~~~~~~~~~~~

The target is 85% memory busy with 75% of demand reads turned into hits. A
memory port at 32 bytes per cycle moves a line every two cycles. With 160
cycles of memory latency and about 15 of our own, 85% busy needs about 75
lines in flight per memory port, that is 38 MSHRs in each of its two slices
out of 48. Demand reads cannot supply that because each port has 32 ROB
slots, so prefetches must, about 76 lines ahead of demand per port. The
defaults are a prefetch distance of 112 lines and an MSHR threshold of 47. A
demand read that merges into an in-flight prefetch counts as a miss.

With the prefetcher the demand stream runs close behind the fills, so four
ports far ahead can hold 48 MSHRs in a slice and reach the threshold. A
prefetch dropped there leaves a line that the demand stream then misses. That
miss holds its ID's later ROB lines for a memory round trip, the port stops
sending demand pieces, its prefetcher stops at its distance, and the memory
ports run dry until the miss returns. The threshold therefore sits close to
the 48 MSHRs and still keeps one MSHR of every slice for demand misses.

The demand stream of a port runs at the R channel's rate and takes every
other request cycle, so prefetches go ahead of demand pieces, up to two in a
row and up to two cycles of each demand piece (see Prefetcher).

A prefetch takes about 190 cycles from issue to installed line (12 to the
memory AR, 160 in memory, the rest in the return path and the fill). At the
R channel's rate that is about 95 lines of demand, so a distance of 96 leaves
no slack. The harness counts a read as covered only when its line came back
from memory before the read could have been sent. By that count
``make test-top_perf_miss_bw`` gives about 49% at a distance of 96, 91% at 104
and about 97% from 112 lines, which is the reset distance. The MSHRs in use do
not grow with the distance, since they hold only the prefetches in flight.

Per missed line the tag RAM sees a lookup and an allocation write for the
prefetch and a lookup for the demand hit, about 0.64 accesses per cycle. With
dirty victims, a write-back entry is held only for the victim read and the W
transfer, and the write-pending table covers the wait for B, so 16 entries
are enough where holding them to the B would need 36.

Area
~~~~

The target is non-macro cell area of a slice at most 20% of its macro area.
Each data half maps onto 56 ``fakeram7_2048x39`` macros, 7 wide (273 bits
for 266) by 8 deep, and the 1,024 by 448-bit tag array onto eight
``fakeram7_256x256``. That is about 400,000 um2 of macro per slice, which
allows about 80,000 um2 of cells. The MSHR merge buffers, write-back data and
NRU bits are therefore RAMs, not flops.

The crossbar's two-flit queues are flops, for the reasons given under
Crossbar. At full size they cost about a quarter of what queues sized to the
round trip would, but the crossbar is still larger than the cell area of one
slice (``make synth-xbar``) and sits outside the slice area target.

The layout build keeps the slice geometry at 64 sets and cuts the other
counts towards the layout flow's limit of about 40,000 cells. The synthesis
note lists the reduced counts.

Design limits
-------------

These limits follow from the design as built.

- The data store takes one write per cycle, so a read-modify-write half never
  issues beside another access, and a write behind a head write is not
  paired with it.
- A slice whose response queue for one port is fully booked holds its
  data-store queue until that port's credits return, because write
  acknowledgements share the queue (review case X2). Nothing bounds how many
  acknowledgements one port can have waiting, so a separate store would only
  move the stall.
- A write that finds the merged-write store nearly full (under two of its 96
  entries free) waits in the replay queue for its fill, then hits. The store
  keeps each write's whole response target, about 14 bits where 9 would do.
  The merged writes of one MSHR are acknowledged one per cycle, so the MSHR
  is freed that many cycles after its fill.
- A full-line allocating write miss is stashed in its own pipeline pass
  rather than through an MSHR.
- A tag parity error leaves its partition's quota count one line high, never
  low, until the end of the next complete scrub pass, or until reset when the
  scrubber is off.
- At ``SCRUB_INTERVAL`` 1 a slice holding many lines visits below one line
  per cycle, because each line visited takes two data-store reads. At most
  two visits are owed, and one that falls due while two are owed is not made.
- Partition, set-and-way and way-disable walks leave poison-table entries.
  Address-range invalidates clear them, whether they step line by line or run
  as a walk.
- A range of up to 131,072 lines (2,048 in the layout build) steps one line
  address per cycle. A range line waiting for a fill holds later requests to
  its line at that slice's input, while requests of other sets and ports pass
  them in the input queue.
- The prefetch throttle is global, so a port streaming resident data
  prefetches at full rate while another port's prefetches allocate. Only
  adjacent lines confirm a stream.
- The counter fold bound of 120 cycles is checked by an assertion in
  simulation only.
- Reads issue in AR order, and W is not taken before its AW.
- The hardware does not check that the block is empty when the hash mode
  changes. The specification leaves that to software.
- No bench measures the rate of maintenance passes or of MSHR completions,
  which pay for the registered offers and takes of S0.

Verification
------------

A C++ Verilator harness drives the AXI4 and APB ports, models four memory
controllers with latency, bandwidth, backpressure and error responses, and
flips bits in the SRAM models. A C++ transaction model written from the
interface specification checks every response, and invariant checkers run
at the end of every test. The slice, the exclusive monitor, the crossbar,
the memory port, the control unit, the ingress with its ROB, the prefetcher
and the common cells have testbenches of their own. SymbiYosys proves the
ROB ordering, the MSHR hazard logic, the merged-write lists and the slice
input queue at small sizes. The slice's ordering and replay protocol is
model-checked in Murphi. The ordering-model note gives the models, their
results, what they leave out and the rules they settled, all of which this
note follows. The test plan lists every test and proof.
