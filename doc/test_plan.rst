Test plan
=========

Every test here is self-checking. Expected values come from the C++
reference model, which is written from the interface specification, or from
an independent implementation such as the harness's memory model. Never from
the design. Top-level tests run the C++ Verilator harness on ``mxl_top``,
with assertions on, on fixed seeds, from random initial state
(``--x-initial unique``). Unit tests have their own benches under
``dv/unit``. A test named ``N`` runs as ``make test-N``. Formal proofs run
under ``make formal``.

Status is "written" once the test exists in the repository and "not yet
written" before. A test of a feature that is not built yet (see the build
state in the interface specification) stays in this list. Where it exists
and fails, it stands in the known-issues list with its reason.

Every top-level test ends with the invariant checks:

- After a clean of scope all with the ports quiesced, memory equals the
  model (until the maintenance engine is built, the harness reads every
  line back through the ports instead and compares it with the model).
- No line is valid in two ways or owned by two MSHRs.
- No partition exceeds its way mask or quota, from the end of any trim.

Directed cases of the requirements
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Test
     - Case
     - Status
   * - ``top_victim_in_wbb``
     - A read hits a victim still in the write-back buffer, and again while
       it waits in the write-pending table for its B.
     - not yet written
   * - ``top_same_id_slices_mshr_full``
     - Same-ID reads spread over all slices while one slice's MSHRs are
       full. R order per ID, no loss, no hang.
     - not yet written
   * - ``top_merge_fill_slverr``
     - A partial write merges into a pending fill that returns SLVERR. The
       readers get SLVERR and the write reaches memory with its strobes and
       its own B.
     - not yet written
   * - ``top_clean_partition_way_disable_streaming``
     - Clean by partition, then way disable, while that partition streams
       writes. Completion rule, invariants and power-down output checked.
     - not yet written (maintenance not built)
   * - ``top_dirty_victim_double_bit``
     - A double-bit error on a dirty victim. Read before and after the
       write-back retires gets SLVERR, and the write-back has that half's
       strobes clear.
     - not yet written (poison table not built)

Review findings
---------------

The failing cases are in the design review note.

.. list-table::
   :header-rows: 1
   :widths: 8 44 48

   * - Id
     - Test
     - Status
   * - R1
     - ``top_victim_reread``, ``top_same_set_random``
     - not yet written
   * - R2
     - ``top_same_set_collide``, ``top_quota_edge``
     - not yet written (quota part needs quotas)
   * - R3
     - ``top_prefetch_fill_race``, ``formal_mshr_hazard``
     - not yet written (prefetcher not built)
   * - R4
     - ``top_write_starvation``
     - not yet written
   * - R5
     - ``top_burst_forms``, ``unit_burst_split``
     - not yet written
   * - L1
     - ``top_clean_with_wbb_pending``
     - not yet written (maintenance not built)
   * - L2
     - ``top_scrub_under_miss``
     - not yet written (scrubber not built)
   * - L3
     - ``top_trim_shrink``
     - not yet written (trim not built)
   * - L4
     - ``top_dirty_victim_double_bit``
     - not yet written (poison table not built)
   * - L5
     - ``top_clean_uncorr_write_behind``
     - not yet written
   * - B1
     - ``top_miss_bandwidth_dirty``
     - not yet written
   * - B2, B3, B4
     - ``make synth`` slice and crossbar timing
     - not yet run
   * - B3
     - ``top_idle_hit_latency``
     - not yet written
   * - B4
     - ``top_excl_race``
     - not yet written (exclusive monitor not built)
   * - B5
     - ``make pnr`` on the layout build
     - not yet run
   * - Further 1
     - ``top_clean_walk_evict_race``
     - not yet written (maintenance not built)
   * - Further 2
     - ``top_victim_read_order``, ``unit_slice_victim_order``
     - not yet written
   * - Further 3
     - ``top_write_merge_late``, ``unit_slice_merge_close``
     - not yet written
   * - Further 4
     - ``top_wpt_b_race``, ``top_excl_verdict_race``
     - not yet written (verdict part needs the monitor)
   * - Further 5
     - ``top_lowpri_prefetch_hit``, ``unit_nru_prefetched``
     - not yet written (prefetcher and dueling not built)
   * - Further 6
     - ``top_pwr_group_pair``, macro map check in ``make synth``
     - not yet written (power-down not built)

Ordering-model counterexamples
------------------------------

Each counterexample of the ordering models is a directed test of the slice
testbench, named after it. The ordering-model note gives the cycle-by-cycle
case and the stimulus.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Test
     - Rule it checks
     - Status
   * - ``victim_read_after_partial_write``
     - Data-store accesses to a way and half booked in order
     - not yet written
   * - ``victim_read_after_fill``
     - The same, with a fill write
     - not yet written
   * - ``write_merge_after_install``
     - MSHR closed to merging at the first fill half
     - not yet written
   * - ``write_pending_b_during_lookup``
     - Matched write-pending entry held until its request leaves S3
     - not yet written
   * - ``make model``
     - Message and pipeline models pass, and every plan variant reports its
       expected violation
     - written, run outside CI

Port behaviour
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Test
     - Case
     - Status
   * - ``top_burst_forms``
     - INCR of every length 1 to 256, WRAP of 2, 4, 8 and 16 beats at every
       aligned start, FIXED of 1 to 16 beats, every size 1 to 32 bytes,
       unaligned starts, reads and writes.
     - not yet written
   * - ``top_zero_strobe``
     - Write beats and whole pieces with no strobe set, hit and miss.
     - not yet written
   * - ``top_id_order``
     - Same-ID reads and writes in order, different IDs free, R interleaved
       only at piece boundaries.
     - not yet written
   * - ``top_outstanding_limit``
     - 64 bursts outstanding on one port, then one more. Ready stays low
       until a burst completes.
     - not yet written
   * - ``top_backpressure``
     - One master holds ``r_ready`` or ``b_ready`` low for long periods.
       Other ports keep completing, including on the same lines.
     - not yet written
   * - ``top_cache_hints``
     - Read and write allocate hints set and clear, full-line and partial
       writes, hit and miss. Memory-side traffic checked against the rules.
     - not yet written
   * - ``top_partition_masks``
     - Partitions with disjoint and overlapping way masks, mask 0. Victims
       stay inside each mask.
     - not yet written
   * - ``top_excl_basic``
     - Exclusive read and write pass and fail, 16 reservations and the
       oldest replaced, wider-than-line exclusives get OKAY. Until the
       monitor is connected, every exclusive gets OKAY.
     - not yet written
   * - ``top_excl_race``
     - Exclusive writes racing plain writes from other ports on one line.
     - not yet written (monitor not connected)
   * - ``excl``, ``excl_layout``
     - Exclusive monitor alone against a C++ model, directed and random,
       full and layout builds.
     - written
   * - ``top_memory_rules``
     - Every memory burst is one line, two beats, size 5. One transaction
       per line at a time, IDs unique. Runs as a checker in every top test.
     - not yet written

Registers and control
---------------------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Test
     - Case
     - Status
   * - ``top_reg_reset``
     - Every register reads its reset value, CFG registers match the build.
     - not yet written
   * - ``top_reg_access``
     - RW read-back, RO writes ignored, W1C and W1S, reserved bits,
       ``pslverr`` on every unmapped word.
     - not yet written
   * - ``top_reg_refused``
     - Refused writes while maintenance runs complete with ``pslverr``.
     - not yet written (maintenance not built)
   * - ``top_hash_mode``
     - Plain mode set after initialisation, before traffic. Slice placement
       checked through the error log and memory IDs.
     - not yet written
   * - ``top_counters``
     - Hit plus miss equals demand pieces per partition. 64-bit LO then HI
       read across a carry. Clear.
     - not yet written (counters not built)
   * - ``top_err_log``
     - First-error record, counts per kind, saturation, W1C, interrupt
       status and enable, ``irq_o``.
     - not yet written

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Test
     - Case
     - Status
   * - ``top_mem_errors``
     - SLVERR and DECERR on fills, write-throughs and write-backs, with the
       responses and log entries of the error table.
     - not yet written
   * - ``top_ecc_single``
     - Single-bit flips in data and check bits, every access kind.
     - not yet written
   * - ``top_ecc_double_clean``
     - Double-bit error on a clean line. Refetched, OKAY, logged.
     - not yet written
   * - ``top_ecc_double_dirty``
     - Double-bit error on a dirty line. Read SLVERR, partial write dropped
       with SLVERR, full-half write repairs.
     - not yet written
   * - ``top_clean_uncorr_write_behind``
     - Double-bit error on a clean line with a same-line write right
       behind the read.
     - not yet written
   * - ``top_tag_parity``
     - Tag bit flips. The way leaves the compare, is rewritten invalid, and
       the error is logged.
     - not yet written
   * - ``top_poison``
     - Poisoned half read, cleared by full-half write and by invalidate.
       Table overflow logged as uncontained.
     - not yet written (poison table not built)

Maintenance and configuration under traffic
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Test
     - Case
     - Status
   * - ``top_maint_ops``
     - Clean, invalidate and clean-and-invalidate of every scope, idle and
       under traffic. Completion rule checked against acknowledged writes.
     - not yet written (maintenance not built)
   * - ``top_maint_invalidate``
     - Invalidate without clean. Reads accept the last written or last
       cleaned value.
     - not yet written (maintenance not built)
   * - ``top_way_disable``
     - Way disable under traffic: allocation stops at once, lines still hit,
       walk, ``WAYS_OFF`` and ``pwr_down_o``. Re-enable.
     - not yet written (walk and power-down not built)
   * - ``top_mask_shrink``
     - Way mask shrink and grow under traffic. New allocations follow the
       new mask from the fourth cycle.
     - not yet written
   * - ``top_trim_shrink``
     - Shrink mask and quota under the partition's traffic. Invariant after
       the trim.
     - not yet written (trim not built)

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Test
     - Case
     - Status
   * - ``top_reset_idle``
     - Reset with no traffic. Every output in its reset state during reset,
       ready rises within 1,100 cycles (140 layout), registers at reset
       values.
     - not yet written
   * - ``top_reset_mid_traffic``
     - Reset during random traffic on every port, with harness agents and
       memory queues reset alongside. Afterwards the model is reloaded from
       memory and traffic runs clean.
     - not yet written
   * - ``top_reset_first_cycle``
     - AR and AW presented in the first cycle that ready rises, and an APB
       access started in the first cycle after ``rst_ni`` rises. Both
       complete correctly.
     - not yet written
   * - ``top_reset_during_init``
     - Reset asserted again during tag initialisation.
     - not yet written
   * - ``rst_sync``
     - Reset synchronizer assertion and release.
     - written

Workloads
---------

Each class is a traffic generator in the harness, run on every port with
random bursts, IDs, partitions and hints, fixed seeds, memory backpressure
and injected errors. The classes follow the workload classes of "Analyzing
cache performance of Elbrus processors".

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Test
     - Traffic
     - Status
   * - ``top_wl_friendly``
     - Working set well inside the cache, high reuse.
     - not yet written
   * - ``top_wl_fitting``
     - Working set close to the cache size (4 MB over all ports).
     - not yet written
   * - ``top_wl_thrashing``
     - Working set larger than the cache with reuse.
     - not yet written
   * - ``top_wl_streaming``
     - Long sequential streams with no reuse, mixed with a fitting set in
       another partition.
     - not yet written
   * - ``top_same_set_random``
     - Random traffic confined to a few sets of one slice, all ports.
     - not yet written

Measurements
------------

The targets are those of the performance section of the interface
specification. Each test fails when its target is missed.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Test or run
     - Measure
     - Status
   * - ``top_idle_hit_latency``
     - AR handshake to first R beat of an idle read hit, at most 16 cycles.
     - not yet written
   * - ``top_hit_bandwidth``
     - Four ports, 64-beat read bursts over a 4 MB fitting set, at least
       115 bytes per cycle. One port alone at least 30.
     - not yet written
   * - ``top_miss_bandwidth``
     - Fresh read stream against a 160-cycle memory at 32 bytes per cycle
       per port, each memory port at least 85% busy, and at least 75% of
       demand reads hit.
     - not yet written (prefetcher not built)
   * - ``top_miss_bandwidth_dirty``
     - The same with dirty victims.
     - not yet written (prefetcher not built)
   * - ``make synth``
     - Full build at 600 MHz, non-macro cell area of a slice at most 20% of
       its macro area.
     - not yet run
   * - ``make pnr``
     - Layout build routed, no DRC, no negative slack at both corners.
     - not yet run

Formal
------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Proof
     - Property
     - Status
   * - ``formal_rob_order``
     - Per-ID read order, one B per burst, nothing lost or duplicated, at a
       small ROB.
     - not yet written
   * - ``formal_mshr_hazard``
     - No line owned by two MSHRs, a matched entry never freed before its
       request leaves S3, progress within a bound.
     - not yet written

Cover points
------------

Each cover point is written as an SVA cover property in the RTL or as a
covergroup in the harness, and ``make coverage`` reports it. All are not yet
written.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Event
   * - ``cp_burst_kind_len_size``
     - Every burst kind crossed with every length class and size.
   * - ``cp_wrap_two_pieces``
     - A WRAP burst giving two pieces of one line.
   * - ``cp_rob_full``
     - A port with every ROB slot reserved.
   * - ``cp_txn_limit``
     - A port at 64 outstanding bursts.
   * - ``cp_xbar_aged``
     - An aged head winning arbitration.
   * - ``cp_same_set_interlock``
     - A request held in S0 by the same-set interlock.
   * - ``cp_replay_each_reason``
     - A replay for each wait reason.
   * - ``cp_replay_full``
     - S0 holding new requests because the replay queue lacks room.
   * - ``cp_mshr_full``
     - Every MSHR of a slice busy.
   * - ``cp_read_merge``, ``cp_write_merge``
     - A read and a write merging into a pending fill.
   * - ``cp_merge_closed``
     - A write replaying because its MSHR closed to merging.
   * - ``cp_stash``
     - A full-line allocating write miss stashed.
   * - ``cp_write_through``
     - A partial write miss sent to memory.
   * - ``cp_wbb_read_hit``
     - A read served from the write-back buffer.
   * - ``cp_wpt_wait``
     - A request waiting for a write-pending B.
   * - ``cp_wpt_b_in_flight``
     - A write-pending B arriving while a matching request is in S1 to S3.
   * - ``cp_wbb_full``, ``cp_wpt_full``
     - A full write-back buffer and a full write-pending table.
   * - ``cp_victim_after_write``
     - A victim read booked behind an older write to the same way.
   * - ``cp_fill_error_merged``
     - A fill error with a merged write.
   * - ``cp_ecc_each_case``
     - Each row of the data ECC table.
   * - ``cp_wr_drain_each_cause``
     - A memory-port write sent by each cause: watermark, no read, age,
       maintenance.
   * - ``cp_excl_pass_fail``
     - An exclusive write passing and failing, and a reservation replaced.
   * - ``cp_maint_each_scope``
     - Each operation and scope, and a walk meeting a pending MSHR.
   * - ``cp_prefetch_drop_each``
     - A prefetch dropped for each reason.
   * - ``cp_insert_each_policy``
     - A fill under each insertion policy, and a leader set of each kind.
   * - ``cp_pwr_down``
     - A power-down output rising and falling.

Other runs
----------

``make lint``, ``make elab``, ``make coverage`` (90% of lines and branches
plus the cover points above) and ``make mutants`` (30 one-line faults, each
with the test that catches it) are the remaining sign-off runs. Their results
are recorded in the README when they have been run.
