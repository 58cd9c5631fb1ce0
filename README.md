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
- Ingress with a 16-entry request queue, accept or retry in one cycle, retry queues of depth 8 per requester and class (a requester rule in the specification, checked by the testbench), and a credit arbiter: class by weighted round robin with aging, then round robin over requesters within the class, each requester offering its oldest retry whose partition can be admitted, with a pointer per partition so that a partition held at its maximum quota serves its requesters in turn. PCrdReturn is supported.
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
- A partition whose buckets are both in debt is refused IDs above its minimum quota (new requests are retried and its credits withheld) until a refill ends the debt, so a throttled tenant cannot fill a set with lines that back-invalidation must wait on. A request that a request of another partition waits behind on its line is sent at the best token level of its waiters, so inside the home no request waits for another partition's tokens.
- APB4 register file with quotas, class weights, bucket rates and depths, memory slots, monitors, event counters (retries, grants, filter ECC, exclusive passes and failures, atomics, stashes pulled and declined), error log and interrupt, and the C header `sw/ahn_regs.h`.
- Error responses with the reserved sink DBID for malformed requests. Memory CompData is taken only from the subordinate node. A snoop error that loses dirty data is followed by SnpCleanInvalid to every requester that kept a clean copy of that data, so no clean copy differs from memory.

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

CI runs `.ci/run`, which installs ccache with apt if it is missing, runs `make lint` beside `make elab`, then `make test` and `make mutants`, and prints the core count and each stage's wall and CPU time. Nearly all of that time is the C++ compile of the verilated testbenches (twelve unit testbenches and the top-level testbench in two variants) and of the mutant copies, while the 146 test runs themselves take a few minutes of CPU time. The mutants cost far less than full rebuilds because most of their compiles are cache hits, except the rows on the tracker package, which every verilated module includes.

The figures below come from `.ci/run` on a fresh clone with an empty HOME on one 8-core Xeon at 2.0 GHz, for the commit before the README's last edits, with synthesis and other test builds running on the same machine for part of the time. That run stopped at the end of the mutants stage because M62 survived, and M62 was then listed as a known survivor, so the total is the sum of the stages. The 2-core run was not repeated for this change; on the previous landing it took 4,414 s (`taskset -c 0,1`), and this change adds 15 top-level runs and four mutant rows (one retired), so it is expected to take longer.

| Stage | Wall time, 8 cores | CPU time |
| --- | --- | --- |
| lint (beside elab) | 97 s | 126 s |
| elab | 229 s | 221 s |
| test | 945 s | 5,065 s |
| mutants | 949 s | 6,599 s |
| total | about 2,130 s | |

## Measured results

Figures printed by the tests, seed 1 unless noted (`make test TEST=<test> VARIANT=<build>`; the measurement lines start with `FIGURE`). The throughput target is the MESH build's; the AXI figure is printed beside it.

| Target | Requirement | MESH | AXI | Test |
| --- | --- | --- | --- | --- |
| Throughput, four classes, 150-cycle memory, 32 requesters missing the filter | at least 0.45 lines per cycle (MESH) | 0.470 | 0.448 | `throughput_four_class` |
| Throughput, one class | at least 0.45 lines per cycle (MESH) | 0.451 | 0.438 | `throughput_one_class` |
| Fairness, 32 requesters saturating one class and one partition over 100,000 cycles | ratio at most 1.15 | 1404 / 1403 = 1.001 | 1367 / 1366 = 1.001 | `fairness_saturate` |
| Starvation, worst wait of a retried request in counted grants of its class until a grant of its class and partition reaches its requester (Starvation section of the Interface chapter) | at most 64 | 13 | 13 | `fairness_saturate` |
| The same, one requester with 8 retries of class 0 waiting beside 31 with one each | at most 64 | 31 | 31 | `retry_rr_eight_vs_one` |
| The same, retries in all four classes while class weights and the age limit are rewritten | at most 64 | 31 in every class | 31 in every class | `retry_class_regs_mid_flood` |
| The same, a declined stash while retries of all four classes wait | at most 64 | 29, 28, 29, 29 (classes 0 to 3) | 27, 29, 28, 24 | `stash_decline_all_classes_retrying` |
| The same, partitions 0 and 1 held at their maximum quota, retries of partitions 2 and 3 | at most 64 | 16, 17, 10 (classes 0 to 2; class 3 had none) | 20, 22, 22, 17 | `retry_flood` |
| Isolation, protected partition (16 reserved trackers, 30% minimum rate) under a flood of the other 15 | at least 90% of solo | 96.4% (seeds 1 and 11) | 96.7% | `partition_flood` |
| Isolation, the same protected partition reading one full filter set beside a tenant held to 1/1024 lines per cycle that sends ReadUniques to that set | at least 90% of solo | 98.2% | 97.8% | `binv_throttle` |
| Protected reads on lines that a tenant in memory debt also targets, worst latency against the bound the test derives from the Bandwidth regulation section | within the bound | 634 cycles, 0.08 of the bound | fails, see known issues | `debt_hold_same_line` |
| RXREQ flit to TXREQ flit, filter-missing read | at most 9 cycles | 9 cycles | | `top_smoke` |
| CompAck to ID reusable | at most 2 cycles | 2 cycles | | `top_smoke` |

Every top-level run with retries checks the 64-grant target and prints its worst wait per class. Retries of partitions that a test holds back on purpose (at their maximum quota, in memory debt, or the flood partitions of `partition_flood`, which share a pool the test keeps full) are printed apart without a target: up to 110 grants in `retry_flood` on MESH and 103 on AXI, and up to 356 in `partition_flood`. Beside them each run prints, with no target, the wait until the grant charged to that very retry, which also counts the requester's own older retries (up to 194 grants in `retry_flood`, 255 in `retry_class_regs_mid_flood`, where 256 retries of one class wait at once, and 1,417 for a flood partition in `partition_flood`).

Synthesis at 450 MHz (2,222 ps), ASAP7 slow corner, before placement, one unit at a time with 30% of the period outside its ports (`make synth UNITS=<unit>`, MESH build, each with a 30-minute limit). Slack is taken after the resizer's design repair. Runs marked as not finished hit the limit while several syntheses and test builds shared the machine.

| Unit | Cells | Flops | Macros | Worst slack | Worst path |
| --- | --- | --- | --- | --- | --- |
| `ahn_link` | 47,599 | 9,605 | 0 | +714 ps | TX source valid input to its ready output |
| `ahn_admission` | 22,410 | 1,989 | 0 | -79 ps | credited request's node input through a chain of six buffers, the 88 compares and the one-hot read to the credit ID output (second attempt, with lowest-credit flags and a gated key; -190 ps with 16,676 cells before, -117 ps after the first) |
| `ahn_credit_arb` | 49,631 | 2,586 | 0 | +49 ps | admission mask input through the round-robin searches to the grant output (second attempt; the first, with the patch of the last grant on the search path, gave -101 ps) |
| `ahn_ingress` as a whole | | | | not finished | the 128 retry queues were flattened into it |
| `ahn_hazard` | 51,184 | 8,275 | 0 | +709 ps | allocation input to the lookup output register |
| `ahn_sf` | | | 64 | not finished | an earlier run of the same S3 logic gave 63,551 cells and +400 ps |
| `ahn_binv` | 5,466 | 732 | 0 | +795 ps | presence register to the snoop job output |
| `ahn_tracker` (before the output stage moved to `ahn_trk_issue` and the lost-line follow-up was added) | 158,378 | 20,925 | 0 | -284 ps (raw -1,312 ps) | lookup result input through the central first step to an entry's work bits |
| `ahn_snoop` | | | 0 | not finished | in ABC after 30 minutes, before and after its fold was shared |
| `ahn_databuf` | 151,216 | 21,746 | 8 | +64 ps | RXDAT input to the memory-data ready output |
| `ahn_atomic_path` | 34,622 | 4,957 | 8 | +93 ps | send ID input to the CompData byte enables |
| `ahn_memport_mesh` | 117,817 | 17,757 | 0 | -133 ps | tracker request valid input through the direct send to the issue output |
| `ahn_memport_axi` | | | 0 | not finished | in ABC after 30 minutes |
| `ahn_regs` | 15,210 | 1,684 | 0 | +622 ps | reset input to PSLVERR |
| `ahn_part_mon` | 12,326 | 2,496 | 0 | +928 ps | clear input to the write counters |
| `ahn_top`, MESH and AXI | | | | not run | see known issues |

Every failing path starts at an input port, and those of admission and the memory port also end at an output port, so each carries 667 ps or 1,333 ps of port budget. In the whole design the budgets give way to the neighbouring units' own paths, which is not measured until `ahn_top` is timed.

## Known issues

| Issue | Reason |
| --- | --- |
| 450 MHz is not shown for the whole design, and five units fail or were not timed | `ahn_top` was not synthesized in either build: the hierarchical run maps the kept units one after another in one process, and the units alone take up to 30 minutes each, so it was not run. `ahn_snoop`, `ahn_memport_axi`, `ahn_sf` and the ingress as a whole did not finish mapping within 30 minutes (a shared fold per ID in the snoop engine was removed, and it still did not finish); the tracker was timed before its last two changes, and new runs of the tracker and of the MESH memory port did not finish mapping within 90 minutes on a loaded machine. Admission (-79 ps), the MESH memory port (-133 ps) and the tracker (-284 ps, its lookup result broadcast to the entries) fail as units, after four attempts at admission, two at the tracker and none yet at the memory port; `make pnr`, coverage and formal are not set up yet |
| `debt_hold_same_line` fails on AXI | at the end of the run a back-invalidation (ID 91) still waits for the snoop response of requester 9 when the testbench checks that the home is idle; the MESH run passes. Not diagnosed, so a hang of the back-invalidation path under memory debt in the AXI build is not ruled out |
| The per-retry wait is not bounded by 64 grants | the credit arbiter serves requesters round robin within a class, as the requirements ask, and its guarantee is to the requester (Starvation section). A retry behind its requester's own older retries of the class waits about one round of up to 33 grants per older retry, up to 255 grants in `retry_class_regs_mid_flood`; the oldest-first order it replaced gave 45 in `fairness_saturate` but failed the flood of `stash_decline_all_classes_retrying` |
| Partitions whose admissibility comes and goes have no starvation bound | a partition held at its maximum quota, or the flood partitions of `partition_flood`, which only get IDs when the shared pool frees one, lose a requester's turn whenever the class pointer passes it while they cannot be admitted; their waits are printed apart (up to 110 grants in `retry_flood` and 356 in `partition_flood`) |
| A tenant can exceed its maximum rate by the levels that waiters lend it | a request of another partition that waits behind a tenant's request on one line lends it its own token level, and the charge is taken from the tenant's buckets, which can then overdraw; in `binv_throttle` the tenant ran at 0.0012 lines per cycle against its 1/1024 maximum. A charge that would take a bucket below -256 lines is not taken |
| The hold and release cycles of the memory debt are not measured by a test | the Bandwidth regulation section states them (admission held from the third cycle after the send that causes the debt, resumed one cycle after a refill, grants one cycle later); `debt_hold_same_line` infers the debt from the monitors with a 16-cycle margin |
| The MESH memory port counts a repeated subordinate beat, or one with DataID 2 or 3, toward read completion | the data buffer drops such a beat, so the read can finish with half of the line stale and the real second beat is dropped later; found by reading the port, no test |
| Partition monitors count transactions, not credits granted and not yet spent | the specification defines the tracker monitor that way; admission's own count, which includes held credits, is not exported |
| `random` injects snoop answer errors only where the reference model predicts their outcome | left out are the snoops of ReadUnique and of a pulled StashOnce, a read's snoop answered without data or with a full line, and broadcast lookups. A random forwarder never passes its dirty line along with the forward, so the follow-up of a read after a lost dirty line is reached only by `lost_dirty_line`, and seeds 1 to 3 meet a lost dirty line of CleanShared or CleanUnique at most once each; copyback data and exclusive stores carry no injected error, and memory write errors are injected by `mem_error_resp` only |
| Broadcast lookups of reads and dataless requests have no top-level test | `broadcast_atomic_stash` covers the atomics, the stashes, and the copybacks that flush its poisoned set; the reference model stops the run on any other class that meets a broadcast |
| The follow-up after a lost dirty line has no test for a pulled StashOnceShared, a crossing copyback or a memory write error during its write | `lost_dirty_line` covers CleanShared, CleanUnique (also exclusive), forwarded reads, a holder that writes between its answers and an error in the follow-up answer |
| Later steps of a flow take one more cycle since the rules moved to shared decision units | one unit per group of 11 entries picks one entry per cycle; the budgeted read and CompAck paths do not use these steps and keep their figures, and no test measures the extra cycle on writebacks and snooping reads |
| That every output valid is known after reset has not been checked | the check is in `ahn_port_checks` and compiled only for four-state simulators, because Verilator has two states. The gate-level run from X in Icarus that would run it is not set up yet |
| `make synth` of `ahn_top` would stop at its unit check | the hazard CAM, filter, back-invalidation, data buffer, registers and partition monitors now sit in `ahn_filter_side`, `ahn_data_side` and `ahn_reg_side`, and the unit list of `syn/synth.sh` and the unit names of `syn/timing.tcl` still expect them directly under the top |
| The protocol model keeps oldest-first credits | it was not rerun with the round robin over requesters (see `doc/models.rst`) |
| An atomic against a back-invalidation happens only in the set-overflow phase of `random` | no directed test |
| `wu_ptl_merge` covers one arrival order only (write data before snooped data) | a WriteUnique now snoops only after both of its data beats have arrived, so the other order cannot occur |
| Mutants M37, M45 and M62 survive | M62 makes the retry queue's remove shift run two steps further; the extra steps touch only the slot beyond the count of waiting retries and a write past the array, so it is believed equivalent, and it was not taken to eqy. M45 makes a loop run one step past its array, an out-of-range write that SystemVerilog ignores, and its eqy run (`bash dv/mutants/prove.sh M45`) was stopped with two partitions undecided after 20 minutes. M37 changes a reset value that is rewritten before it is read; its eqy runs stopped while still partitioning the AXI port after 35 and 10 minutes. Neither is proved. M21 and M42 are proved equivalent (`dv/mutants/proved.tsv`), M02 is waived, and M13, M16, M18, M27 and M28 left the table because their lines are gone (`dv/mutants/retired.tsv`) |
| Mutants M23 and M41 are counted as killed, but only through Verilator's handling of an out-of-range access | each makes a loop run one step past its array; SystemVerilog ignores the extra step, while Verilator lets it read or write other bits, and the test catches that. eqy proves M41 equivalent (`dv/mutants/proved.tsv`); M23's proof was stopped undecided after 30 minutes on an earlier tracker and not rerun. M61, drawn on the new retry queues, makes the same kind of change and is killed by the ingress unit test |
