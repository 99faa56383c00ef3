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
  |            |  input queue, S0..S4 tag pipeline, replay queue, tags and NRU,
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
| Slice pipeline with a registered source stage, hazard rules, replay queue, and an input queue in which requests of a free set and another port pass one held by the same-set interlock; 1,024 sets by 16 ways per slice, NRU within the partition's way mask | built |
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
| `make ci` | the test command: `lint`, `test`, `elab`, `coverage`, `formal`, `mutants-check` and `mutants`, run side by side under one job server |
| `make lint` | Verilator `-Wall` and slang on the full and the layout builds |
| `make test` | unit, slice and top-level tests on fixed seeds, with the target measurements; the measured benches carry coverage counters, and the runs leave their data in `build/dat` |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs the mutant table, `dv/mutants/mutants.tsv` (deliberate test bugs applied to copies); each row builds its bench in a copy and runs its test to the first failure, and `-jN` runs rows in parallel |
| `make model` | Murphi ordering models of the slice (rumur; outside CI, about 9 minutes) |
| `make synth` | synthesis and timing on ASAP7: the full-size slice, its timing model, then the whole block with eight slices as that model (outside CI, about 50 minutes); `make synth-UNIT` takes one unit alone |
| `make synth-layout` | synthesis of the layout build with cells and flops per unit; `make synth-layout-UNIT` takes one unit, or one part of the slice, at layout sizes |
| `make slice-shell` | regenerates `syn/mxl_slice_shell.sv`, the slice's stand-in for the block run, from the slice's ports; `make lint` fails when it is out of date |
| `make io-paths-UNIT` | every path from an input to an output of a unit's last `make synth-layout-UNIT` netlist, failing if there is one (outside CI) |
| `make macro-inputs-UNIT` | every macro input pin of a unit's last `make synth-layout-UNIT` netlist that a flop does not drive through buffers alone, failing if there is one; `make macro-inputs` takes every hard block's unit (outside CI) |
| `make pnr-BLOCK` | one hard block of the layout build (14 blocks, for example `pnr-mem_port`) placed and routed alone to its abstract, then signed off at both corners (outside CI) |
| `make pnr` | every block of the layout build, each signed off alone; `make pnr-top` then places the blocks and routes the top with the flow's `BLOCKS` (outside CI) |
| `make block-views` | regenerates the block tops and unit shells in `syn/blocks` from the elaborated layout build; `make lint` fails when they are out of date |
| `make netlist-sim` | the layout build's synthesized netlist in Icarus from unknown state, through one top-level test (outside CI; synthesizes first when the netlist is missing or older than the RTL); `make test-netlist_tb_rtl` runs the same testbench on the RTL in Verilator |
| `make formal` | every SymbiYosys proof in `dv/formal`, one `make formal-NAME` each (in CI) |
| `make mutants-check` | fails when a mutant row's old text is not on its recorded file and line |
| `make coverage` | line, branch and cover-point coverage of the top, slice and unit benches against 90%, merged from seed 1 of the `make test` runs that it measures (in CI) |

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
| Idle read hit, AR handshake to first R beat | at most 16 cycles | 14 cycles at best, 16 at worst (a read that meets prefetches of its stream; 14 with the prefetcher off), the same on seeds 1 to 20 | `make test-top_perf_latency`, with `TOP_MEASURE_SEEDS` for the other seeds |
| Hit bandwidth, four ports, 64-beat reads over 4 MB | at least 115 B/cycle | 127.4 B/cycle | `make test-top_perf_hit_bw` |
| Hit bandwidth, one port | at least 30 B/cycle | 31.8 B/cycle | `make test-top_perf_hit_bw_one` |
| Miss bandwidth, each memory port busy | at least 85% | 95.5% to 95.6% | `make test-top_perf_miss_bw` |
| Demand reads turned into hits by the prefetcher | at least 75% | 97.8% from the counters and from the harness | `make test-top_perf_miss_bw` |
| Fitting-class hit rate beside a stream in one partition | at least 15 points above normal insertion (the specification's limit) | 99.0% under dueling against 66.7% with normal insertion (seeds 1 to 3) | `make test-top_duel_fitting_stream` |
| The same with the prefetcher off | as above | 99.5% under dueling against 83.3% with normal insertion (seeds 1 to 3) | `make test-top_duel_fitting_stream_pf_off` |
| Bursts held by one port, reads against slow memory, writes with B held, mixed, with exclusives | 64 | 64 in each case, seeds 1 to 3 | `make test-top_outstanding_reads`, `_writes`, `_mixed`, `_exclusive` |
| Two ports reading a resident set while two stream allocating writes | no target | read 63.8, write 61.6, total 125.4 B/cycle | `make test-top_perf_mixed_rw` |
| Reads of one port from one slice (plain hash, 512-byte stride, resident lines) | at most 12.8 B/cycle (the specification's port-to-slice limit) | 10.6 B/cycle | `make test-top_perf_port_slice_rate` |
| Four ports streaming full-line allocating writes, a dirty victim per line | no target | 62.4 B/cycle in, 64.0 B/cycle to memory with W every cycle and with W every other cycle; 31.5 and 32.6 with W off 512 of every 1,024 cycles; 127.0 B/cycle in on stashes without victims and on hits | `make test-top_perf_write_bw` |
| Memory-side write beats of one slice with W ready every other cycle | no target | 64 beats in 128 cycles, a beat in every ready cycle (0.125 per cycle before the beat queue kept its refused head) | `make test-slice_write_beats_alternate_ready` |
| Slice non-macro cell area against its macro area | at most 20% | 7.0% (29,003 of 412,002 um2, before placement) | `make synth-slice` |
| Slice setup slack at 600 MHz, slow corner | 0 ps or more | +35.8 ps, from `req_i` under the 500 ps input budget through the input queue's bypass into the queue's head register in 26 levels; register to register +228.2 ps; 216,047 cells | `make synth-slice` |
| Whole 8 MB block with the slices as their timing model, setup slack | 0 ps or more | -45.3 ps on revision 4299fee, from the crossbar's output register into the slice's `req_valid_i` (missed); not run again | `make synth` |
| Crossbar at full size | fits the slice's cell budget | 263,416 cells, +226.1 ps | `make synth-xbar` |
| Control with counters, setup slack | 0 ps or more | +281.5 ps, 22,119 cells (an earlier revision) | `make synth-ctrl` |
| Prefetcher, setup slack | 0 ps or more | +50.8 ps, 10,341 cells; register to register +424.9 ps | `make synth-prefetch` |
| Ingress with reorder buffer and 64-burst queues, setup slack | 0 ps or more | +16.5 ps, 48,376 cells; register to register +158.7 ps | `make synth-ingress` |
| Reorder buffer alone, setup slack | 0 ps or more | +240.7 ps, 32,801 cells | `make synth-rob` |
| Memory port, exclusive monitor, setup slack | 0 ps or more | +430.9 ps, +370.1 ps (an earlier revision) | `make synth-mem_port`, `synth-excl` |
| Layout build synthesized flat | no limit (layout goes by blocks) | 256,375 cells and 247 macros | `make synth-layout` |
| Memory port hard block at layout sizes, routed | no DRC, no unrouted net, no negative setup or hold slack at WC and BC | 13,934 cells, 1,961 um2 of cells on a 69.4 um square die; setup +392.4 ps (WC), +590.9 ps (BC); hold +56.7 ps (WC), +45.4 ps (BC); 0 unrouted nets, 0 DRC (before its request ready was registered) | `make pnr-mem_port` |
| Control hard block at layout sizes, routed | as above | 18,487 cells, 2,464 um2 of cells and one register-file macro on an 80.9 um square die; setup +393.6 ps (WC), +797.7 ps (BC); hold +41.8 ps (WC), +1.0 ps (BC); 0 unrouted nets, 0 DRC (revision a17d972, before the counter store took registered commands) | `make pnr-ctrl` |
| Error-record merger hard block at layout sizes, routed | as above | 3,729 cells, 498 um2 of cells on a 36.2 um square die; setup +497.2 ps (WC), +867.4 ps (BC); hold +93.8 ps (WC), +41.6 ps (BC); 0 unrouted nets, 0 DRC | `make pnr-err_log` |
| Exclusive monitor hard block at layout sizes, routed | as above | 2,628 cells, 418 um2 of cells on a 34.1 um square die; setup +717.4 ps (WC), +1,026.0 ps (BC); hold +96.7 ps (WC), +44.3 ps (BC); 0 unrouted nets, 0 DRC | `make pnr-excl` |
| Maintenance engine hard block at layout sizes, routed | as above | 3,194 cells, 338 um2 of cells on a 29.0 um square die; setup +379.3 ps (WC), +805.4 ps (BC); hold +86.4 ps (WC), +39.1 ps (BC); 0 unrouted nets, 0 DRC | `make pnr-maint` |
| Prefetcher hard block at layout sizes, routed | as above | 3,820 cells, 513 um2 of cells on a 37.0 um square die; setup +435.0 ps (WC), +836.7 ps (BC); hold +72.7 ps (WC), +31.4 ps (BC); 0 unrouted nets, 0 DRC | `make pnr-prefetch` |
| The other eight hard blocks and the top | as above | not run | `make pnr`, `make pnr-top` |
| Layout netlist, one top-level test from unknown state in Icarus | passes, every control output known after reset | passes: 1,171 cycles, 174 bursts, 199 R beats and 79 B checked, control outputs known in every cycle, with the register-file macros taking registered commands | `make netlist-sim` |
| Line and branch coverage of the whole RTL, top, slice and unit benches | 90% each, every cover point hit | 99.8% of lines (2,098 of 2,102) and 99.6% of branches (1,366 of 1,372) from 251 runs, every cover point of the test plan hit; `mxl_nru.sv` is under 90% of its branches alone (16 of 18) | `make coverage` |
| CI run on a clean clone, eight cores | aim at 30 minutes | 77 min 22 s on the integrated revision with `make coverage`, 418 CPU-minutes, on a machine that also ran a layout and a slice synthesis; every check passed except the coverage report, whose one unhit event (a clean by set and way) the set-and-way test now covers (its runs and the report were repeated in that build, not the whole run) | `bash .ci/run` |
| CI run on a clean clone, two cores | under 80 minutes | not measured: the run of this revision on two cores was stopped at the deadline after 91 minutes, on a machine at a load of about 27, with the two top builds (30.9 and 32.0 CPU-minutes), the slice bench, lint, elab and part of the proofs done (missed, see the known issues) | `taskset -c 6,7 bash .ci/run` |

The synthesis figures are from OpenROAD-flow-scripts on ASAP7 before
placement, with 500 ps input and output budgets on every port of a unit
synthesized alone (`doc/synthesis.rst`). `make synth` synthesizes the slice
once, extracts its timing model with OpenSTA, and then synthesizes and times
the top with every other unit in place and the eight slice instances as that
model, keeping the hierarchy through synthesis so that each unit is mapped on
its own. The hard blocks are laid out from the one configuration and SDC,
with separate minimum and maximum delays on every port and the clock at
600 MHz (`doc/synthesis.rst`).

## Known issues

- The slice meets 600 MHz before placement with a thin margin. `make synth-slice` gives +35.8 ps with register to register +228.2 ps on the integrated revision (+41.6 ps and +204.6 ps with the query change alone), on paths from `req_i` under the 500 ps input budget through the input queue's bypass and S0 into the queue's head register. Earlier revisions gave between -178.8 ps and -115.9 ps on the same stage, and the figure moves by tens of picoseconds with small RTL changes. Register to register now clears the aim of 167 ps, the input-queue path does not, and `make synth` was not run on this revision.
- `make pnr` has laid out six of the layout build's 14 hard blocks: the memory port (`make pnr-mem_port`, before its request ready was registered), the control unit, the error-record merger, the exclusive monitor, the maintenance engine and the prefetcher (`make pnr-ctrl`, `pnr-err_log`, `pnr-excl`, `pnr-maint`, `pnr-prefetch`, each signed off at both corners, see the results table). The other blocks and the top assembly (`make pnr-top`) have not been run, and no block has been laid out since the pipeline was split into its intake and back end. The pipeline's back end keeps paths from an input to an output: the MSHR view reaches the S4 outputs and the S4 decisions sent to the intake (worst +133.6 ps, `make io-paths-back`), because the view is registered in the miss block with the fill beat of its cycle folded in. The intake and the data side have none (`make io-paths-intake`, `make io-paths-data`), but the data side's error record misses the output budget by 5.9 ps from the data macros through the SECDED check (`make synth-layout-data` on the integrated revision; -45.6 ps with the query change alone and -26.8 ps before it). Registering the record at the block edge would delay kinds 0 to 2 and 5 by a cycle against the pipeline's own records, so it waits for the same register on every source of a slice, which would also settle review case H1. The MSHR fields read only by index and the quota counts and dueling selectors stay in flops, because at every size they are under the RAM wrappers' flop limit, so a wrapper would build the same flops (`doc/synthesis.rst`).
- The tag macros sit in the pipeline's intake block and take their 1,088-bit write row from the back end's register through the block ports, so `make macro-inputs-intake` fails on their write-data pins (a flop of another block, with the top's wire between them). Every other macro input of the layout build's units comes from a flop of its own block (`make macro-inputs-UNIT` on the integrated revision, and on the units before the split). Moving the row register into the intake needs the row a cycle earlier from S4 or a later tag write, which the same-set interlock would then have to cover.
- A prefetch that waits in the ingress for its slice's credit is followed at once by the next one, because the prefetcher counts its 32-cycle gap under a zero usefulness balance from its own handshake with the ingress. A port can then send two prefetches in two cycles while throttled (found by reading the RTL, not run).
- The minimum input delay at hard-block ports is 200 ps. At 40 ps, clock-tree synthesis of the memory port block stopped at the resizer's buffer limit while fixing hold. The value is optimistic at the fast corner, so hold between blocks must be checked in `make pnr-top`.
- The whole block misses 600 MHz by 45.3 ps in `make synth` on revision 4299fee, from the crossbar's request output register into the slice's `req_valid_i`, whose timing model carries the slice's own path to its tag macros. It was not run again on this revision. The reorder buffer alone now has +240.7 ps (`make synth-rob`). The slice model hides the slice's own register-to-register failures from the block run.
- `make synth` times the block with the slice as a slow-corner timing model, so hold between units is not checked before layout. Every `make synth` synthesizes the slice again.
- The ingress meets 600 MHz with +16.5 ps, on the AR input into the splitter's address register under the 500 ps input budget (`make synth-ingress`), so it has little margin before placement.
- A read-modify-write half never issues beside another access, and a write behind a head write is not paired, because the data store takes one write per cycle. `make test-top_perf_mixed_rw` did not move with the wider pairing, because that test has no partial writes and uses the data store at about half its rate.
- A slice whose per-port response queue is fully booked holds its data-store queue until that port's credits return, because write acknowledgements share the queue (review case X2). Nothing bounds how many acknowledgements one port can have waiting, so a separate store would only move the stall.
- A write that finds the slice's merged-write store nearly full (under two of its 96 entries free) waits in the replay queue for its fill, then hits. The store keeps each write's whole response target, about 14 bits where 9 would do. The merged writes of one MSHR are acknowledged one per cycle, so the MSHR is freed that many cycles after its fill.
- Under set dueling a prefetch fill is low priority outside the normal leader sets. The selector now starts 64 above its switch point, so follower sets begin with low-priority insertion until the low leaders show an excess of misses. The dueling run's simulated time grows with `PF_CTRL.DISTANCE` (about 190,000 cycles at the reset value of 112, 570,000 at 128) for a reason not found. Prefetch coverage falls from 97% to 49% between distances 112 and 96, so the reset value has about 16 lines of margin.
- A full-line allocating write miss is stashed in its own pipeline pass rather than through an MSHR.
- A tag parity error leaves its partition's quota count one line high, never low, until the end of the next complete scrub pass, or until reset with the scrubber off.
- At `SCRUB_INTERVAL` 1 a slice holding many lines visits below one per cycle, because each line visited takes two data-store reads. At most two visits are owed, and one that falls due while two are owed is not made.
- Partition, set-and-way and way-disable walks leave poison-table entries. Address-range invalidates clear them, whether they step line by line or run as a walk.
- A range of up to 131,072 lines (2,048 in the layout build) still steps one line address per cycle, and a range line waiting for a fill holds later requests to its line at that slice's input, while requests of other sets and ports pass them in the input queue. Larger ranges run as a walk of every set.
- The prefetch throttle is global, so a port streaming resident data prefetches at full rate while another port's prefetches allocate. Only adjacent lines confirm a stream.
- The per-partition counters keep a low part per counter in flops that is folded into a register file at least every 120 cycles; the bound is checked by an assertion in simulation only.
- Reads issue in AR order and W is not taken before its AW.
- The reorder buffer's write side is proved for every depth (k-induction). Its read side is bounded at 11 cycles at 2 IDs and 4 lines, short of its longest path of about 28 cycles at that size, because each step past 11 costs minutes and abc pdr did not close in 25 minutes (`make formal-rob_order`).
- The MSHR hazard proof is bounded, depth 16 at four MSHRs and 17 at two (`make formal-mxl_mshr_hazard`). A failed fill that becomes a write-through first occurs at step 18, beyond both depths (each step costs about three times the one before), and the progress of an MSHR that has its fill is checked only in simulation (a 4,096-cycle bound in the slice and top tests), not proved. The merged-write lists are proved unbounded (`make formal-mxl_mshr_wlist`).
- The proofs need bitwuzla, which no Debian or PyPI package provides, so `.ci/run` fails on a machine without it.
- Mutants M09, M32 and M37 survive their tests and are proved equivalent at small configurations (`make mutant-proof-M09`, `-M32`, `-M37`) with SymbiYosys miters, because eqy left the recency-rank partition undecided. No mutant is waived.
- The exclusive monitor's unit model was written with its RTL; the top-level exclusive tests come from the specification alone.
- No top-level test reads a 48-bit counter across a carry of bit 31 (the control testbench does), because no counter can be preset. The error-log bound of 32 cycles is checked for every kind except 4, poison table full (`make test-top_errlog_latency`), because a kind 4 comes from the same eviction as a kind 2 and the bound is stated only for an error with no other waiting in its slice.
- At layout sizes, the slice tests `replay_full_behind_ecc_retry` and `wbb_freed_at_w_accept` fail since the counts were cut (the first needs more read tags than a layout port has), and `victim_read_after_partial_write`, `write_pending_b_during_lookup`, `error_flood` and `error_log_two_bad_tags` fail with any layout counts, the last because it uses sets past 64. None of them is in the layout test list; all pass at full size.
- The harness checks the exact strobes of a write-through only in directed tests, and its random memory errors fail whole bursts, never one beat.
- The hardware does not check that the block is empty when the hash mode changes; the specification leaves that to software.
- `make coverage` (the whole RTL with the top bench) runs in `make ci` and takes its data from the runs of `make test`. Its report passed only after the set-and-way test gained a clean by set and way, rerun on that revision's build rather than in a fresh CI run. `mxl_nru.sv` has 16 of 18 branches. The one-entry input skid is elaborated only by the layout build and is not measured.
- Continuous-assignment-only files (`mxl_ram_1r1w_macro`, `mxl_ram_sp_macro`, `mxl_rst_sync`, `mxl_secded_enc`, `mxl_slice`, `mxl_slice_data`) are not counted by the coverage report, because toggle and expression coverage are not built.
- The maintenance, trim and way-disable top tests (apart from `top_maint_range_large` and `top_trim_shrink`), the two write-acknowledgement floods and `top_write_starvation` run the same traffic on every seed. The other directed top tests draw ports, IDs, slices, sets, offsets and flipped bits from the seed, and the `perf_*` measurements keep fixed traffic.
- The layout netlist runs in Icarus from unknown flop state, but the macro models start with random contents. The same testbench runs on the RTL in Verilator (`make test-netlist_tb_rtl`), because Icarus cannot read the package's named assignment patterns.
- A stream of full-line writes that each evict a dirty line runs at 62.4 B/cycle into the block, because every memory port passes at most one W beat in two cycles (16 B/cycle) even when memory takes W in every cycle (`make test-top_perf_write_bw`, and the same figures with the bench's `+mem_latency=20`). No target covers write bandwidth.
- The write-data slot check in the slice (`WdataPortLines` against the request buffers between the ingress and S0) is met exactly at the layout build's 8 lines, which is why its slices keep the one-entry skid. The full build's input queue of eight takes 15 of its 16 lines.
- The CI run is over its two-core budget, and over the eight-core aim. The integrated revision used 418 CPU-minutes (77 minutes on eight cores beside a layout and a synthesis), about three and a half hours on two cores, which is also past the 120-minute limit of a landing run. The top-level runs take most of it: about 170 checks on three seeds, seed 1 on the coverage build at about 1.8 times the plain run time, and the fill-race sweeps at up to 444 s a run. A maintenance mutant's top bench costs 2.3 CPU-minutes, because its copy reuses the cached objects.
- A clean clone holds about 9 GB of builds and mutant copies after the CI run, and a full disk shows up as mutant rows that do not build.
- The idle read hit measures 14 cycles at best and 16 at worst (`make test-top_perf_latency`), so it meets its 16 cycles with no margin. With the prefetcher off every read takes 14. Seeds 1 to 20 give the same latency for every read, because the seed draws only the data of this test, and memory latencies of 145 to 176 cycles (`TOP_PLUSARGS=+mem_latency=N`), which move the prefetches against the reads, also give 16 at worst. A read that meets prefetches of its own stream waits behind them, for at most two cycles at the ingress.
- The slice's input queue has no aging. A head that gives way to younger requests of other sets and ports can be passed again whenever its set is held, and the formal progress bound (13 cycles, `make formal-slice_inq`) holds only when a set is held for at most two cycles at a time. With one quiet cycle between holds the proof finds a request waiting 29 cycles.
- The miss side's error records (kinds 6 to 8) reach the merger a cycle after their event, so a memory error and a pipeline error detected one cycle apart can be logged in swapped order (review case H1).
- The memory port's ready to a slice comes from both of its queues, so a slice with a full write queue sends no read miss until the writes drain (review case H3). The layout build reaches that with its reset watermarks.
- The slice's error merger keeps no queue. Records of one cycle beyond the first are owed by kind with the fields of the latest, so under bursts a record can carry a later error of its kind, as the specification now allows.
- The memory-side beat queue reads a beat again when a read lands on it while the port still holds the beat queue's waiting entry, which costs three cycles. Only a W ready in every other cycle is measured, and there the queue sends a beat in every ready cycle (`make test-slice_write_beats_alternate_ready`).
- The pipeline takes the maintenance pass, the MSHR completion and the data-store room from its own registers, so each maintenance pass and completion pass costs one more cycle and back-to-back completions leave a gap. No bench measures either rate.
- A fill the data side was not offered in the previous cycle is taken at once only when nothing could block any fill, otherwise a cycle later, because the fill ready comes from registers.
- The ingress ports open one cycle after `STATUS.INIT_DONE`, because the ingress registers its enable.
