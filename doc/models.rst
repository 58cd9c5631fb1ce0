Protocol models
===============

Two Murphi models check the home's protocol before the tracker and the
filter are written. ``dv/model/ahn_protocol.m`` is the message protocol
between three requesters, the home and memory. ``dv/model/ahn_sf_pipeline.m``
is the snoop filter pipeline, clock by clock. Both run under rumur with
``make model``, outside CI. A run ends with ``No error found`` or with a
counterexample trace, and every violated invariant, failed assertion,
deadlock or cover point that is never reached counts as an error.

Message protocol model
----------------------

The model holds three requesters with seven-state caches, two lines, and a
home with two trackers, one filter entry and one back-invalidation slot.
Memory is a subordinate that takes reads and writes.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Size
   * - Requesters
     - 3, one request outstanding each
   * - Lines
     - 2, each of two halves (so that a partial line exists)
   * - Trackers
     - 2, one QoS class and one partition
   * - Filter
     - 1 entry for both lines, so an allocation evicts the other line
   * - Back-invalidation slots
     - 1
   * - Requests per run
     - 5 in all (``REQUEST_BUDGET``)

Requesters issue ReadShared, ReadUnique, CleanUnique, WriteBackFull,
WriteBackPtl, Evict and StashOnceShared, drop clean lines silently, and
store. A store to UC or UD writes the whole line. A store to UCE writes one
half, which is how UDP arises. A requester answers every snoop from its
current state, and a stash target always declines.

The home accepts a request on a free tracker or retries it, and it retries
every new request while a retry waits. When a tracker frees, a waiting
requester gets a PCrdGrant and either resends on it or gives it back with
PCrdReturn. Credits follow the credit arbiter's order within a class, least
recently granted first, as far as three requesters need it. The model
remembers the requester granted last while other retries wait, and that
requester is not credited again while another retry waits. The other
waiting requesters may be credited in any order, and the memory is dropped
once no other retry waits. This allows every order the RTL can produce and
some it cannot, so the checks below hold for the RTL's order as well.
Requests to one line wait in a chain in arrival
order, and only the head looks up the filter. The lookup writes the entry as
the flow table says, and the update after the snoop responses replaces it
only while its tag still hits. The flows are:

* ReadShared: DMT from memory when no other holder is recorded, DCT through
  SnpSharedFwd to the recorded owner, DMT after a forwarder that had no data,
  and a memory read, merge and write back when the owner returns UDP data.
* ReadUnique: DMT with no other holder, otherwise SnpUnique to every holder,
  then the dirty line from the buffer, the partial line merged with memory,
  or DMT.
* CleanUnique: SnpCleanInvalid to the other holders, dirty data written to
  memory before Comp_UC.
* WriteBack: CompDBIDResp, then CopyBackWrData, written only when it is
  dirty. Data that arrives with state I after a crossing snoop is dropped.
* Evict: Comp.
* StashOnceShared: SnpStashShared to the target, then Comp to the requester
  once the target has declined.
* Back-invalidation: the slot waits until no head on its line has passed its
  lookup, sends SnpUnique to every recorded holder, writes dirty or partial
  data to memory, and retires. A lookup that matches the slot parks and is
  replayed when the slot retires.

Each message in flight has a slot of its own, keyed by its kind, sender,
receiver and transaction, and any slot can be delivered next. Nothing is
ordered between pairs or between the channels of one pair. Two messages that
would share a slot never exist at once, and the model asserts this.

Checks
~~~~~~

* Single writer. No requester holds UC, UD, UDP or UCE while another holds
  any valid state. Cache states are the ones the requesters hold after taking
  each message, so a grant counts from the step in which it is received.
* Data. Every half a copy or message holds is marked current or stale. A
  store, or a WriteUnique-style write at the home, marks every other copy of
  its bytes stale, memory included. Data sent to a requester (by memory,
  a forwarder or the home) must be a full line of current halves, and every
  valid cached half must be current. Memory must be current for a line with
  no transaction, no slot and no dirty copy.
* Filter inclusion. Every valid copy has its presence bit in the filter
  entry or in the slot that holds the line. A copy whose WriteBack has passed
  its lookup is owed to the home and is exempt.
* Order. At most one transaction per line is past its lookup, and only a
  chain head looks up.
* Unexpected messages. A response, CompAck, data or snoop that the receiver
  does not expect in its state fails an assertion.
* Deadlock. Rumur's deadlock check (stuttering) flags every state from which
  nothing but self-loops is possible. Because requests are budgeted and
  stores and drops only go one way, such a state is one from which the run
  can no longer drain. A drained run that has spent its budget toggles a flag
  so that it is not flagged.
* Cover points: a read served from partial snooped data, a copyback dropped
  after a crossing snoop, CompAck ahead of SnpRespFwded, a lookup parked on
  the slot, a retried request, a UDP copy, a credit decided between two
  waiting retries, and a credit that passes over the requester granted last
  while it waits again. Each must be reached.

What it leaves out
~~~~~~~~~~~~~~~~~~

A run without a request budget ran past 15 minutes and 18 million states
without finishing, so the model was cut down:

* Runs of more than 5 requests. Every named corner case fits in 5 (the
  partial merge needs 5, the CleanUnique counterexample 4).
* ReadOnce, ReadClean, ReadNotSharedDirty and ReadNoSnp. ReadClean and
  ReadNotSharedDirty share the ReadShared row of the flow table.
* MakeUnique, CleanShared, CleanInvalid, MakeInvalid, WriteCleanFull, the
  WriteUnique and WriteNoSnp writes, atomics, StashOnceUnique and
  WriteUniqueFullStash. Merging by source rank is left to the data buffer
  tests.
* The stash DataPull path. An earlier version of the model had it and found
  the second counterexample below, but took 207 to 237 seconds on two
  threads, too close to the limit. A stash to a line the filter records as O
  or U completes with Comp and no snoop.
* Exclusive monitors, error responses, poisoned sets and broadcast snoops.
* More than one QoS class or partition. With one class and one partition
  there is nothing to skip, so the limit on grants of younger retries, the
  class pick and the reservation of a capped partition are not modelled,
  and a requester has one retry at most.
* The exact order. A version that kept the full least-recently-granted
  order (a rank per requester) was stopped unfinished after 10 minutes on
  two threads of a loaded machine, at 3.6 million states with half a million still queued, and
  one that also counted the grants passing each waiting retry was stopped
  unfinished at 5 minutes. The model keeps only the requester granted last,
  as described above, and checks the order only for what it does to
  ownership, data and deadlock. The starvation bound is checked by the
  top-level testbench.
* The offer registers. A credit is decided on the retries as they are in
  the same step, without the arbiter's cycle of lag.
* The window in which a granted credit holds a tracker. The grant and the
  requester's resend or PCrdReturn are one step.
* DBIDResp on memory writes. A write is applied and confirmed with Comp in
  one step, after sitting in flight.
* Parking for want of a free slot. With one slot and two lines it cannot
  occur. The pipeline model covers it.

Decisions
~~~~~~~~~

These were settled while writing the model and belong in the specification.

* The CleanUnique lookup writes U, R, P+R and allocates on a miss, and the
  update after the responses narrows it to U, R, {R}.
* The StashOnceShared lookup writes S with the target added when the old
  state is I or S, and allocates on a miss. No update follows. A declined
  stash leaves an extra presence bit, which is safe. The Interface chapter
  later settled this differently for the RTL: the lookup is written as a
  ReadShared by the target would write it (U with the target alone on a
  miss), and a decline narrows the entry back by an update. The model
  keeps its own rule and was not rerun against the RTL's.
* A requester with a copyback outstanding answers every snoop as it would
  without one. An invalidating snoop takes its dirty data to the home and
  leaves it in I, so its CopyBackWrData carries I and is dropped. A forwarding
  snoop leaves it in SD, and its CopyBackWrData then carries SD_PD and is
  written.
* A SnpSharedFwd owner in UDP cannot forward. It returns SnpRespDataPtl with
  I_PD, and the home reads memory into the buffer, merges, sends CompData_SC
  and writes the merged line back (never by DMT).
* Comp and the CompAck that follows it, and the CopyBackWrData that follows
  CompDBIDResp, are taken in the step in which they are sent. The flow owes
  nothing else at that point. The SnpRespFwded of a forwarder stays in
  flight, so a read that retired on its CompAck alone would be caught.
* Memory reads take the data when they are issued. The flow holds its line,
  so nothing can write the line before the subordinate reads it.

Snoop filter pipeline model
---------------------------

The model runs the filter one clock per rule. One set of bank 0 is modelled
with its lines. Bank 1 is seen only through its operations, which take an
S1 cycle that reads bank 1, push a bank 1 write into the shared write queue,
and may put a victim into a back-invalidation slot.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Size
   * - Lines in the set
     - 3
   * - Ways
     - 2, each entry a tag and a sharer count of 1 or 2
   * - Back-invalidation slots
     - 2, shared with bank 1
   * - Write queue
     - 2 entries (the design has 4)
   * - Drained writes kept visible
     - 2 cycles
   * - Operations per run
     - 5, lookups, updates and bank 1 operations together (``OP_BUDGET``)

Each line has at most one request, as the hazard chain allows one
transaction per line at the filter. A request looks up, may send one update
and retires. In every cycle:

* S4 parks a lookup that matched a slot, or finishes a hit or allocation. An
  allocation that must evict moves the victim into a free slot, or parks the
  lookup if none is free. The write (tag and count, or invalid for an update
  that empties the entry) goes into the architectural copy of the set and is
  pushed to the write queue.
* S3 builds the newest view of the set from the data read in S1, the writes
  drained in the last two cycles, the queue as it stands at the start of the
  cycle and the write S4 makes in the same cycle. It compares the tag, checks
  the slots (a victim leaving S4 in the same cycle included, since S4 runs
  first), and picks a way: the hit way, an invalid way, or the way with the
  fewest sharers, ties to the lower way.
* S1 picks a new lookup, an update, a replay or a bank 1 operation, or
  nothing, and reads its bank. Replays go oldest first. While the queue is
  full, S1 issues no read to the bank of the queue head.
* The queue head drains when S1 does not read its bank.

A slot retires at any time once no request on its line has passed its
lookup, and parked requests then become replayable.

Checks
~~~~~~

* A lookup in S3 sees exactly the architectural copy of its set (no stale
  entry).
* No set holds one tag in two ways.
* The macro contents with the queued writes applied equal the architectural
  copy (no write lost or reordered).
* Every line that was allocated and not invalidated is in the set or in a
  slot, and no slot line is in the set. A write for a line held by a slot
  fails an assertion, so a lookup that matched a slot never writes.
* Liveness: from every state, a state with no parked lookup can be reached,
  and so can a fully drained pipeline. Rumur's deadlock check runs as well.
* Cover points: a lookup that needs a drained write, a full write queue, a
  lookup parked on a slot and a lookup parked for want of a slot.

What it leaves out
~~~~~~~~~~~~~~~~~~

* SECDED, the counts taken from raw data, poisoned ways and scrub writes.
* The second bank's set contents, more than one set per bank, and 16 ways.
* A write queue of 4. Two entries let the full-queue stall be reached
  within the operation budget. The stall and bypass logic does not depend on
  the depth.
* Runs of more than 5 operations. A budget of 6 with four queue entries ran
  to 10.5 million states in 200 seconds and never filled the queue.
* The replay priority for partitions below their minimum quota.
* The initialization sweep.

Decisions
~~~~~~~~~

* A lookup parks on a slot only if that slot still holds its line when the
  lookup leaves S4. Otherwise it is replayed at once. A parked request wakes
  on the slot's valid level, not on its retire pulse.
* The write queue is shared by both banks and drains in order.
* S3 compares against the queue as it stands at the start of the cycle,
  which holds the write draining in that cycle. With this timing one cycle
  of drained-write visibility is enough (the model also passes with one).
  The design keeps two cycles, and the second is needed if S3 compares
  against a copy of the queue registered a cycle earlier.

Results
-------

Both models were run with the commands of ``make model``. The 2-thread
figures come from the same model built with ``rumur --threads 2``. The
protocol model was last run after the credit order changed to least
recently granted first, and the filter pipeline model before that.

.. list-table::
   :header-rows: 1

   * - Model
     - Result
     - States
     - Rules fired
     - Seconds, 2 threads
   * - ``ahn_protocol``
     - No error found
     - 2,436,897
     - 12,717,776
     - 572, on a loaded machine
   * - ``ahn_sf_pipeline``
     - No error found
     - 1,870,552
     - 6,712,739
     - 64

The protocol model's two-thread run shared its machine with other jobs
(load average near 28), so its time is not comparable with the idle
figures. ``make model`` on 8 threads, with one CI run sharing the machine,
found no error in either model: the protocol model explored the same
2,436,897 states in 68 seconds and the filter model 1,870,552 states in 41
seconds, both inside the 300-second limit.

Each model was also shown to fail, and each fix below was undone once to
confirm that the model finds its counterexample. The changed copies live
only in the build folder. The protocol rows were run on the oldest-first
version of the model and were not repeated with the new order.

.. list-table::
   :header-rows: 1

   * - Model
     - Change
     - Result
   * - ``ahn_protocol``
     - A ReadShared flow retires on its CompAck, before the forwarder's
       SnpRespFwded
     - Assertion "unexpected snoop response" after 28,982 states
   * - ``ahn_protocol``
     - A requester with a WriteBack outstanding goes to I on SnpSharedFwd
     - Invariant "memory current when no dirty copy is owed" after 304,932
       states
   * - ``ahn_protocol``
     - The CleanUnique lookup writes nothing
     - Invariant "filter inclusion" after 742,517 states
   * - ``ahn_sf_pipeline``
     - Drained writes left out of the S3 view
     - Assertion "lookup sees a stale entry" after 2,162 states
   * - ``ahn_sf_pipeline``
     - A lookup that matched a slot parks on it even when the slot has
       retired
     - Deadlock after 514,966 states

Counterexamples and tests
-------------------------

Each counterexample below was found against the flows as first written and
is fixed in the models. Each becomes a directed test.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome before the fix
     - Directed test
   * - R0 holds SC and sends CleanUnique. Another requester's read of the
       other line evicts the entry, the slot snoops R0 to I, then R0's
       CleanUnique looks up, misses and completes with Comp_UC.
     - R0 holds UCE with no presence bit, and its update is dropped.
     - ``clean_unique_after_back_invalidation``
   * - StashOnceShared to a line the filter does not hold, target pulls
       (found by the earlier version with DataPull).
     - The target holds SC with no presence bit, and the update that would
       add it is dropped.
     - ``stash_pull_filter_miss``
   * - WriteBack outstanding at a UD owner when an earlier ReadShared's
       SnpSharedFwd reaches it.
     - If the owner goes to I, its CopyBackWrData carries I and the dirty
       data is lost.
     - ``writeback_crossing_forwarding_snoop``
   * - A lookup matches a slot in S3, and the slot retires while the lookup
       is in S4.
     - The request parks on a free slot and is never replayed.
     - ``sf_park_slot_retires_in_s4`` (filter unit test)
