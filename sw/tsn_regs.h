#ifndef TSN_REGS_H
#define TSN_REGS_H

#include <stdint.h>

/* identification and status */
#define TSN_ID                      0x0000u
#define TSN_ID_VALUE                0x54534E00u
#define TSN_VERSION                 0x0004u
#define TSN_VERSION_MAJOR_SHIFT     24
#define TSN_VERSION_MAJOR_MASK      0xFF000000u
#define TSN_VERSION_MINOR_SHIFT     16
#define TSN_VERSION_MINOR_MASK      0x00FF0000u
#define TSN_VERSION_LINE_PORTS_SHIFT 8
#define TSN_VERSION_LINE_PORTS_MASK 0x0000FF00u
#define TSN_VERSION_XG_PORTS_SHIFT  0
#define TSN_VERSION_XG_PORTS_MASK   0x000000FFu
#define TSN_SCRATCH                 0x0008u
#define TSN_STATUS                  0x000Cu
#define TSN_STATUS_INIT_DONE        0x00000001u
#define TSN_NUM_CELLS               0x0010u
#define TSN_NUM_COPIES              0x0014u

/* switch */
#define TSN_SWITCH_CTRL             0x0100u
#define TSN_SWITCH_CTRL_VLAN_AWARE  0x00000001u
#define TSN_SWITCH_CTRL_AGE_ENABLE  0x00000002u
#define TSN_PCP_CLASS               0x0104u
#define TSN_PCP_CLASS_SHIFT(pcp)    (3 * (pcp))
#define TSN_PCP_CLASS_MASK(pcp)     (0x7u << TSN_PCP_CLASS_SHIFT(pcp))
#define TSN_AGE_PERIOD              0x0108u

/* buffer admission */
#define TSN_QUEUE_CELL_LIMIT        0x0200u
#define TSN_PORT_CELL_LIMIT         0x0204u
#define TSN_TOTAL_CELL_LIMIT        0x0208u
#define TSN_CELL_LIMIT_MASK         0x00003FFFu
#define TSN_COPY_RESERVE            0x020Cu
#define TSN_COPY_RESERVE_MASK       0x00007FFFu

/* clock rate */
#define TSN_TIME_INCR_NS            0x0300u
#define TSN_TIME_INCR_NS_MASK       0x000000FFu
#define TSN_TIME_INCR_FRAC          0x0304u

/* per port, port 0 to 12, host port last */
#define TSN_PORT_CTRL(port)         (0x0400u + 4u * (port))
#define TSN_PORT_CTRL_ENABLE        0x00000001u
#define TSN_PORT_CTRL_LEARN         0x00000002u
#define TSN_PORT_CTRL_INGRESS_FILTER 0x00000004u
#define TSN_PORT_CTRL_PCP_SHIFT     4
#define TSN_PORT_CTRL_PCP_MASK      0x00000070u
#define TSN_PORT_CTRL_PVID_SHIFT    16
#define TSN_PORT_CTRL_PVID_MASK     0x0FFF0000u

/* table window */
#define TSN_TBL_ADDR                0x0800u
#define TSN_TBL_ADDR_INDEX_SHIFT    0
#define TSN_TBL_ADDR_INDEX_MASK     0x0000FFFFu
#define TSN_TBL_ADDR_SEL_SHIFT      16
#define TSN_TBL_ADDR_SEL_MASK       0x000F0000u
#define TSN_TBL_ADDR_PORT_SHIFT     24
#define TSN_TBL_ADDR_PORT_MASK      0x0F000000u
#define TSN_TBL_ADDR_VALUE(port, sel, index) \
  (((uint32_t)(port) << 24) | ((uint32_t)(sel) << 16) | (uint32_t)(index))

/* written: command; read: status */
#define TSN_TBL_CMD                 0x0804u
#define TSN_TBL_CMD_START           0x00000001u
#define TSN_TBL_CMD_WRITE           0x00000002u
#define TSN_TBL_STATUS_BUSY         0x00000001u
#define TSN_TBL_STATUS_DONE         0x00000002u
#define TSN_TBL_STATUS_ERROR        0x00000004u
#define TSN_TBL_STATUS_TIMEOUT      0x00000008u
#define TSN_TBL_STATUS_WRITE        0x00000010u
#define TSN_TBL_STATUS_INIT_DONE    0x00000100u
#define TSN_TBL_STATUS_STALE_SHIFT  16
#define TSN_TBL_STATUS_STALE_MASK   0xFFFF0000u

/* entry bits 32n+31 to 32n */
#define TSN_TBL_DATA(n)             (0x0810u + 4u * (n))
#define TSN_TBL_TIMEOUT_CYCLES      1024u

/* table ports */
#define TSN_TBL_PORT_STREAM_ID      0u
#define TSN_TBL_PORT_FWD            1u
#define TSN_TBL_PORT_BUFMGR         2u
#define TSN_TBL_PORT_SCHED          3u
#define TSN_TBL_PORT_EDITOR         4u
#define TSN_TBL_PORT_TIME           5u
#define TSN_TBL_PORT_SAFETY         6u
#define TSN_TBL_PORT_ARB            7u
#define TSN_TBL_PORT_PSFP           8u
#define TSN_TBL_PORT_FRER           9u
#define TSN_TBL_PORT_GATE           10u
#define TSN_TBL_PORT_HOST           11u
#define TSN_TBL_PORT_STATS          12u
#define TSN_TBL_PORT_MERGE          13u

/* time unit tables */
#define TSN_TIME_TBL_CLOCK          0u
#define TSN_TIME_TBL_STEP           1u
#define TSN_TIME_TBL_RECORD         2u
#define TSN_TIME_TBL_COUNTER        3u

/* clock entry: DATA0 fraction, DATA1 nanoseconds, DATA2 seconds 31:0, DATA3 seconds 47:32 */
#define TSN_TIME_CLOCK_FRAC_WORD    0
#define TSN_TIME_CLOCK_NS_WORD      1
#define TSN_TIME_CLOCK_SEC_LO_WORD  2
#define TSN_TIME_CLOCK_SEC_HI_WORD  3
#define TSN_TIME_CLOCK_SEC_HI_MASK  0x0000FFFFu

/* step entry: DATA0 signed nanoseconds */
#define TSN_TIME_STEP_LIMIT_NS      536870912

/* egress timestamp record: DATA0 nanoseconds, DATA1 seconds 31:0, DATA2 and DATA3 below */
#define TSN_TIME_RECORD_SEC_HI_MASK 0x0000FFFFu
#define TSN_TIME_RECORD_TAG_SHIFT   16
#define TSN_TIME_RECORD_TAG_MASK    0x000F0000u
#define TSN_TIME_RECORD_PREEMPT     0x00100000u
#define TSN_TIME_RECORD_PORT_SHIFT  21
#define TSN_TIME_RECORD_PORT_MASK   0x01E00000u
#define TSN_TIME_RECORD_LEVEL_MASK  0x0000007Fu
#define TSN_TIME_RECORD_VALID       0x80000000u

/* counter entry index; DATA0 value, a write clears */
#define TSN_TIME_COUNTER_CAPTURE_DROP 0u
#define TSN_TIME_COUNTER_EGRESS_LOST  1u
#define TSN_TIME_COUNTER_RECORD_LOST  2u

/* receive counter tables of the ingress arbiter, index = port */
#define TSN_ARB_TBL_COUNTERS        0u
#define TSN_ARB_TBL_RESET_DISCARDS  1u
#define TSN_ARB_RESET_CELLS_MASK    0x0000FFFFu
#define TSN_ARB_RESET_FRAMES_SHIFT  16
#define TSN_ARB_RESET_FRAMES_MASK   0xFFFF0000u

/* safety status, table 0 index 0; a write clears the overflow count and flag */
#define TSN_SAFETY_TBL_STATUS       0u
#define TSN_SAFETY_OVERFLOW_MASK    0x0000FFFFu
#define TSN_SAFETY_OVERFLOW_FLAG    0x00010000u
#define TSN_SAFETY_LEVEL_MASK       0x0000007Fu
#define TSN_SAFETY_LINES_MASK       0x0000001Fu

/* statistics, table port 12, select 0; the count is in entry bits 47:0 */
#define TSN_STATS_INDEX(port, kind) ((port) * 16u + (kind))
#define TSN_STATS_FRAMES_IN         0u
#define TSN_STATS_BYTES_IN          1u
#define TSN_STATS_FRAMES_OUT        2u
#define TSN_STATS_BYTES_OUT         3u
#define TSN_STATS_DROP_RX_ERROR     4u
#define TSN_STATS_DROP_LENGTH       5u
#define TSN_STATS_DROP_DISABLED     6u
#define TSN_STATS_ABANDONED         7u
#define TSN_STATS_UNDERRUN          8u
/* drops after the ingress arbiter, counted against the ingress port */
#define TSN_STATS_DROP_VLAN         9u
#define TSN_STATS_DROP_ADMISSION    10u
#define TSN_STATS_DROP_RECOVERY     11u
#define TSN_STATS_DROP_FAIL_SAFE    12u
#define TSN_STATS_KINDS             13u

/* MAC merge, table port 13, index = line port */
#define TSN_MERGE_TBL_CONFIG        0u
#define TSN_MERGE_TBL_RECEIVE       1u
#define TSN_MERGE_TBL_TRANSMIT      2u
/* configuration entry, DATA0 */
#define TSN_MERGE_PREEMPT_ENABLE    0x00000001u
#define TSN_MERGE_VERIFY_DISABLE    0x00000002u
#define TSN_MERGE_VERIFY_TIME_SHIFT 8
#define TSN_MERGE_VERIFY_TIME_MASK  0x0000FF00u
#define TSN_MERGE_FRAG_SIZE_SHIFT   16
#define TSN_MERGE_FRAG_SIZE_MASK    0x00030000u
#define TSN_MERGE_CLASSES_SHIFT     24
#define TSN_MERGE_CLASSES_MASK      0xFF000000u

/* egress scheduler, table port 3, index = port */
#define TSN_SCHED_TBL_COUNTERS      0u
#define TSN_SCHED_TBL_SHAPER        1u
#define TSN_SCHED_TBL_PORT_TIMING   2u
#define TSN_SCHED_TBL_MAX_SDU       3u
/* maximum SDU entry: class c in bits 16c+15:16c, 0 for no limit */
#define TSN_SCHED_MAX_SDU_SHIFT(c)  (16u * (c))
#define TSN_SCHED_MAX_SDU_MASK      0xFFFFu
/* counter entry: DATA3 holds the transmission overruns */
#define TSN_SCHED_OVERRUN_WORD      3u

/* gate control lists, table port 10, index = list << 8 | entry */
#define TSN_GATE_TBL_ADMIN_ENTRY    0u
#define TSN_GATE_TBL_OPER_ENTRY     1u
#define TSN_GATE_TBL_ADMIN_BASE     2u
#define TSN_GATE_TBL_ADMIN_CYCLE    3u
#define TSN_GATE_TBL_SWAP           4u
#define TSN_GATE_TBL_OPER_BASE      5u
#define TSN_GATE_TBL_OPER_CYCLE     6u
#define TSN_GATE_TBL_WINDOW         7u
/* window entry number: usable or preemptable time of the operational or pending admin list */
#define TSN_GATE_WINDOW_OPER_USABLE    0u
#define TSN_GATE_WINDOW_OPER_PREEMPT   1u
#define TSN_GATE_WINDOW_ADMIN_USABLE   2u
#define TSN_GATE_WINDOW_ADMIN_PREEMPT  3u
#define TSN_GATE_WINDOW_UNBOUNDED      0xFFFFu
/* swap status bits, counted over the 128-bit entry */
#define TSN_GATE_SWAP_PENDING_BIT      80u
#define TSN_GATE_SWAP_CHANGE_VALID_BIT 81u
#define TSN_GATE_SWAP_RUNNING_BIT      82u
#define TSN_GATE_SWAP_REALIGNING_BIT   83u
#define TSN_GATE_SWAP_ADMIN_WALKED_BIT 84u
#define TSN_GATE_SWAP_OPER_WALKED_BIT  85u
/* receive entry: DATA0 assembly errors, DATA1 SMD errors, DATA2 reassembled, DATA3 fragments */
/* transmit entry: DATA0 fragments sent, DATA1 holds, DATA2 abandoned, DATA3 below */
#define TSN_MERGE_STATE_MASK        0x00000007u
#define TSN_MERGE_ACTIVE            0x00000008u
#define TSN_MERGE_STATE_DISABLED    0u
#define TSN_MERGE_STATE_INITIAL     1u
#define TSN_MERGE_STATE_VERIFYING   2u
#define TSN_MERGE_STATE_SUCCEEDED   3u
#define TSN_MERGE_STATE_FAILED      4u

/* fault classes and units */
#define TSN_FAULT_CORRECTED         0u
#define TSN_FAULT_UNCORRECTABLE     1u
#define TSN_FAULT_TIMING            2u
#define TSN_FAULT_STREAM            3u
#define TSN_FAULT_WATCHDOG          4u

#define TSN_UNIT_CSR                0u
#define TSN_UNIT_ARB                1u
#define TSN_UNIT_STREAM_ID          2u
#define TSN_UNIT_PSFP               3u
#define TSN_UNIT_FWD                4u
#define TSN_UNIT_BUFMGR             5u
#define TSN_UNIT_FRER               6u
#define TSN_UNIT_SCHED              7u
#define TSN_UNIT_EDITOR             8u
#define TSN_UNIT_TIME               9u
#define TSN_UNIT_SAFETY             10u
#define TSN_UNIT_PORT               11u
#define TSN_UNIT_GATE               12u
#define TSN_UNIT_HOST               13u
#define TSN_UNIT_MERGE              14u

/* fault index of the CSR block: register offset, table port, or voter copy */
#define TSN_CSR_FAULT_VOTER(copy)   (0xFFF0u + (copy))

/* fault record, bits 103:0 */
#define TSN_FAULT_REC_TIME_LSB      0
#define TSN_FAULT_REC_INDEX_LSB     80
#define TSN_FAULT_REC_UNIT_LSB      96
#define TSN_FAULT_REC_CLASS_LSB     101

/*
 * Table entries of the stream identification, forwarding, buffer manager, scheduler,
 * editor and ingress arbiter ports.
 */

#endif
