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
#define PBL_COMMIT          0x00Cu
#define PBL_IRQ_STATUS      0x010u
#define PBL_IRQ_ENABLE      0x014u

/* Shadow configuration, written by software and taken by COMMIT */
#define PBL_HOST_PART       0x020u
#define PBL_SM_PART0        0x028u
#define PBL_SM_PART1        0x02Cu
#define PBL_CARVEOUT0       0x030u
#define PBL_CARVEOUT1       0x034u
#define PBL_WAY_MASK(p)     (0x040u + 4u * (uint32_t)(p))
#define PBL_QUOTA(p)        (0x060u + 4u * (uint32_t)(p))
#define PBL_BUCKET(r)       (0x080u + 4u * (uint32_t)(r))

/* Maintenance command */
#define PBL_MAINT_LO_LO     0x0C0u
#define PBL_MAINT_LO_HI     0x0C4u
#define PBL_MAINT_HI_LO     0x0C8u
#define PBL_MAINT_HI_HI     0x0CCu
#define PBL_MAINT_CMD       0x0D0u

/* Error logs and counters */
#define PBL_ECC_COUNT       0x100u
#define PBL_ECC_ADDR_LO     0x104u
#define PBL_ECC_ADDR_HI     0x108u
#define PBL_ECC_INFO        0x10Cu
#define PBL_MEM_ADDR_LO     0x110u
#define PBL_MEM_ADDR_HI     0x114u
#define PBL_MEM_INFO        0x118u
#define PBL_HIT_COUNT(p)    (0x200u + 8u * (uint32_t)(p))
#define PBL_MISS_COUNT(p)   (0x204u + 8u * (uint32_t)(p))

/* Live configuration, read-only, at the shadow offset plus PBL_LIVE */
#define PBL_LIVE            0x400u
#define PBL_LIVE_HOST_PART  (PBL_LIVE + PBL_HOST_PART)
#define PBL_LIVE_SM_PART0   (PBL_LIVE + PBL_SM_PART0)
#define PBL_LIVE_SM_PART1   (PBL_LIVE + PBL_SM_PART1)
#define PBL_LIVE_CARVEOUT0  (PBL_LIVE + PBL_CARVEOUT0)
#define PBL_LIVE_CARVEOUT1  (PBL_LIVE + PBL_CARVEOUT1)
#define PBL_LIVE_WAY_MASK(p) (PBL_LIVE + PBL_WAY_MASK(p))
#define PBL_LIVE_QUOTA(p)   (PBL_LIVE + PBL_QUOTA(p))
#define PBL_LIVE_BUCKET(r)  (PBL_LIVE + PBL_BUCKET(r))

/* ---------------------------------------------------------------------------
 * Values and fields
 * --------------------------------------------------------------------------- */
#define PBL_ID_VALUE                0x50424C32u

#define PBL_BUILD_NUM_SM(v)         ((v) & 0xFFu)
#define PBL_BUILD_NUM_SLICE(v)      (((v) >> 8) & 0xFFu)
#define PBL_BUILD_SLICE_SETS(v)     (((v) >> 16) & 0xFFFu)
#define PBL_BUILD_VARIANT_I         (1u << 31)

#define PBL_STATUS_INIT_DONE        (1u << 0)
#define PBL_STATUS_BUSY             (1u << 1)
#define PBL_STATUS_HOST_HOLD        (1u << 2)
#define PBL_STATUS_HOST_IDLE        (1u << 3)
#define PBL_STATUS_STEP(v)          (((v) >> 4) & 0xFu)
#define PBL_STATUS_ERROR(v)         (((v) >> 8) & 0xFu)

#define PBL_STEP_IDLE               0u
#define PBL_STEP_QUIESCE            1u
#define PBL_STEP_WAYS               2u
#define PBL_STEP_DRAIN              3u
#define PBL_STEP_BUCKET_CLEAN       4u
#define PBL_STEP_RELEASE            5u
#define PBL_STEP_SMS                6u
#define PBL_STEP_MAINT              7u

#define PBL_ERR_OK                  0u
#define PBL_ERR_COMMIT_BUSY         1u
#define PBL_ERR_WAY_OVERLAP         2u
#define PBL_ERR_EMPTY_MASK          3u
#define PBL_ERR_QUOTA_RANGE         4u
#define PBL_ERR_QUOTA_ZERO          5u
#define PBL_ERR_BUCKET_SLICE        6u
#define PBL_ERR_CARVEOUT_CODE       7u
#define PBL_ERR_MAINT_BUSY          8u
#define PBL_ERR_MAINT_SEL           9u
#define PBL_ERR_HOST_EMPTY          10u

#define PBL_COMMIT_GO               (1u << 0)

#define PBL_IRQ_DATA_UNCORR         (1u << 0)
#define PBL_IRQ_TAG_UNCORR          (1u << 1)
#define PBL_IRQ_MEM_RD_ERR          (1u << 2)
#define PBL_IRQ_MEM_WR_ERR          (1u << 3)
#define PBL_IRQ_COMMIT_DONE         (1u << 4)
#define PBL_IRQ_MAINT_DONE          (1u << 5)
#define PBL_IRQ_REJECT              (1u << 6)

#define PBL_NUM_PART                8u
#define PBL_NUM_BUCKET              64u
#define PBL_QUOTA_MAX               96u

#define PBL_CARVEOUT_REG(sm)        (((sm) < 8u) ? PBL_CARVEOUT0 : PBL_CARVEOUT1)
#define PBL_CARVEOUT_SHIFT(sm)      (4u * ((uint32_t)(sm) & 7u))
#define PBL_CARVEOUT_MASK           0xFu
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

#define PBL_MAINT_SEL_PART          0u
#define PBL_MAINT_SEL_RANGE         1u
#define PBL_MAINT_SEL_HC            2u
#define PBL_MAINT_CLEAN             (0u << 4)
#define PBL_MAINT_CLEAN_INV         (1u << 4)
#define PBL_MAINT_PART(p)           (((uint32_t)(p) & 0x7u) << 8)
#define PBL_MAINT_ADDR_LO_MASK      0xFFFFFF80u
#define PBL_MAINT_ADDR_HI_MASK      0xFFu

#define PBL_ECC_INFO_SYNDROME(v)    ((v) & 0xFFu)
#define PBL_ECC_INFO_VALID          (1u << 8)
#define PBL_ECC_INFO_TAG            (1u << 9)

#define PBL_MEM_INFO_VALID          (1u << 0)
#define PBL_MEM_INFO_WRITE          (1u << 1)
#define PBL_MEM_INFO_SLICE(v)       (((v) >> 2) & 0xFu)

#endif /* PBL_REGS_H */
