The register file is an APB4 slave with 32-bit registers on a 12-bit byte
address. Every transfer completes without wait states. PREADY is low while
``i_rst_n`` is low and high in every other cycle, so a transfer whose setup
phase is in cycle 0 is answered in cycle 1. The register file decides the
response in the setup phase, so a read returns the value the register held
in the setup cycle. A write that is accepted takes effect at the end of its
access phase, and the units see the new value from the next cycle on.

PADDR[1:0] and PPROT are ignored. Byte lanes whose PSTRB bit is low keep
their contents, and the rules below are applied to the value after the
strobes. Reserved bits read as zero and ignore writes. A read of a
write-only register returns zero.

PSLVERR is asserted in the access phase of:

- a read or write of an offset that is not in the map,
- a write to a read-only register,
- a refused write (see Refused writes).

A write answered with PSLVERR changes nothing.

Register map
------------

In the offsets, p is the partition (0 to 15), c the class (0 to 3) and i
the poisoned-way table entry (0 to 3).

.. list-table::
   :header-rows: 1
   :widths: 16 26 8 14 36

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000 + 4p
     - QUOTA_MIN(p)
     - RW
     - 0
     - [6:0] minimum tracker quota of partition p
   * - 0x040 + 4p
     - QUOTA_MAX(p)
     - RW
     - 84
     - [6:0] maximum tracker quota of partition p
   * - 0x080
     - CLASS_WEIGHT
     - RW
     - 0x1111
     - [4c+3:4c] credit arbiter weight of class c
   * - 0x084
     - CLASS_AGE_LIMIT
     - RW
     - 16
     - [7:0] grants to other classes after which a class with an offer is
       picked first (0 disables aging)
   * - 0x088
     - MEM_SLOTS
     - RW
     - 96
     - [6:0] outstanding memory request limit
   * - 0x100 + 4p
     - BUCKET_MIN_RATE(p)
     - RW
     - 0
     - [15:0] minimum bucket refill, 2\ :sup:`-16` lines per cycle
   * - 0x140 + 4p
     - BUCKET_MAX_RATE(p)
     - RW
     - 0xFFFF
     - [15:0] maximum bucket refill, 2\ :sup:`-16` lines per cycle
   * - 0x180 + 4p
     - BUCKET_DEPTH(p)
     - RW
     - 0xFFFF
     - [7:0] minimum bucket depth, [15:8] maximum bucket depth, in lines
   * - 0x200 + 4c
     - RETRY_COUNT(c)
     - RO
     - 0
     - RetryAcks sent for class c
   * - 0x210 + 4c
     - GRANT_COUNT(c)
     - RO
     - 0
     - PCrdGrants sent for class c
   * - 0x220
     - SF_CORRECTED_COUNT
     - RO
     - 0
     - filter single-bit errors corrected
   * - 0x224
     - SF_UNCORRECTABLE_COUNT
     - RO
     - 0
     - filter double-bit errors
   * - 0x228
     - COUNT_CLEAR
     - WO
     -
     - [0] INGRESS clears RETRY_COUNT and GRANT_COUNT, [1] SF clears the
       two filter counts, [2] FLOW clears the five flow counts
   * - 0x240
     - EXCL_PASS_COUNT
     - RO
     - 0
     - exclusive stores that passed
   * - 0x244
     - EXCL_FAIL_COUNT
     - RO
     - 0
     - exclusive stores that failed
   * - 0x248
     - ATOMIC_COUNT
     - RO
     - 0
     - atomics executed
   * - 0x24C
     - STASH_PULLED_COUNT
     - RO
     - 0
     - stashes pulled by their target
   * - 0x250
     - STASH_DECLINED_COUNT
     - RO
     - 0
     - stashes declined by their target
   * - 0x300
     - SF_STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] POISON_OVERFLOW
   * - 0x304
     - SF_REINIT
     - WO
     -
     - [0] START reinitializes the filter
   * - 0x308
     - SF_POISON_CLEAR
     - WO
     -
     - [1:0] INDEX of the poisoned-way entry to clear
   * - 0x310 + 4i
     - SF_POISON(i)
     - RO
     - 0
     - [11:0] SET, [19:16] WAY, [31] VALID
   * - 0x400
     - ERR_STATUS
     - RO
     - 0
     - [15:1] one bit per error code
   * - 0x404
     - ERR_ENABLE
     - RW
     - 0xFFFE
     - [15:1] interrupt enable per error code
   * - 0x408
     - ERR_CLEAR
     - WO
     -
     - [15:1] clear status bits, [31] LOG clears the error log
   * - 0x40C
     - ERR_LOG_INFO
     - RO
     - 0
     - [3:0] CODE, [6:4] UNIT, [15:8] SRC_ID, [30] OVERFLOW, [31] VALID
   * - 0x410
     - ERR_LOG_ADDR_LO
     - RO
     - 0
     - [31:0] address bits 31 to 0
   * - 0x414
     - ERR_LOG_ADDR_HI
     - RO
     - 0
     - [19:0] address bits 51 to 32
   * - 0x418
     - ERR_LOG_TXN
     - RO
     - 0
     - [11:0] TxnID
   * - 0x800 + 4p
     - MON_TRACKERS(p)
     - RO
     - 0
     - [6:0] CURRENT, [22:16] PEAK trackers held by partition p
   * - 0x840 + 4p
     - MON_READS(p)
     - RO
     - 0
     - memory lines read that partition p is charged for
   * - 0x880 + 4p
     - MON_WRITES(p)
     - RO
     - 0
     - memory lines written that partition p is charged for
   * - 0x8C0
     - MON_CONTROL
     - WO
     -
     - [0] SNAPSHOT, [1] CLEAR

The software header ``sw/ahn_regs.h`` carries the same offsets, field
positions and reset values.

Refused writes
--------------

The registers refuse a write that would leave the configuration in a state
that admission or memory scheduling cannot honour.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Refused when the new value
   * - QUOTA_MIN(p)
     - makes the sum of all 16 minimum quotas greater than 84, or is greater
       than QUOTA_MAX(p)
   * - QUOTA_MAX(p)
     - is 0, or is less than QUOTA_MIN(p)
   * - MEM_SLOTS
     - is 0
   * - BUCKET_MAX_RATE(p)
     - is 0
   * - BUCKET_DEPTH(p)
     - has a maximum depth of 0

For example, with QUOTA_MIN(0) and QUOTA_MIN(1) at 40 and every other
minimum at 0, writing 5 to QUOTA_MIN(2) is refused (85 in all) and writing
4 is accepted. A minimum rate or minimum depth of 0 is allowed and gives
the partition no guaranteed bandwidth. Quotas above 88, class weights of 0
and an age limit of 0 are accepted, and the units read them as described
under Admission and Credit arbiter.

To raise a minimum above the present maximum, software writes the maximum
first. To lower a maximum below the present minimum, it writes the minimum
first.

Event counters
--------------

The counters are 32 bits wide and wrap to zero past 0xFFFFFFFF. RETRY_COUNT
and GRANT_COUNT count one per RetryAck and one per PCrdGrant that the
ingress sends, by the class it carries. SF_CORRECTED_COUNT and
SF_UNCORRECTABLE_COUNT go up by one in every cycle in which the filter
reports a corrected or an uncorrectable error.

The five flow counts go up by one per event, at the point where the
outcome is decided. The tracker registers each event before it is counted,
so the counter holds the new value from the second cycle after the event:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Counter
     - Counts
   * - EXCL_PASS_COUNT
     - exclusive CleanUnique or WriteNoSnp whose monitor check passes,
       when its lookup result returns
   * - EXCL_FAIL_COUNT
     - exclusive CleanUnique or WriteNoSnp whose monitor check fails,
       when its lookup result returns
   * - ATOMIC_COUNT
     - atomic that the ALU executes on a good line and operand, a
       failed compare included
   * - STASH_PULLED_COUNT
     - stash whose target answers with DataPull 1
   * - STASH_DECLINED_COUNT
     - stash whose target answers with DataPull 0

Without errors, the two exclusive counts match the EXOK and OK responses
to exclusive stores. An exclusive that passes and then meets a snoop or
memory error is still counted as a pass, although its Comp carries NDERR.
Requests that the ingress answers with an error response are not counted.
A stash without a valid target, or whose target is already recorded, sends
no snoop and counts in neither stash count.

Writing COUNT_CLEAR with INGRESS, SF or FLOW set clears that group. An
event in the cycle of the clearing access phase is counted after the clear,
so the counter then reads 1.

Partition monitors
------------------

The monitor registers show a snapshot, not the live counts, so that all 16
partitions can be read as of one cycle. A write to MON_CONTROL with
SNAPSHOT set copies the live values into the snapshot in the cycle after
its access phase. The snapshot holds the values at the start of that cycle,
and it is all zero after reset.

A write with CLEAR set acts in the same cycle as SNAPSHOT: the live line
counts restart from the events of that cycle (so an event there counts 1),
and PEAK restarts from the current tracker count at the end of that cycle.
CURRENT is never cleared. With both bits set, the snapshot takes the values
from before the clear. The line counts are 32 bits wide and wrap to zero
past 0xFFFFFFFF. What the monitors count is given under Monitors in the
Partitions section.

For example, software that wants the lines read by every partition over a
period writes SNAPSHOT and CLEAR together at its start (discarding the
snapshot), then SNAPSHOT at its end, and reads MON_READS(0) to
MON_READS(15).

Snoop filter control
--------------------

SF_STATUS and SF_POISON(i) show the filter's own state. INIT_DONE is high
once the filter has written every row after reset or after a
reinitialization. POISON_OVERFLOW is high after a fifth way has been
poisoned while the table was full.

A write to SF_REINIT with START set pulses the filter's reinitialize
command for one cycle, the cycle after the access phase. A write to
SF_POISON_CLEAR with PSTRB[0] set pulses the filter's poison clear command
for one cycle with INDEX, also in the cycle after the access phase. The
write itself never answers PSLVERR, and the filter decides what the
command does to the table.

Error status and log
--------------------

Bit n of ERR_STATUS stands for error code n as listed under Error log
codes. Every error event sets its status bit, and writing 1 to a bit of
ERR_CLEAR clears it. ERR_ENABLE masks only the interrupt, so status bits
and the log record every error. ``o_irq`` is high while any status bit and
its enable bit are both set, and low while ``i_rst_n`` is low. It rises in
the cycle after the event reaches the register file, and falls in the
cycle after the access phase of the write that clears or disables the
last enabled status bit.

The log holds the first error after reset or after a log clear. A logged
error sets VALID and records its code, the number of the unit that
reported it (UNIT), the source node, the address and the TxnID. Any error
that arrives while VALID is set leaves the log unchanged and sets
OVERFLOW. Writing ERR_CLEAR with LOG set clears VALID and OVERFLOW, and the
other fields keep their values until the next error is logged.

Several errors can arrive in one cycle. When the log is empty, the one
from the lowest unit number is logged and OVERFLOW is set as well. An
error in the cycle of a log clear is logged as the new first error. A
status bit that is set and cleared in the same cycle stays set.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - UNIT
     - Reporting unit
   * - 0
     - ingress
   * - 1
     - transaction tracker
   * - 2
     - snoop engine
   * - 3
     - memory port
   * - 4
     - snoop filter
   * - 5
     - data buffer
