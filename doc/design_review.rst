=============
Design review
=============

Before design work started, the architecture was reviewed against the
requirements by reviewers who had no part in writing it. They worked
concrete cases through it and recomputed its budgets, and every fault below
was shown with a failing case. A second review of the protocol decisions
found six more (rows S1 to S6). Rows L1 to L7 were found later, by tests and
by reading the Interface chapter against the RTL. Rows R1 to R8 come from
the same kind of review of the new request flows, the bandwidth regulator
and the AXI memory port, held while they were built. Rows C1 to C6 come
from a review of the change of the credit arbiter to round robin over
requesters within a class, and rows M1 to M8 from a review of the memory
debt hold change, which moved the hold of row L5 from the debtor's lookups
to admission. Row M9 was found later, by working the lent levels of row M1
against the maximum bucket. Rows C7 to C12 come from a review of the change
that serves the requesters of a class least recently granted first and
checks every retry's wait against 64 grants, by a reviewer who had not seen
its RTL. Rows C13 to C19 are faults found earlier in the plan of the same
change. Rows P1 and P2 come from a review of the poisoned-way clear, rows
TS1 to TS3 from a review of the snoop engine's timing change and of the drop
of stray snoop data, rows TI1 to TI3 from a review of the ingress and
admission timing change, rows TR1 and TR2 from a review of the tracker's
retire-path timing change, and rows TM1 to TM3 from a review of the memory
path's timing change, each by a reviewer who had not seen its RTL. Rows A1
to A7 come from a review of the change of the pick among aged classes, and
of the units that log response and data opcodes that no unit takes, by a
reviewer who had not seen the RTL. The
architecture and the Interface chapter carry every fix.

A covering test named without a note runs in ``make test`` and passes. A
test marked "not built" covers a request class or unit that does not exist
yet, so the fault is not yet shown fixed by a run. A test that runs and
fails is marked "fails", and the README lists it as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 5 35 11 29 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Lookup A allocates way 5 of a set and its write waits in the write
       queue. Lookup C of the same set reads the bank in that cycle, and the
       write drains in the next. When C reaches S3, neither its macro data
       nor the queue holds the write, so C allocates way 5 again and A's
       holder drops out of the filter.
     - data corruption
     - A drained write stays visible to S3 for two cycles.
     - ``sf_same_set_bank_conflict`` in the filter unit test, and the filter
       pipeline model (``make model``, outside CI)
   * - 2
     - WriteUniquePtl from R2 to bytes 0 to 3 while R1 holds the line UD.
       R2's data lands first and R1's snooped full line overwrites bytes 0
       to 3. In AXI, memory data arriving after snooped UDP bytes overwrites
       them too.
     - data corruption
     - Merge by source rank, with a requester mask and a snoop mask per
       buffer line.
     - ``wu_ptl_merge``
   * - 3
     - A WriteBackFull releases its line on the subordinate's DBIDResp. A
       waiting ReadShared goes to memory by DMT and overtakes the write data,
       which has not left TXDAT yet.
     - data corruption
     - A memory write is confirmed only by Comp in MESH and B in AXI, after
       every beat has left.
     - ``wb_then_read_reorder``
   * - 4
     - A DCT read's CompAck arrives before the forwarder's SnpRespFwded. The
       ID is reused and the late response lands on its new transaction. A
       write's ID can likewise be reused before its data has left the
       buffer.
     - data corruption
     - An ID retires only when its CompAck, every snoop response, every
       memory write confirmation and its last outgoing beat are done.
     - ``dct_late_fwd_resp`` and ``id_reuse_tx_backpressure``
   * - 5
     - An atomic at offset 16 while R1 holds the line UDP with bytes 0 to 7
       dirty. The snoop returns 8 bytes, memory is not read, and the ALU
       works on bytes never filled. A forwarding snoop to a UDP holder
       cannot forward either, and a DMT fallback skips the merge.
     - data corruption
     - Snooped data counts as complete only with a full mask. Otherwise
       memory is read into the buffer (never by DMT) and merged.
     - ``udp_snoop_merge`` for reads, and ``clean_shared_fields``,
       ``clean_invalid_fields`` and ``write_unique_ptl_fields`` against a
       UDP holder, and ``atomic_operand`` with a UDP line merged with memory
   * - 6
     - One class, and partition P1 with a maximum of 2 holds requesters R0
       to R3. Whenever a P1 tracker frees, the round-robin pointer reaches
       R0 first, so R2 and R3 almost never get a grant.
     - starvation
     - Serve the partitions that can be admitted, oldest retry first (made
       global across partitions by S4).
     - ``ingress_capped_partition`` in the ingress unit test
   * - 7
     - Requester 7 has retries in partitions 3 and 5 of one class. The
       grant holds a partition 5 tracker and the older partition 3 request
       spends it, so the counters promise an ID that the free bitmap does
       not hold.
     - hang or broken isolation
     - A retry queue per requester and class keeps each retry's partition.
       The grant is charged to the retry's partition and the credited
       request takes that charge.
     - ``ingress_mixed_partition_retry``
   * - 8
     - Bypass, 32-bit popcount, a 16-way minimum and the entry mux in S3
       take 2.7 to 3.5 ns against 2.22 ns, and an extra stage breaks the
       one-class budget (84 / 187 is below 0.45).
     - missed clock or throughput
     - Presence counts are taken in S2 from raw data, and the minimum in S3
       is an all-pairs comparison.
     - ``throughput_one_class`` and ``throughput_four_class``; timing of the
       filter at 450 MHz: see the README
   * - 9
     - Counting a retry's wait up to its requester's next grant gives at
       most 31 by construction, while a request behind two older retries
       of the same requester waits up to 95 grants under plain round robin.
     - missed target hidden by the metric
     - Measure per request, with credits spent on the oldest retry, and
       serve retries oldest first.
     - ``fairness_saturate``
   * - 10
     - With unlimited memory bandwidth the token buckets never act. 16
       trackers at about 180 cycles carry 0.09 lines per cycle, which is
       30% only of a 0.3 lines per cycle memory.
     - meaningless target
     - The isolation test caps memory at 0.3 lines per cycle, sets memory
       slots near 45, and keeps 16 requests outstanding in the protected
       partition.
     - ``partition_flood`` in both builds, solo and flood figures printed
   * - 11
     - A partition's maximum rate is set to zero. Its heads wait for tokens
       forever, back-invalidation slots wait on those heads, and every other
       partition's misses in full sets park behind the slots.
     - hang
     - Back-invalidation writes skip the token buckets, and the registers
       refuse a zero rate.
     - ``binv_throttle`` in both builds, which also checks that the zero
       rate is refused
   * - 12
     - Way 3 holds line Z, UD at requester 7, and takes a double-bit error
       during a lookup for line W. Invalidating way 3 loses Z, and a later
       ReadUnique of Z snoops nobody.
     - data corruption
     - Keep the way as poisoned, never allocate it, and broadcast every
       miss in its set until software clears it.
     - ``sf_ecc_poison_dirty``
   * - 13
     - All 88 IDs are in use and software raises the minimum quota of
       partition 0 to 16. Partition 0 is now below its minimum and is
       admitted with no free ID.
     - duplicate ID or hang
     - Every admission needs a free ID, the pool arithmetic saturates, a
       grant holds a real ID, and a maximum of zero or below the minimum is
       refused.
     - ``ingress_quota_rewrite``
   * - 14
     - A malformed write still sends its data, and a malformed read its
       CompAck, on whatever DBID the error response carried, and they land
       on a live entry. A malformed credited request never releases its
       tracker.
     - data corruption or hang
     - Error responses carry the sink DBID 0xFFF, which RXDAT and RXRSP
       drop, and a malformed credited request releases its credit's ID.
     - ``ingress_malformed`` and ``malformed_requests``
   * - 15
     - An AXI read returns beat 1 with SLVERR, and an atomic writes the
       whole line back with every strobe set.
     - data corruption
     - Write back only bytes known good and changed. A memory error marks
       the memory bytes of the whole line as bad.
     - ``mem_error_beat``, and ``mem_error_resp`` with SLVERR and DECERR
       in AXI
   * - 16
     - After reset about 85% of the random filter entries decode as double
       errors, and macro models starting at X fail the gate-level check.
     - false errors, failed sign-off check
     - Write every filter row after reset (2,048 cycles) and withhold RXREQ
       credits meanwhile.
     - ``reset_random_ram`` and ``sf_init_random``
   * - 17
     - A request from a node outside the requester range is retried, but
       there is no credit counter for it.
     - hang
     - Only the 32 requesters are served, and any other source gets an
       error response.
     - ``ingress_malformed``
   * - 18
     - SECDED over 69 bits needs 8 check bits, so the codeword is 77 bits
       and not 76.
     - minor
     - The codeword is 77 bits in the 78-bit macro width.
     - ``SF_CODE_W`` in the package, and ``sf_ecc_poison_dirty``
   * - S1
     - A tenant throttled to a low rate holds all eight back-invalidation
       slots. Each slot waits on one of its heads, each head's memory
       request waits behind the tenant's own backlog for tokens, and other
       partitions' misses in full sets park behind the slots.
     - hang of other partitions
     - A head that a slot waits on issues its memory request at once and
       charges its tokens as debt. Parked lookups of partitions below their
       minimum quota replay first when a slot frees.
     - ``binv_throttle`` in both builds, with the fix of row L5
   * - S2
     - Software clears a poisoned way. If the clear frees the way while a
       cache still holds the line it recorded, a later request snoops
       nobody. If the clear only drops the table entry, the bad codeword
       poisons the way again at the next lookup.
     - data corruption, or no effect
     - Software flushes every requester cache while the way is still in the
       table, then clears it, and the clear writes an encoded Invalid entry.
       After an overflow software stops traffic, flushes and reinitializes
       the filter.
     - ``sf_poison_clear``
   * - S3
     - Requester 7's oldest retry in a class is in partition 3, which is at
       its maximum, and its next one is in partition 5, which has room. The
       arbiter looked only at each requester's oldest retry, so the
       partition 5 retry waits for partition 3.
     - starvation
     - Each requester offers its oldest retry whose partition can be
       admitted. RetryAck and PCrdGrant carry the PartID, and the requester
       spends a grant on its oldest retry of that class and partition.
     - ``ingress_mixed_partition_retry``
   * - S4
     - Sixteen partitions have waiting retries in one class. Round robin
       over partitions serves each partition once a round, so a request
       behind 8 older retries of its own partition waits about 8 times 16,
       128 grants.
     - missed starvation target
     - Grant the oldest waiting retry across every partition that can be
       admitted, with ties taken round robin over requesters.
     - ``ingress_starvation_partitions``
   * - S5
     - R1 and R2 run exclusive loops on one line. Every exclusive store,
       even a failing one, cleared the other's monitor, so after the first
       round each fails the other for ever.
     - livelock
     - A failed exclusive clears no monitor, sends no snoop and changes no
       filter state.
     - ``excl_livelock``
   * - S6
     - An AtomicLoad ADD writes its operand into the buffer line as
       requester data. The snooped or memory value of those bytes ranks
       below requester data and is never filled in, so the ALU adds the
       operand to itself.
     - data corruption
     - A 32-byte operand store per request ID, apart from the buffer line.
       The operand never sets the requester mask.
     - ``atomic_operand``, with the operand before and after the line
   * - L1
     - Requester 5 has eight reads of class 0 retried while partition 9 is
       at its maximum, and sends a ninth. The home answers it with RetryAck
       but does not queue it, so one of the nine never gets a credit and
       the requester hangs, although no rule forbade the ninth read.
     - hang
     - The depth is a requester rule. A requester counts the requests of a
       class that the home can still retry, and holds the next one while
       it has 8. A breach is logged as ERR_RETRY_OVERFLOW and harms no other
       requester, and the testbench fails any run in which a requester
       breaks the rule by accident.
     - ``retry_rule_breach``, and the retry checker in every top-level run
   * - L2
     - A snoop response with NDERR is logged with address 0, because the
       snoop engine keeps no line per ID and the tracker does not report
       the error.
     - wrong error log
     - The snoop engine keeps the line of every open job and logs it with
       the error.
     - ``snoop_error``, and the case ``error_line_per_id`` of the snoop
       unit test
   * - L3
     - ``retry_flood`` caps partitions 0 and 1 and prints worst waits of 61
       to 175 grants. The waits of retries that sat behind their own full
       partition hide whether the other retries met the 64-grant target.
     - missed target hidden by the metric
     - The waits of retries of capped partitions are printed apart, and the
       target is checked on the other partitions' retries in the same run.
     - ``retry_flood``
   * - L4
     - R0 reads line L in a set with a poisoned way. The Interface chapter
       had the allocating lookup write U, owner R0, with every presence
       bit, while the filter writes nothing on a broadcast lookup, so a
       test written from the chapter expects the next lookup of L to hit
       and sees a broadcast miss.
     - specification does not match the design
     - The chapter now gives the filter's rule. A broadcast lookup writes
       nothing and its update is dropped unless the line has an entry.
       Every later lookup of L broadcasts until software flushes every
       cache and clears the way, so no holder is missed, and no victim is
       needed in a set that may have no usable way.
     - the cases ``sf_broadcast_writes_nothing`` and
       ``sf_overflow_writes_nothing`` of the filter unit test
   * - L5
     - With the fix of row S1, ``binv_throttle`` still failed. A tenant held
       to 1/1024 lines per cycle keeps 32 ReadUniques in one full set. Each
       lookup allocates a way and waits for tokens, so every miss of the
       protected partition in that set evicts a pending tenant line, and
       its slot waits for the tenant's memory read, which debt lets through
       at once. The tenant runs far above its rate and the protected
       partition kept about 26% of its solo throughput.
     - broken isolation
     - A partition with both buckets below zero is in debt. Admission
       refuses it at or above its minimum quota and the credit arbiter
       grants it nothing until the debt is repaid (rows M1 to M8).
     - ``binv_throttle`` in both builds, under the admission hold, which
       also prints the tenant's rate
   * - L6
     - ``debt_hold_same_line`` in AXI, seed 1, ends with a
       back-invalidation waiting for the read of requester 9 on its line.
       The read's CompAck is the last message, so the testbench found
       every model idle and checked the reference model four cycles
       later, one cycle after the back-invalidation's snoop had left and
       before requester 9 could answer it.
     - false failure
     - The home did as specified. The testbench now waits until its models
       and the reference model have been quiet for 64 cycles in a row.
     - ``debt_hold_same_line`` in AXI
   * - L7
     - In MESH the subordinate sends beat 0 of a home read twice and beat 1
       40 cycles later. The memory port counted every CompData beat, so it
       finished the read on the second beat 0, which the data buffer had
       dropped. An AtomicLoad then ran on a line whose beat 1 was stale and
       wrote it to memory before the real beat 1 came. A beat with DataID
       2 or 3 was counted in the same way.
     - data corruption
     - The port counts a beat only if it has DataID 0 or 1 and is not the
       beat already in, as the data buffer does. The Interface chapter
       says that the read waits for its real beat.
     - ``mem_data_bogus_beat`` in MESH
   * - R1
     - R1 holds a line UD. R0 sends WriteUniquePtl with DERR on one data
       beat. SnpUnique takes R1's dirty line into the buffer, the bad data
       cancels the memory write, and the line's last value is lost.
     - data corruption
     - A WriteUnique snoops only after both of its data beats have arrived
       without error. With bad data it sends no snoop and writes nothing.
     - ``write_unique_ptl_fields`` and ``write_unique_full_fields`` (bad
       write data against a UD owner, then the line is read back)
   * - R2
     - R0 holds a line UD and R1 sends WriteNoSnpFull to it. The write
       reaches memory without a snoop, and a later ReadShared is forwarded
       R0's stale copy.
     - data corruption
     - A requester sends WriteNoSnp only for a line no requester caches,
       and an exclusive WriteNoSnp follows an exclusive ReadNoSnp. The home
       does not check it.
     - none, a requester obligation. The requester models keep WriteNoSnp
       to lines of their own
   * - R3
     - The register table gave BUCKET_MIN_RATE a reset value of 0xFFFF.
       Every flooding partition then holds minimum tokens, and memory is
       served by age as if no regulator were built.
     - broken isolation
     - The reset value is 0, so a partition has no guaranteed bandwidth
       until software sets it.
     - the register unit test (reset values) and ``partition_flood``
   * - R4
     - The monitors section named an integrated occupancy and held credits
       that the monitors do not count, so no test could be written from it.
     - wrong registers
     - The specification describes the monitors as built, with their
       snapshot and clear rules.
     - ``monitors``
   * - R5
     - R1 holds a line UD and R0 sends MakeUnique. SnpMakeInvalid discards
       R1's data, and if R0 then evicts without writing, the last value is
       lost.
     - data corruption
     - A requester sends MakeUnique only to write all 64 bytes, and holds
       the line UD from its Comp on.
     - none, a requester obligation. The requester models follow it
   * - R6
     - A write Comp with NDERR and a read beat with DERR reach a memory port
       in one cycle. The port reports one error and the other status bit
       is never set.
     - wrong error log
     - Each memory port holds events that lose the cycle and reports them
       in the next.
     - the case ``errors_same_cycle`` of the memory port unit test
   * - R7
     - R0 holds an exclusive monitor on a line whose dirty data a MakeInvalid
       from R1 discards. R0's exclusive CleanUnique then passes on a value
       that no longer exists.
     - broken exclusive
     - MakeInvalid clears the other requesters' monitors of the line.
     - the reference model's monitor rule under ``random``. No directed case
   * - R8
     - The AXI port offered write data only after its AW was accepted. A
       memory that raises AWREADY only with WVALID, as AXI4 allows, hangs
       the port.
     - hang
     - Write data is queued when AW is raised, so W can be offered before
       AW is accepted.
     - the AXI port unit test, whose memory holds AWREADY until WVALID, and
       the top-level AXI memory model, which does so at random
   * - C1
     - One pointer per class, moved by the grants of every partition.
       Partition 1 has a maximum of 2 and requesters 0 to 3 retry into it,
       while grants of partition 2 move the pointer. Whenever a partition 1
       tracker frees, the search reaches requester 0 or 1 first, and
       requesters 2 and 3 never get a grant (the fault of row 6 again).
     - starvation
     - A pointer per class and partition. Each partition exposes the first
       requester at or after its own pointer whose offer is in it, and the
       class pointer picks among the exposed requesters. A grant moves the
       class pointer and the pointers of the partitions that had an offer
       in that cycle, so a partition without an offer keeps its turn. This
       replaces the fix of row 6.
     - ``ingress_capped_rotation`` in the ingress unit test
   * - C2
     - Partition 0 is below its minimum and partition 1 waits for a full
       shared pool. Grants to partition 0 counted against the wait of a
       partition 1 retry, although they could never have gone to it.
     - missed target
     - The checked wait counts only grants sent in cycles in which the
       retry's partition is admissible for its class. Tests name the
       partitions they hold back on purpose where the testbench cannot
       derive admissibility.
     - the top-level starvation check of every run with retries
   * - C3
     - Under round robin over requesters, a retry behind older retries of
       its own requester waits far more than 64 grants until the grant
       spent on it (89 to 115 in the saturation set-up, 127 in a worked
       case), where oldest first gave 43.
     - missed target, accepted
     - Accepted. The requirements ask for round robin among requesters
       within a class, and a PCrdGrant is a credit for a requester, class
       and partition that the requester spends as it chooses, so the
       guarantee is given to the requester. When N retries of one class
       wait at once the last one served waits at least N - 1 grants in any
       order, so no order bounds the per-retry wait by 64. The tests print
       it with no target, and this row replaces the fixes of rows 9 and
       S4.
     - none, a decision. The per-retry figure is printed by the top-level
       starvation check and listed in the README's known issues
   * - C4
     - A wait ended at any grant of the class to the requester, including
       one of another partition, and a retry still waiting at the end of a
       run was never counted.
     - missed target hidden by the metric
     - A wait ends only at a grant of the retry's class and partition to
       its requester. A retry still waiting at the end of a run or before
       a reset is an open wait, checked with its count so far.
     - the top-level starvation check of every run with retries
   * - C5
     - With one offer per queue, a lone requester with two admissible
       retries loses a cycle after each grant while its queue offers again,
       and a freed ID misses the 2-cycle budget to its PCrdGrant.
     - lost throughput
     - Each queue keeps two offers, and the arbiter keeps the per-class
       flag of a grant that takes the only offer.
     - ``ingress_lone_requester`` in the ingress unit test
   * - C6
     - The pointers' reset value and the cycle in which a written class
       weight or age limit takes effect were not stated, so neither the
       first grant after reset nor the order around a write could be
       checked.
     - unverifiable order
     - Every pointer resets to 0. A written weight or age limit is first
       used in the second cycle after its access phase, and the current
       class hands over once its run of grants reaches its weight, so a
       lowered weight applies at once.
     - ``ingress_reset_first_grant`` in the ingress unit test
   * - C7
     - Partition Q has a maximum of 2 and both IDs are held for 3,000
       cycles. Requester R's oldest retry of class c waits in Q, and its
       newer retries X1 to X3 wait in partition P, which is admissible
       throughout. R takes its one grant of a younger retry (X1) and then
       offers only its retry of Q, so X2 and X3 wait about 1,350 grants of
       the class.
     - starvation of retries of a partition not held back
     - Accepted as a requester hold, like the debt hold of row M7. The
       Starvation section counts such a segment under the held rule of
       the oldest retry's partition (bound 31, or 33 from a RetryAck) and
       checks it against 64.
     - ``ingress_rare_partition_oldest`` in the ingress unit test, whose
       model counts the hold segments
   * - C8
     - The held measure ended only at a grant of the retry's own
       partition, so it also counted the grants of Q to other requesters
       made while R was served its own older retries of other partitions
       (120 in a worked case).
     - false failure of the target
     - The wait is counted in segments. A segment ends at a grant to R
       spent on the retry or on an older retry of R of the class, and a
       new one starts if the retry still waits. Every segment is checked
       against 64.
     - the model of the ingress unit test, which counts segments in every
       case, and the top-level starvation check of every run with
       retries
   * - C9
     - The measure for a partition not held back ended at R's next grant
       of the class whatever it was spent on, and never restarted, so the
       wait of C7 after the younger-retry grant was never counted.
     - missed target hidden by the metric
     - The segment rule of row C8.
     - as row C8
   * - C10
     - The held measure counts only grants of the retry's own class, so W
       of row C13 starving while another class takes every freed ID of Q
       shows a wait of 0.
     - starvation hidden by the metric
     - A second check for a partition held at its maximum: while class c
       has a waiting retry of it, other classes take at most 3 of its IDs
       between two grants of class c that carry it.
     - ``ingress_two_classes_held`` and ``ingress_capped_one_at_a_time``
       in the ingress unit test, whose model counts the IDs taken by other
       classes
   * - C11
     - Requester V's new requests of class 1 to Q reach the head one cycle
       after each retire of Q. Q has no waiting retry of class 1, so each
       is accepted before class 0's retry of Q can be granted, and that
       retry is never served.
     - starvation
     - A partition that reached its maximum with retries waiting is
       capped, and at or above its minimum it is open to one waiting class
       at a time, which passes the turn on to the next waiting class each
       time it takes an ID there (rule 5 of Admission). New requests and
       grants of every other class are refused. A turn also moves on after
       16 cycles in which the partition had room for its class and no
       requester of the class offered it, so that two capped partitions
       whose classes wait on each other's requester holds cannot deadlock
       (the stall of about 7,850 cycles that ``retry_flood`` showed with a
       limit of 8,192 cycles). A full shared pool has
       no turn, so the bound of row C10 is not given for a partition held
       back only by the pool.
     - ``ingress_new_request_after_retire`` and ``ingress_two_classes_held``
       in the ingress unit test
   * - C12
     - Each queue offers a second retry for the cycle after a grant. If it
       were chosen like the first, a requester could take a second
       younger-retry grant right after the one it is allowed.
     - unverifiable order
     - The queue forms its second offer as if the first had been granted,
       counting that grant toward the limit, and the arbiter keeps a
       first offer that an older retry displaced only if the limit still
       allows it.
     - the model of the ingress unit test, which forms both offers the
       same way and checks every grant
   * - C13
     - In class 0, requester W's retry waits in partition Q (maximum 2,
       full) and 31 requesters retry into partition P. A Q tracker retires
       in cycle T. In T+1 the offers still show T, so class 0 grants a P
       requester while Q is admissible, and in T+2 class 1 holds the class
       pick and its retry of Q takes the ID. Repeated, W is never served.
     - starvation
     - Waits are counted from the ports, and a capped partition's freed
       IDs go to the waiting classes in turn (row C11).
     - ``ingress_two_classes_held`` in the ingress unit test
   * - C14
     - Requester R has an older retry Y in partition Q (maximum 2, full) and
       newer retries in partition P. R keeps winning P grants, so it is
       always recently granted when Q frees an ID, and S1 and S2, which
       wait only in Q, win every freed Q ID. Y never gets a credit while a
       per-requester wait stays at or below 33.
     - starvation
     - A requester takes at most ``BYPASS_GRANTS`` (1) grants of younger
       retries of a class while its oldest retry waits, and then offers
       only the oldest one until it is granted (row C7).
     - ``ingress_rare_partition_oldest`` in the ingress unit test. The
       top-level case belongs to the top-level testbench and was not run
       with this change
   * - C15
     - The wait counted only grants made while the retry's partition was
       admissible, which depends on state inside the home that the ports
       cannot show. The partitions held back on purpose, exactly the ones
       at risk, were left out of the 64-grant check.
     - unchecked target
     - For a partition the test holds back, a segment counts the grants of
       the class that carry that partition to other requesters, so every
       retry is checked against 64.
     - as row C8
   * - C16
     - A grant charged to the partition of the requester's oldest retry
       would take a partition at its maximum past it.
     - broken isolation
     - A grant is charged to, and carries, the partition of the retry
       offered.
     - ``ingress_mixed_partition_retry`` in the ingress unit test, and the
       arbiter's assertion that the granted partition is admissible
   * - C17
     - With offers filtered by quota rules 2 and 3 only, a requester first
       in the order whose partition is in debt wins every cycle and fails
       the grant check, so no class is granted until the debt is repaid.
     - stall of every class for up to thousands of cycles
     - Offers are filtered by the quota, pool, debt and turn rules
       together. The retry queues already filtered debt through the quota
       mask of row M4, and the Credit arbiter section now says so too.
     - ``ingress_debt_first_in_order`` in the ingress unit test
   * - C18
     - The order of a class had no stated reset value, and a precedence
       matrix that is not a strict total order leaves a class with no
       winner or with two.
     - hang or double grant
     - Every matrix resets to requester 0 first and 31 last, and a grant
       only moves the winner to the end, which keeps the order total.
     - ``make formal``, which proves the order transitive at four
       requesters, and the arbiter's assertion of one first requester per
       class in every simulation
   * - C19
     - The two-grant lag term of the bound assumed that grants leave TXRSP
       in the order they were decided, also while TXRSP credits are
       withheld.
     - unproven bound
     - RetryAcks and PCrdGrants leave through one queue of the ingress,
       and no grant is decided without room in it, so TXRSP shows them in
       decision order and the lag stays at two grants.
     - ``ingress_random`` in the ingress unit test, which holds the
       response output back at random and matches every response in order
   * - M1
     - Requests of another partition waiting behind a head sent the head's
       memory requests at level 1, as a back-invalidation slot does. Two
       flood partitions that touch the same lines then put each other's
       heads at level 1 and take most memory slots without spending tokens.
     - broken isolation
     - A marked entry takes the best level that one of its waiters would
       have from its own tokens (levels 2 to 5) and is charged to its own
       partition. Each CAM entry keeps a mask of the partitions waiting
       behind it and a class 3 bit, set by the insert compare. A waiter of
       a partition with no tokens lends nothing.
     - the case ``marks`` of the hazard unit test, and
       ``debt_hold_same_line`` (not built)
   * - M2
     - A debtor waiting behind a head of the protected partition put that
       partition in debt through level 1, and admission then refused it
       the trackers reserved by its minimum quota.
     - broken isolation
     - Removed by row M1. Admission refuses a partition in debt only while
       u[p] >= min[p].
     - ``debt_hold_same_line`` (not built)
   * - M3
     - With the oldest-first credit arbiter, a debtor's backlog of retries
       released at the end of its debt wins every grant by age.
     - starvation
     - The credit arbiter grants round robin over requesters within a
       class. Retries of a partition in debt are printed apart and left
       out of the 64-grant target, as those of capped partitions are.
     - ``debt_hold_same_line`` (not built)
   * - M4
     - The debt was checked at admission but not in the retry queues'
       offers, so the arbiter kept picking a debtor's oldest retry, failed
       its admission check and granted nothing in that class until the
       debt was repaid.
     - hang of all grants, bounded by the debt
     - The debt is folded into the quota mask that the retry queues offer
       by and that the arbiter's winner check reads. Admission resumes in
       cycle R+1 after a refill makes a bucket non-negative in cycle R,
       and grants in cycle R+2.
     - ``binv_throttle`` in both builds, and ``debt_hold_same_line`` (not
       built)
   * - M5
     - A mark set by an insert in the cycle its entry retires stays on the
       ID and lends tokens to the ID's next user.
     - broken isolation
     - Allocation clears the marks, and an insert never marks an entry
       that retires in that cycle.
     - the cases ``marks_cleared`` and ``marks_retiring`` of the hazard
       unit test
   * - M6
     - The change said a debtor takes no new place in a wait chain, but its
       requests sent on credits (AllowRetry 0) are accepted and join
       chains.
     - wrong specification
     - The specification says so. They are bounded, because a partition's
       credits and transactions together are at most its maximum quota.
     - none, a statement of the specification
   * - M7
     - The change claimed that a request never waits for another
       partition's tokens. A requester keeps at most 8 retries of a class
       across partitions, so eight retries of a debtor hold that
       requester's requests of every partition in that class.
     - wrong specification
     - The bound is stated inside the home, and the requester's rule is
       named as the exception.
     - none, a requester rule
   * - M8
     - The Interface chapter, the architecture's Back-invalidation section
       and row L5 still described the removed lookup hold.
     - wrong specification
     - Every such passage is rewritten for the admission hold.
     - ``binv_throttle`` in both builds, under the admission hold
   * - M9
     - A request sent on the tokens that its waiters lend (row M1) was
       charged to its own partition. A tenant with a minimum quota, whose
       requests always have waiters of other partitions, is admitted up to
       that quota while in debt, sits at the -256 line floor where charges
       are no longer taken, and reads memory at its waiters' pace beyond
       its maximum, while the waiters pay nothing. The class 3 mark was
       also not tied to a partition, so one waiter could lend class 3 and
       another the token.
     - broken isolation
     - A lent send is charged to the lowest numbered partition whose own
       tokens give the level it is sent from, and its own partition pays
       only when its own tokens give that level. Each CAM entry keeps the
       partitions of its class 3 waiters as a second mask. Outside level
       1, no send takes the bucket of its level below zero. The memory
       monitors count by the partition charged, so that a bucket can be
       rebuilt from them.
     - the cases ``regulator_lent_charge`` and ``regulator_lent_class`` of
       the memory port unit test, and the memory rate checks of
       ``binv_throttle`` and ``partition_flood``, which share no line
       between partitions and so see no lent send
   * - P1
     - Software flushes every cache, then R4 reads line K in a set with a
       poisoned way. The lookup broadcasts and the update is dropped
       because K has no entry, so R4's SC copy is unrecorded. Software then
       clears the way, the set stops broadcasting, and R7's ReadUnique of K
       misses, gets UC and snoops nobody. A read still waiting for memory
       at the clear loses its copy the same way.
     - data corruption
     - The tracker marks the update of a broadcast request, and a marked
       update that misses allocates a way for its line with the holders
       from the responses, whether or not the set is still poisoned. It is
       dropped only while the table has overflowed. CleanUnique and
       MakeUnique send that update too. This replaces the update rule of
       row L4 for marked updates.
     - ``poison_clear_read_copy`` in both builds, the case
       ``sf_broadcast_update_records`` of the filter unit test
   * - P2
     - A marked update that needs a victim while all eight slots are busy
       was to be answered retry and sent again. Parked lookups replay first
       when a slot frees, so under a flood of misses in full sets the
       update loses every slot, and its request never retires.
     - starvation
     - The update parks in the park table with the lookups and is served
       oldest first. It is answered retry only when the park table is
       full, because holding the update port for room could stall the
       heads that back-invalidation slots wait on.
     - the case ``sf_broadcast_update_records`` of the filter unit test,
       which parks the update with every slot busy and retries it with the
       park table full as well
   * - TS1
     - The collector set a target's pending bit for the whole send set when
       its job opened, not when that target's snoop left. R9 answers a
       ReadUnique's snoop on ID 20 with beats 0 and 1 and then repeats beat
       0 late. ID 20 is reused by a broadcast ReadUnique of another line,
       whose snoop to R9 leaves 18 cycles after the job, and the late beat
       arrives in between. It is counted as R9's first beat and merged, R9's
       real beat 0 is then dropped as a repeat, and R gets 32 bytes of the
       other line. The same holds across the follow-up round after a lost
       dirty line.
     - data corruption
     - An answer counts only once the snoop to its source has left. The
       sender marks every ID in its queue and shows the targets left in the
       job it is sending, and the collector's match treats those as unsent.
       A job with no target no longer enters the queue. The Snoop answers
       section of the Interface chapter states the limit that remains, a
       stray of an earlier round that arrives after the new snoop to the
       same node has left.
     - the case ``answer_before_snoop`` of the snoop unit test (strays
       while the job is queued and while its second snoop is held by
       TXSNP), and the snoop proof, which no longer assumes that an answer
       waits for its snoop
   * - TS2
     - The snoop engine put out one error event per cycle and dropped the
       others. In one cycle a repeated beat of job 20 and a SnpResp with
       NDERR of job 33 arrive. ERR_UNEXPECTED_DAT is logged, ERR_SNOOP is
       lost, its status bit stays clear, and an interrupt enabled only for
       it never rises.
     - lost error report
     - The data beat's event waits one cycle behind the response's, as in
       the tracker, and the Where requests meet table of the Interface
       chapter gives the order.
     - the case ``stray_error_and_two_events`` of the snoop unit test
   * - TS3
     - The proposal did not say which fields of a dropped snoop beat are
       ignored. If a stray beat with DERR from a node that was not snooped
       set the summary's error bit, a clean ReadShared would be handled as
       a snoop error, with R getting DERR and a needless follow-up round.
     - missing specification
     - The Errors table and the Snoop answers section state that a stray's
       RespErr, Resp and BE are ignored, and an assertion in ``ahn_snoop``
       checks that a summary changes only when its job opens or an answer
       counts.
     - the cases ``stray_error_and_two_events`` and
       ``stray_error_clean_job`` of the snoop unit test, with the assertion
       on in every simulation
   * - TI1
     - Admission forms its quota compares a cycle ahead, so it reads a
       written maximum one cycle later than before. With max[P] lowered
       from 10 to 7 at u[P] = 7 in an access phase W, an arrival in W+1 is
       admitted by the old maximum, while four passages (Admission, the
       quota write table, the Credit arbiter's timing of class weights and
       the Where requests meet row of a quota write) still gave the old
       cycle. The turn of a capped partition must read the same maximum as
       rule 2, or in W+1 a partition would be capped by the new maximum
       while rule 2 still admitted by the old.
     - wrong specification
     - Admission gives the cycle once, from the second cycle after the
       access phase for both quotas, and the other passages refer to it.
       The capped flag reads the same registered gap to the maximum as
       rule 2. Usage above the lowered maximum drains as before.
     - the case ``ingress_max_lowered`` of the ingress unit test, which
       lowers a maximum while requests of its partition arrive back to
       back, checked against the reference model
   * - TI2
     - The change deletes the line of mutant row M24 (the slice check of
       the head request), and editing a committed row in place would
       rewrite it.
     - process
     - M24 leaves the table because its line is gone and is recorded in
       ``dv/mutants/retired.tsv``. Row M75 puts the same fault on the line
       that now checks the slice of the flit entering the head register.
     - ``make mutants ROWS=M75`` (killed by the ingress unit test)
   * - TI3
     - The plan did not give the reset value of the registered winners,
       the decoded head and the registered credit matches, nor what the
       winners hold while the arbiter is not enabled. A stale winner after
       a reset in mid-traffic would be checked against admission in the
       first cycle, while the first grant after reset must go to the lowest
       class with an offer and within it to the lowest numbered requester.
     - reset
     - Every winner resets to none, and every decoded flag, key and match
       to zero. The search runs in every cycle, enabled or not, so the
       winner is right in the first enabled cycle. An assertion checks the
       registered winner against the offers in every cycle.
     - the case ``ingress_reset_first_grant`` of the ingress unit test,
       and ``reset_mid_traffic`` in both builds
   * - TR1
     - The plan matched a CompAck to its entry a cycle early by a decode of
       the low 7 bits of TxnID. Requester 3's ReadShared holds ID 5 and owes
       only its CompAck, and requester 3 sends a stray CompAck with TxnID
       0x105. ID 5 retires at once, the stray is not logged, and the line
       is released before requester 3 has acknowledged, so a snoop can
       reach it between its response and its CompAck.
     - minor, a detail missing from the plan
     - The early match compares the whole 12-bit TxnID, as the head check
       did, and an assertion checks that every match names the TxnID of
       the head in the next cycle.
     - ``compack_retire`` in both builds (strays with TxnID bits 7, 8 and
       11 set are logged and retire nothing)
   * - TR2
     - A retire that is not caused by a CompAck now leaves one cycle later
       than before (writes, atomics, copybacks, dataless requests without
       CompAck, a DCT read whose forwarder answers last, a declined
       stash), and the architecture did not say so. A back-invalidation
       waiting on such a head starts one cycle later. No stated figure
       fails.
     - minor, documentation
     - The Tracker and snoop engine section says that a scheduled retire
       leaves from a held register one cycle after its entry goes idle and
       that a CompAck retire goes first.
     - ``compack_retire`` in both builds, in which CompAck retires meet
       waiting scheduled retires and still free their IDs within 2 cycles,
       and the write flows of ``smoke``, ``id_reuse_tx_backpressure`` and
       ``wb_then_read_reorder``
   * - TM1
     - The regulator now sorts only queued requests, from registers. A
       request that arrives while others wait, or that arrives on an empty
       queue without tokens of its own but with a partition lending it
       tokens, leaves two cycles after it arrived. A model written from the
       Interface chapter as it stood expects it one cycle after, and a memory
       request from a later step of a flow leaves the tracker one cycle
       after its pick, which the architecture did not say.
     - minor, specification
     - The Bandwidth regulation section of the Interface chapter gives the
       two cycles and the lent case, and the architecture's Tracker and
       Bandwidth regulation sections describe the memory register and the
       sort from registers.
     - ``memport`` and ``memport_axi`` unit tests, whose timing checks pass
       unchanged. No test checks the two cycles themselves.
   * - TM2
     - Every memory request that does not take the lookup bypass spends one
       more cycle in the tracker, and every queued one one more in the
       port. In the isolation test the flood keeps the queue busy, so a
       protected read lives about a cycle longer than in the solo run.
     - minor, budget
     - The isolation and throughput runs were measured again in both
       builds after the change, and the Budgets section gives the figures.
     - ``partition_flood``, ``throughput_one_class`` and
       ``throughput_four_class`` in both builds
   * - TM3
     - The proposal did not say that the tracker's memory register is reset.
       A valid bit left set by a reset in mid-traffic would put a stale
       request before the memory port in the first cycle after reset.
     - minor, missing detail
     - The valid bit is control state with a synchronous reset to zero, so
       the port sees no request after a reset until the tracker loads one.
     - ``reset_mid_traffic`` in both builds
   * - A1
     - A requester has used its skip and offers only its oldest retry of
       class 0, which waits in a partition at its maximum, while its
       younger retry of class 0 waits in an open partition. Class 0 then has
       no offer and does not age, and classes 1 and 2 take 60 grants. The
       younger retry's wait across classes exceeds the bound of limit + 5.
     - minor, specification
     - The bound across classes of the Starvation section leaves out the
       retries of a requester held by an oldest retry in a held-back
       partition, as the segment count already does.
     - the retry checker of every top-level run with retries, which leaves
       those retries out, and the class bound of the ``ingress`` unit test
   * - A2
     - A capped partition falls below its maximum but stays capped while
       the turn is with other classes, so class 0 cannot offer it for 48
       cycles. A test that counts it as not held back once below its
       maximum sees a wait over both bounds.
     - minor, specification
     - A partition that a test lets reach its maximum, fall into debt or
       go behind a full pool stays held back for the rest of the run.
     - the retry checker's held partitions, which tests name for the whole
       run
   * - A3
     - Limit 1 and every weight 15. Class 1 is retried, and the limit is
       written to 0 during its wait. It then waits 49 grants of other
       classes, above both the bound of limit 1 (6) and that of limit 0
       (47).
     - minor, specification
     - A wait across a write of CLASS_WEIGHT or CLASS_AGE_LIMIT is checked
       against the sum of the bounds of the settings in force during it.
     - ``retry_class_regs_mid_flood``, whose checker adds the bound of each
       new setting to every open wait
   * - A4
     - With aging off, counters that keep counting could pass the stop of
       a counter, and after a write of a nonzero limit two stopped counters
       tie, so the class served first would depend on the counter width.
     - minor, specification
     - The counter of a class without an offer clears at every grant, as
       the RTL does, so with aging off no counter passes the sum of the
       weights, and with it on none passes limit + 3. The counters stop at
       511.
     - the ``ingress`` unit test, whose model clears the same counters and
       compares every grant's class with the RTL
   * - A5
     - The CLASS_AGE_LIMIT field said that a class with waiting retries is
       forced after so many skips, while a class with waiting retries but
       no offer does not age.
     - minor, specification
     - The field now names the grants to other classes after which a class
       with an offer is picked first.
     - no test needed
   * - A6
     - A WriteDataCancel or RetryAck arrives on TxnID 0xFFF. One sentence
       made every not-used opcode logged, and another left everything on
       0xFFF unlogged.
     - minor, specification
     - A not-used opcode is logged only on a TxnID other than 0xFFF.
     - no top-level test sends a not-used opcode on 0xFFF (known issue)
   * - A7
     - In MESH a requester node sends DBIDResp on the home ID of a write
       that waits for the subordinate's DBIDResp. The table named strays
       of CompData by source only, so such a flit could be taken.
     - minor, specification
     - A Comp or DBIDResp from a node other than the subordinate is a
       stray, logged by the memory port whatever its source.
     - ``unexpected_rsp_opcode`` sends both from a requester on an idle
       home. The case on a live home ID has no test (known issue)
