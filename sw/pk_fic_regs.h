/* =============================================================================
 * pk_fic_regs.h : Pukaki-FIC register map for software
 * =============================================================================
 *
 * Byte offsets on the APB4 port. Every register is 32 bits wide at a
 * word-aligned offset. Macros with an index take the array element, for
 * example PK_REG_PORT_RATE(3). This file is written by hand.
 */

#ifndef PK_FIC_REGS_H
#define PK_FIC_REGS_H

/* -----------------------------------------------------------------------------
 * Configuration
 * -------------------------------------------------------------------------- */

#define PK_REG_ID                   0x0000u
#define PK_REG_BUILD                0x0004u
#define PK_REG_SCRATCH              0x0008u
#define PK_REG_DEV_ID               0x0010u
#define PK_REG_PKT_OVERHEAD         0x0014u
#define PK_REG_STATUS_INTERVAL      0x0018u
#define PK_REG_KEEPALIVE            0x001Cu
#define PK_REG_LINK_CREDITS         0x0020u
#define PK_REG_SPRAY_THRESHOLD      0x0024u
#define PK_REG_REACH_AGE            0x0028u
#define PK_REG_LOSS_TIMEOUT         0x002Cu
#define PK_REG_LOSS_TICK            0x0030u
#define PK_REG_SYNC_GUARD           0x0034u
#define PK_REG_SETUP_TIMEOUT        0x0038u
#define PK_REG_RTT_INTERVAL         0x003Cu
#define PK_REG_REO_QUOTA            0x0040u
#define PK_REG_MESH_PEER            0x0044u
#define PK_REG_ALPHA                0x0048u
#define PK_REG_SETTLE_WAIT          0x004Cu
#define PK_REG_PEER_ENABLE(w)       (0x0050u + 4u * (unsigned)(w))  /* w = 0..3 */
#define PK_REG_PAGE_FACTOR          0x0060u
#define PK_REG_PEER_LOSS_TICK       0x0064u
#define PK_REG_DEV_SHARE            0x0068u
#define PK_REG_MC_PAGE_LIMIT(c)     (0x0080u + 4u * (unsigned)(c))  /* c = 0..7 */
#define PK_REG_MC_DESC_LIMIT(c)     (0x00A0u + 4u * (unsigned)(c))  /* c = 0..7 */
#define PK_REG_QUANTUM(c)           (0x00C0u + 4u * (unsigned)(c))  /* c = 0..7 */
#define PK_REG_PORT_RATE(p)         (0x0100u + 4u * (unsigned)(p))  /* p = 0..31 */
#define PK_REG_PAUSE_THRESHOLD(p)   (0x0180u + 4u * (unsigned)(p))  /* p = 0..31 */

#define PK_ID_VALUE                 0x504B4643u

/* BUILD */
#define PK_BUILD_MESH_MASK          0x00000001u
#define PK_BUILD_REDUCED_MASK       0x00000002u
#define PK_BUILD_LINKS_SHIFT        8u
#define PK_BUILD_LINKS_MASK         0x00000F00u
#define PK_BUILD_DEVICES_SHIFT      16u
#define PK_BUILD_DEVICES_MASK       0x00FF0000u

/* Field masks of the configuration registers */
#define PK_DEV_ID_MASK              0x0000007Fu
#define PK_PKT_OVERHEAD_MASK        0x000000FFu
#define PK_STATUS_INTERVAL_MASK     0x0000FFFFu
#define PK_KEEPALIVE_MASK           0x0000FFFFu
#define PK_SPRAY_THRESHOLD_MASK     0x000000FFu
#define PK_REACH_AGE_MASK           0x0000FFFFu
#define PK_LOSS_TIMEOUT_MASK        0x0000FFFFu
#define PK_LOSS_TICK_MASK           0x0000FFFFu
#define PK_SYNC_GUARD_MASK          0x0000FFFFu
#define PK_SETUP_TIMEOUT_MASK       0x0000FFFFu
#define PK_RTT_INTERVAL_MASK        0x0000FFFFu
#define PK_REO_QUOTA_MASK           0x0000FFFFu
#define PK_SETTLE_WAIT_MASK         0x0000FFFFu
#define PK_PEER_LOSS_TICK_MASK      0x0000FFFFu
#define PK_DEV_SHARE_MASK           0x00000001u
#define PK_MC_PAGE_LIMIT_MASK       0x00007FFFu
#define PK_MC_DESC_LIMIT_MASK       0x00007FFFu
#define PK_QUANTUM_MASK             0x0000FFFFu
#define PK_PORT_RATE_MASK           0x0000FFFFu  /* bytes per cycle, 8.8 fixed point */
#define PK_PAUSE_THRESHOLD_MASK     0x001FFFFFu

/* LINK_CREDITS */
#define PK_LINK_CREDITS_DATA_SHIFT  0u
#define PK_LINK_CREDITS_DATA_MASK   0x000000FFu
#define PK_LINK_CREDITS_CTRL_SHIFT  8u
#define PK_LINK_CREDITS_CTRL_MASK   0x0000FF00u

/* MESH_PEER: peer device of spray group g = 0..2 */
#define PK_MESH_PEER_SHIFT(g)       (8u * (unsigned)(g))
#define PK_MESH_PEER_MASK(g)        (0x7Fu << PK_MESH_PEER_SHIFT(g))

/* PAGE_FACTOR: K = 2^a + 2^b, a and b from -3 to 4 in two's complement */
#define PK_PAGE_FACTOR_A_SHIFT      0u
#define PK_PAGE_FACTOR_A_MASK       0x0000000Fu
#define PK_PAGE_FACTOR_B_SHIFT      4u
#define PK_PAGE_FACTOR_B_MASK       0x000000F0u
#define PK_PAGE_FACTOR_B_ENABLE     0x00000100u

/* ALPHA: admission exponent of class c = 0..7 */
#define PK_ALPHA_SHIFT(c)           (4u * (unsigned)(c))
#define PK_ALPHA_MASK(c)            (0xFu << PK_ALPHA_SHIFT(c))

/* PEER_ENABLE and PEER_SYNCED: device d at bit d % 32 of word d / 32 */
#define PK_PEER_WORD(d)             ((unsigned)(d) >> 5)
#define PK_PEER_BIT(d)              (1u << ((unsigned)(d) & 31u))

/* Reset values */
#define PK_RESET_PKT_OVERHEAD       20u
#define PK_RESET_STATUS_INTERVAL    64u
#define PK_RESET_KEEPALIVE          256u
#define PK_RESET_LINK_CREDITS       0x00000410u
#define PK_RESET_SPRAY_THRESHOLD    32u
#define PK_RESET_REACH_AGE          4096u
#define PK_RESET_LOSS_TIMEOUT       1200u
#define PK_RESET_LOSS_TICK          200u
#define PK_RESET_SYNC_GUARD         8192u
#define PK_RESET_SETUP_TIMEOUT      16384u
#define PK_RESET_RTT_INTERVAL       0u
#define PK_RESET_REO_QUOTA          2048u
#define PK_RESET_SETTLE_WAIT        8192u
#define PK_RESET_PAGE_FACTOR        0x00000002u
#define PK_RESET_PEER_LOSS_TICK     128u
#define PK_RESET_DEV_SHARE          1u
#define PK_RESET_ALPHA              0x22222222u
#define PK_RESET_QUANTUM            2048u
#define PK_RESET_PORT_RATE          0x00005355u
#define PK_RESET_PAUSE_THRESHOLD    262144u

/* -----------------------------------------------------------------------------
 * Commands, tables, interrupts and status
 * -------------------------------------------------------------------------- */

#define PK_REG_FLUSH                0x0200u  /* write only */
#define PK_REG_SETUP_VOQ            0x0210u
#define PK_REG_SETUP_PEER           0x0214u
#define PK_REG_SETUP_RATE           0x0218u
#define PK_REG_SETUP_MIN            0x021Cu
#define PK_REG_SETUP_CMD            0x0220u  /* write only */
#define PK_REG_SETUP_STATUS         0x0224u  /* read only */
#define PK_REG_TBL_ADDR             0x0300u
#define PK_REG_TBL_WDATA            0x0304u
#define PK_REG_TBL_CMD              0x0308u  /* write only */
#define PK_REG_TBL_RDATA            0x030Cu  /* read only */
#define PK_REG_IRQ_STATUS           0x0400u  /* write 1 to clear */
#define PK_REG_IRQ_ENABLE           0x0404u
#define PK_REG_FREE_PAGES           0x0410u  /* read only */
#define PK_REG_FREE_DESCS           0x0414u  /* read only */
#define PK_REG_REO_FREE_SLOTS       0x0418u  /* read only */
#define PK_REG_LINK_UP              0x041Cu  /* read only */
#define PK_REG_PEER_SYNCED(w)       (0x0420u + 4u * (unsigned)(w))  /* w = 0..3, read only */

#define PK_FLUSH_VOQ_MASK           0x00001FFFu
#define PK_SETUP_VOQ_MASK           0x00001FFFu
#define PK_SETUP_PEER_MASK          0x00001F7Fu
#define PK_SETUP_PEER_DEV_MASK      0x0000007Fu
#define PK_SETUP_PEER_PORT_SHIFT    8u
#define PK_SETUP_PEER_PORT_MASK     0x00001F00u
#define PK_SETUP_RATE_MASK          0x0000FFFFu
#define PK_SETUP_MIN_MASK           0x00007FFFu

/* SETUP_CMD and SETUP_STATUS */
#define PK_SETUP_FLOW_MASK          0x0000003Fu
#define PK_SETUP_CMD_RELEASE        0x00000100u
#define PK_SETUP_STATUS_GRANTED     0x00000100u
#define PK_SETUP_STATUS_VALID       0x80000000u

/* TBL_ADDR and TBL_CMD */
#define PK_TBL_ADDR_ENTRY_MASK      0x0000FFFFu
#define PK_TBL_ADDR_TABLE_SHIFT     16u
#define PK_TBL_ADDR_TABLE_MASK      0x000F0000u
#define PK_TBL_ADDR(table, entry)   (((unsigned)(table) << 16) | ((unsigned)(entry) & 0xFFFFu))
#define PK_TBL_CMD_READ             1u
#define PK_TBL_CMD_WRITE            2u

/* Interrupt causes in IRQ_STATUS and IRQ_ENABLE */
#define PK_IRQ_SETUP_DONE           0x00000001u
#define PK_IRQ_SETUP_FAIL           0x00000002u
#define PK_IRQ_LINK_DOWN            0x00000004u
#define PK_IRQ_CRC_ERROR            0x00000008u
#define PK_IRQ_LOSS_DROP            0x00000010u
#define PK_IRQ_EGR_OVERFLOW         0x00000020u

/* Status fields */
#define PK_FREE_PAGES_MASK          0x00007FFFu
#define PK_FREE_DESCS_MASK          0x00007FFFu
#define PK_REO_FREE_SLOTS_MASK      0x00000FFFu
#define PK_LINK_UP_MASK             0x00000FFFu

/* -----------------------------------------------------------------------------
 * Tables and their entry words
 * -------------------------------------------------------------------------- */

#define PK_TBL_MAP                  1u
#define PK_TBL_VOQ_ATTR             2u
#define PK_TBL_VOQ_MIN              3u
#define PK_TBL_MC_GROUP             4u
#define PK_TBL_MC_MEMBER            5u
#define PK_TBL_REACH                6u
#define PK_TBL_VOQ_STATE            7u

/* MAP, entry = system port */
#define PK_MAP_VALID                0x00008000u
#define PK_MAP_VOQ_PORT_MASK        0x000003FFu

/* VOQ_ATTR, entry = VOQ port */
#define PK_VOQ_ATTR_DEVICE_MASK     0x0000007Fu
#define PK_VOQ_ATTR_PORT_SHIFT      8u
#define PK_VOQ_ATTR_PORT_MASK       0x00001F00u

/* VOQ_MIN, entry = VOQ; a write of 0 pages releases */
#define PK_VOQ_MIN_PAGES_MASK       0x00007FFFu

/* MC_GROUP, entry = group */
#define PK_MC_GROUP_BASE_MASK       0x00003FFFu
#define PK_MC_GROUP_COUNT_SHIFT     16u
#define PK_MC_GROUP_COUNT_MASK      0x07FF0000u

/* MC_MEMBER, entry = member index */
#define PK_MC_MEMBER_VOQ_PORT_MASK  0x000003FFu

/* REACH, entry = [1:0] device group, [5:2] link, [6] pin word. A bitmap word
 * holds device 32 * group + b at bit b; the pin word holds the pin at bit 0. */
#define PK_REACH_ENTRY(link, group) ((((unsigned)(link) & 0xFu) << 2) | ((unsigned)(group) & 3u))
#define PK_REACH_PIN_ENTRY(link)    (0x40u | (((unsigned)(link) & 0xFu) << 2))
#define PK_REACH_PIN                0x00000001u

/* VOQ_STATE, read only, entry = [12:0] VOQ, [15:13] word */
#define PK_VOQ_STATE_ENTRY(voq, w)  ((((unsigned)(w) & 7u) << 13) | ((unsigned)(voq) & 0x1FFFu))
#define PK_VOQ_STATE_BACKLOG_BYTES  0u
#define PK_VOQ_STATE_BACKLOG_PKTS   1u  /* [15:0] packets, [29] count unknown, [30] idle, [31] flushed and empty */
#define PK_VOQ_STATE_BALANCE        2u  /* signed bytes */
#define PK_VOQ_STATE_CREDITED       3u
#define PK_VOQ_STATE_CONSUMED       4u
#define PK_VOQ_STATE_RETURNED       5u

/* -----------------------------------------------------------------------------
 * Counters, 32 bits, read only, wrap at 2^32, cleared by core reset
 * -------------------------------------------------------------------------- */

#define PK_CNT_ING_PKT_ACCEPTED       0x1000u
#define PK_CNT_ING_DROP_UNMAPPED      0x1004u
#define PK_CNT_ING_DROP_ADMISSION     0x1008u
#define PK_CNT_ING_DROP_NO_DESC       0x100Cu
#define PK_CNT_ING_DROP_OVERSIZE      0x1010u
#define PK_CNT_ING_DROP_MC_EMPTY      0x1014u
#define PK_CNT_BUF_PKT_DEQUEUED       0x1020u
#define PK_CNT_BUF_PKT_FLUSHED        0x1024u
#define PK_CNT_VOQ_CREDIT_IN          0x1030u
#define PK_CNT_VOQ_CREDIT_RETURNED    0x1034u
#define PK_CNT_VOQ_STATUS_ON          0x1038u
#define PK_CNT_VOQ_STATUS_OFF         0x103Cu
#define PK_CNT_SCHED_BURST            0x1040u
#define PK_CNT_SCHED_PARKED           0x1044u
#define PK_CNT_SEG_CELL_SENT          0x1050u
#define PK_CNT_SEG_PKT_DISCARDED      0x1054u
#define PK_CNT_FTX_NO_ROUTE           0x1060u
#define PK_CNT_REO_DROP_WINDOW        0x1070u
#define PK_CNT_REO_DROP_EPOCH         0x1074u
#define PK_CNT_REO_DROP_UNSYNCED      0x1078u
#define PK_CNT_REO_PKT_RELEASED       0x107Cu
#define PK_CNT_REO_LOSS_DROP(c)       (0x1080u + 4u * (unsigned)(c))  /* c = 0..7 */
#define PK_CNT_SCHED_CREDIT_ISSUED    0x10A0u
#define PK_CNT_SCHED_CREDIT_RETURNED  0x10A4u
#define PK_CNT_SCHED_CREDIT_SETTLED   0x10A8u
#define PK_CNT_SCHED_SETTLE_DROPPED   0x10ACu
#define PK_CNT_CTL_CELL_SENT          0x10B0u
#define PK_CNT_CTL_CELL_RECEIVED      0x10B4u
#define PK_CNT_CTL_SETUP_REFUSED      0x10B8u
#define PK_CNT_CTL_SETUP_TIMEOUT      0x10BCu
#define PK_CNT_CTL_SYNC_DONE          0x10C0u
#define PK_CNT_CTL_PROTOCOL_ERROR     0x10C4u
#define PK_CNT_CTL_NO_ROUTE           0x10C8u
#define PK_CNT_CTL_PEER_LOST          0x10CCu
#define PK_CNT_EGR_PKT_SENT           0x10D0u
#define PK_CNT_EGR_DROP_OVERFLOW      0x10D4u
#define PK_CNT_EGR_PKT_ABORTED        0x10D8u
#define PK_CNT_REO_DROP_RESET         0x10E0u
#define PK_CNT_SCHED_SETTLED_BYTES    0x10E4u

/* Per link l = 0..11; links that the build does not have read zero */
#define PK_CNT_FTX_CELL_SENT(l)       (0x1100u + 4u * (unsigned)(l))
#define PK_CNT_FTX_LINK_DOWN(l)       (0x1140u + 4u * (unsigned)(l))
#define PK_CNT_FRX_CELL_RECEIVED(l)   (0x1180u + 4u * (unsigned)(l))
#define PK_CNT_FRX_CRC_ERROR(l)       (0x11C0u + 4u * (unsigned)(l))
#define PK_CNT_FRX_MALFORMED(l)       (0x1200u + 4u * (unsigned)(l))
#define PK_CNT_FRX_LOST_CELL(l)       (0x1240u + 4u * (unsigned)(l))

#endif /* PK_FIC_REGS_H */
