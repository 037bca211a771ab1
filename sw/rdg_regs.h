/* Roding-CICQ register map of one instance */

#ifndef RDG_REGS_H
#define RDG_REGS_H

/* Global registers */
#define RDG_ID                        0x000u
#define RDG_CONFIG                    0x004u
#define RDG_STATUS                    0x008u
#define RDG_COMMIT                    0x00Cu
#define RDG_PORT_EN_LO                0x010u
#define RDG_PORT_EN_HI                0x014u
#define RDG_SUBPORT_MODE              0x018u
#define RDG_REFRESH_PERIOD            0x01Cu
#define RDG_DRAIN_TIME                0x020u
#define RDG_DRAIN_TIMEOUT             0x024u
#define RDG_DRAIN_REQ                 0x028u
#define RDG_DRAIN_STATUS              0x02Cu
#define RDG_SCRUB_CTRL                0x030u
#define RDG_ERR_INJECT                0x034u
#define RDG_IRQ_STATUS                0x040u
#define RDG_IRQ_ENABLE                0x044u
#define RDG_IRQ_TEST                  0x048u
#define RDG_VIOLATION_CAPTURE         0x050u
#define RDG_RAM_ERROR_CAPTURE         0x054u
#define RDG_RECALL_IDLE               0x058u
#define RDG_PLANE_LEFT_LO             0x060u
#define RDG_PLANE_LEFT_HI             0x064u
#define RDG_PLANE_DRAINED             0x068u

#define RDG_ID_VALUE                  0x52444701u

/* CONFIG */
#define RDG_CONFIG_NUM_INPUTS_SHIFT   0
#define RDG_CONFIG_NUM_INPUTS_MASK    0x000000FFu
#define RDG_CONFIG_NUM_OUTPUTS_SHIFT  8
#define RDG_CONFIG_NUM_OUTPUTS_MASK   0x0000FF00u
#define RDG_CONFIG_XP_DEPTH_M1_SHIFT  16
#define RDG_CONFIG_XP_DEPTH_M1_MASK   0x00FF0000u
#define RDG_CONFIG_GROUP_SHIFT        24
#define RDG_CONFIG_GROUP_MASK         0x03000000u

/* STATUS */
#define RDG_STATUS_INIT_DONE          0x00000001u
#define RDG_STATUS_ALIGNED            0x00000002u
#define RDG_STATUS_DRAIN_BUSY         0x00000004u
#define RDG_STATUS_GRANT_BUSY         0x00000008u

/* COMMIT */
#define RDG_COMMIT_GO                 0x00000001u

/*
 * PORT_EN_LO and PORT_EN_HI (bit p is port p), SUBPORT_MODE (bit o is local
 * output o) and MC_AREA(i) read their live values. They change through
 * DRAIN_REQ. Directly, a PORT_EN write only enables the ports whose bits it
 * sets, a SUBPORT_MODE write changes only the bits of disabled outputs, and an
 * MC_AREA(i) write takes effect only while input i is disabled. MC_LIMIT(i)
 * and UC_LIMIT(o) take a write only while input i or local output o is
 * disabled.
 */

/* REFRESH_PERIOD, DRAIN_TIME, DRAIN_TIMEOUT */
#define RDG_REFRESH_PERIOD_MASK       0x0000FFFFu
#define RDG_DRAIN_TIME_MASK           0x000FFFFFu
#define RDG_DRAIN_TIMEOUT_MASK        0x00FFFFFFu
#define RDG_REFRESH_PERIOD_RESET      1024u
#define RDG_DRAIN_TIME_RESET          1024u
#define RDG_DRAIN_TIMEOUT_RESET       0x00010000u

/*
 * DRAIN_REQ: a write queues one request for the drain sequencer. A write whose
 * operation is not 1 to 4, whose port is at or above NUM_PORTS, whose resize
 * value is above MC_AREA_MAX, or that finds the queue full completes with an
 * APB error and queues nothing. A read returns the last request queued.
 * Mode change and enable change take bit 0 of the value (mode 1 is sub-port
 * mode, enable 0 disables the port), a resize takes the new MC_AREA of the
 * row, and a resync ignores the value.
 */
#define RDG_DRAIN_REQ_OP_SHIFT        0
#define RDG_DRAIN_REQ_OP_MASK         0x00000007u
#define RDG_DRAIN_REQ_PORT_SHIFT      8
#define RDG_DRAIN_REQ_PORT_MASK       0x00003F00u
#define RDG_DRAIN_REQ_VALUE_SHIFT     16
#define RDG_DRAIN_REQ_VALUE_MASK      0x00FF0000u
#define RDG_DRAIN_REQ_MASK            0x00FF3F07u
#define RDG_DRAIN_OP_MODE_CHANGE      1u
#define RDG_DRAIN_OP_MC_RESIZE        2u
#define RDG_DRAIN_OP_ENABLE_CHANGE    3u
#define RDG_DRAIN_OP_RESYNC           4u
#define RDG_DRAIN_QUEUE_DEPTH         8u
#define RDG_DRAIN_REQ_WORD(op, port, value) \
  ((((unsigned)(op) << RDG_DRAIN_REQ_OP_SHIFT) & RDG_DRAIN_REQ_OP_MASK) | \
   (((unsigned)(port) << RDG_DRAIN_REQ_PORT_SHIFT) & RDG_DRAIN_REQ_PORT_MASK) | \
   (((unsigned)(value) << RDG_DRAIN_REQ_VALUE_SHIFT) & RDG_DRAIN_REQ_VALUE_MASK))

/* DRAIN_STATUS, read only */
#define RDG_DRAIN_STATUS_BUSY         0x00000001u
#define RDG_DRAIN_STATUS_ABORTED      0x00000002u
#define RDG_DRAIN_STATUS_QUEUED_SHIFT 8
#define RDG_DRAIN_STATUS_QUEUED_MASK  0x0000FF00u
#define RDG_DRAIN_STATUS_RESYNC_PENDING 0x00010000u

/* SCRUB_CTRL */
#define RDG_SCRUB_CTRL_ENABLE         0x00000001u

/* ERR_INJECT */
#define RDG_ERR_INJECT_ARM            0x00000001u
#define RDG_ERR_INJECT_POINTER_RAM    0x00000002u
#define RDG_ERR_INJECT_DOUBLE         0x00000004u
#define RDG_ERR_INJECT_CONTEXT_RAM    0x00000008u
#define RDG_ERR_INJECT_BANK_SHIFT     8
#define RDG_ERR_INJECT_BANK_MASK      0x0000FF00u
#define RDG_ERR_INJECT_BIT_SHIFT      16
#define RDG_ERR_INJECT_BIT_MASK       0x00FF0000u

/* IRQ_STATUS, IRQ_ENABLE, IRQ_TEST */
#define RDG_IRQ_CRC_ERROR             0x00000001u
#define RDG_IRQ_ECF_ERROR             0x00000002u
#define RDG_IRQ_VIOLATION             0x00000004u
#define RDG_IRQ_EGRESS_OVERFLOW       0x00000008u
#define RDG_IRQ_RAM_DOUBLE            0x00000010u
#define RDG_IRQ_XCH_DOUBLE            0x00000020u
#define RDG_IRQ_SLOT_PHASE            0x00000040u
#define RDG_IRQ_DRAIN_DONE            0x00000080u
#define RDG_IRQ_DRAIN_ABORT           0x00000100u
#define RDG_IRQ_CONTEXT_PARITY        0x00000200u
#define RDG_IRQ_PLANE_DRAINED         0x00000400u
#define RDG_IRQ_ALL                   0x000007FFu

/* VIOLATION_CAPTURE */
#define RDG_VIOLATION_VALID           0x80000000u
#define RDG_VIOLATION_ROW_SHIFT       16
#define RDG_VIOLATION_ROW_MASK        0x003F0000u
#define RDG_VIOLATION_OUTPUT_SHIFT    8
#define RDG_VIOLATION_OUTPUT_MASK     0x00000F00u
#define RDG_VIOLATION_AREA_SHIFT      0
#define RDG_VIOLATION_AREA_MASK       0x00000007u
#define RDG_VIOLATION_AREA_MULTICAST  4u

/* RAM_ERROR_CAPTURE */
#define RDG_RAM_ERROR_VALID           0x80000000u
#define RDG_RAM_ERROR_POINTER_RAM     0x40000000u
#define RDG_RAM_ERROR_ROW_SHIFT       16
#define RDG_RAM_ERROR_ROW_MASK        0x003F0000u
#define RDG_RAM_ERROR_OUTPUT_SHIFT    8
#define RDG_RAM_ERROR_OUTPUT_MASK     0x00000F00u
#define RDG_RAM_ERROR_WORD_SHIFT      0
#define RDG_RAM_ERROR_WORD_MASK       0x000000FFu

/* RECALL_IDLE: slots between recall looks, 0 turns recall off */
#define RDG_RECALL_IDLE_MASK          0x0000FFFFu

/* PLANE_LEFT_LO, PLANE_LEFT_HI: one bit per input; PLANE_DRAINED: one bit
   per local output */
#define RDG_PLANE_LEFT_BIT(i)         (1u << ((unsigned)(i) % 32u))
#define RDG_PLANE_LEFT_REG(i)         ((unsigned)(i) < 32u ? RDG_PLANE_LEFT_LO : RDG_PLANE_LEFT_HI)
#define RDG_PLANE_DRAINED_BIT(o)      (1u << (unsigned)(o))

/* Plane marker: a unicast header with no bitmap bit, fields zero, CRC good */
#define RDG_PLANE_MARKER              0x0000002Bu

/* Counters, 32-bit and saturating; a write clears one and keeps the events of
   its clock */
#define RDG_CNT_CRC_ERROR             0x100u
#define RDG_CNT_DISABLED_INPUT        0x104u
#define RDG_CNT_DISABLED_OUTPUT       0x108u
#define RDG_CNT_MALFORMED             0x10Cu
#define RDG_CNT_VIOLATION             0x110u
#define RDG_CNT_FENCE_DROP            0x114u
#define RDG_CNT_ECF_ERROR             0x118u
#define RDG_CNT_EGRESS_OVERFLOW       0x11Cu
#define RDG_CNT_RAM_SINGLE            0x120u
#define RDG_CNT_RAM_DOUBLE            0x124u
#define RDG_CNT_XCH_SINGLE            0x128u
#define RDG_CNT_XCH_DOUBLE            0x12Cu
#define RDG_CNT_SLOT_PHASE            0x130u
#define RDG_CNT_MC_EMPTY              0x134u
#define RDG_CNT_CELLS_LOST            0x138u
#define RDG_CNT_DRAIN_ABORT           0x13Cu
#define RDG_CNT_ARRIVALS              0x140u
#define RDG_CNT_DEPARTURES            0x144u
#define RDG_CNT_CONTEXT_PARITY        0x148u
#define RDG_CNT_SHAPED(o)             (0x180u + 4u * (unsigned)(o))
#define RDG_CNT_MARKED(o)             (0x1C0u + 4u * (unsigned)(o))
#define RDG_CNT_CRC_INPUT(i)          (0x200u + 4u * (unsigned)(i))
#define RDG_CNT_LOAN(o)               (0xB00u + 4u * (unsigned)(o))
#define RDG_CNT_TAKE(o)               (0xB40u + 4u * (unsigned)(o))
#define RDG_CNT_RECALL(o)             (0xB80u + 4u * (unsigned)(o))

/* Tables */
#define RDG_MC_AREA(i)                (0x300u + 4u * (unsigned)(i))
#define RDG_MC_AREA_MASK              0x0000007Fu
#define RDG_MC_LIMIT(i)               (0x400u + 4u * (unsigned)(i))
#define RDG_UC_LIMIT(o)               (0x500u + 4u * (unsigned)(o))
#define RDG_LIMIT_MASK                0x000000FFu
#define RDG_EG_LIMIT(o)               (0x580u + 8u * (unsigned)(o))
#define RDG_EG_LIMIT_AREA_SHIFT(a)    (8u * (unsigned)(a))
#define RDG_EG_LIMIT_MC(o)            (0x584u + 8u * (unsigned)(o))

/*
 * Shadowed: written and read at the shadow, live after COMMIT.
 * CLASS_MODE bit c set makes class c strict, clear makes it weighted. The
 * CLASS_MIN_BW byte of class c is its minimum bandwidth in 1/256 of the
 * destination's decisions (0 for none), and a weighted class takes part in
 * the weighted step with weight byte + 1.
 */
#define RDG_CLASS_MODE(o)             (0x600u + 16u * (unsigned)(o))
#define RDG_CLASS_MIN_BW_LO(o)        (0x604u + 16u * (unsigned)(o))
#define RDG_CLASS_MIN_BW_HI(o)        (0x608u + 16u * (unsigned)(o))
#define RDG_CLASS_MIN_BW_SHIFT(c)     (8u * ((unsigned)(c) % 4u))
#define RDG_WRR_WEIGHT_BASE           0x1000u
#define RDG_WRR_WEIGHT_BYTE(o, i, inputs) \
  (RDG_WRR_WEIGHT_BASE + (unsigned)(o) * (unsigned)(inputs) + (unsigned)(i))

/*
 * SHAPE(o, b), shadowed: token bucket b of local output o. Bucket 0 is the
 * port bucket and bucket 1 + s that of sub-port s. The rate counts in 1/65536
 * cell per slot and the depth in cells, and a stored 0 of either counts as 1.
 * A write merges its byte strobes first and then stores a rate above 65536 as
 * 65536. Offsets 0x14 to 0x1C of each block are not mapped.
 */
#define RDG_SHAPE(o, b)               (0x900u + 32u * (unsigned)(o) + 4u * (unsigned)(b))
#define RDG_SHAPE_BUCKETS             5u
#define RDG_SHAPE_PORT_BUCKET         0u
#define RDG_SHAPE_SUBPORT_BUCKET(s)   (1u + (unsigned)(s))
#define RDG_SHAPE_RATE_SHIFT          0
#define RDG_SHAPE_RATE_MASK           0x0001FFFFu
#define RDG_SHAPE_RATE_MAX            65536u
#define RDG_SHAPE_ENABLE              0x00100000u
#define RDG_SHAPE_DEPTH_SHIFT         24
#define RDG_SHAPE_DEPTH_MASK          0xFF000000u
#define RDG_SHAPE_MASK                0xFF11FFFFu
#define RDG_SHAPE_RESET               0x01010000u
#define RDG_SHAPE_WORD(enable, rate, depth) \
  (((enable) ? RDG_SHAPE_ENABLE : 0u) | \
   (((unsigned)(rate) << RDG_SHAPE_RATE_SHIFT) & RDG_SHAPE_RATE_MASK) | \
   (((unsigned)(depth) << RDG_SHAPE_DEPTH_SHIFT) & RDG_SHAPE_DEPTH_MASK))

/*
 * MARK(o), shadowed: congestion marking of local output o, 0 at reset. Bit c
 * of the class mask lets class c be marked. Each threshold is stored as
 * written and 0 turns it off: contention C, unicast backlog K_u and multicast
 * backlog K_m.
 */
#define RDG_MARK(o)                   (0x700u + 4u * (unsigned)(o))
#define RDG_MARK_CLASS_MASK_SHIFT     0
#define RDG_MARK_CLASS_MASK_MASK      0x000000FFu
#define RDG_MARK_CLASS(c)             (1u << (unsigned)(c))
#define RDG_MARK_CONTENTION_SHIFT     8
#define RDG_MARK_CONTENTION_MASK      0x0000FF00u
#define RDG_MARK_UC_BACKLOG_SHIFT     16
#define RDG_MARK_UC_BACKLOG_MASK      0x00FF0000u
#define RDG_MARK_MC_BACKLOG_SHIFT     24
#define RDG_MARK_MC_BACKLOG_MASK      0xFF000000u
#define RDG_MARK_RESET                0x00000000u
#define RDG_MARK_WORD(classes, contention, uc_backlog, mc_backlog) \
  ((((unsigned)(classes) << RDG_MARK_CLASS_MASK_SHIFT) & RDG_MARK_CLASS_MASK_MASK) | \
   (((unsigned)(contention) << RDG_MARK_CONTENTION_SHIFT) & RDG_MARK_CONTENTION_MASK) | \
   (((unsigned)(uc_backlog) << RDG_MARK_UC_BACKLOG_SHIFT) & RDG_MARK_UC_BACKLOG_MASK) | \
   (((unsigned)(mc_backlog) << RDG_MARK_MC_BACKLOG_SHIFT) & RDG_MARK_MC_BACKLOG_MASK))

/*
 * SHARE(o): sharing settings that software wants for local output o, and
 * SHARE_LIVE(o), read only, those in use. SHARE_LIVE takes SHARE at the apply of
 * a mode change of the output (DRAIN_REQ operation 1, which drains also when
 * only SHARE differs) and follows SHARE while the output is disabled. A write
 * merges its byte strobes first and then stores a guarantee of 0 as 1 and one
 * above XP_DEPTH / 4 as XP_DEPTH / 4.
 */
#define RDG_SHARE(o)                  (0x740u + 4u * (unsigned)(o))
#define RDG_SHARE_LIVE(o)             (0x780u + 4u * (unsigned)(o))
#define RDG_SHARE_ENABLE              0x00000001u
#define RDG_SHARE_GUARANTEE_SHIFT     8
#define RDG_SHARE_GUARANTEE_MASK      0x00003F00u
#define RDG_SHARE_SHIFT_SHIFT         16
#define RDG_SHARE_SHIFT_MASK          0x00030000u
#define RDG_SHARE_MASK                0x00033F01u
#define RDG_SHARE_RESET               0x00000100u
#define RDG_SHARE_WORD(enable, guarantee, shift) \
  (((enable) ? RDG_SHARE_ENABLE : 0u) | \
   (((unsigned)(guarantee) << RDG_SHARE_GUARANTEE_SHIFT) & RDG_SHARE_GUARANTEE_MASK) | \
   (((unsigned)(shift) << RDG_SHARE_SHIFT_SHIFT) & RDG_SHARE_SHIFT_MASK))

/* Fenced crosspoints of output o, read only */
#define RDG_FENCE_LO(o)               (0x800u + 8u * (unsigned)(o))
#define RDG_FENCE_HI(o)               (0x804u + 8u * (unsigned)(o))

#endif
