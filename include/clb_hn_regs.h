/* Calella-IOCB home node register map */

#ifndef CLB_HN_REGS_H
#define CLB_HN_REGS_H

/* Largest port counts; a build with fewer ports reads 0 in the status bits of the others */
#define CLB_HN_MAX_IO                       2u
#define CLB_HN_MAX_CPU                      4u

/* Register offsets */
#define CLB_HN_REG_CTRL                     0x000u /* RW */
#define CLB_HN_REG_STATUS                   0x004u /* RO, W1C */
#define CLB_HN_REG_ERR_INFO                 0x008u /* RO, W1C */
#define CLB_HN_REG_ERR_ADDR_LO              0x00Cu /* RO */
#define CLB_HN_REG_ERR_ADDR_HI              0x010u /* RO */
#define CLB_HN_REG_SNP_COUNT                0x014u /* RO */
#define CLB_HN_REG_SF_EVICT_COUNT           0x018u /* RO */
#define CLB_HN_REG_PARK_COUNT               0x01Cu /* RO */

/* Every register resets to zero */
#define CLB_HN_RST_VALUE                    0x00000000u

/* CTRL */
#define CLB_HN_CTRL_IRQ_EN_SHIFT            0u
#define CLB_HN_CTRL_IRQ_EN_MASK             0x00000001u

/* STATUS; the error bits are sticky */
#define CLB_HN_STATUS_SWEEP_DONE_SHIFT      0u
#define CLB_HN_STATUS_SWEEP_DONE_MASK       0x00000001u /* RO */
#define CLB_HN_STATUS_MEM_ERR_SHIFT         1u
#define CLB_HN_STATUS_MEM_ERR_MASK          0x00000002u /* W1C */
#define CLB_HN_STATUS_IO_ERR_SHIFT          8u
#define CLB_HN_STATUS_IO_ERR_MASK           0x00000300u /* W1C */
#define CLB_HN_STATUS_CPU_ERR_SHIFT         12u
#define CLB_HN_STATUS_CPU_ERR_MASK          0x0000F000u /* W1C */
#define CLB_HN_STATUS_IO_ERR(p)             (1u << (CLB_HN_STATUS_IO_ERR_SHIFT + (unsigned)(p)))
#define CLB_HN_STATUS_CPU_ERR(c)            (1u << (CLB_HN_STATUS_CPU_ERR_SHIFT + (unsigned)(c)))

/* ERR_INFO; writing 1 to VALID clears the record */
#define CLB_HN_ERR_INFO_VALID_SHIFT         0u
#define CLB_HN_ERR_INFO_VALID_MASK          0x00000001u /* W1C */
#define CLB_HN_ERR_INFO_KIND_SHIFT          4u
#define CLB_HN_ERR_INFO_KIND_MASK           0x000000F0u
#define CLB_HN_ERR_INFO_PORT_SHIFT          8u
#define CLB_HN_ERR_INFO_PORT_MASK           0x00000700u
#define CLB_HN_ERR_INFO_CHAN_SHIFT          12u
#define CLB_HN_ERR_INFO_CHAN_MASK           0x00007000u
#define CLB_HN_ERR_INFO_ID_SHIFT            16u
#define CLB_HN_ERR_INFO_ID_MASK             0x00FF0000u

/* PORT field: cache port bit above the port index */
#define CLB_HN_ERR_PORT_CPU_MASK            0x4u
#define CLB_HN_ERR_PORT_IDX_MASK            0x3u

/* Error kinds in ERR_INFO.KIND */
#define CLB_HN_ERR_NONE                     0u
#define CLB_HN_ERR_MEM_WRITE                1u
#define CLB_HN_ERR_BAD_OP                   2u
#define CLB_HN_ERR_BAD_ID                   3u
#define CLB_HN_ERR_NO_WAITER                4u
#define CLB_HN_ERR_DATA_BEYOND              5u
#define CLB_HN_ERR_NO_CREDIT                6u

/* Channels in ERR_INFO.CHAN */
#define CLB_HN_CHAN_TXREQ                   0u
#define CLB_HN_CHAN_TXDAT                   1u
#define CLB_HN_CHAN_TXRSP                   2u
#define CLB_HN_CHAN_MEM_B                   3u

/* ERR_ADDR_LO holds byte address bits [31:0] with [5:0] zero, ERR_ADDR_HI bits [39:32] */
#define CLB_HN_ERR_ADDR_LO_ADDR_SHIFT       6u
#define CLB_HN_ERR_ADDR_LO_ADDR_MASK        0xFFFFFFC0u
#define CLB_HN_ERR_ADDR_HI_ADDR_SHIFT       0u
#define CLB_HN_ERR_ADDR_HI_ADDR_MASK        0x000000FFu

#endif /* CLB_HN_REGS_H */
