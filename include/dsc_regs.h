/* ============================================================================
 * dsc_regs.h : APB register map of the engine
 * ============================================================================
 */

#ifndef DSC_REGS_H
#define DSC_REGS_H

/* Sizes */
#define DSC_NUM_THREADS         2u
#define DSC_NUM_COUNTERS        16u

/* Register offsets */
#define DSC_REG_ID              0x000u
#define DSC_REG_CONFIG          0x004u
#define DSC_REG_CTRL            0x010u
#define DSC_REG_COUNT_CTRL      0x014u
#define DSC_REG_ROB_CAP0        0x020u
#define DSC_REG_ROB_CAP1        0x024u
#define DSC_REG_SCHED_CAP0      0x028u
#define DSC_REG_SCHED_CAP1      0x02cu
#define DSC_REG_REPLAY_THR      0x030u
#define DSC_REG_REPLAY_WIN      0x034u
#define DSC_REG_DECODE_HYST     0x038u
#define DSC_REG_COUNT_BASE0     0x100u
#define DSC_REG_COUNT_BASE1     0x200u

/* Per-thread registers */
#define DSC_REG_ROB_CAP(t)      (DSC_REG_ROB_CAP0 + 4u * (unsigned)(t))
#define DSC_REG_SCHED_CAP(t)    (DSC_REG_SCHED_CAP0 + 4u * (unsigned)(t))
#define DSC_REG_COUNT_BASE(t)   (DSC_REG_COUNT_BASE0 + 0x100u * (unsigned)(t))

/* Counter k of thread t, low word then high word */
#define DSC_COUNT_LO(t, k)      (DSC_REG_COUNT_BASE(t) + 8u * (unsigned)(k))
#define DSC_COUNT_HI(t, k)      (DSC_COUNT_LO(t, k) + 4u)

/* RegId */
#define DSC_ID_VALUE            0x44534331u

/* RegConfig */
#define DSC_CONFIG_TRACE        (1u << 0)

/* RegCtrl */
#define DSC_CTRL_TRACE_EN       (1u << 0)
#define DSC_CTRL_THREAD_EN(t)   (1u << (1u + (unsigned)(t)))
#define DSC_CTRL_THREAD0_EN     (1u << 1)
#define DSC_CTRL_THREAD1_EN     (1u << 2)
#define DSC_CTRL_POLICY_RR      (1u << 4)
#define DSC_CTRL_RESET          0x00000007u

/* RegCountCtrl */
#define DSC_COUNT_CTRL_CLEAR    (1u << 0)
#define DSC_COUNT_CTRL_FREEZE   (1u << 1)

/* Field masks */
#define DSC_ROB_CAP_MASK        0x0000003fu
#define DSC_SCHED_CAP_MASK      0x0000007fu
#define DSC_REPLAY_THR_MASK     0x0000ffffu
#define DSC_REPLAY_WIN_MASK     0x0000ffffu
#define DSC_DECODE_HYST_MASK    0x000000ffu

/* Reset values */
#define DSC_ROB_CAP_RESET       28u
#define DSC_SCHED_CAP_RESET     48u
#define DSC_REPLAY_THR_RESET    16u
#define DSC_REPLAY_WIN_RESET    1024u
#define DSC_DECODE_HYST_RESET   4u

/* Counter index k */
#define DSC_CNT_CYCLES          0u
#define DSC_CNT_RENAMED         1u
#define DSC_CNT_TRACE_RENAMED   2u
#define DSC_CNT_LOOKUPS         3u
#define DSC_CNT_HITS            4u
#define DSC_CNT_MAP_READS       5u
#define DSC_CNT_COMPARATORS     6u
#define DSC_CNT_REPLAYS         7u
#define DSC_CNT_REPAIRS         8u
#define DSC_CNT_REPAIR_CYCLES   9u
#define DSC_CNT_WALKS           10u
#define DSC_CNT_WALK_CYCLES     11u
#define DSC_CNT_DECODE_ACTIVE   12u
#define DSC_CNT_COMMITS         13u

/* Engine-wide counters, counted in thread 0's block; thread 1's copies read 0 */
#define DSC_CNT_BANK_GATED      14u
#define DSC_CNT_TC_ENABLES      15u

/* Wakeup operand comparators counted by DSC_CNT_COMPARATORS, both threads */
#define DSC_NUM_COMPARATORS     288u

#endif /* DSC_REGS_H */
