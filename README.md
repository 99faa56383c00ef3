# mixite-llc

mixite-llc is an 8 MB, 16-way memory-side system cache for SoCs in which a CPU
cluster, a GPU and media engines share one LPDDR interface. It sits between
four AXI4 agents and four AXI4 memory controllers, runs at 600 MHz on one
clock, and is written in SystemVerilog for the ASAP7 flow with its SRAM
macros.

```
   s_axi[0..3] (256-bit AXI4 subordinate)            apb (APB4)    irq_o
        |                                                 |
  +-----v------+                                    +-----v-----+
  | mxl_ingress| x4  burst split, hash, W assembly  |  mxl_ctrl | registers,
  |  mxl_rob   |     per-ID reorder, R/B format     |           | error log
  +-----+------+                                    +-----+-----+
        | request and write-data networks                 | configuration
  +-----v---------------------------------------------+   | broadcast
  |  mxl_xbar   4x8 requests and data, 8x4 responses  |<--+
  +-----+----------------------------+----------------+
        |                            | taps, verdicts
  +-----v------+             +-------v---------+
  | mxl_slice  | x8          | mxl_excl_monitor|
  |            |  S0..S3 tag pipeline, replay queue, tags and NRU,
  |            |  data store (two 32-byte halves, SECDED),
  |            |  48 MSHRs, 16-entry WBB, 32-entry write-pending table
  +-----+------+
        | two slices per memory port
  +-----v------+
  |mxl_mem_port| x4  reads first, writes drain by watermark and age
  +-----+------+
        v
   m_axi[0..3] (256-bit AXI4 manager)              pwr_down_o (per way group)
```

## Features

| feature | state |
|---|---|
| Four AXI4 subordinate ports: INCR, WRAP and FIXED bursts of every length and size, narrow and unaligned, 16 IDs, 64 bursts outstanding whatever the memory latency and whether R or B is taken, AR and AW queues of 64 bursts in a register file | built |
| Slice hash (XOR fold or plain bits 8:6), partition from AxUSER, allocate hints from AxCACHE | built |
| Reorder buffer per port: per-ID read order, interleaving at line boundaries, one B per burst in order per ID | built |
| Crossbar with two-flit queues per port and slice, an output register toward each slice that an empty queue bypasses, credits and round-robin arbitration with aging | built |
| Exclusive-access monitor, 16 reservations | built |
| Slice pipeline with hazard rules and replay queue, 1,024 sets by 16 ways per slice, NRU within the partition's way mask | built |
| Quotas per partition and slice, set dueling between normal and low-priority insertion | built |
| Data store with SECDED (266,256), read-modify-write, uncorrectable-error handling, poison table, scrubber visiting at the programmed interval with up to eight sets in flight, quota counts recounted by every scrub pass | built |
| 48 MSHRs per slice with merging of reads and of any number of writes (a slice-wide store of 96 merged-write targets), stashing of full-line allocating writes, write-through of partial writes | built |
| Write-back buffer, write-pending table, response queue per destination port | built |
| Memory ports with read priority, watermarks and write age | built |
| Stream prefetcher, 16 streams per port | built |
| Maintenance engine: clean, invalidate and clean-and-invalidate by range (a range larger than the cache runs as a walk), partition or set and way; way disable with power-down; trim walks | built |
| Registers, error log, interrupts, per-partition counters (hit, miss, eviction, prefetch, prefetch hit) | built |
| A read of one data half in the same cycle as a write of the other (fills, stash write halves, a full half of the write behind the head op, and that op's last half beside a victim read) | built |

Each register's build state is given in `doc/interface.rst`.

## Using it

| command | what it does |
|---|---|
| `make ci` | the test command: `lint`, `test`, `elab`, `coverage-ci`, `formal`, `mutants-check` and `mutants`, run side by side under one job server |
| `make lint` | Verilator `-Wall` and slang on the full and the layout builds |
| `make test` | unit, slice and top-level tests on fixed seeds, with the target measurements |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs the mutant table, `dv/mutants/mutants.tsv` (deliberate test bugs applied to copies); each row builds its bench in a copy and runs its test to the first failure, and `-jN` runs rows in parallel |
| `make model` | Murphi ordering models of the slice (rumur; outside CI, about 9 minutes) |
| `make synth` | synthesis and timing on ASAP7: the full-size slice, its timing model, then the whole block with eight slices as that model (outside CI, about 50 minutes); `make synth-UNIT` takes one unit alone |
| `make synth-layout` | synthesis of the layout build with cells and flops per unit; `make synth-layout-UNIT` takes one unit, or one part of the slice, at layout sizes |
| `make slice-shell` | regenerates `syn/mxl_slice_shell.sv`, the slice's stand-in for the block run, from the slice's ports; `make lint` fails when it is out of date |
| `make pnr-BLOCK` | one hard block of the layout build (13 blocks, for example `pnr-mem_port`) placed and routed alone to its abstract, then signed off at both corners (outside CI) |
| `make pnr` | every block of the layout build, each signed off alone; `make pnr-top` then places the blocks and routes the top with the flow's `BLOCKS` (outside CI) |
| `make block-views` | regenerates the block tops and unit shells in `syn/blocks` from the elaborated layout build; `make lint` fails when they are out of date |
| `make netlist-sim` | the layout build's synthesized netlist in Icarus from unknown state, through one top-level test (outside CI; synthesizes first when the netlist is missing or older than the RTL); `make test-netlist_tb_rtl` runs the same testbench on the RTL in Verilator |
| `make formal` | every SymbiYosys proof in `dv/formal`, one `make formal-NAME` each (in CI) |
| `make mutants-check` | fails when a mutant row's old text is not on its recorded file and line |
| `make coverage` | line, branch and cover-point coverage of the top, slice and unit benches, merged, against 90% (outside CI; the top bench's coverage build alone is about 31 CPU-minutes) |
| `make coverage-ci` | the same without the top bench, in CI; the files and cover points that only the top bench reaches are listed as not measured |

`bash .ci/run` installs what the checks use (ccache among them) and runs `make ci`
with one job per core. Sources are
listed per build in `rtl/mxl_full.f` and `rtl/mxl_layout.f`; the layout build
(`+define+MXL_LAYOUT`) has one ingress port, two 64 KB slices and one memory
port, with 8 MSHRs, 8 WBB entries, 8 write-pending entries, 4 replay entries,
8 reorder-buffer lines, 8 outstanding bursts, 8 write-data lines, 8 writes per
slice at the memory port, 4 prefetch streams and 4 exclusive reservations, and
it keeps every array over 1 Kbit in RAM macros rather than flops.
The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, and software sees the block through `sw/mxl_regs.h`.

## Results

Figures measured on the current RTL unless the row says otherwise. A missed
target is also in the known-issues list.

| target | requirement | measured | make target |
|---|---|---|---|
| Idle read hit, AR handshake to first R beat | at most 16 cycles | 15 cycles | `make test-top_perf_latency` |
| Hit bandwidth, four ports, 64-beat reads over 4 MB | at least 115 B/cycle | 127.1 B/cycle | `make test-top_perf_hit_bw` |
| Hit bandwidth, one port | at least 30 B/cycle | 31.8 B/cycle | `make test-top_perf_hit_bw_one` |
| Miss bandwidth, each memory port busy | at least 85% | 95.0% or more on every port | `make test-top_perf_miss_bw` |
| Demand reads turned into hits by the prefetcher | at least 75% | 97.7% from the counters, 97.8% from the harness | `make test-top_perf_miss_bw` |
| Fitting-class hit rate beside a stream in one partition | at least 15 points above normal insertion (the specification's limit) | 98.4% to 98.9% under dueling against 66.7% with normal insertion (seeds 1 to 3) | `make test-top_duel_fitting_stream` |
| Two ports reading a resident set while two stream allocating writes | no target | read 63.6, write 61.6, total 125.2 B/cycle | `make test-top_perf_mixed_rw` |
| Slice non-macro cell area against its macro area | at most 20% | 6.2% (25,424 of 411,287 um2, before placement) | `make synth-slice` |
| Slice setup slack at 600 MHz, slow corner | 0 ps or more | -378.3 ps from `req_valid_i` under the 500 ps input budget to the tag macro address (missed); register to register -341.7 ps; `req_ready_o` now comes from registers (input to output +255.4 ps) | `make synth-slice` |
| Whole 8 MB block with the slices as their timing model, setup slack | 0 ps or more | -45.3 ps from the crossbar's output register into the slice's `req_valid_i` (the slice's own path to its tag macros, missed); inside the ROB +14.2 ps | `make synth` |
| Crossbar at full size | fits the slice's cell budget | 247,688 cells, 48,976 flops, +322.8 ps (was 996,096 cells, 186,256 flops) | `make synth-xbar` |
| Control with counters, setup slack | 0 ps or more | +281.5 ps, 22,119 cells | `make synth-ctrl` |
| Prefetcher, setup slack | 0 ps or more | +80.4 ps | `make synth-prefetch` |
| Ingress with reorder buffer, setup slack | 0 ps or more | +137.9 ps, 45,871 cells | `make synth-ingress` |
| Reorder buffer alone, setup slack | 0 ps or more | +89.8 ps, 32,525 cells | `make synth-rob` |
| Memory port, exclusive monitor, setup slack | 0 ps or more | +430.9 ps, +370.1 ps (the monitor on an earlier revision) | `make synth-mem_port`, `synth-excl` |
| Layout build within the flow's limit | about 40,000 cells | 286,993 cells, 41,423 flops (missed) | `make synth-layout SYNTH_HIERARCHICAL=1 SYNTH_MEMORY_MAX_BITS=8192` |
| Layout routed clean at both corners | no DRC, no negative slack | not run | `make pnr` |
| CI run on a clean clone, eight cores | within 15 minutes, aim 10 | 10 min 49 s on an idle machine with an empty ccache (revision 37a4a7d) | `bash .ci/run` |
| CI run on a clean clone, two cores | within 60 minutes | 42 min 5 s, beside the five-core run | `taskset -c 0,1 bash .ci/run` |

The synthesis figures are from OpenROAD-flow-scripts on ASAP7 before
placement, with 500 ps input and output budgets on every port of a unit
synthesized alone (`doc/synthesis.rst`). `make synth` synthesizes the slice
once, extracts its timing model with OpenSTA, and then synthesizes and times
the top with every other unit in place and the eight slice instances as that
model, keeping the hierarchy through synthesis so that each unit is mapped on
its own. The layout build's figure was taken before the change that lets any
number of writes merge into a pending line.

## Known issues

- The slice misses 600 MHz by 378.3 ps (`make synth-slice` on this revision), from `req_valid_i` under the 500 ps input budget to the tag macro address (23 levels); register to register is -341.7 ps, from the walk's `line_op_q` through the same source choice to the tag macro address. Most of each path is a serial chain of ten buffers that synthesis builds for the S0 source select's fan-out, ending in one gate that drives eight tag macros with 561 ps of slew. The figure is not stable before placement: nearly the same RTL gave -24.8 ps and -205.1 ps on two branches of this round, and -50.1 ps on the previous revision. Fixing it needs the select duplicated per macro group or gate sizing and buffering in the synthesis step. Three attempts were made. `req_ready_o` now comes from registers only (input to output +255.4 ps).
- The layout build is 286,993 cells after synthesis, seven times the flow's limit of about 40,000, and one slice is about 103,000 cells, so `make pnr` has not been run. Every array over the RAM threshold is already a macro; the remaining flops are control state and queues. The fallback is layout unit by unit, with the slice taken as its pipeline, miss side, data side and error-record merger (each under 36,000 cells, `make synth-layout-UNIT`). Their input-to-output paths (for example `walk_pass_i` to `op_o` in the pipeline, 28 levels) must first be registered or budgeted from the block. Two attempts were made.
- The whole block misses 600 MHz by 45.3 ps in `make synth` on this revision, on one path family: from the crossbar's request output register into the slice's `req_valid_i`, whose timing model carries the slice's own path to its tag macros (see the slice line above). Inside the ROB the write trackers' pending counts through the 64-way B arbiter have +38.7 ps and piece state into the R queue's beat count +14.2 ps; a block step on revision 794a99e gave -18.2 ps on those paths, so they have no margin before placement. The slice model hides the slice's own register-to-register failures from the block run. Crossbar write data reaches `wdata_i` with +11.0 ps.
- `make synth` times the block with the slice as a slow-corner timing model, so hold between units is not checked before layout. Every `make synth` synthesizes the slice again.
- A read-modify-write half never issues beside another access, and a write behind a head write is not paired, because the data store takes one write per cycle. `make test-top_perf_mixed_rw` did not move with the wider pairing, because that test has no partial writes and uses the data store at about half its rate.
- A slice whose per-port response queue is fully booked holds its data-store queue until that port's credits return, because write acknowledgements share the queue (review case X2). Nothing bounds how many acknowledgements one port can have waiting, so a separate store would only move the stall.
- A write that finds the slice's merged-write store nearly full (under two of its 96 entries free) waits in the replay queue for its fill, then hits. The store keeps each write's whole response target, about 14 bits where 9 would do. The merged writes of one MSHR are acknowledged one per cycle, so the MSHR is freed that many cycles after its fill.
- Under set dueling a prefetch fill is low priority outside the normal leader sets. Streams that no prefetch covers still take the selector's policy, so without the prefetcher `top_duel_fitting_stream` measures 90.4% against 80.9%, under the 15-point margin (a run with `+pf_ctrl=0`, not in the test list). Its simulated time grows with `PF_CTRL.DISTANCE` (about 190,000 cycles at the reset value of 112, 570,000 at 128) for a reason not found. Prefetch coverage falls from 97% to 49% between distances 112 and 96, so the reset value has about 16 lines of margin.
- The tag and NRU rows are read whenever a request waits at S0, also for requests that do not issue, which costs read power.
- With slow memory a port holds about 34 single-line read misses (its reorder-buffer lines plus two), not 64, before AR ready stays low until data returns, as the specification states (`make test-top_outstanding_limit`).
- A full-line allocating write miss is stashed in its own pipeline pass rather than through an MSHR.
- A tag parity error on a line's valid or partition bit can leave that partition's quota count one line off until reset.
- The scrubber runs only in cycles with no new request at the slice input, so unbroken traffic delays it. It keeps one visit in flight, so at `SCRUB_INTERVAL` 0 to 4 it visits every 2 to 5 cycles, not every interval, and a pass takes up to about twice the specification's bound (`top_scrub_under_miss`, a known failure).
- Partition, set-and-way and way-disable walks leave poison-table entries; only address-range invalidates clear them, as the specification states.
- A range operation steps through every line address at one per cycle, so a range much larger than the cache is slow, and a range line waiting for a fill holds later requests at that slice's input.
- The prefetch throttle is global, so a port streaming resident data prefetches at full rate while another port's prefetches allocate. Only adjacent lines confirm a stream.
- The per-partition counters keep a low part per counter in flops that is folded into a register file at least every 120 cycles; the bound is checked by an assertion in simulation only.
- Reads issue in AR order and W is not taken before its AW.
- `make formal` runs outside CI. The reorder buffer's write side is proved for every depth, its read side and mixed traffic only to 11 cycles at 2 IDs and 4 lines (`make formal-rob_order`). The MSHR hazard proof is bounded, depth 16 at four MSHRs and 17 at two (`make formal-mxl_mshr_hazard`); an unbounded run (abc pdr) does not close, progress of a whole MSHR is not proved, and a failed fill that becomes a write-through first occurs at step 18, beyond both depths. The merged-write lists have no proof of their own. The proofs use the bitwuzla engine, which the CI tool check does not yet require. Mutant M37 is shown equivalent (`make mutant-proof-M37`, k-induction) on the condition, checked by reading the slice and not proved, that the slice reads the walk's pass line only while a pass is open.
- The exclusive monitor's unit model was written with its RTL; the top-level exclusive tests come from the specification alone.
- Mutants M09 and M32 survive and are waived without a proof: by reading the RTL, the reset value M09 changes is never read, and the recency ranks M32 compares stay a permutation.
- No top-level test reads a 48-bit counter across a carry of bit 31 (the control testbench does), because no counter can be preset. The error-log bound of 32 cycles is checked for every kind except 4, poison table full (`make test-top_errlog_latency`).
- At layout sizes, the slice tests `replay_full_behind_ecc_retry` and `wbb_freed_at_w_accept` fail since the counts were cut (the first needs more read tags than a layout port has), and `victim_read_after_partial_write`, `write_pending_b_during_lookup`, `error_flood` and `error_log_two_bad_tags` fail with any layout counts, the last because it uses sets past 64. None of them is in the layout test list; all pass at full size.
- The harness checks the exact strobes of a write-through only in directed tests, and its random memory errors fail whole bursts, never one beat.
- The hardware does not check that the block is empty when the hash mode changes; the specification leaves that to software.
- `make coverage` has been run on the slice bench only (`make coverage COV_TOP=`: 97.2% of lines and 94.4% of branches of the files it elaborates). The coverage build of the top bench did not finish compiling (two generated files of about 10 MB each), so the whole-RTL figure against 90% is not measured. Line coverage counts procedural statements only, so modules of continuous assignments have no line figure. Cover point `cp_victim_after_write` is not written.
- A port that holds `b_ready` low accepts 33 to 36 write bursts, not 64 (`make test-top_write_ack_flood`). The specification bounds acceptance only while B is taken.
- The write-data slot check in the slice (`WdataPortLines` against the request buffers between the ingress and S0) is met exactly at the layout build's 8 lines, so one more request buffer on that path needs 16.
- A clean clone holds about 9 GB of builds and mutant copies after the CI run, and a full disk shows up as mutant rows that do not build. The two-core run (42 min 5 s) was timed beside a five-core run, not alone.
