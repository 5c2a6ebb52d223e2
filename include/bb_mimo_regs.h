/* Butterbur-MIMO register map */
#ifndef BB_MIMO_REGS_H
#define BB_MIMO_REGS_H

/* offsets */
#define BB_REG_ID                 0x000u
#define BB_REG_CTRL               0x004u
#define BB_REG_SETTINGS           0x008u
#define BB_REG_PRIOR_WAIT         0x00Cu
#define BB_REG_TIME_LO            0x010u
#define BB_REG_TIME_HI            0x014u
#define BB_REG_TIME_LOAD_LO       0x018u
#define BB_REG_TIME_LOAD_HI       0x01Cu
#define BB_REG_TIME_CMD           0x020u
#define BB_REG_DESC_ID            0x040u
#define BB_REG_DESC_NSC           0x044u
#define BB_REG_DESC_NSYM          0x048u
#define BB_REG_DESC_STREAMS       0x04Cu
#define BB_REG_DESC_G             0x050u
#define BB_REG_DESC_DEADLINE_LO   0x054u
#define BB_REG_DESC_DEADLINE_HI   0x058u
#define BB_REG_DESC_NRX           0x05Cu
#define BB_REG_DESC_PUSH          0x060u
#define BB_REG_QUEUE_STATUS       0x064u
#define BB_REG_STATUS             0x080u
#define BB_REG_IRQ_ENABLE         0x084u
#define BB_REG_LAST_EVENT         0x090u
#define BB_REG_COUNT(n)           (0x0A0u + 4u * (unsigned)(n))

/* ID: block code, then the release as major.minor */
#define BB_ID_VALUE               0x424D0301u
#define BB_ID_BLOCK_CODE_SHIFT    16
#define BB_ID_BLOCK_CODE          0x424Du
#define BB_ID_VERSION_MAJOR_SHIFT 8
#define BB_ID_VERSION_MINOR_SHIFT 0
#define BB_ID_VERSION_MASK        0xFFu
#define BB_ID_VERSION_MAJOR       3u
#define BB_ID_VERSION_MINOR       1u

/* CTRL */
#define BB_CTRL_ENABLE_SHIFT      0
#define BB_CTRL_ENABLE_MASK       0x00000001u
#define BB_CTRL_CLEAR_SHIFT       1
#define BB_CTRL_CLEAR_MASK        0x00000002u
#define BB_CTRL_RESET             0x00000001u

/* SETTINGS */
#define BB_SETTINGS_NORM_SHIFT    0
#define BB_SETTINGS_NORM_MASK     0x00000001u
#define BB_SETTINGS_MODE_SHIFT    1
#define BB_SETTINGS_MODE_MASK     0x00000002u
#define BB_SETTINGS_SHIFT_SHIFT   4
#define BB_SETTINGS_SHIFT_MASK    0x000000F0u
#define BB_SETTINGS_CLIP_SHIFT    8
#define BB_SETTINGS_CLIP_MASK     0x00007F00u
#define BB_SETTINGS_SCALE_SHIFT   16
#define BB_SETTINGS_SCALE_MASK    0x00070000u
#define BB_SETTINGS_RESET         0x00027F20u

#define BB_NORM_L2                0u
#define BB_NORM_LINF              1u
#define BB_LLR_APOSTERIORI        0u
#define BB_LLR_EXTRINSIC          1u

/* PRIOR_WAIT: cycles a flagged vector waits for its a-priori beat */
#define BB_PRIOR_WAIT_SHIFT       0
#define BB_PRIOR_WAIT_MASK        0x0000FFFFu
#define BB_PRIOR_WAIT_RESET       0x00000100u

/* TIME_CMD and DESC_PUSH */
#define BB_TIME_CMD_LOAD_MASK     0x00000001u
#define BB_DESC_PUSH_MASK         0x00000001u

/* descriptor staging */
#define BB_DESC_ID_MASK           0x000000FFu
#define BB_DESC_NSC_MASK          0x00001FFFu
#define BB_DESC_NSYM_MASK         0x0000FFFFu
#define BB_DESC_STREAMS_NS_SHIFT  0
#define BB_DESC_STREAMS_NS_MASK   0x00000007u
#define BB_DESC_STREAMS_MOD_SHIFT(j) (4 + 4 * (j))
#define BB_DESC_STREAMS_MOD_MASK(j)  (0x7u << BB_DESC_STREAMS_MOD_SHIFT(j))
#define BB_DESC_G_MANT_SHIFT      0
#define BB_DESC_G_MANT_MASK       0x0000FFFFu
#define BB_DESC_G_EXP_SHIFT       16
#define BB_DESC_G_EXP_MASK        0x00070000u
#define BB_DESC_G_MASK            (BB_DESC_G_MANT_MASK | BB_DESC_G_EXP_MASK)
#define BB_DESC_NRX_MASK          0x0000000Fu
#define BB_DESC_NRX_QR_SHIFT      8
#define BB_DESC_NRX_QR_MASK       0x00000100u
#define BB_DESC_NRX_RESET         0x00000004u
#define BB_NRX_4                  4u
#define BB_NRX_8                  8u
#define BB_QR_ZF                  0u
#define BB_QR_MMSE                1u

#define BB_MOD_QPSK               0u
#define BB_MOD_QAM16              1u
#define BB_MOD_QAM64              2u
#define BB_MOD_QAM256             3u
#define BB_MOD_QAM1024            4u
#define BB_MOD_QAM4096            5u
#define BB_MOD_MAX                BB_MOD_QAM4096

/* output and a-priori beats: 8-bit LLR slots, a fixed group per stream */
#define BB_BITS_PER_AXIS          6u
#define BB_SLOTS_PER_STREAM       (2u * BB_BITS_PER_AXIS)
#define BB_STREAMS                4u
#define BB_SLOTS                  (BB_STREAMS * BB_SLOTS_PER_STREAM)
#define BB_LLR_BITS               (8u * BB_SLOTS)
#define BB_SLOT(stream, bit)      (BB_SLOTS_PER_STREAM * (unsigned)(stream) + (unsigned)(bit))

/* QUEUE_STATUS */
#define BB_QUEUE_COUNT_MASK       0x00000007u

/* LAST_EVENT */
#define BB_LAST_EVENT_CODE_SHIFT  0
#define BB_LAST_EVENT_CODE_MASK   0x0000000Fu
#define BB_LAST_EVENT_PKT_SHIFT   8
#define BB_LAST_EVENT_PKT_MASK    0x0000FF00u

/* event codes: STATUS and IRQ_ENABLE bit n, COUNT_n */
#define BB_EV_NOT_READY           0
#define BB_EV_FRAMING_DROP        1
#define BB_EV_CHANNEL_DROP        2
#define BB_EV_DEADLINE_MISS       3
#define BB_EV_INDEX_ERROR         4
#define BB_EV_CHANNEL_LENGTH      5
#define BB_EV_APRIORI_ERROR       6
#define BB_EV_OVERRUN             7
#define BB_EV_QUEUE_OVERFLOW      8
#define BB_EV_DESC_INVALID        9
#define BB_EV_PACKET_SKIPPED      10
#define BB_EVENT_COUNT            11
#define BB_EVENT_MASK             0x000007FFu
#define BB_EV_BIT(code)           (1u << (code))

#endif /* BB_MIMO_REGS_H */
