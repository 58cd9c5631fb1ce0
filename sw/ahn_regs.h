/* Angler-HN register offsets, fields and reset values */
#ifndef AHN_REGS_H
#define AHN_REGS_H

/* Offsets are bytes on the APB port. A field is read as (value >> SHIFT) & MASK. */

/* Partition quotas */
#define AHN_QUOTA_MIN(p)                 (0x000u + 4u * (p))
#define AHN_QUOTA_MAX(p)                 (0x040u + 4u * (p))
#define AHN_QUOTA_MASK                   0x7fu
#define AHN_QUOTA_MIN_RESET              0u
#define AHN_QUOTA_MAX_RESET              84u
#define AHN_QUOTA_MIN_SUM_MAX            84u

/* Credit arbiter */
#define AHN_CLASS_WEIGHT                 0x080u
#define AHN_CLASS_WEIGHT_SHIFT(c)        (4u * (c))
#define AHN_CLASS_WEIGHT_MASK            0xfu
#define AHN_CLASS_WEIGHT_RESET           0x1111u
#define AHN_CLASS_AGE_LIMIT              0x084u
#define AHN_CLASS_AGE_LIMIT_MASK         0xffu
#define AHN_CLASS_AGE_LIMIT_RESET        16u

/* Memory slots */
#define AHN_MEM_SLOTS                    0x088u
#define AHN_MEM_SLOTS_MASK               0x7fu
#define AHN_MEM_SLOTS_RESET              96u

/* Token buckets */
#define AHN_BUCKET_MIN_RATE(p)           (0x100u + 4u * (p))
#define AHN_BUCKET_MAX_RATE(p)           (0x140u + 4u * (p))
#define AHN_BUCKET_RATE_MASK             0xffffu
#define AHN_BUCKET_MIN_RATE_RESET        0x0000u
#define AHN_BUCKET_MAX_RATE_RESET        0xffffu
#define AHN_BUCKET_DEPTH(p)              (0x180u + 4u * (p))
#define AHN_BUCKET_DEPTH_MIN_SHIFT       0u
#define AHN_BUCKET_DEPTH_MAX_SHIFT       8u
#define AHN_BUCKET_DEPTH_MASK            0xffu
#define AHN_BUCKET_DEPTH_RESET           0xffffu

/* Event counters */
#define AHN_RETRY_COUNT(c)               (0x200u + 4u * (c))
#define AHN_GRANT_COUNT(c)               (0x210u + 4u * (c))
#define AHN_SF_CORRECTED_COUNT           0x220u
#define AHN_SF_UNCORRECTABLE_COUNT       0x224u
#define AHN_COUNT_CLEAR                  0x228u
#define AHN_COUNT_CLEAR_INGRESS          (1u << 0)
#define AHN_COUNT_CLEAR_SF               (1u << 1)
#define AHN_COUNT_CLEAR_FLOW             (1u << 2)

/* Flow counters */
#define AHN_EXCL_PASS_COUNT              0x240u
#define AHN_EXCL_FAIL_COUNT              0x244u
#define AHN_ATOMIC_COUNT                 0x248u
#define AHN_STASH_PULLED_COUNT           0x24cu
#define AHN_STASH_DECLINED_COUNT         0x250u

/* Snoop filter */
#define AHN_SF_STATUS                    0x300u
#define AHN_SF_STATUS_INIT_DONE          (1u << 0)
#define AHN_SF_STATUS_POISON_OVERFLOW    (1u << 1)
#define AHN_SF_REINIT                    0x304u
#define AHN_SF_REINIT_START              (1u << 0)
#define AHN_SF_POISON_CLEAR              0x308u
#define AHN_SF_POISON_CLEAR_INDEX_MASK   0x3u
#define AHN_SF_POISON(i)                 (0x310u + 4u * (i))
#define AHN_SF_POISON_ENTRIES            4u
#define AHN_SF_POISON_SET_SHIFT          0u
#define AHN_SF_POISON_SET_MASK           0xfffu
#define AHN_SF_POISON_WAY_SHIFT          16u
#define AHN_SF_POISON_WAY_MASK           0xfu
#define AHN_SF_POISON_VALID              (1u << 31)

/* Errors */
#define AHN_ERR_STATUS                   0x400u
#define AHN_ERR_ENABLE                   0x404u
#define AHN_ERR_ENABLE_RESET             0xfffeu
#define AHN_ERR_CLEAR                    0x408u
#define AHN_ERR_CLEAR_LOG                (1u << 31)
#define AHN_ERR_BIT(code)                (1u << (code))
#define AHN_ERR_CODE_MASK                0xfffeu
#define AHN_ERR_LOG_INFO                 0x40cu
#define AHN_ERR_LOG_CODE_SHIFT           0u
#define AHN_ERR_LOG_CODE_MASK            0xfu
#define AHN_ERR_LOG_UNIT_SHIFT           4u
#define AHN_ERR_LOG_UNIT_MASK            0x7u
#define AHN_ERR_LOG_SRC_ID_SHIFT         8u
#define AHN_ERR_LOG_SRC_ID_MASK          0xffu
#define AHN_ERR_LOG_OVERFLOW             (1u << 30)
#define AHN_ERR_LOG_VALID                (1u << 31)
#define AHN_ERR_LOG_ADDR_LO              0x410u
#define AHN_ERR_LOG_ADDR_HI              0x414u
#define AHN_ERR_LOG_ADDR_HI_MASK         0xfffffu
#define AHN_ERR_LOG_TXN                  0x418u
#define AHN_ERR_LOG_TXN_MASK             0xfffu

/* Error codes */
#define AHN_ERR_BAD_OPCODE               1u
#define AHN_ERR_BAD_SIZE                 2u
#define AHN_ERR_BAD_SLICE                3u
#define AHN_ERR_BAD_SOURCE               4u
#define AHN_ERR_MEM_READ                 5u
#define AHN_ERR_MEM_WRITE                6u
#define AHN_ERR_SNOOP                    7u
#define AHN_ERR_UNEXPECTED_RSP           8u
#define AHN_ERR_UNEXPECTED_DAT           9u
#define AHN_ERR_NO_CREDIT                10u
#define AHN_ERR_RETRY_OVERFLOW           11u
#define AHN_ERR_SF_UNCORRECTABLE         12u
#define AHN_ERR_SF_POISON_FULL           13u

/* Units that report errors */
#define AHN_ERR_UNIT_INGRESS             0u
#define AHN_ERR_UNIT_TRACKER             1u
#define AHN_ERR_UNIT_SNOOP               2u
#define AHN_ERR_UNIT_MEMPORT             3u
#define AHN_ERR_UNIT_SF                  4u
#define AHN_ERR_UNIT_DATABUF             5u

/* Partition monitors, read from the last snapshot */
#define AHN_MON_TRACKERS(p)              (0x800u + 4u * (p))
#define AHN_MON_TRACKERS_CURRENT_SHIFT   0u
#define AHN_MON_TRACKERS_PEAK_SHIFT      16u
#define AHN_MON_TRACKERS_MASK            0x7fu
#define AHN_MON_READS(p)                 (0x840u + 4u * (p))
#define AHN_MON_WRITES(p)                (0x880u + 4u * (p))
#define AHN_MON_CONTROL                  0x8c0u
#define AHN_MON_CONTROL_SNAPSHOT         (1u << 0)
#define AHN_MON_CONTROL_CLEAR            (1u << 1)

#endif /* AHN_REGS_H */
