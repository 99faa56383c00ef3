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
| Four AXI4 subordinate ports: INCR, WRAP and FIXED bursts of every length and size, narrow and unaligned, 16 IDs, 64 bursts outstanding | built |
| Slice hash (XOR fold or plain bits 8:6), partition from AxUSER, allocate hints from AxCACHE | built |
| Reorder buffer per port: per-ID read order, interleaving at line boundaries, one B per burst in order per ID | built |
| Crossbar with two-flit queues per port and slice, credits and round-robin arbitration with aging | built |
| Exclusive-access monitor, 16 reservations | built |
| Slice pipeline with hazard rules and replay queue, 1,024 sets by 16 ways per slice, NRU within the partition's way mask | built |
| Quotas per partition and slice, set dueling between normal and low-priority insertion | built |
| Data store with SECDED (266,256), read-modify-write, uncorrectable-error handling, poison table, scrubber | built |
| 48 MSHRs per slice with merging of reads and up to four writes, stashing of full-line allocating writes, write-through of partial writes | built |
| Write-back buffer, write-pending table, response queue per destination port | built |
| Memory ports with read priority, watermarks and write age | built |
| Stream prefetcher, 16 streams per port | built |
| Maintenance engine: clean, invalidate and clean-and-invalidate by range, partition or set and way; way disable with power-down; trim walks | built |
| Registers, error log, interrupts, per-partition counters (hit, miss, eviction, prefetch, prefetch hit) | built |
| A read of one data half in the same cycle as a write of the other | not built |

Each register's build state is given in `doc/interface.rst`.

## Using it

| command | what it does |
|---|---|
| `make ci` | the test command: `lint`, `test`, `elab` and `mutants`, run side by side under one job server |
| `make lint` | Verilator `-Wall` and slang on the full and the layout builds |
| `make test` | unit, slice and top-level tests on fixed seeds, with the target measurements |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | runs the mutant table, `dv/mutants/mutants.tsv` (deliberate test bugs applied to copies); each row builds its bench in a copy and runs its test to the first failure, and `-jN` runs rows in parallel |
| `make model` | Murphi ordering models of the slice (rumur; outside CI, about 9 minutes) |
| `make synth` | synthesis and timing on ASAP7: the full-size slice, its timing model, then the whole block with eight slices as that model (outside CI); `make synth-UNIT` takes one unit alone |
| `make pnr` | the layout build through the OpenROAD flow (outside CI) |

`bash .ci/run` installs what the checks use (ccache among them) and runs `make ci`
with one job per core. Sources are
listed per build in `rtl/mxl_full.f` and `rtl/mxl_layout.f`; the layout build
(`+define+MXL_LAYOUT`) has two ingress ports, two 64 KB slices and one memory
port, with 16 MSHRs, 8 WBB entries, 16 write-pending entries, 16 reorder-buffer
lines, 16 outstanding bursts, 4 prefetch streams and 8 exclusive reservations,
and it keeps every array over 1 Kbit in RAM macros rather than flops.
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
| Miss bandwidth, each memory port busy | at least 85% | 92.1% | `make test-top_perf_miss_bw` |
| Demand reads turned into hits by the prefetcher | at least 75% | 17.0% from the counters, 16.8% from the harness (missed) | `make test-top_perf_miss_bw` |
| Slice non-macro cell area against its macro area | at most 20% | 5.8% (23,911 of 411,287 um2, before placement) | `make synth-slice` |
| Slice setup slack at 600 MHz, slow corner | 0 ps or more | -585.1 ps, register to register -172.3 ps (missed; +23.3 ps on an earlier revision) | `make synth-slice` |
| Crossbar at full size | fits the slice's cell budget | 247,688 cells, 48,976 flops, +322.8 ps (was 996,096 cells, 186,256 flops) | `make synth-xbar` |
| Control with counters, setup slack | 0 ps or more | +281.5 ps, 22,119 cells | `make synth-ctrl` |
| Prefetcher, setup slack | 0 ps or more | +80.4 ps | `make synth-prefetch` |
| Ingress with reorder buffer, setup slack | 0 ps or more | +107.8 ps (was -468.9 ps on its response input) | `make synth-ingress` |
| Memory port, exclusive monitor, setup slack | 0 ps or more | +389.5, +370.1 ps (earlier revision) | `make synth-mem_port`, `synth-excl` |
| Layout build within the flow's limit | about 40,000 cells | 470,994 cells before the crossbar rework (missed), not synthesized since | `make synth-layout SYNTH_HIERARCHICAL=1 SYNTH_MEMORY_MAX_BITS=8192` |
| Layout routed clean at both corners | no DRC, no negative slack | not run | `make pnr` |
| Whole 8 MB block, synthesis and timing | 600 MHz | not run to its report | `make synth` |
| CI run on a clean clone, eight cores | aim 10 minutes | 18 min 56 s (124 CPU-minutes) | `bash .ci/run` |
| CI run on a clean clone, two cores | within 60 minutes | 61.3 min on an earlier revision with fewer tests, under load from other jobs; not measured on this revision | `taskset -c 0,1 bash .ci/run` |

The synthesis figures are from OpenROAD-flow-scripts on ASAP7 before
placement, with 500 ps input and output budgets on every port of a unit
synthesized alone (`doc/synthesis.rst`). `make synth` synthesizes the slice,
extracts its timing model with OpenSTA and then synthesizes the top with eight
slice instances as that model; the model extraction has run on an earlier
revision, and the block run was stopped in technology mapping.

## Known issues

- Prefetch coverage is 17% against 75% while every memory port is 92% busy (`make test-top_perf_miss_bw`). Before the crossbar moved to two-flit queues the same prefetcher gave 96% coverage at 77% busy; the cause of the change has not been found.
- The slice misses 600 MHz: -585.1 ps from `req_valid_i` through the S0 source choice to the tag RAM address, and -172.3 ps register to register (`make synth-slice`). The per-row data-macro commands brought an earlier revision to +23.3 ps; the quota, dueling, scrubber, poison and maintenance-walk logic merged since then added the compares in S0 and S2 that fail. No further attempt was made.
- The layout build came to 470,994 cells before the crossbar rework and has not been synthesized since, so `make pnr` has not been run. The two slices alone stay above 150,000 cells with their write-back data and NRU arrays in macros. The fallback is layout unit by unit from the same configuration and constraints.
- The whole-block run of `make synth` has not produced its report: the slice model was extracted on an earlier revision, and the block synthesis was stopped in technology mapping after 46 minutes.
- `syn/mxl_slice_shell.sv`, the slice's stand-in for the block run, repeats the slice's port list by hand and must follow every port change of `mxl_slice`.
- The data store issues one half access per cycle; a read of one half alongside a write of the other is not built.
- The slice's response register adds one cycle over the budget's count: the idle read hit is 15 cycles of the 16 allowed, and the architecture note's budget table does not place that cycle yet.
- A slice whose per-port response queue is fully booked holds its data-store queue until that port's credits return, because write acknowledgements share the queue (review case X2).
- At most four writes merge into one pending fill; a fifth waits in the replay queue for the fill.
- A full-line allocating write miss is stashed in its own pipeline pass rather than through an MSHR.
- A tag parity error on a line's valid or partition bit can leave that partition's quota count one line off until reset.
- The scrubber runs only in cycles with no new request at the slice input, so unbroken traffic delays it.
- Partition, set-and-way and way-disable walks leave poison-table entries; only address-range invalidates clear them, as the specification states.
- A range operation steps through every line address at one per cycle, so a range much larger than the cache is slow, and a range line waiting for a fill holds later requests at that slice's input.
- The prefetch throttle is global, so a port streaming resident data prefetches at full rate while another port's prefetches allocate. Only adjacent lines confirm a stream.
- The per-partition counters keep a low part per counter in flops that is folded into a register file at least every 120 cycles; the bound is checked by an assertion in simulation only.
- `mxl_slice.sv` (832 lines, mostly declarations and port maps), `mxl_slice_pipe.sv` (about 900), `mxl_ingress.sv` and `mxl_mem_port.sv` are over the guideline of about 600 lines of logic per file.
- Reads issue in AR order and W is not taken before its AW.
- Formal proofs of the reorder buffer and the MSHR hazard logic, and coverage, are not written or run yet. The one proof in the tree shows mutant M37 equivalent (`make mutant-proof-M37`, k-induction), on the condition, checked by reading the slice and not proved, that the slice reads the walk's pass line only while a pass is open.
- The exclusive monitor's unit model was written with its RTL; the top-level exclusive tests come from the specification alone.
- Mutants M09 and M32 survive and are waived without a proof: by reading the RTL, the reset value M09 changes is never read, and the recency ranks M32 compares stay a permutation.
- No top-level test reads a 48-bit counter across a carry of bit 31 (the control testbench does), and the error-log latency bound of the specification (32 cycles) is not checked by any test.
- The hardware does not check that the block is empty when the hash mode changes; the specification leaves that to software.
- `top_duel_fitting_stream` takes about four minutes a seed and is the longest top-level test.
- A full CI run takes 18 min 56 s on eight cores (124 CPU-minutes, `bash .ci/run` on a clean clone), over the 15 minutes asked and the aim of ten. On two cores the same CPU time would take over 60 minutes; the last two-core run, on an earlier revision with fewer tests, took 61.3 minutes. The top-level tests at three seeds and the mutant copies of the top bench take most of it.
