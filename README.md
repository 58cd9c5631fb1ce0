# Angler-HN

Angler-HN is one home node slice of a coherent mesh: the point of coherence and serialization for the lines its slice bits select, with a 64K-entry, 16-way inclusive snoop filter over 32 requester caches, 96 transaction IDs, retry with protocol credits, 16 partitions and four QoS classes. The RTL is hand-written SystemVerilog. The specification is in `doc/` (start with `doc/architecture.rst`; everything seen at the ports and registers is in `doc/interface.rst`).

## Block diagram

```
      RXREQ          RXRSP  RXDAT                    APB4     o_irq
        |              |      |                        |        ^
   +----v----+    +----v------v----+              +----v--------+---+
   | link_rx |    |    link_rx     |              |    ahn_regs      |
   +----+----+    +---+-------+----+              | ahn_part_mon     |
        |             |       |                   +------------------+
   +----v---------+   |       |  (RXRSP/RXDAT heads seen by tracker,
   | ahn_ingress  |   |       |   snoop, memory port and data buffer)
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
   +--v-----------------+    |  | ahn_mem_sched    |        |
   |     ahn_binv       +------>| ahn_bwreg        +--------+
   |  8 slots, IDs 88+  |    |  | ahn_memport_mesh +--> TXREQ  (MESH)
   +--------------------+    |  | ahn_memport_axi  +--> AXI4   (AXI)
                             |  +------------------+
                             +--> TXRSP (Comp, DBIDResp, CompDBIDResp)

   ahn_atomic_path sits beside the data buffer: operand store, three-stage
   ALU (ahn_atomic) and the old-value row for the CompData of an atomic.
```

## Features

Built and tested at the top level, in both builds (MESH: memory is a subordinate on the fabric with DMT; AXI: an AXI4 manager, every memory read returns through the home):

- Seven credited flit channels with link credits. RXREQ credits are released only after the 2,048-cycle filter initialization.
- Ingress with a 16-entry request queue, accept or retry in one cycle, retry queues of depth 8 per requester and class (a requester rule in the specification, checked by the testbench), and a credit arbiter (class by weighted round robin with aging, then the oldest admissible retry across partitions). PCrdReturn is supported.
- Partition admission with minimum and maximum quotas, the shared pool and four IDs held for the top class.
- Hazard CAM with per-line wait chains in arrival order and insert bypass.
- Snoop filter, 4,096 sets by 16 ways in two banks of single-port RAM, SECDED with correction, scrub and a poisoned-way table, fewest-sharers victim choice, parking and replay.
- Eight back-invalidation slots on IDs 88 to 95.
- Tracker flows for every request in the opcode table: ReadNoSnp, ReadOnce, ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique, CleanUnique, MakeUnique, CleanShared, CleanInvalid, MakeInvalid, Evict, WriteBackFull, WriteBackPtl, WriteCleanFull, WriteNoSnpFull, WriteNoSnpPtl, WriteUniqueFull, WriteUniquePtl, the three stash requests, the 18 atomics and PCrdReturn, with DMT (MESH), DCT, partial data merged by source rank, and the 32 exclusive monitors with exclusive CleanUnique and WriteNoSnp.
- Far atomics: AtomicStore and AtomicLoad with all eight operations on 1 to 8 bytes, AtomicSwap and AtomicCompare (2 to 32 bytes), executed once the line is unique at the home, with the operand in a 32-byte store per ID and the ALU (three stages, one operation per cycle) beside the data buffer.
- Stash: WriteUniqueFullStash, StashOnceUnique and StashOnceShared with the target from the request, the stash snoop and DataPull, delivery to the target by DMT, DCT or the buffer, and the decline fallback.
- Snoop engine with multicast and response collection, and a data buffer with merge by source rank and beat checks (source, repeat, DataID) before a merge.
- Bandwidth regulator with a minimum and a maximum token bucket per partition and one memory scheduler for both ports, under the memory slot limit. Back-invalidation work bypasses the buckets.
- AXI4 memory port: 256-bit data, 64 read and 32 write IDs, one two-beat INCR burst per line, WSTRB for partial writes, per-ID order, write confirmed by B, SLVERR and DECERR mapped to error responses.
- Partition monitors (trackers held and their peak, memory lines read and written), read over APB from a snapshot.
- A partition whose buckets are both in debt holds its new filter lookups until the debt is repaid, so a throttled tenant cannot fill a set with lines that back-invalidation must wait on.
- APB4 register file with quotas, class weights, bucket rates and depths, memory slots, monitors, event counters (retries, grants, filter ECC, exclusive passes and failures, atomics, stashes pulled and declined), error log and interrupt, and the C header `sw/ahn_regs.h`.
- Error responses with the reserved sink DBID for malformed requests.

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
| `bash dv/mutants/prove.sh <id>` | eqy proof that a surviving mutant is equivalent, from `dv/mutants/eqy/<id>.eqy` (outside CI, minutes each); proved rows are listed in `dv/mutants/proved.tsv` |
| `make synth [VARIANT=MESH\|AXI] [UNITS="name ..."]` | synthesis in the ASAP7 flow of `$FLOW_HOME` with the macros as black boxes, and setup timing at the slow corner before placement, printed by unit (outside CI, see the Timing section of `doc/architecture.rst`) |

A top-level run passes when it exits 0 and prints `<test>: N passed, 0 failed`. Runs listed in `dv/tests/cases/known_failures.txt` are reported as KNOWN and do not fail CI.

`dv/regress.sh` starts one make for all builds and runs, with `JOBS` slots (the core count by default). Each testbench is verilated into its own folder under `build/`, and its C++ is compiled by a sub-make that takes its jobs from the same slots, so a 2-core machine never runs more than two compiles or simulations at once. Objects go through ccache (`build/ccache`) when it is installed. `make mutants` builds every mutant copy in one such pool, the largest builds first. A copy recompiles only the generated files that its edit changed and takes the rest from the cache of the unmutated build.

CI runs `.ci/run`, which installs ccache with apt if it is missing, runs `make lint` beside `make elab`, then `make test` and `make mutants`, and prints the core count and each stage's wall and CPU time. Nearly all of that time is the C++ compile of the verilated testbenches (twelve unit testbenches and the top-level testbench in two variants), while the 131 test runs themselves take a few minutes of CPU time. The mutants cost far less than full rebuilds because most of their compiles are cache hits.

The CI figures below come from `.ci/run` on fresh clones with an empty HOME, on one 8-core Xeon at 2.0 GHz. The 6-core run was confined with `taskset -c 2-7` and the 2-core run with `taskset -c 0,1`, and both ran at the same time, so neither had the whole machine. The CPU time is user plus sys, as printed by `.ci/run`.

| Stage | Wall time, 6 cores | Wall time, 2 cores | CPU time (6-core run) |
| --- | --- | --- | --- |
| lint (beside elab) | 71 s | 159 s | 145 s |
| elab | 154 s | 168 s | 187 s |
| test | 625 s | 1,847 s | 3,683 s |
| mutants | 830 s | 2,397 s | 4,880 s |
| total | 1,612 s | 4,414 s | about 8,900 s |

The mutants stage grew with four rows drawn on the tracker package, because an edit there changes every verilated module and each of those copies is a full top-level build.

## Measured results

Figures printed by the tests, seed 1 unless noted (`make test TEST=<test> VARIANT=<build>`; the measurement lines start with `FIGURE`). The throughput target is the MESH build's; the AXI figure is printed beside it.

| Target | Requirement | MESH | AXI | Test |
| --- | --- | --- | --- | --- |
| Throughput, four classes, 150-cycle memory, 32 requesters missing the filter | at least 0.45 lines per cycle (MESH) | 0.470 | 0.448 | `throughput_four_class` |
| Throughput, one class | at least 0.45 lines per cycle (MESH) | 0.451 | 0.438 | `throughput_one_class` |
| Fairness, 32 requesters saturating one class and one partition over 100,000 cycles | ratio at most 1.15 | 1404 / 1403 = 1.001 | 1367 / 1366 = 1.001 | `fairness_saturate` |
| Starvation, worst wait of a retried request in grants of its class until a grant of that class reaches its requester | at most 64 | 45 | 45 | `fairness_saturate` |
| Starvation with partitions 0 and 1 held at their maximum quota, retries of partitions 2 and 3 | at most 64 | 16, 31, 11 grants (classes 0 to 2; class 3 had none) | 22, 29, 27, 19 grants | `retry_flood` |
| Isolation, protected partition (16 reserved trackers, 30% minimum rate) under a flood of the other 15 | at least 90% of solo | 96.4% (seeds 1 and 11) | 96.7% (seed 11) | `partition_flood` |
| Isolation, the same protected partition reading one full filter set beside a tenant held to 1/1024 lines per cycle that sends ReadUniques to that set | at least 90% of solo | 99.6% (tenant at 0.0009 lines per cycle) | 99.7% (tenant at 0.0008) | `binv_throttle` |
| RXREQ flit to TXREQ flit, filter-missing read | at most 9 cycles | 9 cycles | | `top_smoke` |
| CompAck to ID reusable | at most 2 cycles | 2 cycles | | `top_smoke` |

`retry_flood` also prints the worst waits of retries of the two capped partitions (up to 133 grants on MESH and 102 on AXI), which include the time their own partition stays at its maximum quota. The 64-grant target is not applied to them. Every top-level run with retries checks the 64-grant target and prints its worst waits, and beside them, with no target, the wait until the grant charged to that very retry (up to 164 grants in `retry_flood` on MESH and 158 on AXI, and 255 in `retry_class_regs_mid_flood`, where 256 retries of one class wait at once).

Synthesis of single units at 450 MHz (2,222 ps), ASAP7 slow corner, before placement, with 30% of the period outside each unit's ports (`make synth UNITS=<unit>`). The repaired slack is taken after the resizer's design repair.

| Unit | Cells | Flops | Macros | Worst slack | Repaired slack | Worst path after repair |
| --- | --- | --- | --- | --- | --- | --- |
| `ahn_hazard` | 43,258 | 6,690 | 0 | +677 ps | +677 ps | alloc input to the lookup output register |
| `ahn_sf` (run before S3 moved to `ahn_sf_s3`, with the same logic) | 63,551 | 5,032 | 64 | -103 ps | +400 ps | write queue head to a macro row address |
| `ahn_credit_arb` | 56,694 | 6,365 | 0 | +17 ps | +17 ps | class pick register through the select and age compare to the grant |
| `ahn_admission` | 16,343 | 1,798 | 0 | -337 ps | -337 ps | credit class input through the 88 compares and the prefix OR to the credit ID output |
| `ahn_atomic_path` | 34,622 | 4,957 | 8 | +93 ps | +93 ps | send ID input to the CompData byte enables |
| `ahn_retry_queue` (one of the 128 in the ingress, run while it still registered its offers, which the arbiter now does) | 2,069 | 212 | 0 | +606 ps | +606 ps | quota mask input to the second candidate register |

The credit arbiter's restructure (offers registered in the arbiter, each class's single offer found a cycle ahead, the winner read out by OR) took it from -1,228 ps to +17 ps for about 6,300 more flops. A class weight or age limit written over APB now takes effect one cycle later, and the grant order and the figures above are unchanged.

## Known issues

| Issue | Reason |
| --- | --- |
| 450 MHz is not shown for the whole design | the hierarchical `make synth` of the whole design (every unit, retry queue and tracker entry mapped on its own) had mapped 7 of about 235 modules after 2 hours 13 minutes on a shared machine, with the RTL as it was before the arbiter and admission changes, and was stopped; the back-invalidation unit, tracker with the atomic and stash rules, snoop engine, data buffer, memory ports, regulator, registers and the ingress as a whole were not timed; `make pnr`, coverage and formal are not set up yet |
| Admission fails as a unit: -337 ps with 1,333 ps of the path in the port budgets | the credit lookup runs from input to output, so it carries both budgets, and about 300 ps of it is a chain of five input buffers that synthesis built and the repair did not rebuild; both ends are registers inside the ingress, so it may pass in the whole design, which is not measured |
| The filter's macro row address fails before repair (-103 ps) | one driver feeds 32 macros; the resizer's repair gives +400 ps, as placement will |
| `stash_decline_all_classes_retrying` fails its 64-grant check on both builds: starvation waits of 69 grants (MESH, class 2) and 70 (AXI, class 1) | the wait of a retry ends at the next grant of its class to its requester, and the arbiter gives each grant to the oldest offer of the class, so a requester whose oldest retry is young waits behind every older retry of the other requesters while its flood keeps up to 240 reads waiting; a round robin over requesters within the class bounds the wait at 31 grants and the arbiter pipeline |
| A request behind a head of a partition in memory debt, on the same line, waits until that debt is repaid, and `debt_hold_same_line` fails on both builds | the debt holds the lookups of the debtor's heads instead of retrying its new requests at admission; the test measures protected reads of up to 18,420 cycles (MESH) and 19,097 (AXI) behind the tenant against a bound of 7,704, and finds 22 (MESH) and 24 (AXI) new tenant requests accepted while it is in debt |
| Partition monitors count transactions, not credits granted and not yet spent | the specification defines the tracker monitor that way; admission's own count, which includes held credits, is not exported |
| `mem_data_wrong_source` fails on MESH: memory CompData from a node other than the subordinate is merged into the buffer line | the data buffer checks only write data for its source, so the first case (an atomic's home read met by a beat from node 0x70) returns a wrong old value instead of dropping the beat and logging ERR_UNEXPECTED_DAT; the test does not run on AXI, where memory data never comes on the fabric |
| `random` injects snoop answer errors only where the reference model predicts their outcome | left out are the snoops of ReadUnique and of a pulled StashOnce, a read's snoop answered without data or with a full line, and broadcast lookups. A random forwarder never passes its dirty line along with the forward, so the follow-up of a read after a lost dirty line is reached only by `lost_dirty_line`, and seeds 1 to 3 meet a lost dirty line of CleanShared or CleanUnique at most once each (0, 1 and 0 on MESH, one on each seed on AXI, as the run prints); copyback data and exclusive stores carry no injected error, and memory write errors are injected by `mem_error_resp` only |
| Broadcast lookups of reads and dataless requests have no top-level test | `broadcast_atomic_stash` covers the atomics, the stashes, and the copybacks that flush its poisoned set; the reference model stops the run on any other class that meets a broadcast |
| An atomic against a back-invalidation happens only in the set-overflow phase of `random` | no directed test |
| `wu_ptl_merge` covers one arrival order only (write data before snooped data) | a WriteUnique now snoops only after both of its data beats have arrived, so the other order cannot occur |
| Mutants M37 and M45 survive | M45 makes a loop run one step past its array, an out-of-range write that SystemVerilog ignores, and its eqy run (`bash dv/mutants/prove.sh M45`) was stopped with two partitions undecided after 20 minutes. M37 changes a reset value that is rewritten before it is read; its eqy runs stopped while still partitioning the AXI port after 35 and 10 minutes. Neither is proved. M21 and M42 are proved equivalent (`dv/mutants/proved.tsv`), M02 is waived, and M16, M18, M27 and M28 left the table because their lines are gone (`dv/mutants/retired.tsv`) |
| Mutants M13, M23 and M41 are counted as killed, but only through Verilator's handling of an out-of-range access | each makes a loop run one step past its array; SystemVerilog ignores the extra step, while Verilator lets it read or write other bits, and the test catches that. eqy proves M13 and M41 equivalent (`dv/mutants/proved.tsv`); M23's proof was stopped undecided after 30 minutes on an earlier tracker and not rerun |
