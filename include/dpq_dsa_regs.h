#ifndef DPQ_DSA_REGS_H
#define DPQ_DSA_REGS_H

/* register page */
#define DPQ_DSA_ID                       0x000u
#define DPQ_DSA_CTRL                     0x004u
#define DPQ_DSA_STATUS                   0x008u
#define DPQ_DSA_JOB                      0x00Cu
#define DPQ_DSA_SK_ADDR_LO               0x010u
#define DPQ_DSA_SK_ADDR_HI               0x014u
#define DPQ_DSA_MSG_ADDR_LO              0x018u
#define DPQ_DSA_MSG_ADDR_HI              0x01Cu
#define DPQ_DSA_MSG_LEN                  0x020u
#define DPQ_DSA_CTX_ADDR_LO              0x024u
#define DPQ_DSA_CTX_ADDR_HI              0x028u
#define DPQ_DSA_CTX_LEN                  0x02Cu
#define DPQ_DSA_SIG_ADDR_LO              0x030u
#define DPQ_DSA_SIG_ADDR_HI              0x034u
#define DPQ_DSA_STREAM_ID                0x038u
#define DPQ_DSA_LOOP_LIMIT               0x03Cu
#define DPQ_DSA_ITERATIONS               0x040u
#define DPQ_DSA_CYCLES                   0x044u
#define DPQ_DSA_IRQ_STATUS               0x048u
#define DPQ_DSA_IRQ_ENABLE               0x04Cu
#define DPQ_DSA_PARAMS                   0x050u

#define DPQ_DSA_ID_VALUE                 0x44530100u

/* fields */
#define DPQ_DSA_CTRL_START               (1u << 0)
#define DPQ_DSA_CTRL_ABORT               (1u << 1)
#define DPQ_DSA_STATUS_BUSY              (1u << 0)
#define DPQ_DSA_STATUS_INIT_DONE         (1u << 1)
#define DPQ_DSA_STATUS_START_IGNORED     (1u << 2)
#define DPQ_DSA_STATUS_ENDED             (1u << 3)
#define DPQ_DSA_STATUS_CODE_SHIFT        8
#define DPQ_DSA_STATUS_CODE_MASK         0xFFu
#define DPQ_DSA_STATUS_DETAIL_SHIFT      16
#define DPQ_DSA_STATUS_DETAIL_MASK       0xFu
#define DPQ_DSA_JOB_PSET_SHIFT           0
#define DPQ_DSA_JOB_PSET_MASK            0x3u
#define DPQ_DSA_JOB_MODE_SHIFT           4
#define DPQ_DSA_JOB_MODE_MASK            0x3u
#define DPQ_DSA_JOB_HEDGED               (1u << 8)
#define DPQ_DSA_ADDR_HI_MASK             0xFFu
#define DPQ_DSA_STREAM_ID_MASK           0xFFu
#define DPQ_DSA_LOOP_LIMIT_MASK          0xFFFFu
#define DPQ_DSA_LOOP_LIMIT_CAP           9362u
#define DPQ_DSA_IRQ_DONE                 (1u << 0)
#define DPQ_DSA_PARAMS_WIDE              (1u << 0)
#define DPQ_DSA_PARAMS_MIN_LOOP_SHIFT    16

/* job fields */
#define DPQ_DSA_PSET_44                  0u
#define DPQ_DSA_PSET_65                  1u
#define DPQ_DSA_PSET_87                  2u
#define DPQ_DSA_MODE_PURE                0u
#define DPQ_DSA_MODE_RAW                 1u
#define DPQ_DSA_MODE_MU                  2u

/* STATUS.CODE */
#define DPQ_DSA_ST_OK                    0u
#define DPQ_DSA_ST_CONFIG_ERROR          1u
#define DPQ_DSA_ST_SK_INVALID            2u
#define DPQ_DSA_ST_LOOP_LIMIT            3u
#define DPQ_DSA_ST_BUS_ERROR             4u
#define DPQ_DSA_ST_ABORTED               5u

/* STATUS.DETAIL of CONFIG_ERROR */
#define DPQ_DSA_CFG_PSET                 1u
#define DPQ_DSA_CFG_MODE                 2u
#define DPQ_DSA_CFG_CTX_LEN              3u
#define DPQ_DSA_CFG_SK_ALIGN             4u
#define DPQ_DSA_CFG_MU_ALIGN             5u
#define DPQ_DSA_CFG_SIG_ALIGN            6u
#define DPQ_DSA_CFG_RANGE                7u

/* STATUS.DETAIL of BUS_ERROR */
#define DPQ_DSA_BUS_READ_SLVERR          1u
#define DPQ_DSA_BUS_READ_DECERR          2u
#define DPQ_DSA_BUS_WRITE_SLVERR         3u
#define DPQ_DSA_BUS_WRITE_DECERR         4u

/* buffer sizes in bytes, by PSET */
#define DPQ_DSA_SK_BYTES(p)              ((p) == 0u ? 2560u : (p) == 1u ? 4032u : 4896u)
#define DPQ_DSA_SIG_BYTES(p)             ((p) == 0u ? 2420u : (p) == 1u ? 3309u : 4627u)
#define DPQ_DSA_MU_BYTES                 64u
#define DPQ_DSA_CTX_MAX                  255u
#define DPQ_DSA_BUF_ALIGN                16u

#endif
