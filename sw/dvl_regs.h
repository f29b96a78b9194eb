#ifndef DVL_REGS_H
#define DVL_REGS_H

/* attribute table regions */
#define DVL_NATTR 8u
#define DVL_ATTR_STRIDE 0x10u
#define DVL_ATTR_REG(region, reg) ((region) * DVL_ATTR_STRIDE + (reg))

/* register offsets within a region */
#define DVL_ATTR_CTRL 0x0u
#define DVL_ATTR_BASE_LO 0x4u
#define DVL_ATTR_BASE_HI 0x8u

/* ctrl fields */
#define DVL_ATTR_CTRL_EN_SHIFT 0u
#define DVL_ATTR_CTRL_EN_MASK (0x1u << DVL_ATTR_CTRL_EN_SHIFT)
#define DVL_ATTR_CTRL_NI_SHIFT 1u
#define DVL_ATTR_CTRL_NI_MASK (0x1u << DVL_ATTR_CTRL_NI_SHIFT)
#define DVL_ATTR_CTRL_NOLOAD_SHIFT 2u
#define DVL_ATTR_CTRL_NOLOAD_MASK (0x1u << DVL_ATTR_CTRL_NOLOAD_SHIFT)
#define DVL_ATTR_CTRL_NOSTORE_SHIFT 3u
#define DVL_ATTR_CTRL_NOSTORE_MASK (0x1u << DVL_ATTR_CTRL_NOSTORE_SHIFT)
#define DVL_ATTR_CTRL_SIZE_SHIFT 8u
#define DVL_ATTR_CTRL_SIZE_MASK (0x3fu << DVL_ATTR_CTRL_SIZE_SHIFT)

/* region size as log2 bytes */
#define DVL_ATTR_SIZE_MIN 12u
#define DVL_ATTR_SIZE_MAX 47u

/* base fields, physical address bits 31:12 and 47:32 */
#define DVL_ATTR_BASE_LO_SHIFT 12u
#define DVL_ATTR_BASE_LO_MASK 0xfffff000u
#define DVL_ATTR_BASE_HI_SHIFT 0u
#define DVL_ATTR_BASE_HI_MASK 0x0000ffffu

#endif
