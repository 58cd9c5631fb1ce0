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
- Ingress with a 16-entry request queue, accept or retry in one cycle, retry queues of depth 8 per requester and class (a requester rule in the specification, checked by the testbench), and a credit arbiter: class by weighted round robin with aging, aged classes served in the order in which they aged, then within the class the least recently granted requester first, by a precedence matrix per class. Each requester offers its oldest retry whose partition passes the quota, pool and debt rules, and may be granted a younger retry of another partition ahead of it only once. PCrdReturn is supported.
- Partition admission with minimum and maximum quotas, the shared pool and four IDs held for the top class. A partition at its maximum with retries waiting is open to one waiting class at a time, in turn, so that no class takes all of its freed IDs.
- Hazard CAM with per-line wait chains in arrival order and insert bypass.
- Snoop filter, 4,096 sets by 16 ways in two banks of single-port RAM, SECDED with correction, scrub and a poisoned-way table, fewest-sharers victim choice, parking and replay.
- Eight back-invalidation slots on IDs 88 to 95.
- Tracker flows for every request in the opcode table: ReadNoSnp, ReadOnce, ReadClean, ReadNotSharedDirty, ReadShared, ReadUnique, CleanUnique, MakeUnique, CleanShared, CleanInvalid, MakeInvalid, Evict, WriteBackFull, WriteBackPtl, WriteCleanFull, WriteNoSnpFull, WriteNoSnpPtl, WriteUniqueFull, WriteUniquePtl, the three stash requests, the 18 atomics and PCrdReturn, with DMT (MESH), DCT, partial data merged by source rank, and the 32 exclusive monitors with exclusive CleanUnique and WriteNoSnp.
- Far atomics: AtomicStore and AtomicLoad with all eight operations on 1 to 8 bytes, AtomicSwap and AtomicCompare (2 to 32 bytes), executed once the line is unique at the home, with the operand in a 32-byte store per ID and the ALU (three stages, one operation per cycle) beside the data buffer.
- Stash: WriteUniqueFullStash, StashOnceUnique and StashOnceShared with the target from the request, the stash snoop and DataPull, delivery to the target by DMT, DCT or the buffer, and the decline fallback.
- Snoop engine with multicast and response collection, and a data buffer with merge by source rank and beat checks (source, repeat, DataID) before a merge. The MESH memory port counts each subordinate beat of a home read once, so a repeated beat or one with DataID 2 or 3 is dropped and logged and the read waits for its real beat.
- Bandwidth regulator with a minimum and a maximum token bucket per partition and one memory scheduler for both ports, under the memory slot limit. Back-invalidation work bypasses the buckets.
- AXI4 memory port: 256-bit data, 64 read and 32 write IDs, one two-beat INCR burst per line, WSTRB for partial writes, per-ID order, write confirmed by B, SLVERR and DECERR mapped to error responses. RLAST is checked against the beat count, so a burst of the wrong length is logged and cannot shift the reads that follow on its ARID.
- Partition monitors (trackers held and their peak, memory lines read and written by the partition charged), read over APB from a snapshot.
- A partition whose buckets are both in debt is refused IDs above its minimum quota (new requests are retried and its credits withheld) until a refill ends the debt, so a throttled tenant cannot fill a set with lines that back-invalidation must wait on. A request that a request of another partition waits behind on its line may be sent on that waiter's tokens, and the send is then charged to the waiter, so inside the home no request waits for another partition's tokens and no partition pays for a send it did not gain from.
- APB4 register file with quotas, class weights, bucket rates and depths, memory slots, monitors, event counters (retries, grants, filter ECC, exclusive passes and failures, atomics, stashes pulled and declined), error log and interrupt, and the C header `sw/ahn_regs.h`.
- Error responses with the reserved sink DBID for malformed requests. A response or data opcode that no unit takes, WriteDataCancel included, is dropped and logged once. Memory CompData is taken only from the subordinate node. A snoop error that loses dirty data is followed by SnpCleanInvalid to every requester that kept a clean copy of that data, so no clean copy differs from memory. Broadcast lookups of every request class are specified and tested.
- Block-level port checks (`ahn_port_checks`): no flit without a link credit, APB and AXI handshake rules, quiet outputs during reset, and known outputs after reset for four-state simulators.

## Building and testing

The tools are those of the OpenROAD-based RTL flow image: Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with Yices and Bitwuzla, and rumur from Debian for `make model`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang (with `-Werror`) on both builds (`MEM_PORT` MESH and AXI), and on every unit testbench and the top-level testbench of both builds, with the testbench waivers of `dv/tb_lint.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit testbench in `dv/unit/` and every top-level run in `dv/tests/cases/regress.txt` |
| `make test TEST=name VARIANT=MESH SEED=n` | one unit or top-level test, or several when `TEST` names them (`TEST="regs smoke"`) |
| `make coverage` | every test of `make test` on the coverage build, then the coverage report: line and branch coverage of `rtl/` by file, merged over the unit and top-level runs, and the count of every cover point in `dv/tb/tb_cover.sv`. It fails below 90% of lines or of branches, on a file with logic and no counts, on a passed run that left no counts or a count file that cannot be read, and on a cover point without a hit unless `dv/coverage/known_misses.txt` lists it with its reason (`COVERAGE_KNOWN=` fails on those too) |
| `make test COVERAGE=1 ...` and `make coverage-report` | any set of tests on the coverage build, and the report over the runs of the last such `make test` |
| `make formal` | SymbiYosys proofs in `dv/formal/` at small sizes, one log and one PASS line each, by k-induction (unbounded) unless stated: the credit arbiter's order at four requesters, admission's ID accounting and top-class entries at 8 IDs, the hazard CAM's arrival order per line with every lookup sent exactly once at four entries, the link's credits at the product sizes, the snoop engine's count of each target's answer at three IDs and three requesters and at eight IDs (a power of two) and two requesters, and a bounded check (8 cycles from reset) that the snoop filter's S3 sees the last write to its set, at four sets. Two bounded X checks run two copies of a unit on the same inputs, with every X of the design turned into a free value of its own in each copy, and fail when the copies differ: the credit arbiter's grant at four requesters (8 cycles from reset) and admission's IDs and lookup flags at 8 IDs (6 cycles). Two bounded searches of ten cycles on the snoop engine check that it counts no data beat with DataID 2 or 3 and no data beat from a target whose response arrives in the same cycle. A proof listed in `dv/formal/known_failures.txt`, when that file is present, is reported as KNOWN if it fails with a counterexample. See the Verification section of `doc/architecture.rst`. Each property also runs as an assertion in every simulation, except the X checks, which have no counterpart in a two-state simulator |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, each applied to a copy and run against its catching test (a unit or top-level test, or a proof of `dv/formal/` that must fail with a counterexample). With `COVERAGE=1` the unit copies are built as the coverage build, which lets them reuse the objects of `make test COVERAGE=1`. A kill counts only where the same test passed on the unmutated design in that build folder (a row whose test fails there is reported as BASEFAIL) |
| `make model` | the two rumur models in `dv/model/` (outside CI; each model bounded to 5 requests or operations, see `doc/models.rst`) |
| `bash dv/mutants/prove.sh <id>` | proof that a surviving mutant is equivalent, either with eqy from `dv/mutants/eqy/<id>.eqy` or with SymbiYosys on a miter of the original and the mutated module from reset, from `dv/mutants/miter/<id>.sby` (outside CI, minutes each); proved rows are listed in `dv/mutants/proved.tsv` |
| `make synth [VARIANT=MESH\|AXI] [UNITS="name ..."]` | synthesis in the ASAP7 flow of `$FLOW_HOME` with the macros as black boxes, and setup timing at the slow corner before placement, printed by unit (outside CI, see the Timing section of `doc/architecture.rst`). Without `UNITS` every unit is synthesized as its own top side by side, the top with the units as black boxes, and the netlists are linked and timed together under the top's constraints. `ABC_AREA=1` selects the flow's area script |
| `make pnr [PNR_DESIGN=name]` | (outside CI) layout of one module, the snoop filter `ahn_sf` by default, at the reduced sizes in the ASAP7 flow of `$FLOW_HOME` through routing and the final reports, then `syn/pnr_check.py`, which fails on a missing report or an unreadable line and passes when every net is routed, the router reports no DRC violation, and setup and hold slack are not negative at the WC and BC corners. See Layout |
| `make gates` | (outside CI) synthesis of the whole design at the reduced sizes, then the gate-level testbench `dv/gates/` on that netlist in Icarus, started from X. See Layout |

A top-level run passes when it exits 0 and prints `<test>: N passed, 0 failed`. A run listed in `dv/tests/cases/known_failures.txt` is reported as KNOWN, and does not fail CI, only when it fails exactly as listed: it exits 1 with the closing count `<test>: N passed, 1 failed`, the one failed check printed `KNOWN-ISSUE <tag>:` with the row's tag, and no other error was printed. The listed checks report after every closing check of the run, so the rest of the run is still checked. Any other failure of a listed run, or a pass, fails CI.

`dv/regress.sh` starts one make for all builds and runs, with `JOBS` slots (the core count by default). Each testbench is verilated into its own folder under `build/`, and its C++ is compiled by a sub-make that takes its jobs from the same slots, so a 2-core machine never runs more than two compiles or simulations at once. Objects go through ccache (`build/ccache`) when it is installed. `make mutants` builds every mutant copy in one such pool, the largest builds first. A copy recompiles only the generated files that its edit changed and takes the rest from the cache, which holds them only if the unmutated build used the same flags.

The models are compiled at `-O1` (`MODEL_OPT`) instead of Verilator's default of `-Os`. This was chosen when the age matrix of the memory queue (`ahn_mem_age`) had one always block per pair of the 96 IDs, whose functions took about 130 s of CPU time each at `-Os` against 11 s at `-O1` on the coverage build. The matrix is now written over whole vectors, and `-Os` has not been timed again. The table gives the coverage builds before and after that change, with ccache turned off, as CPU time of the whole command (build and run).

| Coverage build | Before | After |
| --- | --- | --- |
| Memory port testbench (`COVERAGE=1 make test TEST=memport`) | 203 s, 25.2 MB of C++ | 72 s, 5.8 MB of C++ |
| MESH top-level testbench (`COVERAGE=1 make test TEST=read_miss`) | 805 s, 104.7 MB of C++ | 653 s, 78.9 MB of C++ |

### CI

CI runs `.ci/run`. It installs ccache and python3 with apt if they are missing, checks that the tools and the proof solvers (Yices and Bitwuzla) are there, and runs the stages below in this order. It prints the core count and each stage's wall and CPU time, and the first stage that fails stops the run.

| Stage | Command | Fails on |
| --- | --- | --- |
| lint, beside elab | `make lint` | a Verilator or slang warning without a waiver |
| elab | `make elab` | a latch, combinational loop, undriven or multiply driven net |
| test | `make test COVERAGE=1` | a failed run, except one that fails exactly as `dv/tests/cases/known_failures.txt` lists it, and a listed run that passes |
| coverage | `make coverage-report` | a coverage target of `make coverage`, over the counts that the test stage left |
| formal | `make formal` | a proof that does not pass |
| mutants | `make mutants COVERAGE=1` | a row that is not killed, proved, waived or a known survivor |

The tests run on the coverage build, so coverage costs no second compile, and the coverage stage only merges the counts and writes the report. The unit copies of the mutant stage are built with the same flags, so that each one takes the objects that its edit leaves unchanged from the cache that the test stage filled. The top-level copies cannot. A fault in a package function makes Verilator rename the case temporaries that it declares in the model's root header, which every file of the model includes, so such a copy compiled everything again (673 s of CPU for M56). They are therefore built without coverage and compiled at -O0, which took 249 s of CPU for the MESH testbench instead of 600 s. Each copy's models are deleted once its run has a result, so that the stage needs about 0.5 GB of disk per job rather than 14 GB in all. Jobs of the test and mutant stages are limited to one per core and one per 2 GB of free memory.

The figures below come from `.ci/run` on a fresh clone of the current commit with an empty HOME, on an 8-core Xeon at 2.0 GHz that a synthesis run shared during the test stage. It passed: lint and elab clean, 213 unit and top-level runs passed with the 4 known failures, coverage met its targets with the one known miss (lines 99.9%, branches 99.4%, 213 of 214 cover points), the 11 proofs passed, and the mutant table gave 81 killed and 11 proved, with one known survivor and no waiver.

| Stage | 8 cores, wall | 8 cores, CPU |
| --- | --- | --- |
| lint (beside elab) | 27 s | 110 s |
| elab | 40 s | 47 s |
| test | 465 s | 3,209 s |
| coverage | 4 s | 4 s |
| formal | 155 s | 284 s |
| mutants | 471 s | 3,699 s |
| total | 1,136 s | 7,353 s |

No 2-core run of the current table has been measured to its end. The last complete 2-core measurement, with 29 fewer mutant rows and without testbench lint, took 4,560 s (76 minutes). A 2-core run of an earlier commit with the current table passed every stage up to formal (test 1,523 s, formal 216 s) and was stopped in its mutant stage (see known issues).

## Measured results

Figures printed by the tests, seed 1 unless noted (`make test TEST=<test> VARIANT=<build>`; the measurement lines start with `FIGURE`). The throughput target is the MESH build's; the AXI figure is printed beside it.

| Target | Requirement, or our own budget | MESH | AXI | Test |
| --- | --- | --- | --- | --- |
| Throughput, four classes, 150-cycle memory, 32 requesters missing the filter | at least 0.45 lines per cycle (MESH) | 0.470 | 0.448 | `throughput_four_class` |
| Throughput, one class | at least 0.45 lines per cycle (MESH) | 0.451 | 0.438 | `throughput_one_class` |
| Fairness, 32 requesters saturating one class and one partition over 100,000 cycles | ratio at most 1.15 | 1404 / 1403 = 1.001 | 1367 / 1366 = 1.001 | `fairness_saturate` |
| Starvation, worst wait of a retried request in counted grants of its class (Starvation section of the Interface chapter) | at most 64 | 31 | 31 | `fairness_saturate` |
| The same, one requester with 8 retries of class 0 waiting beside 31 with one each | at most 64 | 31 | 31 | `retry_rr_eight_vs_one` |
| The same, a declined stash while retries of all four classes wait | at most 64 | 29, 29, 29, 28 (classes 0 to 3) | 29, 29, 29, 24 | `stash_decline_all_classes_retrying` |
| The same, partitions 0 and 1 capped at their maximum quota beside retries of partitions 2 and 3, four classes, 10% of credits returned | at most 64 | 21, 24, 17 in partitions 2 and 3 (class 3 had none there); 33, 39, 31, 34 in the capped ones | 26, 23, 22, 12; 29, 31, 31, 34 | `retry_flood` |
| The same, retries of classes 0 and 1 into one capped partition beside 30 requesters retrying into an open one | at most 64, and at most 3 IDs of the capped partition to the other class between two grants to a waiting class | 24, and 1 | 24, and 1 | `retry_held_two_classes` |
| The same, a requester whose oldest retry waits in a rare capped partition while its younger retries are admissible, beside requesters that wait only in the rare one | at most 64, one younger grant ahead of the oldest | 5 grants of the rare partition to others, 1 younger grant, 28 for every retry | 5, 1, 28 | `retry_rare_partition_older` |
| The same, retries and a reset of the home in mid-traffic | at most 64 | 31, 31, 31, 12 | 29, 31, 29, 13 | `reset_mid_traffic` |
| Starvation across classes, grants of other classes while a class with a waiting retry has none, CLASS_AGE_LIMIT 1, CLASS_WEIGHT 0xF12D, classes 0 to 2 waiting on freed IDs (bound of the Starvation section) | at most 1 + 3 + 2 = 6 | 2, 2, 2 (classes 0 to 2) | 2, 2, 2 | `class_age_limit_1` |
| The same, CLASS_AGE_LIMIT 2, CLASS_WEIGHT 0x4222, four classes waiting | at most 7 | 3, 4, 3, 3 | 3, 4, 3, 3 | `class_age_limit_2` |
| The same, checked for every waiting retry of a partition not held back in every run with retries, for example the flood of four classes with capped partitions | at most CLASS_AGE_LIMIT + 5, here 13 | 7, 6, 5 (class 3 had none there) | 8, 7, 6, 6 | `retry_flood` |
| Isolation, protected partition (16 reserved trackers, 30% minimum rate) under a flood of the other 15 | at least 90% of solo | 96.4% | 96.2% | `partition_flood` |
| The same run, spread of throughput among the 15 equally configured flood partitions | ratio at most 1.15 | 0.0120 / 0.0120 = 1.000 | 0.0135 / 0.0135 = 1.004 | `partition_flood` |
| The same flood with the 15 flood partitions' maximum rates adding up to 0.092 lines per cycle, below memory's 0.3 | at least 90% of solo, and each flood partition within its maximum rate times the window plus its depth | 89.5%, every flood partition within its bucket | 89.5%, every flood partition within its bucket | `partition_flood_max_rate` (fails, see known issues) |
| Isolation, the same protected partition reading one full filter set beside a tenant held to 1/1024 lines per cycle that sends ReadUniques to that set | at least 90% of solo | 97.7% | 98.0% | `binv_throttle` |
| The same run, the tenant's memory lines against its maximum bucket, counted at the memory model | within its maximum rate times the window plus its depth and what it owes | 38 lines in 23,000 cycles against 23.5 tokens (the excess is owed debt, see known issues) | 38 against 23.5 | `binv_throttle` |
| Protected reads on lines that a tenant in memory debt also targets, worst latency against the bound the test derives from the Bandwidth regulation section | within the bound | 682 cycles, 0.09 of the bound | 800 cycles, 0.10 of the bound | `debt_hold_same_line` (seeds 1 to 10 pass in both builds) |
| RXREQ flit to TXREQ flit, filter-missing read | our budget of at most 9 cycles (no requirement) | 9 cycles | not measured, memory reads leave on AR | `smoke` |
| The same, eight filter-missing reads arriving on consecutive cycles, their sets alternating between the two filter banks | our budget of at most 9 cycles | 9 cycles at worst | not measured | `read_miss_back_to_back` |
| The same, eight such reads with their sets in one filter bank | no budget | 13 cycles at worst | not measured | `read_miss_back_to_back` |
| CompAck to ID reusable, at the tracker's retire output | our budget of at most 2 cycles (no requirement) | 2 cycles | 2 cycles | `smoke` |
| The same, 32 held CompAcks released in a burst while writes retire through the scheduler | our budget of at most 2 cycles | 2 cycles at worst | 2 cycles at worst | `compack_retire` |
| The same, seen at the ports as CompAck on RXRSP to the PCrdGrant that the freed ID carries to a retry waiting in a partition at its maximum | our budget of at most 5 cycles (2, then 1 for leaving the maximum and 2 for the grant, see Budgets in `doc/architecture.rst`) | 5 cycles | 5 cycles | `smoke` |

Every top-level run with retries counts each retry's wait in segments, as the Starvation section gives it, checks every segment against 64 and prints the worst per class, held partitions included. Beside it each run prints, with no target, the wait until the grant charged to that very retry, which also counts the requester's own older retries (up to 274 grants in `retry_flood`, 254 in `retry_rr_eight_vs_one` and 45 in `fairness_saturate`). The protocol model (`make model`) grants least recently granted first only in part, see known issues; its run found no error in 2,436,897 states in 68 s on 8 threads, and the filter pipeline model none in 1,870,552 states in 41 s.

### Synthesis

Synthesis at 450 MHz (2,222 ps) in the ASAP7 flow, slow corner, before placement, from `make synth` with the flow's speed script. Every unit is synthesized as its own top, with 30% of the period outside each of its ports. The top is synthesized with the units as black boxes, and the netlists are then linked and timed together under the top SDC, where only the top ports carry budgets. Slack is taken after the resizer's design repair, with the unrepaired figure in parentheses where it differs. The time is the unit's wall time with timing, against the 30-minute limit.

The figures below come from one `make synth VARIANT=MESH` and one `make synth VARIANT=AXI` on the current RTL, in which every unit was synthesized again because the flow settings had changed (the tracker is now built per build). The register file has changed since only in assertions, which synthesis does not read. The linked rows time the reset from its input through the reset stages (see the Timing section of `doc/architecture.rst`), which meet the period with 1,535 ps in both builds.

| Unit | Cells | Flops | Macros | Worst slack | Worst path | Time |
| --- | --- | --- | --- | --- | --- | --- |
| `ahn_link` | 48,059 | 9,605 | 0 | +584 ps (+590 ps) | RXREQ valid input to the next-flit load output, depth 8 | 67 s |
| `ahn_ingress`, linked with its two units | 154,951 | 11,620 | 0 | +96 ps (-218 ps) | debt input through admission's masks, the head's admission, the arbiter's check and the grant to a retry queue's partition register, depth 41 | 45 s, linked 159 s |
| `ahn_admission` | 24,609 | 2,637 | 0 | +364 ps (+334 ps) | head partition input to the after-allocation mask output, depth 14 | 107 s |
| `ahn_credit_arb` | 22,166 | 3,126 | 0 | +380 ps (+386 ps) | admission mask input to the grant valid output, depth 13 | 94 s |
| `ahn_hazard` | 55,461 | 9,595 | 0 | +569 ps (+708 ps) | retire input to the lookup output register, depth 24 | 318 s |
| `ahn_sf` | 59,400 | 5,184 | 64 | +98 ps (-250 ps) | a parked lookup's wait flags through the replay pick, the S1 choice and the write queue's drain to a macro enable, depth 53 | 215 s |
| `ahn_binv` | 5,466 | 732 | 0 | +763 ps (+795 ps) | presence register to the snoop job output, depth 15 | 27 s |
| `ahn_tracker` | 167,293 | 21,747 | 0 | +5 ps (+181 ps) | filter response input through the first step to an entry's to-do register, depth 38 | 562 s |
| `ahn_tracker`, AXI build | 167,372 | 21,747 | 0 | +5 ps (+181 ps) | the same path | 641 s |
| `ahn_snoop` | 174,355 | 20,856 | 0 | +484 ps (+490 ps) | strap input `i_rn_base` to the snoop's target ID, depth 8 | 349 s |
| `ahn_databuf` | 158,156 | 21,938 | 8 | +110 ps (+88 ps) | RXDAT input through the beat checks to the memory beat ready output, depth 21 | 420 s |
| `ahn_databuf`, AXI build | 165,472 | 22,810 | 8 | +122 ps (+192 ps) | RXDAT input to the merge's old-word read, depth 40 | 457 s |
| `ahn_atomic_path` | 34,951 | 5,046 | 8 | +28 ps (+124 ps) | send ID input to the CompData byte enables, depth 21 | 79 s |
| `ahn_memport_mesh` | 147,831 | 18,896 | 0 | +183 ps (+206 ps) | tracker request input through the send on arrival to the issue valid output, depth 20 | 293 s |
| `ahn_memport_axi` (AXI build) | 149,362 | 18,953 | 0 | +173 ps (+230 ps) | back-invalidation request input through the send on arrival to the issue valid output, depth 17 | 322 s |
| `ahn_regs` | 15,210 | 1,684 | 0 | +583 ps (+622 ps) | reset input to PSLVERR, depth 8 | 53 s |
| `ahn_part_mon` | 11,806 | 2,502 | 0 | +862 ps (+931 ps) | retire input to the peak register, depth 15 | 38 s |
| `ahn_top`, MESH, linked | 1,034,623 | 129,644 | 80 | +98 ps (-246 ps), no failing end | the filter's path above, inside the filter, depth 53. No path between two units is among the 2,000 worst ends | 712 s |
| `ahn_top`, AXI, linked | 1,043,092 | 130,573 | 80 | +83 ps (-246 ps), no failing end | strap input `i_sn_nid` through the data buffer's source check of memory data to the AXI memory port's error register, depth 41 | 753 s |

A unit on its own has 30% of the period outside each port, so its worst path usually starts or ends at a port and carries that budget, and the unit meets the period by less than the same logic does when linked. The tracker's worst path, for example, starts at the filter response, which leaves the filter's S4 register in the linked design, where the tracker's worst path meets with 464 ps.

Before this round the linked design failed by 470 ps (MESH) and 444 ps (AXI), on the path from the tracker's memory pick through the memory port's send on arrival to the regulator's own-partition flags. The changes that closed it are described in the Timing section of `doc/architecture.rst`: the tracker's memory request and retire leave from registers, the regulator sorts only queued requests from registers, the snoop engine opens a job from a register, the ingress and admission decide from registers formed a cycle ahead, and tracker updates enter the filter from a two-entry queue.

### Layout

The whole design is about a million cells, more than one layout on our 24 GB machines can take (about 30,000 cells route in an hour, and 60,000 need 18 GB). The layout therefore takes the same RTL at reduced sizes, which `syn/config.mk` sets as defines of `rtl/ahn_pkg.sv` when the flow runs with `AHN_SIZE=reduced`. Every width that depends on a size follows it, and the filter moves to the 64x28 platform macro behind the same RAM wrapper. The product sizes stay the defaults.

| Size | Product | Reduced |
| --- | --- | --- |
| Requesters | 32 | 4 |
| Home IDs (requests, back-invalidations) | 96 (88, 8) | 15 (11, 4) |
| Request queue | 16 | 4 |
| Snoop filter | 4,096 sets by 16 ways, 64 macros of 2048x39 | 128 sets by 4 ways, 16 macros of 64x28 |

Even so the whole design synthesizes to 248,281 cells at the reduced sizes (the synthesis of `make gates`), because the 256-bit data path of the links, the data buffer, the atomics and the memory port does not shrink with these sizes. `make pnr` therefore lays out one module at a time, named by `PNR_DESIGN` (the snoop filter by default), with the port budgets of `syn/ahn.sdc` on its own ports. The partitions, classes, retry depth and link credits keep their product values, and the AXI build does not elaborate at the reduced sizes because its AXI IDs are taken from the home ID. Only the MESH build is used.

The synchronous resets are mapped as a gate in front of each flop (`syn/dff_map.v`) for the reduced builds, and both layouts below use that map.

Five modules pass `make pnr`, and the link layer has had one attempt that failed (below). The back-invalidation unit (`ahn_binv`) is small and has no macros, so it proves the flow end to end in half an hour. The snoop filter (`ahn_sf`) holds all 16 macros of the reduced build and is the one that needs a floorplan of its own.

The fakeram7_64x28 macro is 14.63 by 6 um and blocks M1 to M4. All 65 of its signal pins sit on M4 along one short side, one on every track. An earlier run of the filter left macro placement to the flow's macro placer with 2 um halos, and it packed the macros so that several pin sides faced another macro across a 4 um channel with no rows in it. Detailed routing ended its first pass with 10,160 violations after 54 minutes on an overloaded machine, and that run was stopped.

The macros are now placed by `syn/filter_macros.tcl` in two columns of eight at the left and right core edges. Bank 0 stands on the left, mirrored, and bank 1 on the right, so that every pin side faces the core. Rows stop 4 um short of each pin side (`MACRO_ROWS_HALO_X`), which leaves room to turn the M4 pin stubs onto M3 and M5, and the macros of a column are about 4 um apart. The I/O pins are kept on the top and bottom edges, because the sides are behind the columns. The core is sized at 35% utilization and placed at a density of 0.50 rather than 40% and 0.60. For every reduced layout, setup and hold are repaired to a margin of 20 ps at clock tree and global routing, because the flow repairs no timing after detailed routing.

Both layouts pass `make pnr`. They shared the 8-core machine with other jobs, so their wall times are long for their size. The filter was laid out on the current RTL with `make pnr PNR_DESIGN=ahn_sf PNR_CORES=4`, in one run from synthesis to the final report, at a load average of about 11.

| Figure | `make pnr PNR_DESIGN=ahn_binv` | `make pnr PNR_DESIGN=ahn_sf` |
| --- | --- | --- |
| Cells after synthesis | 1,939 | 21,718 |
| Macros | 0 | 16 (fakeram7_64x28) |
| Core area | 606 um2 | 12,392 um2 |
| Utilization after synthesis, after routing | 41%, 49% | 35%, 37% |
| Signal nets, unrouted | 2,616, 0 | 22,795, 0 |
| Router DRC violations | 0 | 0 |
| WC setup, hold slack | +629.8 ps, +27.5 ps | +36.7 ps, +91.3 ps |
| BC setup, hold slack | +1,129.0 ps, +23.5 ps | +626.8 ps, +25.4 ps |
| Check | PASS | PASS |

| Stage | `ahn_binv` wall time | peak memory | `ahn_sf` wall time | peak memory |
| --- | --- | --- | --- | --- |
| Synthesis | 33 s | 287 MB | 70 s | 339 MB |
| Floorplan and macro placement | 65 s | 312 MB | 36 s | 411 MB |
| Placement and repair | 130 s | 422 MB | 182 s | 766 MB |
| Clock tree and repair | 45 s | 338 MB | 303 s | 697 MB |
| Global and detailed routing | 1,458 s | 1,632 MB | 3,502 s | 17,024 MB |
| Fill and final report | 95 s | 401 MB | 100 s | 1,184 MB |
| Total | 1,825 s | 1,632 MB | 4,194 s | 17,024 MB |

In the back-invalidation unit the worst setup path at both corners runs from the state register to the `o_snp_job` output. The worst hold paths run from inputs (`i_snp_done` at WC, `i_victim` at BC) to flops. Of its 742 repair buffers, 437 were added on ports, 229 for hold and the rest for fanout.

The partition monitors, the register file and the hazard CAM were laid out one after another with `make pnr PNR_DESIGN=<name> PNR_CORES=2`, on the RTL of the timing changes' starting point, while eight test and synthesis jobs shared the machine. Their RTL has not changed since, except that the hazard CAM now takes one more bit of the filter's response (the retry flag of an update) and passes one more bit to its lookups, both unused by its logic, and that three assertions of the APB requester moved from the register file to the block's port checks, which synthesis does not read. The figures are those printed by `syn/pnr_check.py`.

| Figure | `ahn_part_mon` | `ahn_regs` | `ahn_hazard` |
| --- | --- | --- | --- |
| Cells after synthesis | 10,498 | 14,648 | 6,942 |
| Signal nets, unrouted | 11,921, 0 | 19,663, 0 | 7,775, 0 |
| Router DRC violations | 0 | 0 | 0 |
| WC setup, hold slack | +648.5 ps, +102.6 ps | +336.7 ps, +84.8 ps | +656.8 ps, +66.9 ps |
| BC setup, hold slack | +1,174.4 ps, +47.2 ps | +679.2 ps, +38.5 ps | +1,166.2 ps, +34.6 ps |
| Wall time, of which routing | 2,110 s, 1,787 s | 3,565 s, 3,181 s | 2,018 s, 1,756 s |
| Peak memory | 4.2 GB | 5.2 GB | 3.3 GB |
| Check | PASS | PASS | PASS |

The link layer (`make pnr PNR_DESIGN=ahn_link`) stopped in clock tree synthesis after 589 s. Its flit registers take the port inputs with no logic in front, and after the clock tree is built each such input misses hold by about 200 ps, because the SDC's minimum input delay of 30 ps stands for a launching flop on an ideal clock while the capturing flop's clock now arrives through the tree. The resizer inserted 8,183 hold buffers and stopped at its buffer limit with 200 ps still missing. In the linked design the launching flops sit on the same clock tree, so the fix belongs in how the unit's input delays are stated, and it changes every unit's synthesis key, so it was left for a second attempt.

In the filter, global routing found no overflow on any layer, with M2 at 29% and M3 at 32% of their capacity, in 467 s. Detailed routing took 3,030 s and peaked at 17.4 GB, against 9.7 GB in the previous layout of the filter. Its first pass left 9,752 violations, and the later passes brought them to 0. The first pass of the earlier run with the placer's macro positions left 10,160, so the floorplan mainly spares the macro pin sides, and the rest is the router's usual cleanup on M2, where the standard-cell pins are reached. After routing the worst WC setup path runs from a parked lookup's wait flags to the `o_lookup_ready` output, within the 30% port budget of the unit, and the worst BC hold path from a write queue drain register to a macro's write data input.

The gate-level testbench (`dv/gates/ahn_gates_tb.sv`) runs in Icarus Verilog 13 on the synthesized netlist of the whole design at the reduced sizes, with the platform's cell models and our own models of the RAM macros, and nothing initialized. The top-level testbench cannot run there, because it needs classes, DPI and the C model. The bench holds reset for 8 cycles and checks the outputs as the Reset and initialization section gives them: PREADY, PSLVERR and the interrupt low from the third cycle of reset, every other valid, credit return and ready from the fourth, and every one of them known in every cycle after reset. It reads CLASS_WEIGHT in cycle 0 and expects PREADY in cycle 1 with the reset value 0x1111. It then sends a ReadShared that misses the filter and expects a ReadNoSnp to the subordinate with the fields of the Interface chapter, and a second ReadShared to the same line from another requester, which must be sent to the first requester as SnpSharedFwd. It goes on with a WriteNoSnpFull and a WriteUniqueFull to a line no one holds (DBIDResp, the write and both data beats to the subordinate, Comp), a request retried while its partition is held at a maximum quota of 1 (RetryAck, no PCrdGrant while the ID is held, the PCrdGrant after the CompAck, the credited request sent again with AllowRetry clear), a read of a line held UD whose owner returns its data to the home (CompData to the reader and the line written to the subordinate), and a read forwarded by DCT followed by a read that must be sent to the new SD owner. Every step must send exactly the flits it expects on each channel, and each of the 15 control outputs is checked on its own in every cycle after reset, so a failure names the output and the cycle. The same bench passes on the RTL at the reduced sizes in Verilator.

`make gates` passes. In the first two cycles of reset the link credit returns and the TX valids are X, and in the first one PREADY and `o_irq` as well, because the two reset registers in front of the logic start at X, which the Reset and initialization section allows. From the third cycle of reset on every control output is low, and after reset every one is known in every cycle. The register read returns the reset value of CLASS_WEIGHT, the ReadNoSnp is seen on TXREQ in cycle 74 and the SnpSharedFwd on TXSNP in cycle 98, the retried request's RetryAck in cycle 268 and its PCrdGrant in 303, the dirty owner's snoop in 413, and the run ends 668 cycles after reset, with the same cycle for every step in Verilator on the RTL and in Icarus on the netlist. The last full run, on the current RTL, gave the same cycles. Its synthesis took 7.5 minutes (430 s of CPU time) for 248,378 cells. With the netlist up to date, `make gates` takes about a minute. Until the bench followed the Reset section it required every control output low from the first edge of reset, which the netlist cannot give and the specification does not ask.

The first runs stopped being informative two cycles after the first request was taken, when `o_txrsp_valid`, the other TX valids, `o_rxreq_lcrdv` and `o_irq` turned X. Yosys can take an unpacked register array for a memory, and the reset of such an array then becomes a write port, which ABC folds into the next-state logic as `(~Q | a) & (Q | b)`. That is zero in reset but stays X when Q starts at X, and the flop map of `syn/dff_map.v` cannot keep a reset that Yosys never saw. The ingress count of waiting retries per class and partition (`waiting_r` in `ahn_ingress.sv`) was such an array, so the first request's accept decision was X. The count is now a packed array with its next value formed in `always_comb` and a plain synchronous reset. The registered offers of the credit arbiter (`kept_r` and `patched_r`) were inferred in the same way and are packed now as well, although no X from them reached a port. A register array with a reset should therefore be packed. The only register array that Yosys still takes as a memory is the operation field store of the atomics (`fields_r` in `ahn_atomic_path.sv`), which has no reset.

### Coverage

CI's coverage stage reports over the runs of its test stage (`make coverage-report`, or `make coverage` on its own). In the CI run above, 213 runs left counts (the 4 known failures stop at their listed check and write none). Over the lines and branches that Verilator instruments in `rtl/`, after the two rows of `dv/coverage/exclusions.txt`, lines reached 3,990 of 3,994 (99.9%) and branches 1,159 of 1,166 (99.4%), against 90% each. Each exclusion row quotes the text of the lines it names, and the report fails when a named line no longer holds that text. 213 of the 214 cover points of `dv/tb/tb_cover.sv` were hit. The miss, `clean_shared_o`, is listed in `dv/coverage/known_misses.txt` with its reason (see known issues). The files below 100% of either are listed here; the full table and the missed lines are in `build/coverage/`.

| File | Lines hit | Branches hit |
| --- | --- | --- |
| `ahn_bwreg.sv` | 150 / 152 (98.7%) | 42 / 44 (95.5%) |
| `ahn_credit_arb.sv` | 203 / 203 | 52 / 54 (96.3%) |
| `ahn_mem_age.sv` | 11 / 13 (84.6%) | 2 / 2 |
| `ahn_ram_1p.sv` | 18 / 18 | 10 / 12 (83.3%) |
| `ahn_ram_1r1w.sv` | 13 / 13 | 7 / 8 (87.5%) |

## Known issues

| Issue | Reason |
| --- | --- |
| The hazard CAM has 88 entries, where the requirements ask for a 96-entry line CAM | it holds the 88 request IDs. Back-invalidations on IDs 88 to 95 never enter it. A lookup that meets a live back-invalidation parks in the filter and replays, and the slot waits for the line's head, so the line's order is kept without those eight entries |
| The two-entry update queue in front of the filter was not reviewed before it was built | it was added after the review of the other timing changes, when the first linked run of them failed by 17 ps on the tracker's update pick into the filter's S1. It delays every filter update by one cycle and passes the top-level tests that were run on it, but no reviewer worked cases through it |
| `retry_class_regs_mid_flood` fails in AXI | the test replays every grant through the class weights and aging, and the grants of its capped flood partition against that partition's turn among the waiting classes. In AXI the replay of 6,176 grants, 709 of them of the capped partition, found no grant the rules forbid, but the shared pool may be full at most grants (surely open at only 482), so 4,078 grants have more than one reading and the test's guard against an unchecked replay fails. The run's other checks pass. The MESH run passes |
| Class weights have no effect inside a capped partition | its freed IDs go round the waiting classes in turn, which is what bounds the IDs taken by other classes. The weights act between partitions that are not capped |
| The bound of 3 IDs to other classes is not given for a partition held back only by a full shared pool, nor after a turn has moved on for lack of an offer | the shared pool has no turn of its own |
| The sharing check of a capped partition infers a lapse of the waiting class's offer from the ports | a requester whose oldest retry of the class lies in another partition is counted as possibly not offering, although it may still have its one younger grant left. In `retry_flood` every excess over 3 IDs (26 in MESH, 24 in AXI) came after such a stretch of 53 to 759 cycles in which every such requester had already used that grant |
| A requester whose oldest retry of a class waits in a held partition gets no other grant of that class | after its one grant of a younger retry it offers only the oldest until that is granted, which is the price of bounding the oldest retry's wait (review rows C7 and C13 to C19). Its other retries are checked under the held rule of the oldest one's partition. It costs that requester throughput, which no test measures |
| The starvation bound of a held partition has no margin | it is 31 x 2 + 2 = 64 grants, for one younger grant ahead of the oldest and two grants decided before an offer reaches the arbiter |
| The starvation measure cannot see a stall in which no grant is sent | a stall of the first form of the capped-partition turn was caught only by the sharing check of `retry_flood`, not by the 64-grant check nor the testbench's progress watchdog |
| The per-retry wait is not bounded by 64 grants | a PCrdGrant is a credit for a requester, class and partition, and the requester spends it on its oldest retry of that class and partition, so a retry behind its requester's own older retries waits for them (up to 274 grants in `retry_flood`). When N retries of one class wait at once the last one served waits at least N - 1 grants in any order |
| The protocol model keeps only the requester granted last, not the whole order | the full least-recently-granted order ran past the model's time limit (stopped at 3.6 million states); the reduced model allows every order the RTL can produce and more (see `doc/models.rst`) |
| A throttled tenant's memory lines exceed its maximum rate times the window plus its bucket depth | a request that a back-invalidation waits on is sent without tokens and charged as debt, as the Bandwidth regulation section gives it, so the tenant of `binv_throttle` read 38 lines against 23.5 tokens; the test's bound adds the lines the partition owes. A partition whose minimum rate is above its maximum can also send beyond its maximum at the minimum-bucket levels |
| `partition_flood_max_rate` fails in both builds | the flood of `partition_flood` with the 15 flood partitions' maximum rates adding up to 0.092 lines per cycle, below memory's 0.3. Every flood partition stays within its maximum rate times the window plus its depth, but the protected partition keeps 89.5% of its solo throughput in both builds against the target of at least 90%, and the run's other checks pass. The regulator grades only queued requests, from registers, so a queued memory request leaves one cycle later than an unqueued one. The ordinary flood of `partition_flood` keeps 96% |
| The debt cycles are checked only at the MESH memory port | the case `regulator_debt_cycles` of the memory port unit test checks the debt from the third cycle after the send that causes it and its end one cycle after a refill brings the bucket to zero. The AXI port's unit testbench ties off the waiter inputs, and no test checks the grant cycles at the ingress |
| Partition monitors count transactions, not credits granted and not yet spent | the specification defines the tracker monitor that way; admission's own count, which includes held credits, is not exported |
| Some snoop errors are reached only by directed tests | `random` injects errors on every snoop but never poisons a set, and `poison_clear_random`, which poisons sets under traffic, injects no snoop error, so broadcast snoops with errors are reached only by `broadcast_read_dataless`, `broadcast_snoop_error` and `broadcast_write_unique`. Copyback data and exclusive stores carry no injected error, and memory write errors are injected by `mem_error_resp` and `lost_dirty_write_error` only |
| The reference model stops on one broadcast case and binds some snoops to the oldest request of the line | it stops on a CleanShared whose broadcast lookup hits an entry owned by another requester, because the Interface chapter does not say whether that update keeps the requester's presence bit (no test reaches it). The snoops of dataless, write, atomic and stash requests and an atomic's early home read are bound to the oldest waiting request of the line, which is wrong behind a retried request whose RetryAck waits for a TXRSP credit; only the broadcast read's early memory write is bound correctly (`broadcast_write_behind_retry`). Found by reading the model, no test reaches the others |
| The classes that send an update after a broadcast lookup hits the line's entry are not given by the Interface chapter | the reference model's rule (Verification section of `doc/architecture.rst`) was settled after seeing the design's filter entries, so `broadcast_overflow_hit` checks agreement with the design there rather than an independent expectation. The chapter also does not say whether a WriteNoSnp lookup finds a double error in its set; the model assumes it does, and the tests avoid the question |
| The Interface chapter gives a requester no rule for a line received with DERR | the requester models drop a clean line (SC or UC) received with DERR on either beat and keep a UD line, which is the only copy of its dirty data. `random` reaches a read of a lost dirty line by the requester that was sent it (6 to 13 times per run on seeds 1 to 3) |
| Later steps of a flow take one more cycle since the rules moved to shared decision units | one unit per group of 11 entries picks one entry per cycle; the budgeted read and CompAck paths do not use these steps and keep their figures, and no test measures the extra cycle on writebacks and snooping reads |
| A retire that is not caused by a CompAck, and a memory request from a later step of a flow, each leave one cycle later than before the timing change | the scheduled retire pick and the memory pick now leave the tracker from registers. A queued memory request leaves at least two cycles after it reaches the memory port, because the regulator grades only queued requests, from registers. No budget covers these steps, and no test checks the two cycles of a queued request |
| The tracker matches a CompAck on the RXRSP flit at the port, one cycle before the link's head register shows it | the retire then starts from flops within the two-cycle CompAck budget. This relies on RXRSP being popped in every cycle, which an assertion checks in every simulation |
| The gate-level run covers a few flows only | it sends reset, one register read, reads with a miss, a forwarding snoop, a dirty owner and DCT, two full writes and one retried request, all in class 0 of the MESH build. It sends no partial write, error, atomic or stash, so a register that is X after reset and first read on those paths is not seen. The registers that a snapshot after reset showed X where Yosys merged a reset with an enable (the snoop issue stage's `issue_fwd_r`, `issue_left_r` and `issue_stash_r`, the filter's `s2_op_r`, `s4_old_r` and `o_rsp`, the memory port's `o_txreq` fields, the hazard CAM's `o_found`, the snoop engine's `summary_r` and `beat_full_r`) were not traced, and no control output was X in any cycle after reset of this run |
| The whole design is not laid out, and `make pnr` passes for five modules only | at the reduced sizes the design is 248,281 cells after synthesis, too many for one layout on a 24 GB machine, so modules are laid out one at a time. The back-invalidation unit, the snoop filter, the partition monitors, the register file and the hazard CAM pass. The link layer failed its first attempt in clock tree synthesis, on hold at its port inputs (see Layout). The ingress, tracker, snoop engine, data buffer, atomic path and memory port, the paths between units and the AXI build have no layout. The hazard CAM was laid out before its last RTL change (two bits that its logic does not use) |
| `wu_ptl_merge` covers one arrival order only (write data before snooped data) | a WriteUnique now snoops only after both of its data beats have arrived, so the other order cannot occur |
| No 2-core CI run of the current mutant table has been measured to its end | the 8-core run of the current commit took 1,136 s and 7,353 s of CPU, so two cores need at least 3,700 s. A run of an earlier commit with the same table on two cores (`taskset -c 0,1`) passed lint (111 s), elab (45 s), test (1,523 s), coverage and formal (216 s), and was stopped 13 minutes into its mutant stage, with 6 of 93 copies done (the top-level copies are built first), so it gives no total. The last complete 2-core run, with 29 fewer mutant rows and without testbench lint, took 4,560 s against the limit of 7,200 s |
| Mutant rows M11, M12, M13, M16, M18, M24, M25, M27, M28, M44, M59 and M60 are retired | The lines of M12, M13, M25, M59 and M60 are gone with their logic (`dv/mutants/retired.tsv`). M16, M18, M27 and M28 lost their lines when S3 of the filter moved to its own module, and rows M71 to M74 put the same faults on the lines that now do their job. The line of M44 is gone since the S3 bypass takes a one-hot select. M11 lost its line when the tracker's memory request moved into a register, and M24 when the ingress began to check a request as it enters the link's head register; rows M100 and M75 carry their faults on the lines that now do those jobs. No row is waived |
| Mutants M02, M23, M37, M41, M61, M62, M71, M90 and M110 have no test that catches them | M23, M41, M61 and M90 each make a loop run one step past its array, which SystemVerilog ignores, so no test can catch them. The tests of the first three failed only through Verilator's handling of the out-of-range access, and that of M90 passed. eqy proves them equivalent, as it does M42, M45 and M70 (`dv/mutants/proved.tsv`, `bash dv/mutants/prove.sh <id>`, outside CI). M02, M62 and M71 leave a difference at their own module's ports that no reader takes, and M37 changes a reset value that is rewritten before it is read. Each is proved by a miter from reset, with k-induction and asserted invariants, at the ports of its module or where the difference is read. M62 and M71 are proved at reduced sizes (two requesters, and for M71 a filter of 4 sets by 2 ways). The M62 miter is a cut of the retry queues and the credit arbiter, and the M02 miter compares the payload only while it is valid, so both rest on readers that were read, not proved, to use the payload or part_id only with valid. The miters of M02, M37 and M71 set the undefined result of a case without a match to zero in both copies rather than giving each copy a free value. `make mutants` counts a proved row as proved and does not build or run its test |
| Mutant M110 is a known survivor | it makes the tracker's held idle retire drop its entry when a CompAck retire takes the same cycle, and the entry, still idle, is picked again and retires some cycles later. Only the latency of a retire that the specification does not bound changes, so a test could catch it only by checking the RTL's own timing, and it is not equivalent because the retire output differs in those cycles (`dv/mutants/known_survivors.tsv`) |
| Testbench lint relies on waivers for class members and testbench arithmetic | `make lint` lints every unit testbench and the top-level testbench in both builds with Verilator and slang. Verilator does not follow members read or set through class handles, so `dv/tb_lint.vlt` waives whole-signal UNUSEDSIGNAL in six testbench files and UNDRIVEN for five named members, and a member that really is unused there is not reported. Width conversions, partly read structs, blocking assignments and process initializers in testbench code are waived by rule for `dv/` files only, and the 20 blocking assignments of the top level were not reviewed one by one |
| The smoke test measures CompAck to ID reusable at the tracker's retire output | the ID's release cannot be seen at the ports, so the test probes the retire output, as the earlier separate testbench did, and also bounds the port-level path from CompAck to the PCrdGrant that the freed ID carries (5 cycles). The AXI build has no figure for a filter-missing read, because the 9-cycle budget is the one to TXREQ and the Interface chapter gives none to AR |
| A stray of an earlier snoop round on a reused home ID can count as an answer | once the new round's snoop to the same node has left, the snoop engine cannot tell such a stray from the answer (Snoop answers section of the Interface chapter). Requesters never send one |
| Three snoop engine errors within two cycles log only two | the second error of a cycle waits one cycle, and a third in that next cycle is not logged (Where requests meet table) |
| The reference model stops the run on a stray snoop response | the Snoop answers section makes a second SnpResp from a target, or one from a node that was not snooped, a dropped and logged stray, but the model fails the run on it and no test sends one. `snoop_stray_beat` sends stray data beats of two kinds (from a requester that was not snooped, and a repeated DataID 0 from the owner) in three flows; a beat before its snoop was sent and DataID 2 or 3 are covered by the snoop engine's unit test and proofs only |
| A memory burst cut short by RLAST leaves the second half of its line stale | the read is answered with DERR, as the AXI4 memory port section gives it, so a requester that ignores DERR would see old data |
| Simulation is two-state, so no run sees an X | every run starts from random state instead, with `+verilator+rand+reset+2` and a `+verilator+seed` that `dv/regress.sh` draws from the run's name and writes at the top of its log. Each run sees one draw, so a register without a reset is caught only when that draw reaches a port or an assertion during the run. A read past an array is not seen either, because Verilator wraps the index of an array of power-of-two size (M112 reads requester 0 a second time) and gives the read of M21 one value per run drawn from `+verilator+seed` (the ingress test failed on M21 with `+verilator+seed+2`, `3` and `4`, and passed with the seed of 1). Such reads are caught only in the credit arbiter and admission, by the X checks of `make formal`, which kill M21 and M112 (`make mutants ROWS="M21 M112"`) |
| The filter proof is bounded at 8 cycles from reset, and the admission proof carries traffic on 2 of 16 partitions | k-induction on the filter timed out after 15 minutes; 8 cycles reach the S4 and write-queue bypasses but not a drained write (9) nor a read of the macro after a write (11) |
| The cover point `clean_shared_o` is never hit | CleanShared leaves its line in O only when the recorded SD owner sends it, and a requester sends CleanShared only without a dirty copy (Request rules of the Interface chapter), so no legal traffic reaches it. It stays a bin, listed in `dv/coverage/known_misses.txt` |
| A broadcast request's filter update can be retried without a proven bound | an update that must allocate while every back-invalidation slot is busy and the park table is full is answered retry and sent again (design review row P2). With a free park entry it waits oldest first like a parked lookup. Only the filter unit test reaches this path |
| The filter pipeline model does not have the broadcast request's update that allocates | `dv/model/ahn_sf_pipeline.m` models lookups and narrowing updates only. A marked update that allocates a way, parks or is answered retry is covered by the filter unit test and the top-level tests, not by the model, and `make model` was not run after this change |
| `poison_clear_random` keeps new requests away from the set it clears until the clear has taken effect | whether a lookup near the clear broadcasts depends on the cycle it enters the filter pipeline, which the reference model cannot see, so lookups that meet the clear inside the pipeline are not reached at the top level (the filter unit test has them). Double errors are injected with traffic stopped, WriteUnique and WriteNoSnp stay off its lines, and it injects no snoop or write-data errors. Reads of the set are in flight at every clear (13 to 26 per run on seeds 1 to 10) |
| A fifth poisoned way is under-specified | the specification does not say whether the fifth uncorrectable error also logs ERR_SF_UNCORRECTABLE or which code the log keeps, so `poison_table_overflow` accepts either (the design logs ERR_SF_POISON_FULL) and requires only that the uncorrectable count is at least 5 (it read 6 for five injected errors) |
| Reset reaches the logic two cycles after `i_rst_n`, through stages without a reset of their own | the stages take their value from `i_rst_n`, so a power-up state runs for two cycles before reset arrives, which the Reset and initialization section allows for. The filter, data and register wrappers share one reset copy among their units. In those two cycles the slice's own assertions check the power-up state and fail on it (`a_tx_credit_held`, `f_credits_held` and `a_owed_bound` at the first edge), so the top-level testbench holds assertions off until reset has reached the logic. The ports are not checked in those cycles either. The gate-level run of `make gates` starts from X and sees the outputs X in those cycles, as the section allows |
| The start of a top-level run moves with the power-up value of the testbench's clock | `tb_if` takes its clock by a continuous assignment and has no initial value, so a draw of 1 makes the clock fall at time 0. The reset sequence then starts one cycle earlier and the whole run moves by one cycle (`read_miss` releases reset in testbench cycle 12 instead of 13). A run is still repeatable, but two draws of one test do not send their traffic in the same cycles |
| Twelve rows of the Where requests meet table have no cover point of their own | nine turn on state that only the RTL holds (a head that has looked up, memory debt, marks, parked lookups, a freed ID in the same cycle as an arrival), two errors of the memory port fall under the overflow bin, a late message for a retired ID under the unexpected-message error bins, and one TxnID on two requests is forbidden to requesters; `dv/coverage/cover_points.txt` lists them |
| Three meeting cover points are approximations at the ports | an atomic and the UD holder's request are counted on consecutive RXREQ cycles, a quota write within four cycles of an arrival, and two errors in one cycle as any overflow of the error log |
| A run that stops leaves no coverage counts | Verilator writes the counts only at a normal finish, so the known failures add nothing to the figures; the report names the runs without counts |
| The tracker can lose a data error in a cycle with two other errors | its error queue holds one waiting event. When an event waits and a response error and a data error arrive in the same cycle, the data error is not logged. Both have codes that were just logged, so only a log clear in that window shows the loss. No test reaches it, and the Where requests meet table has no row for it |
| The credit arbiter's class pick is proved at two classes only | `make formal` proves the aged pick and that no class is granted twice ahead of an aged class at the proof's size of two classes, where the old rule could not starve a class. A bounded run at four classes, to depth 24, was run once outside the suite and caught the old rule at step 5 to 6. The invariant that carries the induction does not hold at four classes once counters reach their stop. The `ingress` unit test checks the class order at four classes against its model |
| The retry checker's bound across classes is weak near a full shared pool | the ports do not show when the shared pool is full, which holds back every partition at or above its minimum for classes 0 to 2. The checker bounds the shared entries in use from above by the reference model's requests, transactions and credits. While the pool may be full, the waits across classes of classes 0 to 2 start again, and a grant within 32 cycles after it does not count against them. Runs whose pool is often full therefore check that bound little (the `class_age_limit` tests check it on their own grant sequence). The 32 cycles are the testbench's own margin for the grant's decision, which the specification does not give |
| `retry_class_regs_mid_flood` fails the bound across classes in MESH | one of its 772 waits of class 0 saw 9 PCrdGrants of other classes against the bound of 8 that the Starvation section gives for CLASS_WEIGHT 0x2222 with aging off, a few hundred cycles after the limit was written from 2 to 0. Whether the arbiter or the checker is wrong was not traced. The run's other checks pass, and the AXI run meets this bound |
| `other_side_reset` does not reach a B beat held through reset | the test resets the mesh, requesters, subordinate, AXI memory and APB requester at the first edge that samples `i_rst_n` low, with an R beat, an APB transfer and link credits in flight at that edge. The home never held BREADY low with BVALID high in 40,000 cycles of AXI traffic, so the B cut falls back to a reset during a response that the home takes, and `a_b_held` is not exercised across reset. The test accepts an APB access in its access phase at the first edge of reset whether or not it is answered, which the Reset and initialization section does not decide |
| Some stray responses are not predicted by the reference model | the model predicts no log for a Comp or DBIDResp on a live home ID with no memory write outstanding, or for a SnpResp or CompAck from a node that is neither a requester nor the subordinate. No test sends them. No test sends a not-used opcode on TxnID 0xFFF, or a Comp or DBIDResp from a requester on a live home ID (design review rows A6 and A7) |
