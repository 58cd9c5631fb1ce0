============
Architecture
============

Angler-HN is the home node for one sixteenth of physical memory. Every
coherent request for one of its lines is serialized here, and the snoop
filter decides whom to snoop. The design rests on three ideas, and most of
what follows is a consequence of them.

First, a request takes everything it will ever need when it is admitted. It
gets one home ID, and that ID owns a tracker entry, a hazard CAM entry and a
data buffer line at once. Responses and data carry the ID, so they always
have a place to land, and RXRSP and RXDAT never wait.

Second, a line's transactions run one at a time. The hazard CAM keeps a
wait chain per line in arrival order, and only the head of a chain may look
the line up in the filter.

Third, the filter entry is written in the lookup pass with a state that is
correct whatever the snoop responses turn out to be. Where a response makes
the state more precise, the tracker narrows the entry with an update before
the ID retires. The filter therefore never has to wait for the outcome of a
transaction, and one lookup and at most one update per request keep the
pipeline busy at the target rate.

The interface, the flows and every rule that verification needs are in the
Interface chapter. This chapter explains how the pieces fit.

Block diagram
=============

::

      RXREQ          RXRSP  RXDAT                      APB4     o_irq
        |              |      |                          |        ^
   +----v----+    +----v------v----+                +----v--------+---+
   | link_rx |    |    link_rx     |                |    ahn_regs      |
   +----+----+    +---+-------+----+                +------------------+
        |             |       |  (head of RXRSP/RXDAT seen by tracker,
   +----v---------+   |       |   snoop, memory port and data buffer)
   | ahn_ingress  |   |       |
   | ahn_admission|   |       |
   +--+--------+--+   |       |
      | alloc  |retry |       |
      |        |grant |       |
   +--v-----+  |    +-v-------v-------------+      +------------------+
   |ahn_    |  |    |      ahn_tracker      +----->|    ahn_snoop     +--> TXSNP
   |hazard  |  |    |  96 flows, monitors   |<-----+                  |
   +--+-----+  |    +-+------+-------+------+      +--------+---------+
      |lookup  |      |update|       |                      |
   +--v--------v------v-+    |       |             +--------v---------+
   |      ahn_sf        |    |       +------------>|   ahn_databuf    +--> TXDAT
   | 4 stages, 64 RAMs  |    |       |             | 96 lines, masks  |
   +--+-----------------+    |       |             +--------^---------+
      |victim                |       |                      |
   +--v-----------------+    |  +----v-------------+        |
   |     ahn_binv       +---------> memory port    +--------+
   |  8 slots, IDs 88+  |    |  | mesh or AXI,     +--> TXREQ (MESH)
   +--------------------+    |  | ahn_bwreg        +--> AXI4  (AXI)
                             |  +------------------+
                             +--> TXRSP (Comp, DBIDResp, CompDBIDResp)

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 20 26 54

   * - Unit
     - Module
     - Job
   * - Link layer
     - ``ahn_link`` with ``ahn_link_rx``, ``ahn_link_tx``
     - Credited flit channels. An RX buffer returns link credits as it
       drains and holds its head flit in a register, and also puts out the
       flit that register takes next. A TX port holds a credit counter and
       arbitrates round robin among its sources, with a registered output.
   * - Ingress and retry
     - ``ahn_ingress``
     - The 16-entry RXREQ queue. Checks a request as it enters the head
       register, accepts or retries it in one cycle at the head, answers
       malformed requests, keeps the retry queues and runs the credit
       arbiter.
   * - Partition admission
     - ``ahn_admission``
     - Charges IDs to partitions and kinds, answers the ingress head and
       the arbiter in the same cycle from compares made a cycle ahead, holds
       the free-ID bitmap. Sits inside the ingress.
   * - Hazard and serialization
     - ``ahn_hazard``
     - 88-entry line CAM with per-line wait chains, one entry per request
       ID. Sends chain heads to the filter and wakes the next waiter when a
       head retires. Back-invalidations on IDs 88 to 95 never enter it. A
       lookup that meets a live back-invalidation parks in the filter and
       replays, and the slot waits for the line's head.
   * - Snoop filter
     - ``ahn_sf``
     - Four-stage lookup and update pipeline, SECDED, victim choice,
       poisoned ways, initialization.
   * - Back-invalidation
     - ``ahn_binv``
     - Eight victim slots on IDs 88 to 95. Snoops the victim's holders and
       writes dirty data to memory.
   * - Transaction tracker
     - ``ahn_tracker``
     - 96 entries, the flow of every request class, the exclusive monitors
       and the schedulers that pick one entry per output per cycle.
   * - Snoop engine
     - ``ahn_snoop``
     - One snoop job per ID, multicast at one flit per cycle, response
       collection, DCT forwarding and stash delivery.
   * - Data buffer
     - ``ahn_databuf``, ``ahn_databuf_merge``, ``ahn_databuf_masks``,
       ``ahn_databuf_send``
     - 96 lines with byte masks, beat checks and rank merge on the write
       side, send port for TXDAT and AXI W.
   * - Far atomics
     - ``ahn_atomic``
     - Three-stage ALU on one beat of a line held unique at the home, with
       the operand store, on the data buffer's bank ports
       (``ahn_atomic_path``).
   * - Memory port
     - ``ahn_memport_mesh``, ``ahn_memport_axi``
     - Memory reads and writes to the subordinate (MESH) or AXI4 (AXI, read
       side in ``ahn_memport_axi_read``), with the shared scheduler
       ``ahn_mem_sched`` (request queue ``ahn_mem_queue``, memory slots) and
       the error output ``ahn_mem_err``. ``ahn_mem_side``
       picks the port by ``MEM_PORT`` and drives the other build's outputs
       idle.
   * - Bandwidth regulation
     - ``ahn_bwreg``, ``ahn_bwreg_level``, ``ahn_part_mon``
     - Token buckets per partition and the memory issue order, tracker and
       bandwidth monitors per partition.
   * - Registers and errors
     - ``ahn_regs``
     - APB4 register file, error log and interrupt.
   * - Top
     - ``ahn_top``
     - Wiring. The hazard CAM, filter and back-invalidation sit in
       ``ahn_filter_side``, the data buffer and atomic path in
       ``ahn_data_side``, and the registers and partition monitors in
       ``ahn_reg_side``. ``ahn_port_checks`` holds the assertions on the
       block's ports (link credits, reset, APB, AXI, known outputs).

The shared package ``ahn_pkg`` holds every parameter, encoding, flit layout
and unit-to-unit struct, and ``ahn_fifo`` is the common flop FIFO. RAMs sit
behind the ``ahn_ram_1p`` and ``ahn_ram_1r1w`` wrappers.

ID space
========

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - IDs
     - Use
   * - 0 to 87
     - Requests. Allocated by admission from the free-ID bitmap, or held by
       a PCrdGrant until the credited request arrives.
   * - 88 to 95
     - Back-invalidation slots 0 to 7. Never admitted, so an eviction never
       waits for a request ID.
   * - 0xFFF
     - Sink DBID of error responses. RXRSP and RXDAT drop anything that
       carries it.

The ID is the TxnID of every snoop and memory request the home sends and
the DBID it hands to requesters. Tracker entry n, CAM entry n and buffer
line n belong together, so a retire frees all three in one step.

A read miss, step by step
=========================

Take a ReadShared from requester 5 to a line that no cache holds, in MESH.

1. The flit lands in the RXREQ queue. The ingress checks it, admission
   finds partition room and a free ID (say 17), and the request leaves the
   queue as an ``alloc_t`` to the tracker, hazard and data buffer.
2. The hazard CAM finds no chain for the line, so ID 17 becomes the head
   and is sent to the filter in the next cycle. The CAM entry is written in
   the cycle of the insert, so a second request to the line one cycle later
   already finds it and links behind it.
3. The filter misses. It allocates a way and writes U, owner 5, presence
   {5}. If the set was full, the victim moves to a back-invalidation slot
   in the same pass.
4. The tracker sees the miss and asks the memory port for a DMT read. The
   port sends ReadNoSnp on TXREQ with requester 5 as return node, TxnID 17.
5. The subordinate sends CompData_UC straight to requester 5, with DBID 17.
   Requester 5 answers CompAck with TxnID 17, and ID 17 retires. The CAM
   entry clears, the next waiter on the line (if any) goes to the filter,
   and the freed ID can turn into a PCrdGrant.

Had requester 9 held the line UD, the filter would have hit in state U
with owner 9, written O, owner 9, presence {5, 9}, and the tracker would
have sent SnpSharedFwd to requester 9. Requester 9 forwards CompData_SC to
requester 5 and keeps SD, so its SnpRespFwded SD confirms the entry as
written and no update is needed.

Snoop filter
============

Entry and RAMs
--------------

An entry holds a 30-bit tag (PA[51:22]), a 2-bit state, a 5-bit owner and
a 32-bit presence vector, 69 bits. SECDED over 69 bits needs 8 check bits
(7 Hamming bits and overall parity), so the codeword is 77 bits, stored in
78 macro bits with one spare (``sf_word_t``).

.. list-table::
   :header-rows: 1
   :widths: 20 10 14 56

   * - Field
     - Width
     - Bits
     - Contents
   * - ``spare``
     - 1
     - 77
     - written as 0
   * - ``ecc``
     - 8
     - 76:69
     - SECDED check bits over bits 68:0
   * - ``tag``
     - 30
     - 68:39
     - PA[51:22]
   * - ``state``
     - 2
     - 38:37
     - I 0, S 1, O 2, U 3
   * - ``owner``
     - 5
     - 36:32
     - owner requester in O and U
   * - ``presence``
     - 32
     - 31:0
     - one bit per requester

Each way is two 39-bit columns of ``fakeram7_2048x39``. The 4,096 sets are
two banks of 2,048 rows selected by PA[10], so the filter is 16 ways by 2
columns by 2 banks, 64 single-port macros. A lookup reads all 16 ways of
one bank, and an update writes one way, so no write mask is needed.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S1
     - Pick one operation (new or woken head, replayed lookup, tracker
       update, poison clear). Check its bank against the write drained this
       cycle. Issue the read. Tracker updates wait in a two-entry queue in
       front of S1, so S1 decides from flops.
   * - S2
     - Macro data out. SECDED decode of 16 codewords, and in parallel a
       presence count per way from the raw data.
   * - S3
     - Tag compare, bypass from S4, the write queue and the recently
       drained writes, compare with the eight back-invalidation slots
       (including a victim leaving S4 this cycle), victim choice by an
       all-pairs comparison of the counts.
   * - S4
     - Compute the new entry, encode it, push the write into the write
       queue, send the result to the tracker and the hazard unit.

Writes wait in a 4-entry write queue and drain to a bank in a cycle when
that bank has no read. With the queue full, S1 issues no read to the bank
the queue waits for. A lookup that read its bank before a write reached the
macro must still see the write, so a drained write stays visible to S3 for
two more cycles. S3 takes the newest copy of the set from S4, the queue and
the drained writes, so two operations in flight on one set never allocate
the same way. The counts travel with the bypassed entries. A count taken
from raw data can be off by one for a way whose error was corrected, which
only affects the victim choice.

On a miss that allocates, an invalid way is used if there is one.
Otherwise the victim is the valid way with the fewest presence bits, ties
broken by a rotating pointer, and the victim goes to a free
back-invalidation slot in the same pass. With no slot free, the lookup
writes nothing and its request parks until a slot frees. Poisoned ways are
never allocated. The update of a broadcast request that misses allocates
as a lookup does (see Errors and initialization below).

Errors and initialization
-------------------------

A single-bit error is corrected, counted and written back with the next
write of the way, or with a scrub write if none comes. A double-bit error
cannot be freed, because the way may have held another line whose holders
are now unknown. Its set and way enter a four-entry poisoned-way table, and
every miss in that set is handled as a broadcast. On overflow, every lookup
broadcasts until software reinitializes the filter.

A broadcast lookup writes nothing, but we cannot leave the copies it hands
out unrecorded, because software will clear the poisoned way one day and
the set then stops broadcasting. A read that broadcast may still be waiting
for memory at that point. So the tracker marks the update of a broadcast
request (``upd_record``), and a marked update that misses allocates a way
for its line like a lookup miss, with the holders that the snoop responses
reported. It does so whether or not the set is still poisoned, and only an
overflowed table drops it. A set never has more than four poisoned ways, so
there is always a way to take. A marked update that needs a victim while
every slot is busy parks with the lookups. If the park table is full as
well, S3 answers it with ``retry`` and the tracker sends it again. We do not
hold the update port for room in the park table, because the heads that
back-invalidation slots wait on need that port to retire.

Software clears an entry after flushing every cache, and the clear writes
an encoded Invalid entry. The flush is there for the lines the poisoned way
recorded, since every copy handed out after the error is recorded by its
own request. The clear takes priority over lookups and updates at S1 and
removes the table entry from S4, so a lookup two cycles behind it finds the
way free.

The macros power up with random contents, and about 85% of random
codewords would decode as double errors. After reset the filter writes the
encoded Invalid entry into every row, both banks in parallel, for 2,048
cycles, and RXREQ returns no credit until it is done.

Back-invalidation
=================

A slot is the filter's record of its victim from the moment the victim
leaves S4 until every holder has answered and any dirty data is in memory.
It snoops every holder in the victim's presence with SnpCleanInvalid,
collects dirty or partial data in its own buffer line (IDs 88 to 95 have
lines like any other) and writes it to memory. The slot retires when the
write is confirmed, or when the last response arrives if no data was dirty.

Two rules keep the victim line ordered against requests. A lookup that
matches a slot in S3 writes nothing and parks until the slot retires, then
replays. A slot must not snoop a requester that is between its response and
its CompAck on that line, so it searches the CAM for a head on its line
that has already looked up and waits for that head to retire. A head that
has not looked up yet will park on the slot, so the slot never waits on it.

Slots wait only on heads that have looked up, and their memory traffic
skips the token buckets, so a throttled partition cannot hold them. A head
that a slot waits on issues its memory request at once and charges its
partition's tokens as debt. When a slot frees, parked lookups of partitions
below their minimum quota replay first.

Debt alone did not keep a throttled partition in check. Take a tenant held
to 1/1024 lines per cycle with 32 ReadUniques outstanding in one full set.
Each of its lookups allocates a way and then waits for tokens, so the set
fills with its pending lines. Every other partition's miss in that set
evicts one of them, and the slot has to wait for the tenant's memory read,
which debt lets through at once. The tenant then runs far above its rate,
paid for by the other partition's slots. A partition in debt (both buckets
below zero) is therefore refused by admission once it holds its minimum
quota, and the credit arbiter grants it nothing, until a refill repays the
debt. Its requests already admitted still look up and allocate ways, but
no new ones join them while it is in debt, so the slots that wait on them
drain.

We hold the debtor at admission and not at its lookups, because a held head
would keep every later request on its line waiting for the repayment,
whatever that request's partition. For the same reason a request that other
partitions wait behind on its line is sent on their tokens when its own
are short (see Bandwidth regulation in the Interface chapter). It is then
charged to the waiter whose tokens it used, which gains from the send, so
only a back-invalidation head's request can put a partition in debt.

Tracker and snoop engine
========================

The tracker holds one entry per ID with the request, the lookup result, the
results gathered so far and two bit sets: work still to issue (snoop job,
memory request, buffer send, TXRSP response, filter update) and messages
still owed. The lookup result loads the first step of the flow, and the
entry takes each later step from its results once no snoop, memory access
or write data is outstanding. The entry is the same for every request
class, and only the step rules in ``ahn_trk_pkg`` know the classes. The
few opcode classes the entry itself needs (atomic, CopyBack write data,
CompAck from the stash target, Comp after CompAck) are decoded once at
allocation and kept as flags.

The later steps are not computed in the entries. Each group of 11 entries,
the same groups the schedulers use, shares one decision unit
(``ahn_trk_decide``). An entry with new results and nothing outstanding
raises a request, the unit picks one request per cycle round robin and
registers the pick, and in the next cycle it runs the step rules on that
entry's state and writes the step back. A step therefore lands one cycle
after the entry is ready, or later when other entries of its group are
ready at the same time. Results that arrive while the entry waits are
folded into the same decision, which the rules allow because results only
accumulate. The first step at lookup (``ahn_trk_lookup``) and the snoop
summary (``ahn_trk_snooped``) are computed once for all entries, on the
entry that the ID of the result selects. CompAck and write data beats are
matched to their entries in ``ahn_trk_rx``, and ``ahn_trk_retire`` frees
the IDs.

As an example, a WriteUniquePtl whose line has two other holders starts
with a SnpUnique job and a DBIDResp and then owes the snoop summary and
both write beats. Once all three are in, it issues a memory write with the
union mask, and once the write's Comp is back it sends its Comp, which
leaves nothing owed, so it retires. Each cycle the schedulers pick at most
one entry for each output.

An ID retires in one of two ways, and at most one retire leaves the tracker
per cycle. A CompAck that is the last thing owed retires its entry in the
cycle after the flit reaches the RXRSP port. We match the CompAck to its
entry (the whole 12-bit TxnID) and to the node it must come from in the
cycle it arrives, on the flit as it enters the link's receive buffer. RXRSP
is popped every cycle, so the buffer's head in the next cycle is exactly
that flit, and an assertion checks that the two views agree. In the head
cycle the retire then needs only the registered match, each entry's flag
that it owes nothing but its CompAck (a few gates on its own registers),
and the ID, partition and class of the matched entry, registered with the
match. Any other retire (writes, atomics, copybacks, a DCT read whose
forwarder answers after the CompAck) comes from a round-robin pick over the
idle entries into a held register, so it leaves one cycle after its entry
goes idle. A CompAck retire goes first, and the held pick then waits for
the next cycle without one. The retire output is thus formed from flops,
with the flag, an 88-input OR and a 2-to-1 select behind them, because
admission, the hazard CAM and the memory port turn it into decisions in the
same cycle.

The checks of what the entry owes stay in the head cycle, so a CompAck is
accepted exactly when it was before. An entry allocated in the cycle of the
match still owes its lookup in the head cycle, and an entry allocated in
the head cycle is not yet active, so matching the node fields a cycle
early never accepts a CompAck that the head would refuse. A CompAck that is
refused is logged from the head, as any unexpected response.

The memory request leaves the tracker from a register in the issue stage,
because the memory port decides a send from it in the same cycle. The
register loads the memory scheduler's pick, so a memory request from a
later step leaves one cycle after its pick. When no entry waits for the
register and it is empty or taken in this cycle, it loads the first step's
memory request straight from the lookup result instead, and that entry's
to-do bit is never set. A filter-missing read thus goes from its lookup
result into the register in one cycle, as it went into its to-do bit
before, and keeps its 9-cycle budget. The bypass condition comes from the
to-do flops and the port's ready, which the port forms from registers, so
only the valid flop waits for the first step. The pick and the lookup load
registers of their own, and a flop selects the one that leaves, so the
request reaches the port through one 2:1 select after the flops.

The 32 exclusive monitors live here too. They are read and changed when a
lookup result returns, in the cycle the first step is chosen, so an
exclusive passes or fails at the line's serialization point. The filter
never sees the monitor, so the tracker marks each exclusive CleanUnique
(``o_lookup_excl``, folded into the lookup in ``ahn_top``) and the filter
neither writes nor allocates for it. The exclusive then passes only if the
lookup records the requester, and its update after the snoops makes the
requester the owner.

The snoop engine takes one job per ID (``snp_job_t``) with a target vector,
sends one snoop flit per cycle, and collects the responses into one
``snp_done_t`` per job: the holders that remain, a dirty owner, whether
data came back and whether it was full and dirty, and the forward outcome.
Jobs from the tracker and the back-invalidation unit share it.

A job taken in cycle T goes into the sender's two-entry queue and into an
open register, and the collector opens its ID from that register in T+1.
The first snoop leaves in T+2, so no answer can be missed, and the done
pick sees nothing of the job port in the cycle the tracker drives it. A job
with no target only opens its ID and is reported in T+3. It never enters
the queue, because it could be done and its ID reused while still queued.

The collector decides whether a response or data beat is an answer in the
cycle it reaches the RX head (``ahn_snoop_match``) and registers the verdict
with the flit. It reads the ID's open flag, the targets still owing an
answer, the targets owing a second beat and the DataID each of those still
owes, and corrects them for the answers in the capture registers, which
reach that state only at the end of the cycle. An answer counts only once
the snoop to its source has left. Every target of a queued job is unsent,
and so are the targets left in the job being sent, which the sender shows
beside its queue. The fold, the completion tests and the done pick then run
on the registered verdicts in the next cycle. A response that comes in
cycle A completes its job in A+1, and the job is reported in A+3.

For example, R3 answers a SnpUnique on ID 20 with beat 0 in cycle A and
repeats beat 0 in A+1. In A+1 the first beat is still in the capture
register, so the collector sees that R3 owes beat 1 only and drops the
repeat, which is logged. R3's beat 1 in A+5 then ends the job. The registered
verdict of every snoop data beat goes to the data buffer
(``o_snp_beat_counted``), which merges the beat only if it counts.

A response and a data beat can each raise an error in one cycle. The
data beat's error then waits a cycle behind the response's, so both reach
the log.

A stash runs on the same entry. Its lookup is made as a read by the target
would make it: the ingress checks the target once and passes it on as
``stash_valid`` and ``stash_rn``, the hazard CAM puts it in the lookup's
``rn`` and sets ``stash``, and the filter applies its ReadShared or
ReadUnique rule to it. The tracker calls the stash rules of
``ahn_trk_pkg`` (``flow_start_stash`` and its companions) in place of the
common ones. They send the stash snoop, and once the target has answered
they run a pulled StashOnce as the read by the target (``stash_reader``),
or a WriteUniqueFullStash that could not be delivered as a
WriteUniqueFull. Buffer sends, DMT returns and forwards of a stash go to
the target on the home ID, which ``stash_route`` fills in after the
scheduler's pick, so the entry keeps only the checked target and three
result bits. For example, a StashOnceShared from requester 4 to requester
12 for a line that requester 3 holds UD looks up with ``rn`` 12, which
writes O, owner 3, with 12 added. Requester 12 pulls, requester 4 gets
Comp_I, and requester 3 gets SnpSharedFwd with FwdNID 12 and FwdTxnID the
home ID.

The snoop engine sends the stash snoop of a job ahead of its other targets,
as it does a forwarding snoop, and reads DataPull only from the stash
target's response. ``o_flow_stat`` pulses once for every stash snoop
answered.

Data buffer
===========

The buffer is two banks by beat, each 96 entries of 256 bits on 1R1W
storage (``fakeregfile_128x64``, four wide), with the byte masks in flops.
Writers are RXDAT, AXI R and the merge and ALU path. Readers are TXDAT,
AXI W and the merge and ALU path. Every stream moves a line as beat 0 then
beat 1, so two streams that meet on a bank fall into step after one stall
and then share both banks at full rate.

The write side (``ahn_databuf_merge``) checks each beat and merges it, and
the byte masks, beats seen and requester of every line are kept in
``ahn_databuf_masks``. The send side (``ahn_databuf_send``) reads both
banks for TXDAT and AXI W. The read ports are shared with the old-word
reads of the merge and with the atomic path, which go first.

Merging goes by source rank and never by arrival time. Requester write
data usually arrives before the snoop data it must override, and in AXI
memory data arrives long after snooped dirty bytes. Each line keeps a
requester mask and a snoop mask, and a write that touches only part of a
line already holding data goes through a read-modify-write merge. The
snoop mask holds the bytes of the line's latest snoop round only, and it is
emptied when the snoop engine starts to expect data for a new round on that
ID. The one flow with a second round that returns data is the follow-up
after a lost dirty line, and its memory write must carry only the bytes
that the follow-up returned. Atomic operands are kept in a separate operand
store, one 32-byte entry per request ID, so they never mask the value they
operate on.

Snoop data may come from several holders of a line, so the buffer leaves
the check of its source to the snoop engine. A snoop beat that passes the
buffer's own head check enters write stage 1, and there the engine's
verdict, registered in the cycle the beat arrived, decides whether it
writes the bank in stage 2 and sets snoop mask bits. A stray thus touches
neither the line nor its masks, and a memory beat for the same word that
follows it in the next cycle fills the bytes the stray would have taken.

Far atomic unit
===============

The ALU of every atomic sits in ``ahn_atomic``. It runs once the line is
unique at the home and complete in the ID's buffer line, and it works on
one beat only, because an operand is at most 32 bytes and naturally
aligned. It takes a new operation every cycle, never stalls and returns
each result exactly ``ATOMIC_LATENCY`` (3) cycles after its inputs. The
types are in ``ahn_atomic_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Dir
     - Use
   * - ``i_valid``, ``i_req``
     - in
     - Operation (``atomic_req_t``): ID, kind (store, load, swap,
       compare), ALU operation, Size and Addr[5:0]. The tracker fills kind
       and operation with ``atomic_kind`` and ``atomic_alu_op``.
   * - ``i_line``, ``i_line_err``
     - in
     - Beat Addr[5] of the buffer line, and a flag that the line is bad
       after a home read error.
   * - ``i_operand``, ``i_operand_err``
     - in
     - The ID's operand store row and error flag.
   * - ``o_valid``, ``o_result``
     - out
     - Result (``atomic_result_t``): ID, beat, the whole new beat (new
       target bytes, old bytes elsewhere), its write mask, the old target
       bytes for the CompData (other bytes zero) and the target byte mask.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - input
     - Shift the target, the compare value and the swap value down to lane
       0, extend the ALU values past their width, and form the target
       byte mask.
   * - 1
     - 64-bit add, one signed compare for all four max and min operations,
       and the 128-bit equality of AtomicCompare.
   * - 2
     - Pick the result, shift it back to its byte lanes, merge it into the
       beat under the write mask, and mask the old value.
   * - 3
     - Output register.

SMAX and SMIN extend their values with the sign bit and UMAX and UMIN with
zeros, into 65 bits, so a single signed compare serves all four. The flow
maps adders as ripple carry, and a 64-bit chain would not fit the cycle, so
the add and the compare are split at bit 32. The upper sum is formed for
both carries and the lower carry picks one, and the upper compare decides
unless the upper halves are equal.

The write mask is the target byte mask, or zero for a bad line, a bad
operand or a failed compare. In those cases the new beat equals the old
one. The old value is zero when the line or the operand is bad.

Operand store
-------------

``ahn_operand_store`` keeps one 32-byte row per request ID on 1R1W storage
(``fakeregfile_128x64``, four wide, 88 of 128 rows used) and an error flag
per ID in flops. It looks at the RXDAT head every cycle, as the buffer does.
A NonCopyBackWrData beat on an ID whose ``i_expect_operand`` bit is set is
registered, and if it has byte enables the row is written in the next cycle
with the bytes outside BE cleared. The operand's other beat (BE = 0) writes
nothing. DERR or NDERR on either beat sets the error flag, and allocating
the ID clears it. A read returns the row and the flag one cycle later. A row
written in the read cycle comes from the write stage, because the RAM would
return the old row. The first cycle a read may be issued is the cycle after
the last operand beat is on RXDAT.

Atomic path
-----------

``ahn_atomic_path`` sits beside the data buffer and holds the operand store,
the ALU and a third 1R1W RAM for old values (``fakeregfile_128x64``, four
wide). It keeps the decoded operation of every atomic ID (kind, ALU
operation, Size and Addr[5:0]) from the allocation, so the tracker only
has to say which ID runs and whether its line is bad.

For an atomic's ID the tracker raises ``o_expect_operand`` instead of the
buffer's requester-data bit, and only for a beat that passes its source and
repeat checks, so the operand never reaches the buffer line or its masks.
Once the operand, the snoop responses and any home read are in, the entry
sets its ALU step. ``ahn_trk_atomic`` picks one entry per cycle with the
same round-robin scheduler as the other outputs and hands it to the path
(``atomic_issue_t``) through a two-entry queue, so the ready that returns
to the tracker is a queue flag.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - t
     - The queue head asks for bank Addr[5] of its line. The buffer grants
       the read unless a merge in write stage 1 reads that bank, and a send
       waits for the bank instead. The operand row is read beside it.
   * - t+1
     - The operation, registered from cycle t, meets the beat and the
       operand row at the inputs of ``ahn_atomic``.
   * - t+4
     - The result leaves the unit. The old target value is written into its
       row at once. The new beat is written into the bank if merge stage 2
       does not write that bank, and otherwise waits in a four-entry hold
       queue until the port is free.
   * - write + 1
     - The done report (``atomic_done_t``) reaches the tracker, registered,
       which clears the ALU step and lets the entry take its next step.

RXDAT merges keep priority on both bank ports because RXDAT never waits.
An operation starts only while fewer than four operations sit between
their read and their write, so the hold queue can never overflow, and a
stream of atomics still starts about four in every five cycles. Nothing
else touches the line between the read and the write, because every byte
has arrived before the tracker issues the ALU step and no send is issued
before the done report. The buffer asserts both rules.

The CompData is an ordinary tracker send with the byte enable selector
``DAT_BE_ATOMIC``. For that selector the buffer reads no bank. The beat
that holds the target comes from the old value row with BE on the target
bytes, which the path derives from the decoded operation, and the other
beat is zeros with BE = 0. The old value is zero for a bad line or operand,
which gives the error CompData the interface asks for without a separate
path. The memory write then sends the whole new line from the buffer as
usual.

As an example, an AtomicLoad ADD of 8 bytes at Addr[5:0] = 0x28 from
requester 3, whose line requester 7 holds UD, runs like this. The lookup
sends DBIDResp to requester 3 and SnpUnique to requester 7. Requester 7
returns the full dirty line, and requester 3 sends the operand in bytes 8
to 15 of DataID 1. The ALU reads beat 1, adds, and writes bytes 8 to 15 of
beat 1. The tracker then sends CompData_I with the old bytes and BE
0x0000FF00 on DataID 1, writes the whole line to memory with
WriteNoSnpFull, and updates the filter to I.

Memory port
===========

Both ports share one scheduler. Requests from the tracker and from
back-invalidation are taken in turn, and a request that finds nothing
waiting, a free memory slot and a token goes out in the cycle it arrives,
which keeps the unloaded read path at its 9-cycle budget. Otherwise it
waits in the memory request queue as a pending bit on its ID, with an age
matrix over all 96 IDs that gives the oldest of any subset in one cycle.

The age matrix (``ahn_mem_age``) keeps one flop per pair of IDs, 4,560 in
all, as a triangle in which row r holds the pairs of ID r with every lower
ID. A bit is set when the lower ID arrived first. An arriving ID sets its
own row and clears its bit in every higher row, and when two IDs arrive in
the same cycle the lower one counts as older. An eligible ID is the oldest
when no eligible lower ID is marked older in its row and no eligible higher
ID has its bit for it clear. Both steps are written as operations on the
whole triangle, row by row, because one always block per pair made the
coverage build of every memory port and top-level testbench slow.

In MESH the port sends ReadNoSnp and WriteNoSnp on TXREQ and takes
DBIDResp, Comp and CompData from the subordinate. In AXI it issues
two-beat bursts on AR and AW with ARID = ID mod 64 and AWID = ID mod 32. A
FIFO per AXI ID (two entries for reads, three for writes, because that many
home IDs share one AXI ID) holds the upper ID bits in issue order, so the
head of the FIFO names the home ID of each R or B. R passes one register
stage and then enters the data buffer at memory rank, in any cycle in which
RXDAT brings no beat. W data is queued when the write is issued, so it
follows AW order without waiting for AWREADY. AXI gives no order between
reads and writes, which is why a write is confirmed only by B and a line is
released only after its writes are confirmed.

In AXI there is no DMT. When the tracker asks for a DMT read, the port
makes it a home read and, once both beats are in the buffer, sends the
CompData to the requester itself with the fields the subordinate would have
used. The tracker runs the same flow in both builds.

Bandwidth regulation
====================

The regulator keeps a minimum and a maximum bucket per partition as signed
fixed-point counts (10 integer and 16 fraction bits). Every cycle it sorts
the queued IDs into five levels (back-invalidation work, then class 3 and
the rest of partitions holding minimum tokens, then the same for maximum
tokens) and registers the first level that is not empty as the eligible
mask. The queue then takes the oldest eligible ID. Registering the mask
keeps the bucket compare and the level select off the pick path. The sort
reads only registers (the pending bits, each ID's partition and class, the
buckets and the charge in flight, and the hazard unit's waiter masks), so
neither the request that arrives in a cycle nor that cycle's send reaches
the levels or the charged partitions before the next cycle. The price is
that a request queued on arrival is sorted in the next cycle and can leave
in the one after, two cycles after it arrived. A request that is sent on
arrival does not pay it.

Each CAM entry of the hazard unit keeps two masks of the partitions waiting
behind it on its line, one of all of them and one of those with a class 3
request, so a lent class 3 level always names a partition that has both the
class 3 waiter and the token. The sort registers, for every ID, the
partition that its send would be charged to beside the eligible mask: its
own partition if its own class and tokens place it in the chosen level,
otherwise the lowest numbered lender. Each ID has two lender encoders, one
per bucket, which work beside the level reduction, so only a small select
by the chosen level is added at the end of the sort. The issue takes the
charged partition from that register, so the pick path is unchanged.

A charge reaches the buckets a cycle after the issue, so the refill adder,
the depth cap and the charge run from flops. The token test subtracts the
charge still in flight. The mask registered in the issue cycle does not
know of that issue, so in the next cycle the pick is held back when its
registered payer has just spent its last whole token of that level's
bucket, and that cycle sends nothing. The test runs beside the pick rather
than as a mask in front of it, which would put each partition's flag on all
96 IDs of the pick path. No bucket is overdrawn except by the debt of level
1, which the -256 line floor bounds.

With the reset values every partition has maximum tokens and none has
minimum tokens, so the order is oldest first with class 3 ahead, as before
the regulator existed. In the isolation test partition 0 gets a minimum
rate of 0.09 lines per cycle, so its requests sit in a minimum level and go
ahead of the flood, which stays in a maximum level.

The partition monitors count alloc and retire events per partition and the
requests as they leave the scheduler, by the partition charged, and copy
them into a snapshot on a software command. A request is counted a cycle
after it leaves, from a register, and the snapshot adds the request still
in that register, so software reads the same counts as if it were counted
at once.

RAMs
====

.. list-table::
   :header-rows: 1
   :widths: 22 26 12 40

   * - Storage
     - Macro
     - Count
     - Organization
   * - Snoop filter
     - ``fakeram7_2048x39`` (1 port)
     - 64
     - 2 banks by 16 ways by 2 columns, 2,048 rows
   * - Data buffer
     - ``fakeregfile_128x64`` (1R1W)
     - 8
     - 2 beat banks, each 4 macros wide, 96 of 128 rows used
   * - Operand store
     - ``fakeregfile_128x64`` (1R1W)
     - 4
     - 256 bits wide, 88 of 128 rows used
   * - Atomic old values
     - ``fakeregfile_128x64`` (1R1W)
     - 4
     - 256 bits wide, 88 of 128 rows used

Everything else is in flops: the RXREQ queue (16 by 136 bits), the byte
masks, the tracker entries, the CAM, the retry queues (32 requesters by 4
classes by 8 entries of a 4-bit partition, 4,096 bits) and the
back-invalidation slots.

Budgets
=======

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Path
     - Budget
     - Allocation
   * - Filter-missing read, RXREQ flit to TXREQ flit (no wait, no retry,
       credits available)
     - 9 cycles
     - RX queue 1, ingress 1, hazard 1, filter 3, tracker 1, memory port
       1, TX register 1
   * - CompAck on RXRSP to its ID free for reuse
     - 2 cycles
     - RX 1 (matched beside the head register), retire 1
   * - ID freed to PCrdGrant on TXRSP, with an admissible retry waiting
     - 2 cycles
     - arbiter search 2, including the TX register

In the first row the tracker's cycle ends in its memory request register,
which the lookup result loads directly when no other entry waits for it,
and the memory port's cycle is its send on arrival from that register into
its TXREQ register. A memory request that queues in the port, or that comes
from a later step of a flow, takes longer and is outside this budget.

The ``smoke`` test measures these budgets at the ports in both builds. The
first row needs a TXREQ read, so it is measured in MESH only. The
``read_miss_back_to_back`` test measures the first row for eight reads from
different requesters that arrive on consecutive cycles, with sets that
alternate between the two filter banks (PA[10]). It also sends eight such
reads whose sets lie in one bank. Their lookup writes fill that bank's
four-entry write queue, and S1 then issues no read to the bank until a write
drains, so they take up to 13 cycles, which no budget covers. The free ID of
the second row cannot be seen at the ports, so we measure from the CompAck
on RXRSP to the PCrdGrant that the freed ID carries. The test fills
partition 0 to its maximum and leaves one retry waiting, and the retire then
costs the grant one more cycle (see Credit arbiter in the interface
chapter), so the run allows 2 + 1 + 2 = 5 cycles.

Throughput
----------

A filter-missing read in MESH holds its ID for about 166 + 5H cycles, where
H is the mesh model's one-way latency. That is 9 cycles in the home to
TXREQ, H to the subordinate, 150 in memory, H to the requester, 2 beats, H
for the CompAck, 2 to free the ID, and 2H + 3 for a retried requester to get
its credit and resend. In the throughput test each message takes H = 4
cycles between nodes, and the requester and subordinate models answer in the
cycle a message reaches them, so an ID lives about 186 cycles.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Case
     - IDs serving it
     - Lines per cycle
   * - Traffic in all four classes
     - 88
     - 88 / 186 = 0.47
   * - Traffic in one class below the top
     - 84
     - 84 / 186 = 0.452
   * - One class with one more pipeline stage
     - 84
     - 84 / 187 = 0.449

The target is 0.45, so the one-class case has no margin and the internal
latencies above must hold. The memory request register of the tracker and
the sort from registers add a cycle only to memory requests that do not
take the lookup bypass or that queue in the port. In the throughput runs
every read takes the bypass and is sent on arrival, and the home latency
stays at 9.0 cycles on average under load. The runs below were measured
after that change with ``make test TEST=<run> VARIANT=<build>`` at seed 1.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Run
     - MESH
     - AXI
   * - ``throughput_four_class``, lines per cycle
     - 0.470
     - 0.448
   * - ``throughput_one_class``, lines per cycle
     - 0.451
     - 0.438
   * - ``partition_flood``, protected partition's share of its solo
       throughput
     - 96.4%
     - 96.2%

The throughput figures are those of the design before the change. The
protected partition of the isolation test lost 0.6 and 0.5 points (from
97.0% and 96.7%), because its reads queue behind the flood and so pay the
added cycle, while its solo run mostly sends on arrival. One lookup and one update per request fit in
the two filter banks at 0.45 reads and 0.45 writes per cycle. Under a flood
every request can be retried once, so RXREQ and TXRSP each carry up to 0.9
flits per cycle. DMT reads ask for no receipt, which keeps RXRSP to one
CompAck per read.

Isolation and starvation
------------------------

The isolation test caps memory at 0.3 lines per cycle and sets the memory
slots near the bandwidth-latency product (0.3 times 150, about 45), so the
queue forms in the home where the token buckets order it. The protected
partition's requesters keep 16 requests outstanding, matching its 16
reserved trackers, which at a lifetime of about 178 cycles carry 0.09 lines
per cycle, 30% of memory.

The credit arbiter serves the requesters of a class least recently granted
first. A grant sends its requester to the end of the class's order, so once
a requester has been granted it cannot win again in that class while a
requester ahead of it keeps an offer. In the saturation test (32 requesters
with 4 requests outstanding each, one partition and 84 usable IDs) every
requester therefore gets a grant once per round of at most 32 grants, and
waits at most 33 grants of its class for its next credit, counting the two
grants decided before a new retry reaches the arbiter. A requester that
cannot offer for a while keeps its place and is served first when it offers
again, which is what a partition at its maximum quota or behind a full
shared pool needs. In the isolation test the 15 flood partitions are in
exactly that position, and they share the freed pool entries evenly instead
of by partition number. ``make formal`` proves the property the bounds rest
on, that while a requester offers, no other requester of its class is
granted twice before it, on the same RTL at four requesters, two partitions
and two classes. The proof is by k-induction, so it holds at every depth,
and the same property is an assertion of the arbiter in every simulation.

Two further rules keep a rarely admitted partition from starving. A
requester may take only one grant for a younger retry while its oldest retry
of the class waits, after which it offers only the oldest one, so its other
partitions cannot keep it recently granted forever. We pay for this with the
requester's other retries, which then wait with its oldest one. And a
partition that reached its maximum with retries waiting is capped, and
admission opens it to one waiting class at a time, which passes the turn on each time
it takes an ID there, and refuses the grants and new requests of the other
classes. A class that always has offers elsewhere would otherwise use up its
run of grants before the partition's freed ID shows in its offers, and a
class that offers only there, or sends a new request right after each
retire, would take every freed ID. The Starvation section of the Interface
chapter gives the counting argument and its limits.

Timing
------

These paths need care at 450 MHz (2,222 ps): the 88-entry CAM search with
its insert bypass, the 16-way tag compare with bypass and victim choice (2.7
to 3.5 ns if done serially in S3, which is why the counts move to S2 and
the minimum is an all-pairs comparison), the one-cycle accept or retry
decision, the 96-way schedulers in the tracker, the credit arbiter's
search over 32 requesters (two cycles allowed), the 64-bit add and
compare in the ALU, and the data buffer read path. Each is split across
stages where synthesis shows it short.

We time the design with ``make synth``, bottom-up in the ASAP7 flow. Every
unit is synthesized as its own top, several side by side and each within a
time limit (``SYNTH_TIMEOUT``, 30 minutes by default), and the top is
synthesized with the units as black boxes. The netlists are then linked and
timed together under the top SDC, so the paths between units are timed whole
and only the top ports carry budgets. The ingress is built the same way, with
admission and the credit arbiter as black boxes, and its linked netlist is
timed as the ingress unit. A unit whose canonical netlist, flow settings, SDC
and timing script have not changed since its last complete run keeps its
results, so after ``make synth VARIANT=MESH`` the AXI build synthesizes only
its data buffer, its memory port and its top.

Each timed run reports, by unit, the cells, flops and macros, the worst setup
path ending in the unit and the number of failing path ends, and then the
worst path and the worst path that starts in one unit and ends in another, at
the slow corner before placement. A unit on its own gets 30% of the period
outside its ports. Synthesis leaves nets such as the row address of the 32
macros of a filter bank, or a reset, with a weak driver and a large load,
which placement sizes up or buffers anyway. We judge a unit by its slack after
the resizer's design repair and keep the unrepaired figure beside it. The
repair runs in its pre-placement mode, which buffers a net by its fanout and
load. The default mode builds buffer trees along the placed pins, and with
nothing placed it only resizes drivers, so in a linked run of ``make synth``
with that mode the reset input kept 1,017 loads and a slew of 3.3 ns. The
SDC also sets a fanout limit of 20, because without one the pre-placement
repair leaves a net that is driven by a port, such as the reset input of
the linked ingress, as it is. The linked top also reports the worst path
from the reset stages and the number of ends where such a path fails, in
its timing log and path report. ``make synth UNITS="name ..."`` runs the
named units alone (and the units inside them). The run fails when Yosys,
OpenROAD, a library, a netlist or a line of a summary is missing, when a step
fails, or when a run reaches its time limit.

The reset input is registered once at the port and once more for every
instance under the top (``ahn_reset``): the link layer, the ingress, the
filter side, the tracker, the snoop engine, the data side, the memory port
and the register side. The 30% input budget then ends at one flop rather
than at each of the 126,000 flops of the design, and each copy has a whole
cycle for its buffer tree and can be placed beside its instance. The wrappers of the filter, data and register sides hand their copy
to all of their units. The copies share one input, so ``syn/keep.tcl`` keeps
every stage a module of its own, or Yosys would merge them into a single
flop. The two stages move cycle 0 two cycles after the reset input, as the
Reset and initialization section of the Interface chapter describes.

ABC's choice computation slows down badly on logic behind a signal that is
almost never true under random simulation, because every node it gates looks
constant and each such guess costs a SAT call. A 96-way pick whose entries
are each the AND of a wide zero test is the typical case, with the muxes it
steers. The snoop engine had exactly that: its done pick searched 96
completion flags, each true only when 64 response bits are all clear, and
selected a summary and cleared an entry with the result. Registering the flags
from the next state was not enough, because the pick was still a priority
chain over them, and every per-ID write of the collector saw the shared match
and fold select its own bits under a rare ID decode. The pick is now a
one-hot register loaded with the lowest set bit of the next flags, so it
equals the lowest set bit of the current flags, and the completion tests
(``ahn_snoop_done``) and the reads by the response's ID (``ahn_snoop_match``
for the answer check, ``ahn_snoop_fold`` for the summary) are kept modules. The filter's S3 had the same pattern twice: the set match
of every write in flight chose whole entries, and the tag compares chose the
hit entry and the outcome. The set matching and the tag and slot compares are
now the kept modules ``ahn_sf_s3_match`` and ``ahn_sf_s3_compare``. The
memory request queue had the same pattern, its oldest flag per ID being the
AND of a 96-bit zero test that selects a whole request, and both memory ports
sat in ABC on it. Its age matrix is now the module ``ahn_mem_age``. That
module, the queue, the scheduler and the error log of the memory port, and
the filter's S3, parking, next-operation and write-queue logic are kept as
modules of their own (``syn/keep.tcl``), so a rare pick reaches the logic it
steers as a free input of that logic's mapping.

Both memory ports then stalled in the scheduler, which holds the bandwidth
regulator. The regulator sorts the waiting requests into five levels and
keeps the first level that is not empty. Under random simulation the first
level is almost never empty, so the payer select of all 96 IDs behind the
other four looked constant, and the send on arrival tested the 96 pending
bits for zero as well. The level pick is now the module ``ahn_bwreg_level``,
kept like the regulator itself, and the queue registers its empty flag from
the next pending bits. With that, the scheduler maps in a few minutes.

The regulator also sat on the worst path of both ports. The request input
went through the intake choice, the per-ID attributes and the 96-bit ORs of
each level before the level pick, and the chosen level then selected a
payer for every ID. The level sets one flag per ID that says whether the
own partition pays, and the lender of the chosen level's bucket is
registered beside it, so the payer is formed in the next cycle from flops by
a 2:1 select. The charged partition of an issue is read from the queue's
one-hot pick by OR, without the ID encoder. The arriving request is no
longer sorted at all (see Bandwidth regulation), so the request input now
reaches only the send on arrival and the registers that store the request.

The ingress has no such cone. It was slow because one Yosys process mapped
admission, the credit arbiter and the 128 retry queues one after another,
and the front end gives every queue a module of its own, so ABC mapped the
same queue 128 times at about 15 seconds each. Admission and the arbiter are
now units of their own, and ``syn/keep.tcl`` points all queue instances at
one module, which is possible because the queue takes no parameters.
``ABC_AREA=1 make synth`` maps with the flow's faster area script, and every
result line of such a run says so.

The last round ran units of the MESH build with ``make synth UNITS=...`` and
a one-hour limit while test builds and other syntheses kept the 8-core
machine at a load average near 30, so each Yosys or ABC process got about a
sixth of a core. Neither the snoop engine (52 minutes in ABC) nor the filter
(whose top, parking and next-operation modules mapped, but whose S3 module
was still in ABC after 32 minutes) finished with the speed script. After
the changes to both described above, ``make synth UNITS=ahn_snoop`` took
20 minutes and ``make synth UNITS=ahn_sf`` 13 minutes, synthesis and timing
together, on a machine at a load average near 20. The AXI
memory port mapped its age matrix, error log and request queue (the queue in
23 minutes) and ran out of time in its scheduler. With the area script, the
ingress took about 14 minutes (107,200 cells with its 128 queues, without admission
and the arbiter), the top about a minute (676 cells outside the units), and
admission 17 minutes, with 18,429 cells, 1,798 flops and -54 ps at the
credit lookup from the partition input to the credit ID output. The linked
design was not run in either build, because the tracker, the data buffer
and the memory ports have no complete run yet. The unit figures are in the
README.

The ingress decides the head request from registers of its own. The RXREQ
buffer puts out the flit that its head register takes at the end of the
cycle, and the ingress checks and decodes that flit in the same cycle
(source, opcode, size, slice, class, partition, requester, response shape
and the error code the flit would get) into registers that load with the
same enable as the head register. When the flit is at the head in the next
cycle, the accept or retry decision starts from those registers, and the
request input feeds only the decode, the response flits and the allocation
record. The decode takes no cycle of its own, because it runs in the cycle
in which the flit enters the head register, so the latency table is
unchanged. Before this change the partition input of the request drove 141
loads across the three units of the linked ingress without a buffer
(380 ps).

Admission answers from registers in the same way. It keeps, per partition,
the usage less the minimum quota and the usage less the maximum quota, and
the shared pool less the shared entries in use. Each is formed for every
step of the cycle's events like the usage count (see below), and the late
head and grant decisions select one. The quota, pool and top-class tests of
a cycle are then sign tests and compares with small constants a few gates
from the registers, where they were compares of two registers. The gap to
the maximum is formed from the maximum of the cycle before, which is why a
written maximum now applies from the second cycle after the access phase of
its write, the same cycle as a written minimum (see Admission in the
Interface chapter). Debt stays a direct input of the masks, so its cycles
do not move.

The credit lookup of the next head is made a cycle ahead as well. The
ingress passes the key of the flit that enters the head register (its node,
its class, or the PCrdType of a PCrdReturn, and its partition), and
admission compares it with the 88 held credits and registers the matches.
In the next cycle the matches lack only the credit granted in the cycle
before, whose ID was still free when the compares ran. The grant's key is
compared with the same key in the grant's cycle and the result registered,
so it adds that credit in the next cycle, and credits spent in the cycle
before drop out with their held bits. Every held credit carries a flag that
marks the lowest ID among the held credits of its node, class and
partition. The lookup takes the flagged match, or the late grant when it
has the key and no flagged match lies below it, and reads the ID and the
below-minimum flag out of the one-hot result by OR. When a credit is spent,
the lowest remaining match takes over the flag, a prefix OR that ends in a
register. Both the registered matches and the lookup are checked against a
direct compare in every simulation and in the admission proof.

The credit arbiter keeps the admission masks off its requester search. The
retry queues offer retries whose partition passes the quota, pool and debt
rules, but not the free-ID check. The arbiter searches every class in the
cycle in which the queues make their offers and registers each class's
winner with its requester, retry index and partition, a pre-selection per
class. In the next cycle it picks the class by weighted round robin with
aging from registers, takes that class's winner and checks the winner's
partition against the masks of the cycle. The aged pick compares the four
9-bit age counters pairwise beside their compares with the limit, all from
registers, so nothing is added after the grant. When a head allocation has
just made that partition inadmissible, nothing is granted in that cycle and
the queue offers by the new masks in the next. The old arbiter registered the offers
in that same cycle and searched them in the next, so an offer reaches a
grant in the same cycle as before, and a retry is still granted two cycles
after the retire that frees an ID, as in the latency table.

A grant changes the next offers of its class, so every class is searched
twice side by side, on the offers as the queues make them and on the offers
as a grant of the class leaves them. After a grant the winner offers its
patched candidate (its second offer, or its first if that survives the
skip) and goes behind every other requester, so it wins only when no other
requester offers, while the others keep their order. The late grant selects
one of the two winners. The arbiter still registers both candidates of
every queue, as offered and as patched, because each queue takes the index
it removes on a grant from its own registered candidate. The granted index
would come out of the class pick on one net with 640 loads in the queues.
The arbiter also registers, per class, whether any queue offers in the next
cycle, formed with and without the patch, and the class weights and age
limit. A simulation assertion and the arbiter's proof check in every cycle
that the registered winner of each class is the first requester in its
order with an offer.

Each class keeps its order as a precedence matrix of 496 bits, one for each
pair of requesters, and a requester wins when no other requester with an
offer precedes it. That is one AND of 31 terms per requester, and a grant
rewrites only the 31 bits of the winner's row and column. The turn of a
capped partition lives in admission and reaches the arbiter only through
the quota and admission masks. It is a register per partition, so it adds
one gate to those masks, and the head decision only selects its next value.

Admission finds the lowest free ID and the highest free ID with a prefix OR
of log depth and reads the ID out of the one-hot result by OR. Written as
loops over the IDs, these were 88-step priority chains.

Linked with admission and the arbiter (``make synth UNITS=ahn_ingress``),
the ingress is one netlist whose long paths cross all three. The head
decision and the grant come late in the cycle, and every step after them
used to be arithmetic. The accept flag chose one of two
sets of admission masks before the arbiter's check, the grant followed the
check, and admission then added the grant to the usage counts, the free
count and the shared count behind the head's increments. We now form every
count for each outcome in advance, and the late decisions only select. The
usage of a partition, for example, is formed for every step from -2 to +2
from its register, the head, release and retire pick a step, and the grant
picks that step or the next one. The change of the shared count is formed
with and without a grant, the retry queues form their contents after a
remove and after none, and the waiting counts after a push and after a
grant. Nothing changes at the ports and no cycle is added, so the latency
table and the starvation bounds stand.

``make synth UNITS=ahn_ingress`` synthesizes admission and the arbiter as
units and then times the ingress linked with both, with the pre-placement
repair and the fanout limit described above. Admission meets the period as
a unit with 364 ps of slack after repair (334 ps raw), with 24,609 cells and
2,637 flops. Its worst path runs from the head's partition input through
the after-allocation masks to their output, so it carries both port
budgets. The arbiter meets it with 380 ps (386 ps raw), with 22,166 cells
and 3,126 flops, on the path from the admission mask input through the
winner's partition select and the class pick to the grant output. The
linked ingress meets it with 96 ps after repair (218 ps short before
repair), with 154,951 cells, 11,620 flops and no failing end. Its worst path
starts at the memory debt input with the 30% input budget and runs through
admission's masks, the head's admission, the arbiter's check and the grant
into a retry queue's partition register, depth 41. The grant leaves the
arbiter about 1,500 ps into the cycle, and its buffer tree to the 128 queues
takes most of the 600 ps that follow.

Before these changes admission failed as a unit by 29 ps, on the credit
lookup from the head's node input through a chain of six buffers, the 88
compares and the OR to the hit output. The arbiter met the period with
434 ps. The linked ingress failed by 502 ps after repair (611 ps raw), from
the request's partition input, which drove 141 loads without a buffer,
through the after-allocation masks, the arbiter's check and the grant to a
retry queue's partition register. Those runs used a repair that only
resized drivers, so they are not measured exactly as the figures above. The
linked design after all of these changes is described at the end of this
section.

The tracker and the data buffer each went through ABC as one large
mapping, and neither finished within 30 minutes. Both are now split into
modules that ``syn/keep.tcl`` keeps: the tracker's first step, snoop
summary, receive checks, retire, issue stage, atomic pick and decision
units, and the data buffer's write side, line state and send side. The 88
entries and the eight decision units are each pointed at one module, as
the retry queues are. A scheduler stays inside the module that muxes by
its grant. In our first split the issue stage took its five grants as free
inputs, and since random simulation then sets many grant bits at once,
every 88-way OR of the picked entry looked constant and the issue stage
sat in ABC until the limit.

With these changes the tracker maps in about 32 minutes on a machine at a
load near 20 (``make synth UNITS=ahn_tracker``), which is still over the
limit, so that run stopped in its timing step and we ran the flow's timing
step with ``syn/timing.tcl`` on the same netlist. It fails by 769 ps after
repair. The worst path runs from the snoop done input through the summary
rules to an entry's view register. Every output of the summary module
feeds all 88 entries, but the module is mapped on its own and sees one
load per output, so a small gate is left driving 264 pins (836 ps in one
OAI22x1), and the resizer's repair does not fix it. The lookup path to an
entry's work bits has the same kind of driver at its end and also a chain
of eight buffers on the decoded ID that selects the entry. The monitor is
off that path now, because the first step is worked out for both monitor
answers beside the monitor, which only selects one. Both the summary and
the first step are now put out per group of entries, as described below.
Before that change, with the area
script (``ABC_AREA=1 make synth UNITS=ahn_tracker``) the tracker maps and is
timed in 15 minutes and fails by 347 ps, with the lookup path to an entry's
message fields as the worst.

The data buffer maps in 18 minutes with the area script
(``ABC_AREA=1 make synth UNITS=ahn_databuf``) and meets the period with
124 ps of slack, on the path from the RXDAT head to the memory-data ready
output. With the speed script its write side, where the reads of the byte
masks by the head's ID and by stage 1 make up most of the logic, was still
in ABC at the limit.

Linked design
~~~~~~~~~~~~~

Before the reset distribution, the linked design failed first on the
reset, because ``i_rst_n`` reached every flop with no buffer tree. To see
the data paths behind it, we timed the linked netlist with a copy of the
top SDC that adds ``set_false_path -from [get_ports i_rst_n]``. That copy is
not part of the project and ``make synth`` does not use it. In the MESH
build the worst paths then crossed units:

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Ending in
     - Slack
     - Path
   * - ingress
     - -406 ps
     - RXREQ buffer's read pointer through the head decision, the arbiter's
       grant and a retry queue's remove to its partition register, depth 46
   * - part monitors
     - -297 ps
     - tracker entry through the memory pick, the memory port's send on
       arrival and the charged partition to a write counter, depth 52
   * - admission
     - -203 ps
     - RXREQ buffer's read pointer through the head decision to a usage count
   * - tracker
     - -199 ps
     - snoop engine's done register through the summary rules to an entry's
       view register, depth 25
   * - memory port
     - -152 ps
     - tracker entry through the memory pick and the level pick to the
       regulator's own-partition flags, depth 51

Three changes take these paths apart, and none adds a cycle at the ports.

The receive buffer of every link channel holds its head flit in a register
of its own. A flit that arrives while the buffer is empty, or while its
only flit leaves, is written straight into that register, so it reaches the
head in the next cycle, as before. The buffer behind the head holds one
entry less, so the flop count is unchanged. Before this, the ingress head
logic started at the buffer's read mux, whose last gate drove 136 loads in
the ingress, and admission saw the request about 980 ps into the cycle.

The partition monitors take the memory issue into a register and count it
in the next cycle, which takes the monitor's 32-bit counters off the end of
the memory port's send on arrival.

The snoop summary (``ahn_trk_snooped``) and the first step of a flow
(``ahn_trk_lookup``) are put out once per group of 11 entries, and each copy
is cleared unless the message is for its group. Each copy gets a driver of
its own, where one gate of the summary drove 264 entry pins (836 ps) and
the first step reached all 88 entries through three such nets. As a unit
(``make synth UNITS=ahn_tracker``), the tracker with the summary change
alone failed by 277 ps (870 ps raw) on the first step, and with both
changes it fails by 118 ps with 6 failing ends. Its worst path then ran
from the RXRSP input through the CompAck checks and the retire pick to the
retire output, so it carried both port budgets.

That path now starts at flops, inside the two-cycle CompAck budget. The
CompAck is matched in the cycle it reaches the RXRSP port, beside the
link's head register, and a scheduled retire leaves from a held register
(see Tracker and snoop engine). With the current timing script, whose
repair buffers every net past a fanout of 20, ``make synth
UNITS=ahn_tracker`` gives -6 ps after repair (+148 ps raw) with 1,298
failing ends. The worst path runs from the filter response input through
the first step (``ahn_trk_lookup``) to an entry's action register, depth
39. We also queried the same netlist after the same repair with
``report_checks``, which ``make synth`` does not run. Every failing end is
an entry's action, view or todo register. The retire output leaves 654 ps
into the cycle, from an entry's todo register through its CompAck flag,
the 88-input OR and the select, depth 14, and the CompAck match takes the
RXRSP input into its registers by 1,223 ps.

On the RTL before this change, the same ``make synth UNITS=ahn_tracker``
gives -204 ps after repair (-118 ps raw) with 6 failing ends, on the path
from the RXRSP input to the retire output, depth 26, and the same query
found its first-step
path to an entry's action register at +35 ps. Neither the lookup nor the
entries changed, so the 41 ps that this path lost comes from the repair's
buffering of the new netlist, which we have not traced.

An earlier version of the change also registered each entry's CompAck flag
from its next state. That put four more levels behind the first step, and
the unit failed by 112 ps at those flag registers, so the flag is formed
from the entry's registers as before.

We also tried to take the memory port's path apart in the regulator, by
registering each ID's token flags and forming the own-partition flag in the
next cycle. The flag then sat in front of the payer select on the path from
the registered level through the eligible mask and the queue's pick to the
issue output, and the MESH memory port failed as a unit by 55 ps
(``make synth UNITS=ahn_memport_mesh``), where it had met the period with
28 ps. That change was not kept.

With the link, monitor and tracker changes, the same timing of the linked
MESH build gives the following slack after repair, against the design
before them:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Unit
     - Before
     - After
     - Worst path after
   * - ingress
     - -406 ps
     - -44 ps
     - admission's excess register through the quota masks, the grant and a
       queue's remove to its partition register, 140 failing ends
   * - admission
     - -203 ps
     - -0.2 ps
     - the same excess register to the turn of a capped partition
   * - part monitors
     - -297 ps
     - +292 ps
     - tracker's memory pick to the monitor's issue register
   * - tracker
     - -199 ps
     - +669 ps
     - filter response register to an entry's action register
   * - memory port
     - -152 ps
     - -188 ps
     - tracker's memory pick pointer through the send on arrival and the
       level pick to the regulator's own-partition flags, depth 50
   * - whole design
     - -406 ps, 11,762 failing ends
     - -188 ps, 239 failing ends
     - the memory port path above

The memory port path is now the worst. The tracker puts its memory request
out about 1,120 ps into the cycle, from a 96-way pick and the mux of the
picked entry, and the send on arrival needs the rest of the cycle. The
remaining ingress paths start at admission's own registers and do not
cross a unit boundary outside the ingress. That timing was run on the MESH
build only.

With the reset stages and the pre-placement repair, ``make synth`` times the
linked design whole, reset included, with no false path. Both builds were
linked on the RTL above from the unit netlists of these runs (the link, the
monitors and the tracker synthesized again, the other units unchanged).
The repair now buffers every net past a fanout of 20, which adds the
buffers' delay to some paths, so the figures differ from the ones above:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Unit
     - MESH
     - AXI
     - Worst path
   * - memory port
     - -470 ps
     - -444 ps
     - tracker entry through the memory pick and the send on arrival to the
       regulator's own-partition flags, depth 65
   * - snoop engine
     - -152 ps
     - -152 ps
     - tracker entry to the done pick register, depth 57
   * - ingress
     - -98 ps
     - -98 ps
     - admission's excess register through the grant to a queue's partition
       register
   * - reset stages
     - +1,120 ps
     - +1,120 ps
     - register side's copy to PSLVERR
   * - whole design
     - -470 ps, 2,911 failing ends
     - -444 ps, 5,792 failing ends
     - the memory port path above

Every other unit meets the period in both builds.

The snoop engine's path was then taken apart inside the snoop engine (see
Tracker and snoop engine). The tracker's job now ends at the send queue and
the open register, and the answer check runs in the cycle a flit reaches
the RX head, where it starts at the link's head register. A unit run
(``make synth UNITS=ahn_snoop``) gives these figures after repair, against
the run before the change:

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - Before
     - After
   * - Cells, flops
     - 152,902, 17,520
     - 174,355, 20,856
   * - Worst slack of the unit
     - +435 ps
     - +484 ps (+490 ps raw)
   * - Worst path of the unit
     - data capture register through the fold and the completion tests
       to the done pick, depth 40
     - strap input ``i_rn_base`` to the snoop's target ID, depth 8, which
       carries both port budgets
   * - Worst path to the done pick
     - the same path, +435 ps
     - data capture register through the fold and the completion tests,
       +866 ps. No path from the job ports reaches it
   * - Tracker's job to a flop
     - reaches the done pick
     - +742 ps from the valid, +903 ps from the job, both to the send
       queue
   * - RX heads to a flop
     - not timed
     - +663 ps, through the answer check to the capture register
   * - Tracker's valid to its ready
     - not timed
     - +712 ps, that is 177 ps inside the unit
   * - Counted flag to the data buffer
     - none
     - leaves the unit 337 ps into the cycle, from a flop

The extra flops are mostly the DataID still owed by each target of each ID
(96 by 32). The port budgets are 30% of the period on each side, so a path
from an input port into a flop shows about 667 ps less than it has in the
linked design when its source is a flop. The first run of the change left the
tracker's ready at the end of the buffer tree of the job mux select, 563 ps
behind the valid and the worst path of the unit at +326 ps, and the readies
are now formed apart from that select.

Memory path
~~~~~~~~~~~

Resizing, buffering and local registers did not take the memory port path
apart, so the path was split by a change of structure. The tracker's memory
request now leaves from a register in its issue stage, which the lookup
result can load directly while nothing else waits (see Tracker), so the port
decides its send on arrival from flops. The regulator sorts only queued
requests, from registers, so the arriving request no longer fans out into
the five levels and the own-partition flags of all 96 IDs. A filter-missing
read keeps its 9 cycles.

Unit synthesis then showed two more nets of the same kind. Synthesis
buffers a net with about a hundred loads as a chain of buffer pairs, about
70 ps a pair, and puts the loads it takes to be late at the end of the
chain. It cannot see paths that continue into another kept module, so the
send on arrival and the pick both sat at the end of such chains. Each token
flag fed the sort of every ID and the send on arrival. The send now takes
its flags from a kept copy of the compare (``ahn_bwreg_token``). The
registered level selected between the two registered lenders of all 96
IDs, 384 select loads on the pick path. The sort now registers the lender of
the chosen level's bucket, and the pick reads the payer through a 2:1 select
per ID. The spent test of the pick (see Bandwidth regulation) no longer
masks the eligible IDs in front of the age matrix, for the same reason. The
choice between the arriving request and the pick for the monitors is made
at the scheduler's output, so the late send on arrival only selects there.

The AXI memory port lost 127 ps when the age matrix was rewritten, with 1,215
more cells in the regulator, although the regulator's RTL had not changed.
The logic did not change either. After Yosys's automatic names (such as
``$procmux$19581``) are renumbered in order of appearance, the regulator's
canonical netlist before and after the rewrite is identical. The old matrix,
with one always block per pair, made Yosys number about 86,000 more such
objects before the regulator, and ABC maps the same logic differently when
the order of its input changes. The slack lost was that of the request
input's cone through the levels to the own-partition flags, which is gone
now. We checked this by synthesizing the AXI memory port again at the
commit of the earlier figures (43,348 cells in the regulator against
44,563).

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 44

   * - Unit (``make synth UNITS=...``)
     - Before
     - After
     - Worst path after
   * - ``ahn_memport_mesh``
     - not run with this script
     - +183 ps (+206 ps raw), 147,831 cells, 18,896 flops
     - tracker request input through the send on arrival to the issue
       valid output, depth 20, a path that carries both port budgets
   * - ``ahn_memport_axi`` (AXI build)
     - -213 ps (-88 ps raw), 148 failing ends
     - +173 ps (+230 ps raw), 149,362 cells, 18,953 flops
     - request input of back-invalidation through the send on arrival to
       the issue valid output, depth 17
   * - ``ahn_tracker``, with the memory change alone
     - -118 ps, 6 failing ends, with the earlier repair that only resized
       drivers
     - -200 ps (-154 ps raw), 8 failing ends, 166,713 cells, 21,544 flops
     - RXRSP input through the CompAck checks and the retire pick to the
       retire output, depth 25, as before. The memory request registers
       meet the period with 270 ps (from the lookup result input) and 957
       ps (from the pick), and the request leaves 346 ps into the cycle
       (``report_checks`` on the same netlist after the same repair)

The before column of the memory ports comes from the same timing script on
the RTL before this change. In the AXI build the regulator now maps to
40,720 cells. A first version of the tracker loaded one register through a
select between the pick and the lookup, and synthesis folded that select
into the pick's 88-way OR with the late first step at its far end, which
failed by 206 ps from the lookup result input. The pick and the lookup now
load registers of their own. The tracker's remaining failure in that run
was the RXRSP path, which the retire change took apart (see Tracker and
snoop engine).

Linked design after the pipeline changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the memory path, the snoop engine's intake, the ingress and the
tracker's retire in place, ``make synth`` in each build gave a linked design
that failed by 17 ps at 24 path ends, every one from the tracker's update
pick through the filter's S1 choice to a macro enable (depth 54). The
tracker's update request settles late in the cycle, and the filter turns
its S1 choice into the macro enables in the same cycle. Tracker updates now
enter the filter from a two-entry queue in ``ahn_filter_side``, so S1 sees
only flops, and an update reaches the filter one cycle later. No update
lies on a budgeted path, because a filter-missing read sends none. The
queue holds two entries so that updates still pass at one per cycle.

``make synth`` with ``VARIANT=MESH`` and ``VARIANT=AXI`` then meets 450 MHz
in both builds. Every unit was synthesized on that commit, or on an earlier
one with an identical canonical netlist, and linked under the top SDC:

.. list-table::
   :header-rows: 1
   :widths: 18 16 14 14 38

   * - Build
     - Cells
     - Flops
     - Worst slack
     - Worst path
   * - MESH
     - 1,025,815
     - 129,455
     - +98 ps (-246 ps raw), no failing end
     - a parked lookup's wait flags through the replay pick, the S1 choice
       and the write queue's drain to a macro enable, inside the filter,
       depth 53
   * - AXI
     - 1,028,251
     - 130,384
     - +98 ps (-246 ps raw), no failing end
     - the same path

No path between two units is among the 2,000 worst ends in either build.
The worst path ending in the snoop engine starts at a tracker entry and
reaches the snoop job queue with 317 ps to spare, and the one ending in the
hazard CAM starts at the filter's park flags (+435 ps). The ingress, whose
grant path was the third failing path before, meets with 248 ps. The budgets of 9 cycles from RXREQ to TXREQ,
2 from a CompAck to a reusable ID and 2 from a freed ID to a PCrdGrant are
unchanged, and ``smoke`` measures all three.

Unit interfaces
===============

Each interface carries a valid beside its struct. "Ready" means the
receiver also drives a ready, otherwise the receiver takes the struct in
every cycle it is valid.

.. list-table::
   :header-rows: 1
   :widths: 22 26 30 22

   * - From
     - To
     - Type
     - Flow control
   * - link_rx RXREQ
     - ingress
     - ``req_flit_t`` (queue head, and the flit the head takes next)
     - ingress pops one per cycle
   * - link_rx RXRSP, RXDAT
     - tracker, snoop, memory port, data buffer
     - ``rsp_flit_t``, ``dat_flit_t`` (head)
     - none, popped every cycle
   * - RXRSP port, beside link_rx
     - tracker
     - ``rsp_flit_t`` entering the receive buffer, for the CompAck match
     - none
   * - ingress
     - tracker, hazard, data buffer
     - ``alloc_t``
     - none
   * - ingress
     - link_tx TXRSP
     - ``rsp_flit_t`` (RetryAck, PCrdGrant, error responses)
     - ready
   * - ingress
     - data buffer send port
     - ``dat_send_t`` (error CompData)
     - ready
   * - hazard
     - filter
     - ``sf_req_t`` lookup
     - ready
   * - tracker
     - filter
     - ``sf_req_t`` update
     - ready
   * - filter
     - tracker, hazard
     - ``sf_rsp_t``
     - none
   * - filter
     - back-invalidation
     - ``victim_t``
     - none, the filter takes a slot from the free vector
   * - back-invalidation
     - filter
     - ``binv_slot_t`` by 8, free vector, retire pulses
     - levels and pulses
   * - back-invalidation
     - hazard
     - ``hazard_search_t``, answered by ``hazard_found_t``
     - none, answer the next cycle
   * - back-invalidation
     - data buffer
     - slot line clear (``id_t``)
     - none
   * - tracker
     - hazard, admission, memory port, data buffer, back-invalidation
     - ``retire_t``
     - none
   * - tracker, back-invalidation
     - snoop
     - ``snp_job_t``
     - ready each
   * - snoop
     - tracker, back-invalidation
     - ``snp_done_t`` (IDs 88 and up are the back-invalidation's)
     - none
   * - snoop
     - link_tx TXSNP
     - ``snp_flit_t``
     - ready
   * - tracker, back-invalidation
     - memory port
     - ``mem_req_t``
     - ready each
   * - memory port
     - tracker, back-invalidation
     - ``mem_done_t``
     - none
   * - memory port
     - link_tx TXREQ
     - ``req_flit_t``
     - ready
   * - tracker, memory port, ingress
     - data buffer send port
     - ``dat_send_t``
     - ready each
   * - data buffer
     - link_tx TXDAT
     - ``dat_flit_t``
     - ready
   * - data buffer
     - tracker, memory port
     - ``dat_sent_t``
     - none
   * - data buffer
     - tracker, snoop, memory port
     - ``db_masks_t``
     - levels
   * - tracker, snoop, memory port
     - data buffer
     - expect vectors (``id_mask_t``) for requester, snoop and memory data
     - levels
   * - snoop
     - data buffer
     - snoop beat counted (``o_snp_beat_counted``), for the beat that
       arrived in the previous cycle
     - level, from a flop
   * - tracker
     - link_tx TXRSP
     - ``rsp_flit_t``
     - ready
   * - every unit
     - registers
     - ``err_event_t``
     - valid inside the struct
   * - ingress, filter
     - registers
     - ``ingress_stat_t``, ``sf_stat_t``
     - levels and pulses
   * - registers
     - units
     - ``cfg_t``, ``sf_ctrl_t``
     - levels and pulses
   * - filter
     - ingress, link_rx RXREQ
     - initialization done
     - level

The data buffer writes every RXDAT beat into line TxnID at the rank its
opcode implies, but only if the line's owner has raised the expect bit for
that rank and the beat passes its checks. Write data must come from the
line's requester with the opcode of its request (CopyBackWrData for a
copyback, NonCopyBackWrData for any other write), memory CompData from the
subordinate, and neither may repeat a beat. The tracker counts a write beat
under the same checks, and the memory port counts only the subordinate's
beats toward a home read, so the counts and the buffer agree on which
beats are in. WriteDataCancel and the unassigned opcodes have no rank and
are never merged. A beat that fails, or data for an ID that expects
nothing of that rank, is dropped and logged once as ERR_UNEXPECTED_DAT. A
snoop beat must also be counted by the snoop engine, which checks its
source, its DataID and earlier answers (see Tracker and snoop engine). The
tracker logs dropped requester data and every WriteDataCancel, the snoop
engine logs dropped snoop data, and the data buffer logs the rest.

RXRSP is split the same way. The tracker takes CompAck, the snoop engine
SnpResp and SnpRespFwded, and in MESH the memory port takes Comp and
DBIDResp. Each unit logs the strays of its own opcodes as
ERR_UNEXPECTED_RSP, and the tracker also logs every opcode that no unit
takes (Comp and DBIDResp among them in AXI), so a dropped response makes
one log entry. A response or data beat on TxnID 0xFFF is dropped without
one.

Verification
============

The reference model is a transaction-level home in C, called over DPI, with
golden memory and the global state of every line. It and the tests are
written from the Interface chapter. Requester models keep seven-state caches
(I, UC, UD, SC, SD, UDP, UCE), answer snoops, spend credits on their oldest
retried request, and issue constrained-random traffic. A subordinate model
and an AXI memory model vary their latency, and a mesh model adds latency
and withholds link credits. Checkers enforce the three invariants: a single
writer, reads that return the last write serialized at the home, and a
filter that includes every valid requester copy.

The model learns which request a transaction serves from the first message
that names the requester. A broadcast read can write the snooped dirty line
to memory before its CompData, and that write then goes to the oldest
request of the line from a requester that the read did not snoop. The
oldest request of all is not always the one served, because an earlier
request of another requester may have been retried while its RetryAck
still waits for a TXRSP credit.

Broadcast lookups are predicted for every request class, including a
lookup that hits the line's own entry (after the poisoned-way table has
overflowed, or when the double error is in another way of the set). The
Interface chapter says that such a lookup writes nothing and that the
update carries the holders the responses show, but not which classes send
that update. Until it does, the model takes this rule. A class that snoops
sends one update, which writes what its lookup would have written combined
with the update of its own row, with the holders from the responses in
place of the entry's presence. ReadNoSnp, Evict and the copybacks snoop
nobody and send no update, and ReadOnce sends one only when the recorded
owner answers I, as in its own row. Their entries can keep stale or missing
bits, which is safe while every lookup broadcasts. For example, a ReadClean
that hits S with two sharers sends SnpClean to all 31 other requesters,
both sharers keep SC, and the update writes S with the two sharers and R.

A CleanShared that hits an entry owned by another requester is not
predicted. R is not snooped, and the chapter does not say whether the
update keeps R's presence bit, so the model stops the run with an error
there.

The Interface chapter says that the data of a DERR beat must not be used,
but it gives no rule for what a requester does with such a line. Our
requester models take the safe course. A clean line (SC or UC) received
with DERR on either beat is dropped at once, as any clean line may be
dropped silently. A UD line received with DERR, which is what a ReadUnique
gets after a snoop error, is kept, because it is the only copy of the dirty
data and the filter records R as its owner. For example, after a ReadShared
loses an owner's dirty line, the home leaves R the SC copy it sent with
DERR and memory falls back to its old value. R drops that copy, and a later
read of the line by R returns the value in memory.

The block's ports are checked by ``ahn_port_checks``, which ``ahn_top``
instantiates at its end, so the checks run in every top-level test. The
module sees only the ports, so a gate-level testbench can place it beside
the netlist. It checks the following:

- A TX flit is covered by a link credit returned in an earlier cycle, and
  the home never has more RX credits out than its queue holds. Both are
  counted per channel from reset, and the mesh model's side of the rule is
  checked too.
- From the second cycle of reset every valid, ready and credit return is
  low, and PREADY is low throughout reset.
- APB accesses follow the setup and access phases, every access phase is
  answered in its first cycle, and PSLVERR is raised only with PREADY.
- In AXI, a valid AW, W or AR stays valid and unchanged until its ready,
  and every burst is one line of two 32-byte beats with WLAST on the
  second. TXREQ stays idle, and the memory model must hold B and R in the
  same way. In MESH every AXI output is zero.
- Every valid, ready and credit return is known (0 or 1) from the first
  cycle after reset.

Verilator runs every check but the last, which can never fail in a
two-state simulator and is compiled only for four-state ones. Icarus
parses none of the concurrent assertions, so it gets only the last check,
which is the one the gate-level run from X needs. That run is not set up
yet, so the check of known outputs has not run.

The message protocol, with retry and credit return, and the filter pipeline
are model-checked with rumur at three requesters, two lines and two
trackers (``make model``). What the models cover, what they leave out and
what had to be decided is in the Protocol models chapter.

``make formal`` proves properties of the RTL itself with SymbiYosys, each on
one unit at a small size and started from reset. The properties and their
sizes are in Formal proofs below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Target
     - Figure
     - Measured by
   * - Throughput in MESH
     - 0.45 lines per cycle or more
     - ``make test TEST=throughput_one_class`` and
       ``TEST=throughput_four_class``
   * - Fairness
     - highest to lowest per-requester completions 1.15 or less
     - ``make test TEST=fairness_saturate``
   * - Isolation
     - 90% of solo throughput or more
     - ``make test TEST=partition_flood`` in both builds
   * - Starvation
     - 64 grants or fewer, worst case printed
     - ``make test TEST=fairness_saturate``, and the case
       ``ingress_starvation_partitions`` of the ingress unit test
       (``make test TEST=ingress``)

The measured figures are in the README's results table, each with the
make target that produced it.

Formal proofs
-------------

``make formal`` runs eleven SymbiYosys checks side by side, each at a size
where it takes a few minutes or less. The properties of the hazard CAM, the
link and the snoop engine are written as clocked assertions of one
expression at the end of their modules, beside a few registers that follow
the unit's ports, so the same checks run at full size in every Verilator
simulation of the unit. The credit arbiter, admission and the filter keep a
copy of their check for the proof beside the one that simulation runs. The
wrappers in ``dv/formal/`` start the unit from reset, keep its inputs to
legal traffic and add the invariants that make each proof inductive. The
proofs shrink three sizes of ``ahn_pkg`` (``NUM_RN``, ``NUM_ID`` and
``NUM_REQ_ID``), which take their product values unless they are set on the
command line, and a unit that needs another small size takes it as a module
parameter whose default is the product value.

.. list-table::
   :header-rows: 1
   :widths: 16 48 18 18

   * - Unit
     - Property
     - Size
     - Method
   * - Credit arbiter
     - While a requester offers, no other requester of its class is
       granted twice before it (see Isolation and starvation). The winner
       registered for each class is the first requester in its order with
       an offer. An aged pick is the aged class with the highest count, the
       higher class among equal counts, and while a class is aged no other
       class is granted twice before it.
     - 4 requesters, 2 partitions, 2 classes
     - k-induction, depth 6
   * - Admission
     - Every ID is exactly one of free, held by a credit or in use, and
       each partition's usage counts the IDs charged to it. Classes 0 to 2
       take an entry above a partition's minimum only while the shared
       entries in use are below the pool, so the four entries above the pool
       go to class 3 alone. The credit matches registered a cycle ahead,
       with the late grant added, are exactly the held credits of the
       head's key.
     - 8 IDs (``NUM_REQ_ID``), so the pool is at most 4; traffic in
       partitions 0 and 15 with quotas from 0 to 8, rewritten in any cycle
     - k-induction
   * - Hazard CAM
     - A request's lookup leaves exactly once, with the line it arrived
       with, and only after every request that arrived earlier on its line
       has retired. Once free to go, it leaves before ``lookup_ready`` has
       been high for more than ENTRIES cycles without it (one per CAM
       entry, 88 at full size), because the round-robin pick serves every
       other pending head at most once first.
     - 4 entries, 2 lines
     - k-induction, depth 3
   * - Link
     - Credits returned to a sender and not yet spent, plus the flits in
       the buffer, never exceed the buffer's credits. Every flit sent spends
       a credit that arrived in an earlier cycle.
     - product sizes, all seven channels of ``ahn_link``
     - k-induction, depth 2
   * - Snoop filter
     - S3 sees the last write to each way of its set, whether that write is
       in S4, in the write queue or the scrub register, was drained in the
       last two cycles, or is in the macro.
     - two rows (``ROWS``), so four sets of 16 ways, on the RAM model of
       ``ahn_ram_1p``
     - bounded, 8 cycles
   * - Snoop engine
     - A snoop goes only to a target of an open job, and only once. A job
       is reported done only when each target has answered once, after its
       snoop has left, with a response or with two data beats of DataID 0
       and 1, and the holders in the report are those of the answers
       counted, so a stray never counts. Once every target has answered,
       ``o_done`` is idle for at most two cycles before the job is
       reported.
     - 3 IDs and 3 requesters, and again at 8 IDs and 2 requesters,
       which fill their fields
     - k-induction, depth 2
   * - Credit arbiter, undefined values
     - The grant (valid, class, requester, index and partition) never
       depends on an X of the design.
     - 4 requesters, 2 classes
     - bounded, 8 cycles
   * - Admission, undefined values
     - The head and credit IDs, the credit hit and both below-minimum flags
       never depend on an X of the design.
     - 8 IDs
     - bounded, 6 cycles

The two checks of undefined values run two copies of the unit on the same
inputs. After ``prep``, ``setundef -anyseq`` turns every X bit of each copy
into a free value of its own in every cycle, for example the bit read one
place past the end of a vector, so the copies can disagree only where an
output depends on an X. Verilator reads such a bit as a known value, so
these two checks have no simulation counterpart. They compare outputs only,
and the admission masks are left out because the solver takes minutes on
their quota sums past five cycles.

The admission proof drives the unit the way the ingress and the tracker do.
In each cycle at most one of a new allocation, a credited request and a
PCrdReturn takes place. A new request is allocated only where it is
admissible, a credit is spent only on a hit, and a grant is made only where
it is admissible once the head has taken its ID. A retire names an ID in
use, with the partition it was allocated to. The ingress, the credit
arbiter and admission assert each of these rules in simulation. The other
14 partitions keep zero quotas and see no traffic.

The filter proof lets the solver choose one way of one set and follows the
writes that S4 queues for it. Requests name only the four sets that exist,
because the small macros decode only their own row bits, so a larger set
would write another set's row. The RAM model is exact, so no ECC error
arises and the scrub register and the poison table stay empty in the
proof. The simulation assertion leaves out a way read with an
uncorrectable error, because S3 then sees the damaged word, and the unit
testbench covers those paths.

The arbiter and admission proofs close by k-induction (``smtbmc``), so
they hold at every depth. Admission needs helper invariants for that (the
free count, the first-credit flags before and after the late grant, the
late grant's record, the quota gaps and the pipelined shared count), which
sit in its ``ifdef FORMAL`` block and its accounting checks. The admission
wrapper drives the key of the next head and keeps the head's partition as
admission registers it, as the ingress does. The filter proof is bounded. It checks
every trace of 8 cycles from reset, which is one cycle of reset, two rows of
array initialization and five cycles of operations. That reaches the bypass
from S4 and from the write queue, but not a drained write (9 cycles) or a
macro read of a written word (11 cycles), which only the simulations check.
An unbounded proof of the filter by k-induction at depth 3 did not finish
within 15 minutes, so the unbounded proof has not been done. The harness
holds the invariants it will need (the newest queued write to the way, the
macro word once no queued write covers it, the range of every set in
flight, the park order and the park room), and the bounded run checks them
too.

The wrappers assume the following of the traffic:

- Hazard CAM: allocs only on free IDs, addresses on two lines, a lookup
  response only for a lookup that has left, and retires only of heads
  whose lookup has been answered.
- Link: a sender spends only credits it holds, the ingress pops only a
  valid head, and a receiver of the mesh has at most TX_CREDIT_MAX credits
  out.
- Snoop engine: jobs on free IDs, with targets in range and a stash target
  among the targets, as the engine's own assertions require. Responses and
  data beats may come from any node with any TxnID and any DataID, in any
  cycle, including answers before the snoop has left, second answers,
  repeated DataIDs and strays. The task at 8 IDs leaves out DataID 2 and 3
  and a response and a data beat from one target in one cycle.

The engine knows which snoops have left, because every target of a queued
job is unsent and the sender shows the targets left in the job it is
sending. An answer that comes before its snoop has left is therefore a
stray. What the engine cannot tell apart is a stray of an earlier use of
the ID that arrives after the new job's snoop to the same node has left,
which the Snoop answers section of the Interface chapter states as a limit.

Two bounded tasks of the snoop proof search ten cycles from reset without
the proof's invariants. They were written when the proof still assumed
DataID 0 or 1 and one answer per target per cycle, and both pass:

- ``any_data_id``: a snoop data beat with DataID 2 or 3 never counts
  toward its target's two beats. The data buffer drops such a beat, and the
  engine logs it as ERR_UNEXPECTED_DAT and keeps waiting for the real beat.
- ``two_answers``: when a SnpResp and a data beat from one target for one
  job arrive in the same cycle, the response is the target's answer. The
  beat is a second answer, which is not counted and is logged as
  ERR_UNEXPECTED_DAT.

The following times were measured by ``make formal`` on a shared 8-core
machine at a load average of about 18.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Proof
     - Result
     - Wall time (process time)
   * - ``ahn_credit_arb``
     - PASS
     - 3 s (2 s)
   * - ``ahn_hazard``
     - PASS
     - 5 s (5 s)
   * - ``ahn_link``
     - PASS
     - 1 s (1 s)
   * - ``ahn_snoop_count``
     - PASS
     - 29 s (15 s)
   * - ``ahn_snoop_count_8_ids``
     - PASS
     - 28 s (21 s)
   * - ``ahn_snoop_any_data_id``
     - PASS
     - 27 s (24 s)
   * - ``ahn_snoop_two_answers``
     - PASS
     - 39 s (26 s)

The four snoop rows were timed after the change that opens jobs from a
register, in a run of the snoop proofs alone (``make formal
FORMAL_PROOFS="ahn_snoop:count ahn_snoop:count_8_ids ahn_snoop:any_data_id
ahn_snoop:two_answers" FORMAL_JOBS=1``) at a load average of about 12. At 8
IDs and 3 requesters the count proof did not finish within the 300 s limit
at a similar load, which is why its 8-ID task has 2 requesters.

A search that passes covers all ten cycles, so it takes longer than the
failing search it replaced, which stopped in cycle 9. An earlier run at a
load average of about 22 took up to five times as long as the run of the
other figures. Each log is in
``build/formal/<proof>.log`` and each run folder beside it.

