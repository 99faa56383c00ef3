Design review
=============

The plan was worked through case by case before design: ordinary operation,
limits, errors and mode changes, and the budgets. Each fault below was shown
with a concrete failing case, and the plan was changed before any RTL was
written. Later changes to the architecture were reviewed in the same way, one
section each. The architecture note and the interface specification describe
the fixed design. The last column names the make target of each test or run
that covers the fault, and the test plan lists every test.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A miss in S3 moves dirty victim V to the write-back buffer after a
       younger read of V has searched the buffer in S0. The read misses and
       fetches stale V from memory.
     - Data corruption
     - Same-set interlock: no request leaves S0 while an older one to its
       set is in S1 to S3.
     - ``make model``, pipeline model (passes). ``test-top_victim_reread``,
       ``test-top_victim_read``, ``test-slice_victim_just_moved_to_wbb``
   * - R2
     - Two misses of one partition to one set within three cycles both
       reserve the same way, and two allocations one below quota both
       succeed.
     - Data corruption, invariant
     - Same-set interlock. Quota, threshold and free-entry checks count an
       allocation in S3 as taken.
     - ``test-top_same_set_collide``, ``test-top_same_set_random``,
       ``test-slice_two_misses_one_set``, ``test-top_quota_edge``,
       ``test-slice_quota_back_to_back``
   * - R3
     - A demand read matches a prefetch MSHR that forwards its fill to no
       one, frees and is reused for another line before the read reaches
       S3. The read gets the wrong data or none.
     - Data corruption, hang
     - A matched MSHR or write-back entry is held until the request leaves
       S3. A read reaching S3 after forwarding began replays.
     - ``make model``, message model (passes).
       ``test-slice_read_races_prefetch_fill``,
       ``test-slice_read_races_failed_fill``,
       ``make formal-mxl_mshr_hazard``
   * - R4
     - Three ports keep a memory port busy with reads, and a lone 4-byte
       write miss below the high watermark never drains.
     - Hang
     - Writes drain past a programmed age, and at once while maintenance
       waits on them.
     - ``test-mem_port``, ``test-top_write_starvation`` (B within the
       bound at ``WR_AGE`` 512 and 64).
   * - R5
     - A 4-beat WRAP of 32 bytes at 0x20 spans two lines. Splitting by line
       touched returns all of line 0 first, out of beat order.
     - Data corruption
     - Split bursts in beat order into line pieces, each with its own ROB
       slot.
     - ``test-top_burst_forms``, ``test-top_wrap_midline``,
       ``test-burst_split``
   * - L1
     - A full clean finds nothing of a dirty line already in the write-back
       buffer below the watermark and completes. Memory differs from the
       model.
     - Invariant, hang
     - Each slice records occupied write-back and write-pending entries at
       the start, and the clean completes when they and its own write-backs
       have their B. Writes drain while maintenance waits.
     - ``test-top_maint_wbb_full``, ``test-top_maint_partition_stream``
   * - L2
     - The scrubber reads a way reserved by a pending miss and rewrites old
       data after the fill, or invalidates the way under the MSHR.
     - Data corruption
     - Scrubber and walks skip reserved ways. A scrub rewrite is one
       read-correct-write ordered as a write, dropped if the tag changed.
     - ``test-slice_scrub_races_writes``, ``test-top_scrub_under_miss``
   * - L3
     - Partition P shrinks its mask and quota but keeps its lines, because
       hits keep them and its misses replace its own lines.
     - Missed requirement
     - A shrinking write starts a trim walk with a status bit. The
       invariant holds from the end of the trim.
     - ``test-top_maint_trim_mask``, ``test-top_maint_trim_quota``
   * - L4
     - A dirty line with a double-bit error in half 1 is written back with
       that half's strobes clear, and a later read gets the older memory
       data with OKAY.
     - Data corruption
     - Poison bits in the write-back entry and an 8-entry poison table per
       slice. A read of a poisoned half gets SLVERR. Overflow is logged as
       uncontained.
     - ``test-slice_ecc_dirty_victim``, ``test-slice_poison_table_full``,
       ``test-top_dirty_victim_poison``, ``test-top_poison``
   * - L5
     - A read finds a double-bit error on a clean line after D2, while a
       younger full-line write has hit and been acknowledged. Invalidating
       the line loses the write.
     - Data corruption
     - Error actions return through the pipeline and recheck tag and
       state. A younger write waits in S0 until an older read of its line
       has passed its SECDED check.
     - ``test-slice_clean_uncorrectable_write_behind``
   * - B1
     - A read stream evicting dirty lines needs 36 write-back entries per
       slice if each is held to its B, and 16 cap memory at 38% busy.
     - Missed target
     - An entry frees when its W beats are accepted, and a 48-entry
       address-only write-pending table tracks the line until its B.
     - ``test-slice_wbb_freed_at_w_accept``, ``test-top_perf_miss_bw``
   * - B2
     - Excluding a way taken by an older allocation in S3 puts the S3
       decision and the S2 victim choice in one cycle.
     - Missed clock
     - Same-set interlock and registered conservative counts.
     - ``make synth-slice``
   * - B3
     - S0's tag read would depend on S3's tag write in the same cycle, and
       S3 would also drive 56 macros per half.
     - Missed clock
     - S2 registers that S3 writes the row and S0 idles. Data access starts
       from a register in D0.
     - ``make synth-slice``, ``test-top_perf_latency``
   * - B4
     - One exclusive monitor checked by eight slices in one cycle needs 128
       compares and a grant back to eight FIFOs across a 2 mm die.
     - Missed clock
     - Registered taps from each slice input in arrival order, verdicts
       returned later, exclusive writes wait in the replay queue.
     - ``make synth-excl``, ``test-top_excl_race``, ``test-excl``
   * - B5
     - The layout build at full counts is about 160,000 cells, far past
       what the flow routes, and its tag is 27 bits, not 21.
     - Missed flow limit
     - Every width follows from the configuration struct, and the layout
       build cuts counts other than the slice geometry to about 40,000
       cells.
     - ``make pnr``, six of the 14 blocks laid out

Further cases
-------------

Six more cases were found in the fixed plan. Each is settled by a rule in
the interface specification and the architecture note. The ordering models
reproduce cases 2 to 4, whose plan variants fail in the way described while
the adopted rules pass. Case 2 has a second form found by the model, in which
a fill written into the victim way overtakes the victim read.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 32 22

   * - No.
     - Failing case
     - Severity
     - Rule stated
     - Covered by
   * - 1
     - A clean by partition starts with dirty L in set 1000 and an empty
       write-back buffer. Traffic evicts L while the walk is at set 990. The
       walk finds nothing at set 1000 and completes while L is still on its
       way to memory.
     - Data loss seen by software
     - Each slice records its occupied write-back and write-pending entries
       again after its last set pass, and the operation completes only when
       these also have their B.
     - ``test-top_maint_evict_after_pass``
   * - 2
     - A partial write to both halves of A has its reads booked late behind
       busy read slots. A same-set miss picks A as victim and its victim
       reads take earlier free slots, each one cycle before the new data is
       written. Old data goes to memory.
     - Data corruption
     - Every data-store access to a set, way and half is booked after all
       older accesses to it, victim reads, fills and stash writes included.
     - ``make model``, pipeline model and its two booking variants (the
       variants fail as expected).
       ``test-slice_victim_read_after_partial_write``,
       ``test-slice_victim_read_after_fill``
   * - 3
     - A partial write matches a pending allocating miss in S0. The fill
       arrives and half 0 is copied to the array. The write then merges in
       S3 into a buffer already read, is acknowledged, and is lost.
     - Data corruption
     - An MSHR closes to merging when the first fill beat arrives. A later
       read or write replays, then hits or fetches again.
     - ``make model``, pipeline model and its merge variant.
       ``test-slice_write_merge_after_install``
   * - 4
     - A read of L matches a write-pending entry in S0, the B arrives in
       S1 and frees the entry, and in S3 the read waits for a B that never
       comes. The same holds for an exclusive write whose verdict returns
       before it reaches the replay queue.
     - Hang
     - A matched write-pending entry is held until the request leaves S3,
       and each exclusive verdict is kept until its request has used it.
     - ``make model``, pipeline model and its write-pending variant.
       ``test-slice_write_pending_b_during_lookup``. The exclusive half is
       not modelled and is covered by ``test-slice_exclusive_verdicts``.
   * - 5
     - Low-priority insertion fills a prefetched stream line with its
       reference bit clear, and the stream's single demand hit sets it. After
       eight stream lines every way is referenced and a reused line is
       evicted, so dueling cannot protect a fitting set.
     - Missed requirement
     - A prefetched bit beside each NRU bit. The first demand hit of a
       prefetched line clears it and leaves the reference bit clear. Later
       hits set the reference bit.
     - ``test-slice_insertion_policies``, ``test-top_lowpri_prefetch_hit``
   * - 6
     - Each data macro holds 2,048 words and a way needs 1,024, so no macro
       belongs to one way. Powering down disabled way 5 also powers down
       live way 4, and with the set in the upper address bits every macro
       holds all 16 ways.
     - Data loss in silicon
     - The data arrays are addressed by way and then set, so a macro holds
       one power group (two ways, four in the layout build). There is one
       power-down output per group, asserted only when its ways are disabled
       and their walks and write-backs are complete.
     - Built as the ``{way, set}`` addressing, with a check that stops
       elaboration of any build whose data macros and power groups
       disagree. ``top_maint_partition_stream`` and ``top_maint_wake``
       check the outputs.

Crossbar rework
---------------

The plan for two-flit crossbar queues with credits, in place of queues sized
to the credit round trip of every pair, was worked through for four ports to
one slice, eight slices to one port, a port that stalls R, and reset in
mid-traffic. These faults were shown.

.. list-table::
   :header-rows: 1
   :widths: 4 32 12 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - X1
     - All eight slices return to port 0, so slice 5's queue for port 0
       holds beats. In one cycle D2 of slice 5 delivers a hit beat for port
       0 and the fill path forwards the critical half of a merged miss to
       ports 0 and 2. A per-port response queue in one single-write-port
       RAM cannot take all three, and memory R is never refused.
     - Hang, data corruption
     - Every response beat leaves the slice's D2 stage, forwarded fill
       halves included, so at most one beat is written to the per-port
       response queue (``mxl_rsp_queue``) in a cycle. Its entry is booked
       when the access is issued to the data store, and a beat whose port
       queue is empty and has credit bypasses the RAM.
     - ``test-slice_rsp_queue_slow_port``, ``test-top_perf_hit_bw``,
       ``test-top_same_id_slices_mshr_full``, ``test-top_workloads``
   * - X2
     - In plain hash mode port 0 strides 512 bytes, so every line goes to
       slice 0, whose queue for port 0 grows to every ROB line of the port
       (64 beats). A smaller queue fills, and a fill, a read from the
       write-back buffer or a write acknowledgement then has no space.
     - Hang, stall of other ports
     - The per-port queue holds 64 beats, one for every ROB half-line of the
       port, so every read source fits. Write acknowledgements share the
       queue and are not carried apart, so a port whose 64 entries are all
       booked holds the slice's data-store queue until its credits return.
       That stall is listed under Design limits in the architecture note.
     - ``test-slice_rsp_queue_slow_port``. The rate of such a port is stated
       in the specification (Performance, Port-to-slice rate) and measured
       by ``test-xbar``.
   * - X3
     - Port 0 sends a partial write W1 that replays on a write-pending match
       and then a full-line hit W2 to the same slice. W1's two flits use both
       data credits, so W2's data cannot arrive while W1 waits about 160
       cycles, or W2 takes W1's flits.
     - Data corruption, stall
     - None needed. The slice's write-data buffer takes flits into line
       slots of their own port as they arrive, independent of request
       admission, and holds enough slots for every write request of the port
       that can be between the ingress and the slice. A write that replays
       keeps its data in that buffer, so the crossbar queue always drains.
     - ``test-top_victim_reread`` (writes to lines whose victims wait for
       their B), ``test-top_rw_same_line``, ``test-top_random``
   * - X4
     - The plan put the port arbitration and the ROB bypass in one cycle and
       also registered the arbiter before the ROB, and each two-flit queue
       adds a cycle when it is written at the end of its wire cycle. The
       idle read hit then takes up to 16 cycles, not 13.
     - Missed target (at risk)
     - The count is restated with every register named (architecture note,
       Budgets). The crossbar's output register at the slice input takes a
       request that finds its queue empty in the cycle it arrives, so it
       adds no cycle. The response register sits at the ROB's input and is
       the only register between the port arbiter and the slot logic.
     - ``test-top_perf_latency``, ``test-xbar`` (idle request and
       response latency through the crossbar), ``test-rob``

Registered macro inputs
-----------------------

This change makes the slice's source choice a stage of its own, so that the
tag and NRU macros take their address and enable from a register, and gives
the port's AR queue and port-end response queue bypasses to pay for the
cycle. It was reviewed from the requirements and the plan alone. The cases
worked were same-set and same-line requests across the new stage, the tag
write slot against the new command register, fills, write-pending releases
and verdicts arriving while a request is in S1 to S4, full queues, and the
bypasses against queues that are not empty. Four of the five faults shown
were already closed by rules of the slice, which the new stage keeps by
extending every S3 rule to S4.

.. list-table::
   :header-rows: 1
   :widths: 4 32 12 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - Y1
     - A partial write to line L matches MSHR m in S0 before any fill beat.
       Both beats arrive and the fill is written while the write is in S1
       to S3, and the write then merges in S4 into a buffer that will never
       be installed again. A read in S4 in the cycle of the first beat
       joins the target list after that beat was forwarded.
     - Data corruption, hang
     - None needed. An MSHR closes to merging at its first beat, and the
       decision reads the matched MSHR's state registered in the stage
       before it together with a beat of that cycle, so a closed MSHR sends the
       request to replay. The fill engine holds its head event while the
       decision stage holds a request that matched the same MSHR.
     - ``test-slice_write_merge_after_install``,
       ``test-slice_read_races_prefetch_fill``,
       ``test-slice_read_races_failed_fill``,
       ``test-slice_writes_merged_into_pending_line``, ``make model``
       (pipeline model with fill halves as a free event every cycle)
   * - Y2
     - S4 books a read-modify-write of half 1 and the fill path takes the
       same write slot of half 1 from one registered table, so two writes
       reach a single-port array in one cycle.
     - Data corruption
     - None needed. There is no shared slot table. S4 pushes each op into
       the in-order op queue and one scheduler picks every cycle's accesses,
       fills first. Assertions check one write per array per cycle, never a
       read and a write of one array, at most one response booking a cycle,
       and room for every booking.
     - Assertions ``a_ds_port``, ``a_one_writer``, ``a_one_book``
       (data scheduler) and ``a_booked`` (response queue) in every slice
       and top test, ``test-slice_read_beside_write_mixed``,
       ``test-top_random``
   * - Y3
     - Data-store ops take the first free slot, so a victim read booked
       after an older partial write of the same way, or a read served from
       a write-back entry whose victim data is not yet there, overtakes it.
     - Data corruption
     - None needed. Every access to one half of one way of one set is
       booked after all older accesses to it, and a read matching a
       write-back entry is served only once the victim data is complete.
       The entry gives up its W only after every such read.
     - ``test-slice_victim_read_after_partial_write``,
       ``test-slice_victim_read_after_fill``,
       ``test-slice_victim_just_moved_to_wbb``,
       ``test-slice_wbb_freed_at_w_accept``, ``test-top_victim_read``
   * - Y4
     - A write matches write-pending entry p in S0, p's B returns while the
       write is in S2, p is released, and the write replays in S4 to wait
       for a B that has already come. Likewise for a verdict that returns
       while its exclusive write is in S1 to S4.
     - Hang
     - None needed. Write-pending entries are pinned from S1 to the
       decision like MSHR and write-back entries, a release wakes a replay entry written
       in the same cycle, and a verdict stays in the verdict table until its
       write has used it in the decision.
     - ``test-slice_write_pending_b_during_lookup``,
       ``test-slice_exclusive_verdicts``,
       ``test-slice_exclusive_verdicts_table_full``, ``make model``
       (B return as a free event)
   * - Y5
     - A 64-beat AR leaves the AR queue for the splitter and a second
       same-ID AR finds the queue empty the next cycle and bypasses into
       the busy splitter. A response that bypasses the empty port-end queue
       and loses arbitration is dropped.
     - Data corruption, hang
     - A burst stays at the AR queue's head until its last piece issues, so
       the bypass is taken only while the queue holds no burst at all, and
       a bypassing burst is also written into the queue. A response that
       loses arbitration is written into the port-end queue, and a queued
       response always goes ahead of a new one from the same slice.
     - ``test-ingress`` (two back-to-back 64-beat bursts of one ID, and
       random bursts of up to 256 beats), ``test-xbar``,
       ``test-top_perf_latency``, ``test-top_perf_hit_bw``

Source stage and input queue
----------------------------

Two changes were reviewed together from the requirements and the changed
plan. The slice's source choice became a registered stage of its own (S0 to
S5 in the architecture note), and the one-entry input skid became an
eight-entry input queue that lets a request of a free set and another port
pass one held by the same-set interlock. The cases worked were requests of
several ports to one set and to one line, the head choice against the
interlock and the tag write slot, maintenance passes in S5 and range lines,
exclusive writes and their verdict numbers in a full queue, write data per
port against the requests a queue of eight can hold, replays, and the idle
read hit.

We found no fault in the stage rules themselves. Every S3 rule moved to S4,
the interlock covers S1 to S4 and a pass in S5, and the tag write slot and
the booking of data-store cycles keep one user per cycle. Requests of one set
keep their order, so every line keeps its order and the exclusive outcomes
still follow arrival at the slice. The write requests that a port can have
between its ingress and S0 with the new queue fit its 16 write-data lines.
These faults were shown.

.. list-table::
   :header-rows: 1
   :widths: 4 32 12 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - Q1
     - A read of line M of set s leaves S0 in cycle c. Port 0's write W to
       line L of set s reaches the input queue in c + 1 and is held by the
       interlock. A clean and invalidate by range reaches the slice's
       maintenance queue with L in c + 2. When the set is free in c + 5, S0
       takes the maintenance source ahead of new requests, and the range
       line finds no older request of L in the replay queue. It acts on L
       before W, although W reached the slice first. The same happens when
       W waits behind an older request of its own port. The one-entry skid
       had this too, for one request.
     - Specification not met, not visible at the ports
     - The specification now counts a request as arrived when the
       pipeline takes it from the input queue. The guarantee software sees
       (writes acknowledged before ``START``) does not change, because a
       write is acknowledged only after that, and the reference model
       accepts both orders.
     - None. Arrival at the slice is not seen at the ports.
   * - Q2
     - The queue is empty. Port 0's read of set s goes straight to S0 in
       cycle c. Port 1's read of set s arrives in c + 1, is held by the
       interlock and enters the queue, with its set still in S1. The plan
       chooses a head only when the head leaves or gives way, and neither
       happens again, so the read is never offered though its set is free
       from c + 5.
     - Hang, in the plan as written
     - The head register is loaded in every cycle in which it is empty,
       its head leaves or its head gives way, from the entries eligible in
       that cycle.
     - ``test-top_set_pair_idle``, ``test-top_set_streams``
   * - Q3
     - The idle read hit table in the architecture note still decides in S3
       in cycle 6. With the registered source stage S3 only compares, so the
       booking and the data-store issue move to cycle 7 and the R register
       is loaded at the end of cycle 13. The first beat is valid in cycle
       14, leaving two cycles of the 16, not three. The README still gives
       13 cycles.
     - Budget misstated, target met
     - Recount the table with the S4 row and the input queue bypass. With
       the prefetcher off (``+pf_ctrl=28672``) every read takes 14 cycles,
       as counted. The test reads adjacent lines and so trains the
       prefetcher, and a read that meets a prefetch takes longer (see H4).
     - ``test-top_perf_latency``
   * - Q4
     - Memory holds ``ar_ready`` low on the port of slice k, and a read miss
       of line L in slice k is pending. A clean by range over L starts, its
       range line waits for the miss, and a new read of L waits in S0 at the
       head of the input queue. That hold is not the same-set interlock, so
       the head does not give way, and read hits of the other ports to
       other sets of slice k wait behind it until memory takes the AR. The
       same holds for every request of a set with an ECC write retry
       pending. The specification says that hits go on while memory holds a
       ready low.
     - Stall of other ports, in the plan as written
     - A head held by a waiting range line of its line or by an ECC retry
       of its set gives way like one held by the interlock. Both holds come
       from registered state, so the choice a cycle ahead can read them.
       Holds of a few cycles (a data-store query, write data not yet in)
       keep the head.
     - ``test-top_range_hold_hits``

Registered hard-block boundaries
--------------------------------

This change took every input-to-output path out of the hard blocks. The
miss side registers its search of the MSHRs, write-back buffer and
write-pending table, its entry frees and its error records. The memory-side
beat queue moved into a 1R1W RAM whose offer can be withdrawn, the memory
port takes its ready from both of a slice's queues, the data side decides its
fill ready and sends its events from registers, and the ingress registers its
enable and holds a prefetch in a register of its own. We reviewed the changed
plan from the requirements, the interface specification and the
architecture and synthesis notes.

The cases worked were an MSHR, write-back or write-pending entry freed while
a request that matches it is in S0 or S1, a release and a request joining
the replay queue in adjacent cycles, a fill beat and a merge in adjacent
cycles, the beat queue withdrawing its offer in the middle of a burst,
``PF_CTRL.ENABLE`` falling with prefetches in the prefetcher and the
ingress, the first cycles after reset, and error records of two units one
cycle apart. We also recounted the idle read hit, the error-log bound and
the write path under W backpressure. These faults were shown.

.. list-table::
   :header-rows: 1
   :widths: 4 32 12 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - H1
     - ``ERR_STATUS.VALID`` is 0. In cycle c a fill of line A in slice k
       returns SLVERR and the MSHR file detects kind 6. In c + 1 the data
       check of slice k finds a corrected error (kind 0) on a read hit.
       The MSHR record now reaches the merger a cycle late, so both arrive
       in c + 1, source 1 wins and kind 6 is owed. The log records kind 0
       first. If a second fill (line C) fails in c + 1 and the data check
       reports again in c + 2, kind 6 is owed twice with the fields of C,
       and A's address never reaches the log. The specification keeps
       detection order and lets a record be owed only when its slice
       detects several errors in one cycle.
     - Specification not met, not visible at the ports
     - Every source of a slice's merger sends its record from a register
       a cycle after it detects the error. The tag lookup and the data
       check gained that register, so all five sources are one cycle
       behind detection and a record is owed only when its slice detects
       several errors in one cycle. The register adds a cycle to kinds 0
       to 3 and 5.
     - ``test-top_errlog_flood`` already accepts either kind first. No
       test can tell the detection order at the ports.
   * - H2
     - Slice k has 48 read misses outstanding at its memory port. Memory
       returns a write-back B with SLVERR in cycle t, together with the
       first of 96 R beats of slice k sent back to back. The return path
       takes one R beat or one B per cycle and R goes first, so the B
       reaches the write-pending table after t + 96 and kind 8 is counted
       well after t + 32. The specification bounds it at 32 cycles from
       the memory B handshake when no other error waits. The case does not
       depend on this change, which adds one cycle to it.
     - Specification not met (error-log latency)
     - We took the second of two fixes. A return lane of its own for the B
       of each slice was the other. The error-log section of the
       specification now gives kind 8 one cycle more for every R beat of
       the same slice that memory returns from the B handshake until the
       slice takes the B. The slice of an R beat is in its ID, so the
       testbench counts the beats at the ports, up to the register sample
       because the take is not seen.
     - ``test-top_errlog_write_back_behind_reads`` (96 R beats of the slice
       back to back with the failing B on the first beat or later),
       ``test-top_errlog_clean_write_back_behind_reads`` (the write-back
       made by a clean), ``test-top_errlog_write_back_beside_reads`` (the
       other slice of the port streams instead),
       ``test-top_errlog_latency`` (no R traffic)
   * - H3
     - Full build, ``WR_WATERMARK.HIGH`` set to 40 and ``LOW`` to 8, memory
       takes one AR in four cycles on port p. Slice a of port p has 32
       write-throughs waiting (write misses without the allocate hint),
       which fill its write queue (``MemWrDepth``), while slice b of port p
       streams read misses. Fewer than 40 writes wait and a read always
       waits, so the port sends no write until the oldest has waited
       ``WR_AGE.CYCLES`` (512). The port's ready to slice a is low because
       its write queue is full, so a read miss of slice a can reach memory
       up to 512 cycles later, while slice b's reads go on. The
       specification lets reads go ahead of writes until the write age.
       The layout build reaches the same state with the reset values,
       because ``MemWrDepth`` is 8 there and ``HIGH`` is 16.
     - Performance, specification not met
     - Give the port two request inputs from each slice, reads and writes,
       each with the ready of its own queue. The slice already holds the
       two kinds in separate registers, and each ready still comes from
       registers only.
     - ``test-mem_port`` fills a slice's write queue with AW held and
       checks that its reads reach AR two cycles after their offer.
       ``test-slice_read_miss_beside_held_writes`` completes read misses
       while the slice's write channel is refused.
   * - H4
     - The synthesis note says twice that the idle read hit stays at 13
       cycles (``make test-top_perf_latency``), for the registered
       boundaries and for the ingress and prefetcher boundaries. The
       architecture note counts 14 cycles, and the same target has
       measured 14 at best and 15 at worst since Q3.
     - Budget misstated, target met with no margin
     - Correct both sentences. None of the registered outputs is on the hit
       path, so the count of 14 stands. A read that meets prefetches of its
       stream takes up to two cycles more, and with ``+pf_ctrl=28672``
       (prefetcher off) every read takes 14, so the target has no cycle
       left for prefetches met on the way.
     - ``test-top_perf_latency``
   * - H5
     - The ingress holds prefetch P1 from cycle c - 3 while its slice has no
       request credit, so ``pf_ready_o`` is low and the prefetcher makes no
       handshake in c - 2 and c - 1. The credit returns in c and P1 is
       sent, and P2 is taken in the same cycle. P2 is sent in c + 1, when
       P3 is taken, and P3 is sent in c + 2. The prefetcher saw only two
       handshakes in a row (c and c + 1), so it does not withhold P3, but
       the port sends prefetches in three consecutive cycles and a demand
       piece waits three cycles. The specification allows two.
     - Specification not met, not visible at the ports
     - Fixed. The ingress keeps its prefetch grants of the last two cycles
       in a register and holds its prefetch for a cycle after two grants in
       a row, so ``pf_ready_o`` still depends only on registers and the
       slice credits (``make io-paths-ingress`` lists no pair).
     - ``test-ingress`` builds the case in each of its three runs and fails
       when the read leaves after more than two prefetch cycles, or on
       prefetch requests in three consecutive cycles.

We found no fault in the rules for entries matched in S0 and S1. An entry
matched by the search of the S0 cycle is not freed at the end of that cycle
and is pinned by the miss side's own register in S1, and a free or release
that needs a request to leave S4 cannot meet a younger request of the same
line in S0, because the same-set interlock holds that request there. A
request that replays in S4 is in the replay queue by the cycle in which the
release of that cycle's free arrives, and one that joins in that cycle is
woken. The registered held flag of a merge-buffer half includes the
merge-buffer write of its own cycle, so two merges into one half one cycle
apart still read each other's bytes.

One question on fills was left open by the notes. The Hazards section closes
an MSHR to merging when its first fill beat arrives, while the Data store
section checks an install as if it merged written bytes, because a write may
merge into its half while the install waits. The notes do not say whether a
write decided in S4 in the cycle that the install first reads the merge
buffer can lose its bytes, and the registered fill ready lets an install
wait longer.

The fill race tests settle it at the ports without the RTL. They hold the two
R beats of a read miss, release them with 0 to 9 idle cycles between them,
and offer writes to the line at every cycle from 40 before to 40 after the
first beat, with backpressure, flipped bits and SLVERR on one fill half in
further runs. ``slice_writes_around_fill_beats`` does the same at the slice
input. ``make test-top_fill_race_partial``, the four other fill race targets
and ``make test-slice_writes_around_fill_beats`` pass on seeds 1 to 3, with
these checks:

- No write loses a byte and no later read returns stale data.
- The B of every write follows the second fill beat.
- With a good fill, every line is read from memory once and not written
  before the final clean.
- Each write adds one to ``HIT`` or ``MISS`` of its own partition.

The ``HIT`` and ``MISS`` counts show that the sweeps cross the point at which
the MSHR closes to merging, one cycle at a time, so the question has no
failing case at the ports. They cover every arrival cycle in an idle slice.
Under other traffic the same cycle is met only by chance, in the random tests.

A withdrawn beat-queue offer never reaches ``w_valid``. The memory port
takes a beat only with its own ready, and ``make io-paths-mem_port`` lists
no pair from an input to an output, so ``w_valid`` leaves a register of the
port and cannot fall before ``w_ready``. Every refused head would cost the
beat queue three cycles to read it again, so the queue keeps a refused head
offered in an entry of its own and reads three beats ahead
(``test-slice_write_beats_alternate_ready``). No target covers write
bandwidth, and ``make test-top_perf_write_bw`` measures the rate at the top.

The prefetch cases follow the specification. A prefetch held or taken in
the cycle that ``PF_CTRL.ENABLE`` falls is dropped by the ingress, and one
that had already left the ingress was sent while the enable was 1. With the
ingress enable registered, the first AR after reset is taken 1,028 cycles
after ``rst_ni`` rises (``make test-top_first_cycle``, seeds 1 to 3 on this
revision), within 1,100.

A demand piece can wait two cycles behind prefetches at the ingress, as the
specification allows. If a prefetch miss of the same slice left the ingress
two cycles before those two, its S4 takes the tag write slot in the cycle the
demand read would leave S0, and the read takes 17 cycles. We do not count
such a read as idle, because it meets the cache's own prefetch traffic. The
reads of ``test-top_perf_latency`` train the prefetcher, and one of them
already takes 16 cycles on this revision (H4), so that test can meet the
pattern, or the three prefetch cycles of H5, on another seed and fail.

Memory port channels and write-back rate
----------------------------------------

Each slice now offers reads and writes to its memory port on separate
channels. The specification says that waiting writes never hold back a read
miss by their number alone, bounds the time from a read miss's AR handshake
to ``ar_valid`` by 32 + 4N cycles outside drains between the watermarks and
write-age turns, and asks for a W beat in 85% of the cycles with
``w_ready`` high. The architecture note gives each slice a read queue of
two and a write queue of ``MemWrDepth`` (48) at the port, 48 write-pending
entries per slice and two waiting entries in the beat queue. We reviewed
these rules from the requirements, the interface specification
(Memory-side behaviour and Performance), the Memory ports section of the
architecture note and the top's ports.

The cases worked were a read miss of a line whose write waits at the port
or for its B, a slice whose write-back buffer or MSHRs are held by writes
that wait behind the other slice's reads, a slice with every MSHR on
memory, and the W channel while writes wait below the high watermark. We
also recounted the write-pending entries that a port needs for one line
every two cycles (88 against two slices of 48) and found them sufficient
while the stream spreads evenly over both slices. These faults were
shown. Each test ran on the revision before the new channels and on a
merge with them.

.. list-table::
   :header-rows: 1
   :widths: 4 32 12 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - M1
     - Memory port p, slices a and b. Slice b keeps a read waiting at the
       port in nearly every cycle (memory takes one AR in ten), and
       ``WR_AGE.CYCLES`` is 2,000. A partial write of line L without the
       allocate hint misses in slice a and waits as a write-through. A read
       of L from another port reaches slice a 70 cycles later with no other
       read of slice a waiting. It must wait for the write's B, because one
       transaction per line is outstanding, and the write waits for its
       age. The read reaches memory about 2,160 cycles after its AR, and
       memory took the write's last W beat about 1,950 cycles after it,
       against a bound of 32 + 4N of 280 to 296 cycles. A read of a line
       whose write-back waits for its B meets the same wait, one memory
       round trip long.
     - Specification not met (read latency)
     - The specification now excepts a read whose line has a write waiting
       or outstanding from the bound (Memory-side behaviour). It states no
       bound of its own for such a read beyond the write age.
     - ``test-top_review_read_behind_write``, known failure (seeds 1 to 3,
       the same figures with the new channels)
   * - M2
     - The same read load, with ``WR_WATERMARK.HIGH`` at 255 and
       ``WR_AGE.CYCLES`` at 4,095. Sixteen full-line writes evict the
       sixteen dirty lines of one set of slice a, which fills its
       write-back buffer, and the write-backs wait behind slice b's reads.
       A read miss of that set in slice a finds a dirty victim and no free
       entry. It reaches memory about 4,110 cycles after its AR, when the
       first write-back has left at its age, against a bound of 392 to
       472.
       The specification says that writes, however many, never hold back a
       read miss. Write-throughs that hold every MSHR of slice a do the
       same.
     - Specification not met (read latency), performance
     - The specification now excepts a read miss whose dirty victim finds
       every write-back entry holding a waiting write-back, and one that
       finds every MSHR busy. Draining a slice's writes while such a read
       waits, a state the slice can flag from registers, is not built.
     - ``test-top_review_read_behind_full_wbb``, known failure (seeds 1 to
       3, the same figures with the new channels). The MSHR form is not
       covered.
   * - M3
     - Slice k has all 48 MSHRs on read misses that memory has taken, with
       a memory latency of 800 cycles, and memory keeps ``ar_ready`` high.
       No read of slice k waits at the port, so a further read miss is due
       on ``ar_valid`` within 36 cycles. It waits for a free MSHR and
       reaches memory about 705 cycles after its AR. The bound also leaves
       N undefined when the port presents no read, because it counts the
       requests that the AR channel accepts.
     - Specification not met (read latency)
     - The specification now excepts a read miss that finds every MSHR of
       its slice busy, and it takes N from ``ar_ready`` (high at least once
       in every N cycles).
     - ``test-top_review_read_mshrs_busy``, known failure (seeds 1 to 3,
       the same figures with the new channels)
   * - M4
     - Slice a has one write waiting while slice b's reads keep a read
       waiting and fewer than ``WR_WATERMARK.HIGH`` writes wait. The
       watermark rule holds the write until its age. In the run of M1 the
       memory port had ``w_ready`` high in about 1,570 cycles from the
       read's AR to the write's last W beat, and memory took no beat but
       the two of that write.
       The W channel rule asks for a W beat in 85% of such cycles whenever
       a port has writes waiting.
     - Specification contradicts itself
     - The specification now applies the 85% rule only while the port
       drains writes, from the high watermark, by age, for maintenance or
       because no read waits.
     - None. Whether a write waits at the port or in its slice is not
       seen at the ports. ``test-top_review_read_behind_write`` prints the
       count.
   * - M5
     - The write-back rate row of the Performance table asks for 85% "with
       memory taking W in every cycle and with ``w_ready`` low in some
       cycles". A memory that takes W in every cycle never lowers
       ``w_ready``, and the row does not say how often it is low in the
       other run, although the architecture note measures three patterns
       (every cycle, half the cycles at random, 512 of every 1,024).
     - Target not verifiable as written
     - The row now asks for 85% under every ``w_ready`` pattern and names
       the three patterns that are measured.
     - ``test-top_perf_write_bw``, one figure per pattern

Input queue aging
-----------------

The slice input now takes every request into an arrival register, and the
input queue ages its entries. Each entry counts the younger requests that S0
takes while it waits, and once it has been passed four times no younger
entry may become the head until it has left. The specification adds that a
piece is taken after at most four pieces that reached the slice after it.
We reviewed the rule from the requirements, the interface specification,
the slice's input-queue paragraphs of the architecture note and the earlier
rows of this review. The cases worked were an aged head whose set is held by
the same-set interlock, by a waiting range line and by an ECC retry, an aged
entry behind an older entry of its own set or port, and the assumptions of
the formal proof of the bound. Aging never lets an entry pass an older
entry of its set or port, so every line keeps its order. These faults were
shown.

.. list-table::
   :header-rows: 1
   :widths: 4 32 12 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - A1
     - The case of Q4. Memory holds ``ar_ready`` low on the port of slice
       k, a read miss of line L is pending there, a clean by range over L
       waits for that miss, and a new read of L waits in the input queue.
       Its head gives way, as Q4 requires, and six read hits of other
       ports to other sets of slice k arrive. The first four pass it, the
       entry is then aged, and the other two cannot become the head until
       memory takes the AR, which it may never do. The specification says
       that hits go on while memory holds a ready low, and it now also
       bounds the passes at four, so the two rules cannot both hold while
       a range line waits on memory. An ECC retry that waits for a
       write-back of its set meets the same.
     - Stall of other ports, specification contradicts itself
     - An entry that has given way to a range line or an ECC retry neither
       counts passes nor holds younger entries back until it has been the
       head again without that hold. The bound of four passes excepts those
       holds, and the formal harness counts passes the same way.
     - ``test-top_range_hold_hits`` builds this case with six hits, and it
       fails (hits stopped) when such an entry counts its passes.
   * - A2
     - The second part of ``make formal-slice_inq`` assumes that no set is
       held for more than two cycles in a row. The same-set interlock holds
       a set while a request of it is in S1 to S4, and in S5 behind a
       maintenance pass, so every request that S0 takes holds its set for
       four cycles. The proof's bound of ``(Depth + 4) * 8 + 1`` cycles
       therefore does not cover the holds of the design.
     - Proof does not cover the design
     - Assume holds of up to five cycles, as the interlock makes them, and
       state the bound that follows, or say that the bound is one of the
       proof harness alone.
     - None

Prefetch hold, failed prefetch fills and demand wait
----------------------------------------------------

Three changes were reviewed together from the requirements, the interface
specification (Stream prefetcher, Global control, Maintenance, way disable
and trim, Memory responses) and the changed units. An invalidate or clean
and invalidate of scope all now holds prefetching off until the cycle after
``DONE``. A failed prefetch fill is logged only for a demand read on the
entry. A prefetch leaves the ingress only while no earlier prefetch of the
port holds a credit of its slice, and a demand piece that has lost two
cycles to prefetches holds them back.

The cases worked were a prefetch decided in S3 in the cycle before the hold
reaches the slices, one waiting in the crossbar or the input queue, a
prefetch MSHR pending when the walk reaches its set, ``START`` refused while
``BUSY``, the end of the hold with a trim pending, ``DONE`` left set by an
earlier operation, the ``CTRL`` write after ``DONE``, reads and writes
merging around the first fill beat, and the ingress credits across a return
in the grant cycle, the AR bypass, and a read and a write piece waiting
together. These faults were shown.

.. list-table::
   :header-rows: 1
   :widths: 4 32 12 30 22

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - P1
     - Software runs the hash-mode procedure twice, fold to plain and back,
       as written. ``MAINT_STATUS.DONE`` is W1C and ``START`` does not clear
       it, so in the second run step 2 reads ``DONE`` as 1 at once while the
       walk has barely started. Software writes ``CTRL.HASH_PLAIN`` and
       resumes traffic. A read of line L now goes to its new slice, misses
       and fetches L from memory, while the old slice still holds L dirty
       and not yet walked. The read returns stale data. Any earlier
       operation or way-disable walk whose ``DONE`` was not cleared gives
       the same.
     - Data corruption, specification incomplete
     - Step 2 of the procedure clears ``DONE`` before the ``START`` write
       and then waits for it, and a refused ``START`` (``pslverr``) is
       written again once ``BUSY`` is 0. The hold itself ends on the
       engine's completion and is not affected.
     - None. ``top_hash_procedure_prefetch`` and
       ``top_hash_procedure_traffic`` clear ``DONE`` after each run and
       wait for ``BUSY`` clear, so they follow the fixed step. No test can
       show the fault in the hardware.
   * - P2
     - The Issue section says without condition that no line is valid when
       ``DONE`` is set after an invalidating walk of scope all. Under
       traffic, a demand read miss of set 0 that reaches slice 0 after the
       walk's pass of set 0 allocates as the walk rules allow, and its line
       is valid at ``DONE``. A checker written from that sentence fails a
       correct design.
     - Specification overstates, not visible at the ports
     - The specification states the outcome only with every port idle from
       before the ``START`` write, as step 1 of the hash-mode procedure has
       it.
     - ``top_hash_procedure_prefetch`` checks it with the port idle.
       Nothing is needed under traffic.
   * - P3
     - A request credit taken in cycle x can be used again in x + 5. A
       write piece of port 0 to slice s leaves in cycle c - 1, and slice s
       has one credit left. In cycle c a read piece to s is at the head, and
       a prefetch to s, with no other prefetch holding a credit of s, is
       sent in its place and takes the last credit. The read has lost c, and
       in c + 1 to c + 3 it waits for a credit of s while the prefetch holds
       one. It leaves in c + 4, when the write's credit is back, having lost
       four cycles where the specification says a prefetch's credit can
       cost a third. In a second form no other demand piece holds a credit
       of s when the read becomes ready. A write piece to s is ready too,
       prefetches are sent in c (to s) and c + 1, the write wins the turn in
       c + 2 and takes the last credit, and the read leaves in c + 5, four
       cycles lost to prefetches and one to the write.
     - Specification not met (prefetch wait bound)
     - The rules are built as specified, and only the bound derived from
       them was wrong. The specification and the architecture note give the
       two-cycle bound only while the slice's other credit stays free for
       the whole wait, and otherwise a wait until the fifth cycle after the
       prefetch left, four cycles lost to prefetches in all.
     - None. ``test-ingress`` builds H5 with one slice and no second demand
       piece. Proposed: an ``ingress`` case with a five-cycle credit return
       that sends a write to slice s one cycle before a read to s meets a
       prefetch to s, and the form with the read and the write ready
       together. Each fails if the read leaves later than the restated
       bound.

We found no fault in the failed prefetch fill logging. The S4 decision
reads the MSHR view registered with the beat of the cycle before, so a read
can join a prefetch only up to the cycle of its first beat. That cycle is
covered by the merge of the same cycle, and ``tvalid`` is cleared only at
allocation, so both failing beats are logged or neither is. A write merge
sets no read target, and a read that joined before a write stays a target
when the pass turns the entry into a write-through, whose failing B is
logged as kind 7. The record register is loaded on every failed response, but the
merger reads it only in the cycle of its valid and keeps an owed copy of
its own, so the log never sees a record other than the one logged.

The hold needs no change in the RTL. The broadcast is low from the second
cycle after the ``START`` access, and the first set pass enters S0 in the
ninth. A prefetch decided in S3 before that has its MSHR, and the pass of
its set waits for its fill. Prefetches never enter the
replay queue. A refused ``START`` is never seen by the hold. There is one
reset for the whole block, so the control unit cannot be reset apart from a
running walk. The hold ends on the engine's completion and not on the
``DONE`` bit, so clearing ``DONE`` or a pending trim does not change it. A
clean of scope all, a range walk and a partition walk promise no empty
cache, and a prefetch that allocates behind them is ordered like any
request by the walk rules. A ``CTRL.HASH_PLAIN`` write reaches the
broadcast two cycles after its access and the ingress hashes at issue, so
the fourth cycle is met with two cycles to spare.

The ingress credit tracking is sound. A prefetch granted in the cycle of a
credit return counts that return among the requests ahead of it, and the
pair's crossbar FIFO returns credits in the order sent. A demand piece whose
slice never returns a credit holds the port's prefetches back until it
leaves. We accept that, because the port's reads are held behind it anyway
and a slice's progress never depends on the port's prefetches.
