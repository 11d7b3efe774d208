/* Calella-IOCB register map */

#ifndef CLB_REGS_H
#define CLB_REGS_H

/* Build parameters; define CLB_BUILD_SMALL for the 4K SoC build */
#ifdef CLB_BUILD_SMALL
#define CLB_NUM_RD                     48u
#define CLB_NUM_WR                     32u
#define CLB_NUM_REGIONS                16u
#define CLB_DATA_W                     128u
#else
#define CLB_NUM_RD                     96u
#define CLB_NUM_WR                     64u
#define CLB_NUM_REGIONS                32u
#define CLB_DATA_W                     256u
#endif

/* Register offsets */
#define CLB_REG_ID                     0x000u /* RO */
#define CLB_REG_CONFIG                 0x004u /* RO */
#define CLB_REG_CTRL                   0x008u /* RW */
#define CLB_REG_COMMIT                 0x00Cu /* RW */
#define CLB_REG_STATUS                 0x010u /* RO, W1C */
#define CLB_REG_FAULT_STATUS           0x020u /* W1C, RO */
#define CLB_REG_FAULT_ADDR_LO          0x024u /* RO */
#define CLB_REG_FAULT_ADDR_HI          0x028u /* RO */
#define CLB_REG_FAULT_INFO             0x02Cu /* RO */

/* Region registers, n = 0 .. CLB_NUM_REGIONS - 1 */
#define CLB_REGION_WINDOW              0x400u
#define CLB_REGION_STRIDE              0x020u
#define CLB_REG_REGION_BASE_LO(n)      (CLB_REGION_WINDOW + CLB_REGION_STRIDE * (unsigned)(n) + 0x000u) /* RW */
#define CLB_REG_REGION_BASE_HI(n)      (CLB_REGION_WINDOW + CLB_REGION_STRIDE * (unsigned)(n) + 0x004u) /* RW */
#define CLB_REG_REGION_SIZE_LO(n)      (CLB_REGION_WINDOW + CLB_REGION_STRIDE * (unsigned)(n) + 0x008u) /* RW */
#define CLB_REG_REGION_SIZE_HI(n)      (CLB_REGION_WINDOW + CLB_REGION_STRIDE * (unsigned)(n) + 0x00Cu) /* RW */
#define CLB_REG_REGION_ATTR(n)         (CLB_REGION_WINDOW + CLB_REGION_STRIDE * (unsigned)(n) + 0x010u) /* RW */

/* Reset values */
#define CLB_CONFIG_VALUE(num_rd, num_wr, num_regions, data_w) \
  ((((unsigned)(data_w) / 8u) << 24) | ((unsigned)(num_regions) << 16) | \
   ((unsigned)(num_wr) << 8) | (unsigned)(num_rd))

#define CLB_RST_ID                     0xC1B00100u
#define CLB_RST_CONFIG_LARGE           CLB_CONFIG_VALUE(96u, 64u, 32u, 256u)
#define CLB_RST_CONFIG_SMALL           CLB_CONFIG_VALUE(48u, 32u, 16u, 128u)
#define CLB_RST_CONFIG                 CLB_CONFIG_VALUE(CLB_NUM_RD, CLB_NUM_WR, CLB_NUM_REGIONS, CLB_DATA_W)
#define CLB_RST_CTRL                   0x00000000u
#define CLB_RST_COMMIT                 0x00000000u
#define CLB_RST_STATUS                 0x00000000u
#define CLB_RST_FAULT_STATUS           0x00000000u
#define CLB_RST_FAULT_ADDR_LO          0x00000000u
#define CLB_RST_FAULT_ADDR_HI          0x00000000u
#define CLB_RST_FAULT_INFO             0x00000000u
#define CLB_RST_REGION_BASE_LO         0x00000000u
#define CLB_RST_REGION_BASE_HI         0x00000000u
#define CLB_RST_REGION_SIZE_LO         0x00000000u
#define CLB_RST_REGION_SIZE_HI         0x00000000u
#define CLB_RST_REGION_ATTR            0x00000000u

/* ID */
#define CLB_ID_VALUE_SHIFT             0u
#define CLB_ID_VALUE_MASK              0xFFFFFFFFu

/* CONFIG */
#define CLB_CONFIG_NUM_RD_SHIFT        0u
#define CLB_CONFIG_NUM_RD_MASK         0x000000FFu
#define CLB_CONFIG_NUM_WR_SHIFT        8u
#define CLB_CONFIG_NUM_WR_MASK         0x0000FF00u
#define CLB_CONFIG_NUM_REGIONS_SHIFT   16u
#define CLB_CONFIG_NUM_REGIONS_MASK    0x00FF0000u
#define CLB_CONFIG_DATA_BYTES_SHIFT    24u
#define CLB_CONFIG_DATA_BYTES_MASK     0xFF000000u

/* CTRL; STRONG takes effect at the next commit, IRQ_EN at once */
#define CLB_CTRL_STRONG_SHIFT          0u
#define CLB_CTRL_STRONG_MASK           0x00000001u
#define CLB_CTRL_IRQ_EN_SHIFT          1u
#define CLB_CTRL_IRQ_EN_MASK           0x00000002u

/* COMMIT */
#define CLB_COMMIT_START_SHIFT         0u
#define CLB_COMMIT_START_MASK          0x00000001u
#define CLB_COMMIT_BUSY_SHIFT          0u
#define CLB_COMMIT_BUSY_MASK           0x00000001u

/* STATUS */
#define CLB_STATUS_COMMIT_BUSY_SHIFT   0u
#define CLB_STATUS_COMMIT_BUSY_MASK    0x00000001u /* RO */
#define CLB_STATUS_LINK_ERR_SHIFT      1u
#define CLB_STATUS_LINK_ERR_MASK       0x00000002u /* W1C */
#define CLB_STATUS_STRONG_ACTIVE_SHIFT 2u
#define CLB_STATUS_STRONG_ACTIVE_MASK  0x00000004u /* RO */

/* FAULT_STATUS; clearing VALID also clears COUNT */
#define CLB_FAULT_STATUS_VALID_SHIFT   0u
#define CLB_FAULT_STATUS_VALID_MASK    0x00000001u /* W1C */
#define CLB_FAULT_STATUS_COUNT_SHIFT   16u
#define CLB_FAULT_STATUS_COUNT_MASK    0xFFFF0000u /* RO */

/* FAULT_ADDR_LO and FAULT_ADDR_HI */
#define CLB_FAULT_ADDR_LO_ADDR_SHIFT   6u
#define CLB_FAULT_ADDR_LO_ADDR_MASK    0xFFFFFFC0u
#define CLB_FAULT_ADDR_HI_ADDR_SHIFT   0u
#define CLB_FAULT_ADDR_HI_ADDR_MASK    0x000000FFu

/* FAULT_INFO */
#define CLB_FAULT_INFO_MASTER_SHIFT    0u
#define CLB_FAULT_INFO_MASTER_MASK     0x00000007u
#define CLB_FAULT_INFO_TAG_SHIFT       4u
#define CLB_FAULT_INFO_TAG_MASK        0x00000070u
#define CLB_FAULT_INFO_WRITE_SHIFT     8u
#define CLB_FAULT_INFO_WRITE_MASK      0x00000100u
#define CLB_FAULT_INFO_NONSECURE_SHIFT 9u
#define CLB_FAULT_INFO_NONSECURE_MASK  0x00000200u

/* REGION_BASE_LO, REGION_SIZE_LO hold address bits [31:6] in place */
#define CLB_REGION_BASE_LO_BASE_SHIFT  6u
#define CLB_REGION_BASE_LO_BASE_MASK   0xFFFFFFC0u
#define CLB_REGION_BASE_HI_BASE_SHIFT  0u
#define CLB_REGION_BASE_HI_BASE_MASK   0x000000FFu
#define CLB_REGION_SIZE_LO_SIZE_SHIFT  6u
#define CLB_REGION_SIZE_LO_SIZE_MASK   0xFFFFFFC0u
#define CLB_REGION_SIZE_HI_SIZE_SHIFT  0u
#define CLB_REGION_SIZE_HI_SIZE_MASK   0x000000FFu

/* REGION_ATTR */
#define CLB_REGION_ATTR_ENABLE_SHIFT   0u
#define CLB_REGION_ATTR_ENABLE_MASK    0x00000001u
#define CLB_REGION_ATTR_SECURE_SHIFT   1u
#define CLB_REGION_ATTR_SECURE_MASK    0x00000002u
#define CLB_REGION_ATTR_SNOOPED_SHIFT  2u
#define CLB_REGION_ATTR_SNOOPED_MASK   0x00000004u
#define CLB_REGION_ATTR_TAG_SHIFT      4u
#define CLB_REGION_ATTR_TAG_MASK       0x00000070u
#define CLB_REGION_ATTR_MASTER_MASK_SHIFT 8u
#define CLB_REGION_ATTR_MASTER_MASK_MASK  0x0000FF00u

#endif /* CLB_REGS_H */
