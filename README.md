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
  |            |  48 MSHRs, 16-entry WBB, 48-entry write-pending table
  +-----+------+
        | two slices per memory port
  +-----v------+
  |mxl_mem_port| x4  reads first, writes drain by watermark and age
  +-----+------+
        v
   m_axi[0..3] (256-bit AXI4 manager)              pwr_down_o (per way group)
```

## Features

Every feature below is built.

- Four AXI4 subordinate ports: INCR, WRAP and FIXED bursts of every length and size, narrow and unaligned, 16 IDs, 64 bursts outstanding whatever the memory latency and whether R or B is taken, AR and AW queues of 64 bursts in a register file
- Slice hash (XOR fold or plain bits 8:6), partition from AxUSER, allocate hints from AxCACHE
- Reorder buffer per port: per-ID read order, interleaving at line boundaries, one B per burst in order per ID
- Crossbar with two-flit queues per port and slice, an output register toward each slice that an empty queue bypasses, credits and round-robin arbitration with aging
- Exclusive-access monitor, 16 reservations
- Slice pipeline with a registered source stage, hazard rules, replay queue, and an input queue in which requests of a free set and another port pass one held by the same-set interlock
- 1,024 sets by 16 ways per slice, NRU within the partition's way mask
- Quotas per partition and slice, set dueling between normal and low-priority insertion
- Data store with SECDED (266,256), read-modify-write, uncorrectable-error handling, poison table, scrubber visiting at the programmed interval with up to eight sets in flight, quota counts recounted by every scrub pass
- 48 MSHRs per slice with merging of reads and of any number of writes (a slice-wide store of 96 merged-write targets), stashing of full-line allocating writes, write-through of partial writes
- Write-back buffer, write-pending table, response queue per destination port
- Memory ports with read priority, watermarks and write age, separate read and write request channels from each slice, and W kept busy while writes drain
- Stream prefetcher, 16 streams per port
- Maintenance engine: clean, invalidate and clean-and-invalidate by range (a range larger than the cache runs as a walk), partition or set and way, way disable with power-down, and trim walks
- Registers, error log, interrupts, per-partition counters (hit, miss, eviction, prefetch, prefetch hit)
- A read of one data half in the same cycle as a write of the other (fills, stash write halves, a full half of the write behind the head op, and that op's last half beside a victim read)

## Using it

| command | what it does |
|---|---|
| `make ci` | the test command: `lint`, `test`, `elab`, `coverage`, `formal`, `mutants-check` and `mutants`, run side by side under one job server |
| `make lint` | Verilator `-Wall` and slang on the full and the layout builds |
| `make test` | unit, slice and top-level tests on seed 1 (`SEEDS`), with the target measurements, where the measured benches carry coverage counters and the runs leave their data in `build/dat` |
| `make regress` | every test on seeds 2 and 3 (`REGRESS_SEEDS`) with the plain top build, and the fill-race sweeps and dueling tests in full on seed 1 (outside CI) |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs the mutant table, `dv/mutants/mutants.tsv`, with each one-line fault applied to a copy of the tree and its test run to the first failure (`-jN` runs rows in parallel) |
| `make model` | Murphi ordering models of the slice (rumur, outside CI, about 9 minutes) |
| `make synth` | synthesis and timing on ASAP7: the full-size slice, its timing model, then the whole block with eight slices as that model (outside CI, 74 minutes on eight cores beside layouts), and `make synth-UNIT` takes one unit alone |
| `make synth-layout` | synthesis of the layout build with cells and flops per unit, and `make synth-layout-UNIT` takes one unit, or one part of the slice, at layout sizes |
| `make slice-shell` | regenerates `syn/mxl_slice_shell.sv`, the slice's stand-in for the block run, from the slice's ports, and `make lint` fails when it is out of date |
| `make io-paths-UNIT` | every path from an input to an output of a unit's last `make synth-layout-UNIT` netlist, failing if there is one (outside CI) |
| `make macro-inputs-UNIT` | every macro input pin of a unit's last `make synth-layout-UNIT` netlist that a flop does not drive through buffers alone, failing if there is one, and `make macro-inputs` takes every hard block's unit (outside CI) |
| `make pnr-BLOCK` | one hard block of the layout build (14 blocks, for example `pnr-mem_port`) placed and routed alone to its abstract, then signed off at both corners (outside CI) |
| `make pnr` | every block of the layout build, one after another, each signed off alone. A block whose flow stops lets the others run, and the sign-off table at the end fails on its missing report. `make pnr-top` then places the blocks and routes the top with the flow's `BLOCKS` (outside CI) |
| `make block-views` | regenerates the block tops and unit shells in `syn/blocks` from the elaborated layout build, and `make lint` fails when they are out of date |
| `make netlist-sim` | the layout build's synthesized netlist in Icarus from unknown state, through one top-level test (outside CI, synthesized first when the netlist is missing or older than the RTL), and `make test-netlist_tb_rtl` runs the same testbench on the RTL in Verilator |
| `make formal` | every SymbiYosys proof in `dv/formal`, one `make formal-NAME` each (in CI) |
| `make mutants-check` | fails when a mutant row's old text is not on its recorded file and line |
| `make coverage` | line, branch and cover-point coverage of the top, slice and unit benches against 90%, merged from seed 1 of the `make test` runs that it measures (in CI) |

`bash .ci/run` installs what the checks use and runs `make ci` with one job
per core. Sources are listed per build in `rtl/mxl_full.f` and
`rtl/mxl_layout.f`. The layout build (`+define+MXL_LAYOUT`), which `make pnr`
lays out unit by unit, has one ingress port, two 64 KB slices and one memory
port, with 8 MSHRs, 8 WBB entries, 8 write-pending entries, 4 replay entries,
8 reorder-buffer lines, 8 outstanding bursts, 8 write-data lines, 8 writes per
slice at the memory port, 4 prefetch streams and 4 exclusive reservations. It
keeps every array over 1 Kbit in RAM macros rather than flops.

The specification is `doc/interface.rst` and the microarchitecture
`doc/architecture.rst`. The test plan and the synthesis notes are in the same
folder, and software sees the block through `sw/mxl_regs.h`.

## Results

Every figure is of the current RTL. A row marked "not run on the current RTL"
keeps its target and must be run again. A missed target is also in the
known-issues list.

| target | requirement | measured | make target |
|---|---|---|---|
| Idle read hit, AR handshake to first R beat | at most 16 cycles | 14 cycles at best, 15 at worst, the same on seeds 1 to 8 | `make test-top_perf_latency`, with `TOP_MEASURE_SEEDS` for other seeds |
| Read hit that meets prefetches of its own stream, AR handshake to first R beat | none of its own (the 16-cycle target is for an idle hit) | 16 at worst on seeds 1 to 8 with 0 to 3 idle cycles before each read; 20 at worst on seeds 1 to 16 with none (`TOP_PLUSARGS=+read_gap=0`, 9 of the 16 runs failing the test's own 16-cycle check). Its line piece leaves the port at most two cycles later than an idle hit's | `make test-top_prefetch_demand_wait`, with `SEEDS` for other seeds |
| Hit bandwidth, four ports, 64-beat reads over 4 MB | at least 115 B/cycle | 127.4 B/cycle | `make test-top_perf_hit_bw` |
| Hit bandwidth, one port | at least 30 B/cycle | 31.8 B/cycle | `make test-top_perf_hit_bw_one` |
| Miss bandwidth, each memory port busy | at least 85% | 95.1% to 95.2% | `make test-top_perf_miss_bw` |
| Demand reads turned into hits by the prefetcher | at least 75% | 98.0% from the harness, 97.8% from the counters | `make test-top_perf_miss_bw` |
| Fitting-class hit rate beside a stream in one partition | at least 15 points above normal insertion (the specification's limit) | 99.0% under dueling against 66.7% with normal insertion | `make test-top_duel_fitting_stream` |
| The same with the prefetcher off | as above | 99.5% under dueling against 83.3% with normal insertion | `make test-top_duel_fitting_stream_pf_off` |
| Bursts held by one port, reads against slow memory, writes with B held, mixed, with exclusives | 64 | 64 in each case | `make test-top_outstanding_reads`, `_writes`, `_mixed`, `_exclusive` |
| Two ports reading a resident set while two stream allocating writes | no target | read 63.8, write 61.6, total 125.4 B/cycle | `make test-top_perf_mixed_rw` |
| Reads of one port from one slice (plain hash, 512-byte stride, resident lines) | at most 12.8 B/cycle (the specification's port-to-slice limit) | 10.6 B/cycle | `make test-top_perf_port_slice_rate` |
| Write-back rate, four ports streaming full-line allocating writes with a dirty victim per line, W beats per W-ready cycle of the worst memory port | at least 85% (the specification's rate) | 99.8% with W every cycle, 100.0% with W every other cycle, 100.0% with W off 512 of every 1,024 cycles | `make test-top_perf_write_bw` |
| The same run, bytes per cycle | no target | 126.9 in and 127.8 to memory with W every cycle, 62.5 and 64.0 with W every other cycle, 64.8 and 67.7 with W off 512 of every 1,024 cycles, 126.9 in on stashes without victims and on hits | `make test-top_perf_write_bw` |
| Memory-side write beats of one slice with W ready every other cycle, and two cycles in four | no target | 64 beats in 128 cycles in both, a beat in every ready cycle | `make test-slice_write_beats_alternate_ready`, `make test-slice_write_beats_paired_ready` |
| Slice non-macro cell area against its macro area | at most 20% | 7.4% (30,594 of 412,002 um2, before placement) | `make synth-slice` |
| Slice setup slack at 600 MHz, slow corner | 0 ps or more | +100.0 ps, register to register from the back end's decision register to the response queue's space count in 32 levels, inputs to registers +133.6 ps, `wdata_i` to `wdata_ready_o` +225.6 ps, 225,927 cells | `make synth-slice` |
| Whole 8 MB block with the slices as their timing model, setup slack | 0 ps or more | missed, -0.6 ps, from the crossbar's write-data hold flag to the slice's `wdata_i` (14 levels in the crossbar, 898.6 ps of setup at that pin in the slice model), worst ingress path +150.8 ps, inputs to registers +271.0 ps, 749,011 cells | `make synth` |
| Crossbar at full size, setup slack | 0 ps or more | +240.9 ps, register to register +755.7 ps, 262,759 cells | `make synth-xbar` |
| Ingress with reorder buffer and 64-burst queues, setup slack | 0 ps or more | +73.9 ps, register to register +257.5 ps, 48,990 cells, and +100.7 ps mapped module by module (`SYNTH_HIERARCHICAL=1`) | `make synth-ingress` |
| Reorder buffer alone, setup slack | 0 ps or more | +280.8 ps, 32,119 cells | `make synth-rob` |
| Memory port, setup slack | 0 ps or more | +383.9 ps, 42,367 cells | `make synth-mem_port` |
| Control with counters, setup slack | 0 ps or more | +381.2 ps, register to register +761.7 ps, 22,423 cells | `make synth-ctrl` |
| Exclusive monitor, setup slack | 0 ps or more | +370.1 ps, 35,747 cells | `make synth-excl` |
| Prefetcher, setup slack | 0 ps or more | +58.7 ps, register to register +411.2 ps, 10,253 cells | `make synth-prefetch` |
| Layout build synthesized flat | no limit (layout goes by blocks) | not run on the current RTL | `make synth-layout` |
| Hard blocks at layout sizes, routed and signed off: error-record merger, exclusive monitor, maintenance engine, prefetcher, memory port, control, crossbar | no DRC, no unrouted net, no negative setup, hold, recovery or removal slack at WC and BC | all met, 0 unrouted nets and 0 DRC each. Worst setup +104.2 ps (crossbar, WC), worst hold +15.0 ps (control, BC), worst reset recovery +215.2 ps (control, WC), worst reset removal +42.6 ps (crossbar, WC). Per-block figures are in the synthesis notes | `make pnr-err_log`, `pnr-excl`, `pnr-maint`, `pnr-prefetch`, `pnr-mem_port`, `pnr-ctrl`, `pnr-xbar` |
| Back end of slice 1, signed off before the clock pin rule and not laid out again since | as above | met on the current RTL: setup +28.4 ps (WC), hold +23.4 ps (BC) | `make pnr-back1` |
| Intake hard block | as above | not signed off: setup +34.6 ps (WC) and hold met after global routing, with 2,120 hold buffers in clock-tree synthesis, detailed routing stopped in its second pass after a first that left 9,193 violations | `make pnr-intake` |
| Data-side hard block | as above | not signed off. Hold met after global routing with 1,792 buffers, setup -6.0 ps at WC there (SECDED check to a row command register of the other half), detailed routing not finished | `make pnr-data` |
| Ingress | as above | not signed off: setup +79.2 ps (WC) and hold met after global routing with 2,108 hold buffers, detailed routing stopped in its second pass with 7,336 violations left by the first | `make pnr-ingress` |
| Miss side | as above | not signed off: slice 0 setup +7.0 ps (WC) and hold met after global routing, detailed routing not run; slice 1 not run | `make pnr-miss0`, `pnr-miss1` |
| Back end of slice 0 | as above | not run on the current RTL | `make pnr-back0` |
| Top with the blocks placed | as above | not run | `make pnr-top` |
| Layout netlist, one top-level test from unknown state in Icarus | passes, every control output known after reset | not run on the current RTL | `make netlist-sim` |
| Line and branch coverage of the whole RTL, top, slice and unit benches | 90% each, every cover point hit | 99.8% of lines (2,120 of 2,124) and 99.6% of branches (1,392 of 1,398) from 267 runs, every cover point of the test plan hit | `make coverage` |
| CI run on a clean clone, empty HOME | aim at 30 minutes on eight cores | 44 min 29 s on eight cores shared with two layouts and a synthesis run, every check passed, CPU time not measured | `bash .ci/run` |
| CI run on a clean clone, two cores | under 80 minutes | not measured | `taskset -c 6,7 bash .ci/run` |

The synthesis figures are from OpenROAD-flow-scripts on ASAP7 before
placement, with 500 ps input and output budgets on every port of a unit
synthesized alone. `make synth` synthesizes the slice once, extracts its
timing model with OpenSTA, and then times the top with every other unit in
place and the eight slice instances as that model. The hard blocks are laid
out from the one configuration and SDC, with separate minimum and maximum
delays on every port and the clock at 600 MHz. The synthesis notes
(`doc/synthesis.rst`) give the flow and the constraints.

## Known issues

- `make pnr` fails. On the current RTL and constraints seven of the fourteen hard blocks sign off (error-record merger, exclusive monitor, maintenance engine, prefetcher, memory port, control, crossbar). The back end of slice 1 signed off before the clock pin rule and has not been laid out again. The data side misses setup by 6.0 ps at WC after global routing (SECDED check through the head op's kill into the other half's row command register), and its detailed routing did not finish within the machine's memory. The intake (+34.6 ps), the ingress (+79.2 ps) and the miss side of slice 0 (+7.0 ps) meet setup and hold after global routing, but their detailed routing did not finish or was not run. The miss side of slice 1 and the back end of slice 0 have not been run on the current RTL, and the top (`make pnr-top`) has not been run.
- `make pnr` has not been run as a whole, so its duration is not measured. Its blocks run one after another, because the detailed router holds 250 to 500 KB per cell (11 GB for the ingress, 15 GB for the data side) and one router of that size fills most of a 23 GB machine.
- `make synth` misses 600 MHz by 0.6 ps in the whole block, on the write data from the crossbar's hold flag into a slice's `wdata_i` (14 levels in the crossbar meet 898.6 ps of setup at that pin in the slice model).
- The back end of slice 1 signs off with little setup margin (+28.4 ps at WC in `make pnr-back1`, from the lookup register to the walk operation register, and +40.0 ps from the decision register to `op_o`), against +325.1 ps register to register and +509.5 ps register to output before placement (`make synth-layout-back`).
- `make macro-inputs-intake` fails, because the tag macros take their 1,088-bit write row from a register of the back-end block. Moving it into the intake needs the row a cycle earlier from S4, or a later tag write that the same-set interlock would have to cover.
- The minimum input delay at hard-block ports is 200 ps, because at 40 ps clock-tree synthesis stopped at the resizer's buffer limit. It is optimistic at the fast corner, so hold between blocks is checked only in `make pnr-top`, which has not been run. It is also shorter than the slow-corner clock trees of the larger blocks (up to about 280 ps in the intake), so their registered inputs take hold buffers (2,108 in the ingress).
- The slice has a path from `wdata_i` to `wdata_ready_o` (+225.6 ps in 12 levels, `make synth-slice`), which in the block runs from the crossbar's write-data grant through the slice and back.
- A read hit that meets prefetches of its own stream can take 20 cycles: two at the ingress behind them, and up to four in its slice when a prefetch of its own set is taken just ahead of it and the same-set interlock holds the set (one when a prefetch's allocation writes the tags in the cycle of its lookup). No test or proof bounds it. `make test-top_prefetch_demand_wait` checks 16 cycles and passes on seeds 1 to 8 with its default gaps; with `TOP_PLUSARGS=+read_gap=0`, which the CI run does not use, it fails that check on 9 of seeds 1 to 16.
- A demand piece can lose up to four cycles to a prefetch's credit when another demand piece of its port takes its slice's other credit while it waits (review case P3). The specification states that bound, and no test builds the case.
- A prefetch that left its port before a scope-all invalidate's hold must reach its slice's lookup before the walk ends, which rests on the input queue's progress and was reasoned, not tested, for a full slice input queue.
- The CI run's CPU time and its time on two cores were not measured, so its two-core budget of 80 minutes is not shown to be met. On eight cores, beside two layouts and a synthesis run, it took 44 min 29 s.
- `make regress` has not been run on the current revision.
- A clean clone holds about 9 GB of builds and mutant copies after the CI run, and a full disk shows up as mutant rows that do not build.
- The proofs need bitwuzla, which no Debian or PyPI package provides, so `.ci/run` fails on a machine without it.
- The reorder buffer's read side is proved only to 11 cycles, short of its longest path of about 28 at its size (`make formal-rob_order`), because the induction step with the read-side invariants (task `induct`, not a default task) did not finish in sby's 1,800 s limit.
- The MSHR hazard properties are proved unbounded only at two MSHRs (task `induct2`), and at four they are bounded at depth 16, short of the failed fill that becomes a write-through at step 18 (`make formal-mxl_mshr_hazard`).
- The progress of an MSHR after its fill is checked only in simulation (a 4,096-cycle bound), because abc pdr left the progress task undecided after 300 s.
- The input queue's progress proof assumes that no set is held for more than two cycles in a row, while the same-set interlock holds a set for up to four cycles after a take, so its bound of 57 cycles is one of the proof harness (review case A2, `make formal-slice_inq`).
- `top_mem_read_beside_write_backs` fails on seeds 1 to 3, because read misses wait in the slice behind writes that wait for write-back entries and reach `ar_valid` later than the specification's 32 + 4N after their AR handshake.
- `top_review_read_behind_write`, `top_review_read_behind_full_wbb` and `top_review_read_mshrs_busy` fail on seeds 1 to 3. The specification now excepts these reads from the read-miss bound but states no bound of its own for them beyond the write age (review cases M1 to M3).
- `top_mem_read_full_write_queue` sends 34 to 38 write-throughs, which no longer fill a slice's write queue at the memory port (48 entries), so it checks reads beside a partly full queue.
- In the layout build a memory port holds 8 writes per slice, too few for the write-back rate against a 160-cycle memory (about 19% of W-ready cycles), so its memory-port check of the rate uses a 16-cycle memory.
- Prefetch coverage falls from 97% to 49% between distances 112 and 96, so the reset distance of 112 has about 16 lines of margin.
- The dueling test's simulated time grows with `PF_CTRL.DISTANCE` (about 190,000 cycles at 112, 570,000 at 128) for a reason not found.
- The prefetch throttle is global, so a port streaming resident data prefetches at full rate while another port's prefetches allocate.
- The exclusive monitor's unit model was written with its RTL. The top-level exclusive tests come from the specification alone.
- No top-level test reads a 48-bit counter across a carry of bit 31, because no counter can be preset. The control testbench does.
- The error-log bound of 32 cycles is not checked for kind 4 (poison table full), because a kind 4 comes from the same eviction as a kind 2 and the bound is stated only for an error with no other waiting in its slice.
- Six slice tests fail at layout sizes and are not in the layout test list, though all pass at full size. `replay_full_behind_ecc_retry` and `wbb_freed_at_w_accept` fail because the counts were cut, and `victim_read_after_partial_write`, `write_pending_b_during_lookup`, `error_flood` and `error_log_two_bad_tags` fail with any layout counts (the last uses sets past 64).
- The harness checks the exact strobes of a write-through only in directed tests, and its random memory errors fail whole bursts, never one beat.
- This revision is not a release. It lacks every hard block signed off (`make pnr`), the whole block meeting 600 MHz in `make synth`, CI shown within its two-core budget, and it has the failing tests above.
