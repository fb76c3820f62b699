#ifndef DPQ_REGS_H
#define DPQ_REGS_H

/* queue pages */
#define DPQ_QUEUE_PAGE(q)            ((unsigned)(q) * 0x1000u)
#define DPQ_Q_DESC_BASE_LO           0x000u
#define DPQ_Q_DESC_BASE_HI           0x004u
#define DPQ_Q_CPL_BASE_LO            0x008u
#define DPQ_Q_CPL_BASE_HI            0x00Cu
#define DPQ_Q_RING_LOG2              0x010u
#define DPQ_Q_CTRL                   0x014u
#define DPQ_Q_DOORBELL               0x018u
#define DPQ_Q_HEAD                   0x01Cu
#define DPQ_Q_CPL_INDEX              0x020u
#define DPQ_Q_STATUS                 0x024u
#define DPQ_Q_RESTART                0x028u
#define DPQ_Q_IRQ_STATUS             0x02Cu
#define DPQ_Q_IRQ_ENABLE             0x030u
#define DPQ_Q_ENGINE_STATUS          0x034u

#define DPQ_Q_CTRL_ENABLE            (1u << 0)
#define DPQ_Q_STATUS_ENABLED         (1u << 0)
#define DPQ_Q_STATUS_BUSY            (1u << 1)
#define DPQ_Q_STATUS_HALTED          (1u << 2)
#define DPQ_Q_STATUS_FORCED          (1u << 3)
#define DPQ_Q_STATUS_CODE_SHIFT      4
#define DPQ_Q_STATUS_CODE_MASK       0xFu
#define DPQ_Q_STATUS_INDEX_SHIFT     16
#define DPQ_Q_STATUS_INDEX_MASK      0x1FFFu
#define DPQ_IRQ_DONE                 (1u << 0)
#define DPQ_IRQ_ERROR                (1u << 1)
#define DPQ_INDEX_MASK               0x1FFFu
#define DPQ_RING_LOG2_MIN            1u
#define DPQ_RING_LOG2_MAX            12u
#define DPQ_DESC_BASE_ALIGN          64u
#define DPQ_CPL_BASE_ALIGN           16u

/* privileged page */
#define DPQ_PRIV_PAGE                0x20000u
#define DPQ_P_ENGINE_STATUS          0x000u
#define DPQ_P_QUANTUM                0x004u
#define DPQ_P_FORCE_DISABLE          0x008u
#define DPQ_P_SLOT_CMD               0x00Cu
#define DPQ_P_PARAMS                 0x010u
#define DPQ_P_WEIGHT(q)              (0x100u + 4u * (unsigned)(q))
#define DPQ_P_SLOT_INFO(s)           (0x400u + 4u * (unsigned)(s))

#define DPQ_ENGINE_INIT_DONE         (1u << 0)
#define DPQ_SLOT_CMD_SLOT_MASK       0x7Fu
#define DPQ_SLOT_CMD_QUEUE_SHIFT     8
#define DPQ_SLOT_CMD_QUEUE_MASK      0x1Fu
#define DPQ_SLOT_CMD_BIND            (1u << 16)
#define DPQ_SLOT_CMD_BUSY            (1u << 31)
#define DPQ_SLOT_INFO_OWNER_MASK     0x1Fu
#define DPQ_SLOT_INFO_BOUND          (1u << 8)
#define DPQ_SLOT_INFO_FULL           (1u << 9)
#define DPQ_SLOT_INFO_GEN_SHIFT      16
#define DPQ_SLOT_INFO_GEN_MASK       0xFFFFu
#define DPQ_PARAMS_QUEUES_MASK       0x3Fu
#define DPQ_PARAMS_SLOTS_SHIFT       8
#define DPQ_PARAMS_SLOTS_MASK        0xFFu
#define DPQ_PARAMS_WIDE_BUS          (1u << 16)
#define DPQ_QUANTUM_RESET            512u
#define DPQ_QUANTUM_MAX              0xFFFFu
#define DPQ_WEIGHT_MIN               1u
#define DPQ_WEIGHT_MAX               8u
#define DPQ_AXIL_PROT_PRIV           0x1u

/* descriptor, 64 bytes */
#define DPQ_DESC_BYTES               64u
#define DPQ_DESC_CTRL                0x00u
#define DPQ_DESC_TAG                 0x08u
#define DPQ_DESC_ADDR0               0x10u
#define DPQ_DESC_ADDR1               0x18u
#define DPQ_DESC_ADDR2               0x20u
#define DPQ_DESC_OPCODE_SHIFT        0
#define DPQ_DESC_OPCODE_MASK         0xFu
#define DPQ_DESC_PSET_SHIFT          4
#define DPQ_DESC_PSET_MASK           0x3u
#define DPQ_DESC_KEY_SLOT            (1u << 6)
#define DPQ_DESC_FENCE               (1u << 7)
#define DPQ_DESC_SLOT_SHIFT          8
#define DPQ_DESC_SLOT_MASK           0x7Fu
#define DPQ_DESC_CTRL_RSVD_MASK      0xFFFF8000u
#define DPQ_BUF_ALIGN                16u

#define DPQ_OP_KEYGEN                1u
#define DPQ_OP_ENCAPS                2u
#define DPQ_OP_DECAPS                3u
#define DPQ_PSET_512                 0u
#define DPQ_PSET_768                 1u
#define DPQ_PSET_1024                2u

/* completion record, 16 bytes */
#define DPQ_REC_BYTES                16u
#define DPQ_REC_TAG                  0x00u
#define DPQ_REC_INFO                 0x08u
#define DPQ_REC_CYCLES               0x0Cu
#define DPQ_REC_INDEX_SHIFT          0
#define DPQ_REC_INDEX_MASK           0xFFFFu
#define DPQ_REC_STATUS_SHIFT         16
#define DPQ_REC_STATUS_MASK          0xFFu
#define DPQ_REC_PHASE                (1u << 24)

/* status codes */
#define DPQ_ST_OK                    0u
#define DPQ_ST_DESC_INVALID          1u
#define DPQ_ST_SLOT_DENIED           2u
#define DPQ_ST_SLOT_EMPTY            3u
#define DPQ_ST_EK_INVALID            4u
#define DPQ_ST_DK_INVALID            5u
#define DPQ_ST_BUS_ERROR             6u
#define DPQ_ST_ABORTED               7u

/* halt codes */
#define DPQ_HALT_NONE                0u
#define DPQ_HALT_DESC_BUS            1u
#define DPQ_HALT_CPL_BUS             2u

#endif
