/* Calella-IOCB system MMU register map */

#ifndef CLB_MMU_REGS_H
#define CLB_MMU_REGS_H

/* Fixed sizes; a build may have fewer contexts, whose registers then read as zero */
#define CLB_MMU_NUM_STREAMS                8u
#define CLB_MMU_MAX_CTX                    8u

/* Register offsets */
#define CLB_MMU_REG_CTRL                   0x000u /* RW, secure write only */
#define CLB_MMU_REG_SYNC                   0x004u /* WO */
#define CLB_MMU_REG_SYNC_STATUS            0x008u /* RO */
#define CLB_MMU_REG_INV_CMD                0x00Cu /* WO */
#define CLB_MMU_REG_INV_ADDR_LO            0x010u /* RW */
#define CLB_MMU_REG_INV_ADDR_HI            0x014u /* RW */
#define CLB_MMU_REG_IRQ_STATUS             0x018u /* RO */

/* Stream table, s = 0 .. CLB_MMU_NUM_STREAMS - 1 */
#define CLB_MMU_STREAM_WINDOW              0x040u
#define CLB_MMU_STREAM_STRIDE              0x004u
#define CLB_MMU_REG_STREAM(s)              (CLB_MMU_STREAM_WINDOW + CLB_MMU_STREAM_STRIDE * (unsigned)(s)) /* RW */

/* Fault record offsets, from the start of a record */
#define CLB_MMU_FAULT_FSR                  0x000u /* RO, W1C */
#define CLB_MMU_FAULT_VA_LO                0x004u /* RO */
#define CLB_MMU_FAULT_VA_HI                0x008u /* RO */
#define CLB_MMU_FAULT_IPA_LO               0x00Cu /* RO */
#define CLB_MMU_FAULT_IPA_HI               0x010u /* RO */

/* Global fault record */
#define CLB_MMU_GFAULT_WINDOW              0x080u
#define CLB_MMU_REG_GFAULT_FSR             (CLB_MMU_GFAULT_WINDOW + CLB_MMU_FAULT_FSR)
#define CLB_MMU_REG_GFAULT_VA_LO           (CLB_MMU_GFAULT_WINDOW + CLB_MMU_FAULT_VA_LO)
#define CLB_MMU_REG_GFAULT_VA_HI           (CLB_MMU_GFAULT_WINDOW + CLB_MMU_FAULT_VA_HI)
#define CLB_MMU_REG_GFAULT_IPA_LO          (CLB_MMU_GFAULT_WINDOW + CLB_MMU_FAULT_IPA_LO)
#define CLB_MMU_REG_GFAULT_IPA_HI          (CLB_MMU_GFAULT_WINDOW + CLB_MMU_FAULT_IPA_HI)

/* Context registers, c = 0 .. CLB_MMU_MAX_CTX - 1; secure write only while the context's NS is 0 */
#define CLB_MMU_CTX_WINDOW                 0x100u
#define CLB_MMU_CTX_STRIDE                 0x040u
#define CLB_MMU_CTX_BASE(c)                (CLB_MMU_CTX_WINDOW + CLB_MMU_CTX_STRIDE * (unsigned)(c))
#define CLB_MMU_CTX_CFG                    0x000u
#define CLB_MMU_CTX_TTBR_LO                0x004u
#define CLB_MMU_CTX_TTBR_HI                0x008u
#define CLB_MMU_CTX_VTTBR_LO               0x00Cu
#define CLB_MMU_CTX_VTTBR_HI               0x010u
#define CLB_MMU_CTX_FAULT                  0x020u
#define CLB_MMU_REG_CTX_CFG(c)             (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_CFG)      /* RW */
#define CLB_MMU_REG_CTX_TTBR_LO(c)         (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_TTBR_LO)  /* RW */
#define CLB_MMU_REG_CTX_TTBR_HI(c)         (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_TTBR_HI)  /* RW */
#define CLB_MMU_REG_CTX_VTTBR_LO(c)        (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_VTTBR_LO) /* RW */
#define CLB_MMU_REG_CTX_VTTBR_HI(c)        (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_VTTBR_HI) /* RW */
#define CLB_MMU_REG_CTX_FSR(c)             (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_FAULT + CLB_MMU_FAULT_FSR)
#define CLB_MMU_REG_CTX_VA_LO(c)           (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_FAULT + CLB_MMU_FAULT_VA_LO)
#define CLB_MMU_REG_CTX_VA_HI(c)           (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_FAULT + CLB_MMU_FAULT_VA_HI)
#define CLB_MMU_REG_CTX_IPA_LO(c)          (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_FAULT + CLB_MMU_FAULT_IPA_LO)
#define CLB_MMU_REG_CTX_IPA_HI(c)          (CLB_MMU_CTX_BASE(c) + CLB_MMU_CTX_FAULT + CLB_MMU_FAULT_IPA_HI)

/* Every register resets to zero: translation disabled, every stream invalid */
#define CLB_MMU_RST_VALUE                  0x00000000u

/* CTRL */
#define CLB_MMU_CTRL_ENABLE_SHIFT          0u
#define CLB_MMU_CTRL_ENABLE_MASK           0x00000001u
#define CLB_MMU_CTRL_AR_AFTER_AW_SHIFT     1u
#define CLB_MMU_CTRL_AR_AFTER_AW_MASK      0x00000002u
#define CLB_MMU_CTRL_GFAULT_IRQ_EN_SHIFT   2u
#define CLB_MMU_CTRL_GFAULT_IRQ_EN_MASK    0x00000004u

/* SYNC_STATUS */
#define CLB_MMU_SYNC_STATUS_ACTIVE_SHIFT   0u
#define CLB_MMU_SYNC_STATUS_ACTIVE_MASK    0x00000001u
#define CLB_MMU_SYNC_STATUS_PENDING_SHIFT  1u
#define CLB_MMU_SYNC_STATUS_PENDING_MASK   0x00000002u

/* INV_CMD */
#define CLB_MMU_INV_CMD_KIND_SHIFT         0u
#define CLB_MMU_INV_CMD_KIND_MASK          0x00000003u
#define CLB_MMU_INV_CMD_CTX_SHIFT          4u
#define CLB_MMU_INV_CMD_CTX_MASK           0x00000070u
#define CLB_MMU_INV_KIND_ALL               0u
#define CLB_MMU_INV_KIND_CTX               1u
#define CLB_MMU_INV_KIND_VA                2u
#define CLB_MMU_INV_KIND_IPA               3u

/* INV_ADDR_LO holds address bits [31:12] in place, INV_ADDR_HI bits [47:32] */
#define CLB_MMU_INV_ADDR_LO_ADDR_SHIFT     12u
#define CLB_MMU_INV_ADDR_LO_ADDR_MASK      0xFFFFF000u
#define CLB_MMU_INV_ADDR_HI_ADDR_SHIFT     0u
#define CLB_MMU_INV_ADDR_HI_ADDR_MASK      0x0000FFFFu

/* IRQ_STATUS; bit c for context c */
#define CLB_MMU_IRQ_STATUS_CTX_SHIFT       0u
#define CLB_MMU_IRQ_STATUS_CTX_MASK        0x000000FFu
#define CLB_MMU_IRQ_STATUS_GLOBAL_SHIFT    8u
#define CLB_MMU_IRQ_STATUS_GLOBAL_MASK     0x00000100u

/* STREAM */
#define CLB_MMU_STREAM_VALID_SHIFT         0u
#define CLB_MMU_STREAM_VALID_MASK          0x00000001u
#define CLB_MMU_STREAM_CTX_SHIFT           4u
#define CLB_MMU_STREAM_CTX_MASK            0x00000070u

/* CTX_CFG */
#define CLB_MMU_CTX_CFG_S1_EN_SHIFT        0u
#define CLB_MMU_CTX_CFG_S1_EN_MASK         0x00000001u
#define CLB_MMU_CTX_CFG_S2_EN_SHIFT        1u
#define CLB_MMU_CTX_CFG_S2_EN_MASK         0x00000002u
#define CLB_MMU_CTX_CFG_NS_SHIFT           2u
#define CLB_MMU_CTX_CFG_NS_MASK            0x00000004u
#define CLB_MMU_CTX_CFG_PF_EN_SHIFT        3u
#define CLB_MMU_CTX_CFG_PF_EN_MASK         0x00000008u
#define CLB_MMU_CTX_CFG_IRQ_EN_SHIFT       4u
#define CLB_MMU_CTX_CFG_IRQ_EN_MASK        0x00000010u
#define CLB_MMU_CTX_CFG_T0SZ_SHIFT         8u
#define CLB_MMU_CTX_CFG_T0SZ_MASK          0x00003F00u
#define CLB_MMU_CTX_CFG_VT0SZ_SHIFT        16u
#define CLB_MMU_CTX_CFG_VT0SZ_MASK         0x003F0000u
#define CLB_MMU_CTX_CFG_SL0_SHIFT          24u
#define CLB_MMU_CTX_CFG_SL0_MASK           0x03000000u

/* TTBR_HI and VTTBR_HI hold address bits [39:32] */
#define CLB_MMU_CTX_TTBR_HI_ADDR_SHIFT     0u
#define CLB_MMU_CTX_TTBR_HI_ADDR_MASK      0x000000FFu
#define CLB_MMU_CTX_VTTBR_HI_ADDR_SHIFT    0u
#define CLB_MMU_CTX_VTTBR_HI_ADDR_MASK     0x000000FFu

/* FSR; writing 1 to VALID clears the whole record */
#define CLB_MMU_FSR_VALID_SHIFT            0u
#define CLB_MMU_FSR_VALID_MASK             0x00000001u /* W1C */
#define CLB_MMU_FSR_MULTI_SHIFT            1u
#define CLB_MMU_FSR_MULTI_MASK             0x00000002u
#define CLB_MMU_FSR_TYPE_SHIFT             2u
#define CLB_MMU_FSR_TYPE_MASK              0x0000001Cu
#define CLB_MMU_FSR_STAGE2_SHIFT           5u
#define CLB_MMU_FSR_STAGE2_MASK            0x00000020u
#define CLB_MMU_FSR_LEVEL_SHIFT            6u
#define CLB_MMU_FSR_LEVEL_MASK             0x000000C0u
#define CLB_MMU_FSR_WRITE_SHIFT            8u
#define CLB_MMU_FSR_WRITE_MASK             0x00000100u
#define CLB_MMU_FSR_S1WALK_SHIFT           9u
#define CLB_MMU_FSR_S1WALK_MASK            0x00000200u
#define CLB_MMU_FSR_STREAM_SHIFT           10u
#define CLB_MMU_FSR_STREAM_MASK            0x00001C00u
#define CLB_MMU_FSR_ID_SHIFT               16u
#define CLB_MMU_FSR_ID_MASK                0x00FF0000u

/* Fault types in FSR.TYPE */
#define CLB_MMU_FAULT_NONE                 0u
#define CLB_MMU_FAULT_TRANSLATION          1u
#define CLB_MMU_FAULT_ADDR_SIZE            2u
#define CLB_MMU_FAULT_ACCESS               3u
#define CLB_MMU_FAULT_PERMISSION           4u
#define CLB_MMU_FAULT_EXTERNAL             5u
#define CLB_MMU_FAULT_STREAM               6u

/* VA_HI holds VA bits [47:32], IPA_HI holds IPA bits [39:32] */
#define CLB_MMU_FAULT_VA_HI_ADDR_SHIFT     0u
#define CLB_MMU_FAULT_VA_HI_ADDR_MASK      0x0000FFFFu
#define CLB_MMU_FAULT_IPA_HI_ADDR_SHIFT    0u
#define CLB_MMU_FAULT_IPA_HI_ADDR_MASK     0x000000FFu

#endif /* CLB_MMU_REGS_H */
