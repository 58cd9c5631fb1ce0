# Angler-HN

Angler-HN is one home node slice of a coherent mesh: the point of coherence and serialization for the lines its slice bits select, with a 64K-entry, 16-way inclusive snoop filter over 32 requester caches, 96 transaction IDs, retry with protocol credits, 16 partitions and four QoS classes. The RTL is hand-written SystemVerilog. The specification is in `doc/` (start with `doc/architecture.rst`; everything seen at the ports and registers is in `doc/interface.rst`).

## Block diagram

```
      RXREQ          RXRSP  RXDAT                    APB4     o_irq
        |              |      |                        |        ^
   +----v----+    +----v------v----+              +----v--------+---+
   | link_rx |    |    link_rx     |              |    ahn_regs      |
   +----+----+    +---+-------+----+              +------------------+
        |             |       |  (RXRSP/RXDAT heads seen by tracker,
   +----v---------+   |       |   snoop, memory port and data buffer)
   | ahn_ingress  |   |       |
   | ahn_admission+---|-------|---------------------------> TXRSP (RetryAck,
   +--+-----------+   |       |                               PCrdGrant, errors)
      | alloc         |       |
   +--v-----+       +-v-------v-------------+      +------------------+
   |ahn_    |       |      ahn_tracker      +----->|    ahn_snoop     +--> TXSNP
   |hazard  |       |  88 flows, monitors   |<-----+                  |
   +--+-----+       +-+------+-------+------+      +--------+---------+
      |lookup         |update|       |                      |
   +--v---------------v-+    |       |             +--------v---------+
   |      ahn_sf        |    |       +------------>|   ahn_databuf    +--> TXDAT
   | 4 stages, 64 RAMs  |    |       |             | 96 lines, masks  |
   +--+-----------------+    |       |             +--------^---------+
      |victim                |  +----v-------------+        |
   +--v-----------------+    |  | ahn_memport_mesh +--------+
   |     ahn_binv       +------>| memory queue     +--> TXREQ
   |  8 slots, IDs 88+  |    |  +------------------+
   +--------------------+    +--> TXRSP (Comp, DBIDResp, CompDBIDResp)
```

## Features

Built and tested at the top level (MESH build):

- Seven credited flit channels with link credits. RXREQ credits are released only after the 2,048-cycle filter initialization.
- Ingress with a 16-entry request queue, accept or retry in one cycle, retry queues of depth 8 per requester and class, and a credit arbiter (class by weighted round robin with aging, then the oldest admissible retry across partitions). PCrdGrant and RetryAck carry class and partition. PCrdReturn is supported.
- Partition admission with minimum and maximum quotas, the shared pool and four IDs held for the top class.
- Hazard CAM with per-line wait chains in arrival order and insert bypass.
- Snoop filter, 4,096 sets by 16 ways in two banks of single-port RAM, SECDED with correction, scrub and a poisoned-way table, fewest-sharers victim choice, parking and replay.
- Eight back-invalidation slots on IDs 88 to 95.
- Tracker flows for ReadNoSnp, ReadOnce, ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique (DMT, DCT, fallback to memory, partial snooped data merged through the buffer), CleanUnique, MakeUnique, CleanShared, CleanInvalid, MakeInvalid, Evict, WriteBackFull, WriteBackPtl, WriteCleanFull, WriteNoSnpFull, WriteNoSnpPtl, WriteUniqueFull, WriteUniquePtl (partial data merged with snooped data by rank) and PCrdReturn, with the 32 exclusive monitors and exclusive CleanUnique and WriteNoSnp.
- Snoop engine with multicast and response collection, data buffer with merge by source rank, MESH memory port with the memory slot limit.
- APB4 register file with quotas, class weights, counters, error log and interrupt, and the C header `sw/ahn_regs.h`.
- Error responses with the reserved sink DBID for malformed requests and for request classes not yet built.

Not built yet: atomics, stash, the bandwidth regulator and monitors, and the AXI memory port. Ingress answers the missing request classes with an error response, and the AXI build drives its AXI outputs to zero.

## Building and testing

The tools are those of the OpenROAD-based RTL flow image: Verilator 5, slang, Yosys with `read_slang`, and rumur from Debian for `make model`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds (`MEM_PORT` MESH and AXI) |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit testbench in `dv/unit/` and every top-level run in `dv/tests/cases/regress.txt` |
| `make test TEST=name VARIANT=MESH SEED=n` | one unit or top-level test |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy and run against its catching test |
| `make model` | the two rumur models in `dv/model/` (outside CI; about 3 minutes, each model bounded to 5 requests or operations, see `doc/models.rst`) |
| `make synth [VARIANT=MESH\|AXI] [UNITS="name ..."]` | synthesis in the ASAP7 flow of `$FLOW_HOME` with the macros as black boxes, and setup timing at the slow corner before placement, printed by unit (outside CI, see the Timing section of `doc/architecture.rst`) |

A top-level run passes when it exits 0 and prints `<test>: N passed, 0 failed`. Runs listed in `dv/tests/cases/known_failures.txt` are reported as KNOWN and do not fail CI.

`dv/regress.sh` starts one make for all builds and runs, with `JOBS` slots (the core count by default). Each testbench is verilated into its own folder under `build/`, and its C++ is compiled by a sub-make that takes its jobs from the same slots, so a 2-core machine never runs more than two compiles or simulations at once. Objects go through ccache (`build/ccache`) when it is installed. `make mutants` builds every mutant copy in one such pool, the largest builds first. A copy recompiles only the generated files that its edit changed and takes the rest from the cache of the unmutated build.

CI runs `.ci/run`, which installs ccache with apt if it is missing, runs `make lint` beside `make elab`, then `make test` and `make mutants`, and prints the core count and each stage's wall and CPU time. Nearly all of that time is the C++ compile of the verilated testbenches. On the loaded machine a clean build of the ten testbenches took about 2,300 CPU seconds (about 550 for each top-level variant and 400 for `top_smoke`), while all test runs took 140, lint 70 and elab 80. The mutants took about 1,000 CPU seconds because 95% of their compiles were cache hits, where full rebuilds would take about 5,700.

The CI figures below come from `.ci/run` on a fresh clone with an empty HOME, on an 8-core Xeon at 2.0 GHz that was shared with other builds and a synthesis run (load average 6 to 9 during the run). The CPU time is user plus sys, as printed by `.ci/run`.

| Stage | Wall time, 8 cores | CPU time |
| --- | --- | --- |
| lint | 26 s | 54 s |
| elab (beside lint) | 49 s | 114 s (lint's 54 s included in this run) |
| test | 302 s | 1,869 s |
| mutants | 143 s | 867 s |
| total | 496 s | 2,855 s |

An earlier run of the same scripts at a load average of 20 to 25 took 2,369 s and 3,512 CPU seconds. `.ci/run` under `taskset -c 0,1` was not measured in time. The jobserver keeps both cores busy apart from the single-threaded verilation of the largest testbenches (about 45 s each), so we expect about 25 minutes on 2 cores from the CPU time above.

## Measured results

Figures printed by the tests on the MESH build, seed 1 (`make test TEST=<test>`; the measurement lines start with `FIGURE`):

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Throughput, four classes, 150-cycle memory, 32 requesters missing the filter | at least 0.45 lines per cycle | 0.470 lines per cycle | `throughput_four_class` |
| Throughput, one class | at least 0.45 lines per cycle | 0.451 lines per cycle | `throughput_one_class` |
| Fairness, 32 requesters saturating one class and one partition over 100,000 cycles | ratio at most 1.15 | 1404 / 1403 = 1.001 | `fairness_saturate` |
| Starvation, worst wait of a retried request in grants of its class | at most 64 | 45 grants | `fairness_saturate` |
| Isolation, protected partition under a flood of the other 15 | at least 90% of solo | 56.4% (missed, see known issues) | `partition_flood` |
| RXREQ flit to TXREQ flit, filter-missing read | at most 9 cycles | 9 cycles | `top_smoke` |
| CompAck to ID reusable | at most 2 cycles | 2 cycles | `top_smoke` |

Synthesis of single units at 450 MHz (2,222 ps), ASAP7 slow corner, before placement, with 30% of the period outside each unit's ports (`make synth UNITS=<unit>`). The repaired slack is taken after the resizer's design repair.

| Unit | Cells | Flops | Macros | Worst slack | Repaired slack | Worst path after repair |
| --- | --- | --- | --- | --- | --- | --- |
| `ahn_hazard` | 43,258 | 6,690 | 0 | +677 ps | +677 ps | alloc input to the lookup output register |
| `ahn_sf` (run before S3 moved to `ahn_sf_s3`, with the same logic) | 63,551 | 5,032 | 64 | -103 ps | +400 ps | write queue head to a macro row address |
| `ahn_retry_queue` (one of the 128 in the ingress) | 2,069 | 212 | 0 | +606 ps | +606 ps | quota mask input to the second candidate register |
| `ahn_admission` | 16,539 | 1,798 | 0 | -478 ps | -478 ps | credit partition input through the 88-entry credit match to the credit's below-minimum flag |
| `ahn_credit_arb`, all-pairs age compare after the class pick, before the admission masks left the compare | 56,568 | 69 | 0 | -940 ps | -940 ps | queue candidate through the class pick and age compare to the granted partition |
| `ahn_credit_arb`, pairwise tree per class (tried, not kept) | 32,439 | 69 | 0 | -1,662 ps | -1,662 ps | queue candidate through five tree levels to the grant |

`make test VARIANT=AXI SEED=11 TEST=partition_flood` stops at once with a message that the AXI memory port and the bandwidth regulator are not built yet.

## Known issues

| Issue | Reason |
| --- | --- |
| `partition_flood` (MESH): the protected partition keeps 56.4% of its solo throughput against the 90% target | the bandwidth regulator (token buckets) is not built, so memory is served oldest first |
| `partition_flood` (AXI) fails at once | the AXI memory port is not built; the AXI build drives its AXI outputs to zero |
| `snoop_error` fails: a snoop response with an error is logged with address 0 | the snoop engine keeps no line address per ID; the log's code, status and interrupt are right |
| Request classes not built: atomics, stash | ingress answers them with an error response of the right shape on the sink DBID; their flows are specified in `doc/interface.rst` |
| Design review rows without a running test: `binv_throttle`, `atomic_operand` | they need the regulator and atomics, which are not built |
| Mutants M13, M21 and M23 survive | each makes a loop run one step past its array; they are believed equivalent (an out-of-range read is X, which no `if` takes) but not proved; M02 and M18 are waived as equivalent, with reasons in `dv/mutants/waivers.tsv` |
| The data buffer merges a beat by ID and rank alone | a write beat from the wrong source, a duplicate beat or DataID 2 or 3 is merged into the line, although the tracker logs it |
| The memory port logs DBIDResp or Comp on the sink DBID | the specification says such responses are dropped without a log entry |
| Starvation under capped partitions: `retry_flood` prints worst waits of 61 to 175 grants | those runs cap partitions at their maximum quota on purpose, and a retry then waits for its own partition's trackers; the 64-grant target is met in `fairness_saturate` (45) |
| 450 MHz not yet shown for the whole design | `make synth` of the whole design has not been run to completion (ABC's timing-driven mapping took over an hour for each large unit on a shared machine), so only the unit runs in the synthesis table were measured; the ingress as a whole (its 128 retry queues alone come to about 265,000 cells), the back-invalidation unit, the tracker, snoop engine, data buffer, memory port and registers were not timed with `make synth`; `make pnr`, coverage and formal are not set up yet |
| The credit arbiter fails as a unit: -940 ps with 1,333 ps of the path in the port budgets | the path runs from a queue's candidate through the class pick into the 32-way age compare; a per-class pairwise tree was slower (-1,662 ps), and the arbiter as committed, with the admission masks moved off the compare, has not been synthesized |
| Admission fails as a unit: -478 ps with 1,333 ps of the path in the port budgets | the path is the 88-entry credit match from the head's partition to the credit's below-minimum flag; both ends are registers inside the ingress, so it may pass in the whole design, which is not measured |
| The filter's macro row address fails before repair (-103 ps) | the row address of a bank drives 32 macros from one driver; it meets timing once the resizer sizes or buffers that net (+400 ps), as placement will |
| The back-invalidation unit has no unit testbench | it is exercised at the top level by the set-overflow phase of `random` |
| Counterexample `stash_pull_filter_miss` has no test | stash is not built |
