/* =============================================================================
 * pbl_regs.h
 * Poblano-L2 APB register offsets and fields
 * ============================================================================= */

#ifndef PBL_REGS_H
#define PBL_REGS_H

#include <stdint.h>

/* ---------------------------------------------------------------------------
 * Offsets
 * --------------------------------------------------------------------------- */
#define PBL_ID              0x000u
#define PBL_BUILD           0x004u
#define PBL_STATUS          0x008u
#define PBL_IRQ_STATUS      0x010u
#define PBL_IRQ_ENABLE      0x014u
#define PBL_HOST_PART       0x020u
#define PBL_CARVEOUT        0x024u
#define PBL_SM_PART0        0x028u
#define PBL_SM_PART1        0x02Cu
#define PBL_WAY_MASK(p)     (0x040u + 4u * (uint32_t)(p))
#define PBL_QUOTA(p)        (0x060u + 4u * (uint32_t)(p))
#define PBL_BUCKET(r)       (0x080u + 4u * (uint32_t)(r))
#define PBL_ECC_COUNT       0x100u
#define PBL_ECC_ADDR_LO     0x104u
#define PBL_ECC_ADDR_HI     0x108u
#define PBL_ECC_INFO        0x10Cu
#define PBL_MEM_ADDR_LO     0x110u
#define PBL_MEM_ADDR_HI     0x114u
#define PBL_MEM_INFO        0x118u
#define PBL_HIT_COUNT(p)    (0x200u + 8u * (uint32_t)(p))
#define PBL_MISS_COUNT(p)   (0x204u + 8u * (uint32_t)(p))

/* ---------------------------------------------------------------------------
 * Values and fields
 * --------------------------------------------------------------------------- */
#define PBL_ID_VALUE                0x50424C32u

#define PBL_BUILD_NUM_SM(v)         ((v) & 0xFFu)
#define PBL_BUILD_NUM_SLICE(v)      (((v) >> 8) & 0xFFu)
#define PBL_BUILD_SLICE_SETS(v)     (((v) >> 16) & 0xFFFu)
#define PBL_BUILD_VARIANT_I         (1u << 31)

#define PBL_STATUS_INIT_DONE        (1u << 0)

#define PBL_IRQ_DATA_UNCORR         (1u << 0)
#define PBL_IRQ_TAG_UNCORR          (1u << 1)
#define PBL_IRQ_MEM_RD_ERR          (1u << 2)
#define PBL_IRQ_MEM_WR_ERR          (1u << 3)

#define PBL_NUM_PART                8u
#define PBL_NUM_BUCKET              64u
#define PBL_QUOTA_MAX               96u

#define PBL_CARVEOUT_SHIFT(sm)      (2u * (uint32_t)(sm))
#define PBL_CARVEOUT_MASK           0x3u
#define PBL_CARVE_0_WAYS            0u
#define PBL_CARVE_2_WAYS            1u
#define PBL_CARVE_4_WAYS            2u
#define PBL_CARVE_6_WAYS            3u

#define PBL_SM_PART_REG(sm)         (((sm) < 8u) ? PBL_SM_PART0 : PBL_SM_PART1)
#define PBL_SM_PART_SHIFT(sm)       (4u * ((uint32_t)(sm) & 7u))
#define PBL_SM_PART_MASK            0x7u

#define PBL_BUCKET_REG(b)           PBL_BUCKET((uint32_t)(b) >> 3)
#define PBL_BUCKET_SHIFT(b)         (4u * ((uint32_t)(b) & 7u))
#define PBL_BUCKET_MASK             0xFu

#define PBL_ECC_INFO_SYNDROME(v)    ((v) & 0xFFu)
#define PBL_ECC_INFO_VALID          (1u << 8)
#define PBL_ECC_INFO_TAG            (1u << 9)

#define PBL_MEM_INFO_VALID          (1u << 0)
#define PBL_MEM_INFO_WRITE          (1u << 1)
#define PBL_MEM_INFO_SLICE(v)       (((v) >> 2) & 0xFu)

#endif /* PBL_REGS_H */
