/* Bandsaw-TLB registers */
#ifndef BSW_REGS_H
#define BSW_REGS_H

#include <stdint.h>

/* Global registers */
#define BSW_REG_ID 0x000u
#define BSW_REG_CONFIG 0x004u
#define BSW_REG_BCAST_EN 0x008u
#define BSW_REG_SPACE 0x00Cu

/* Per-slice registers */
#define BSW_REG_SLICE_BASE 0x100u
#define BSW_REG_SLICE_STRIDE 0x020u
#define BSW_REG_L2_HITS 0x00u
#define BSW_REG_L2_MISSES 0x04u
#define BSW_REG_WALK_READS 0x08u
#define BSW_REG_SHOOT_LAST 0x0Cu
#define BSW_REG_SHOOT_MAX 0x10u
#define BSW_REG_AC_ISSUED 0x14u
#define BSW_REG_AC_LOST 0x18u
#define BSW_REG_SLICE(slice, reg) \
  (BSW_REG_SLICE_BASE + (uint32_t)(slice) * BSW_REG_SLICE_STRIDE + (reg))

/* ID */
#define BSW_ID_VALUE 0x42530100u

/* CONFIG */
#define BSW_CONFIG_HARTS_SHIFT 0u
#define BSW_CONFIG_SLICES_SHIFT 8u
#define BSW_CONFIG_WALKERS_SHIFT 16u
#define BSW_CONFIG_FIELD_MASK 0xFFu
#define BSW_CONFIG_HARTS(value) (((value) >> BSW_CONFIG_HARTS_SHIFT) & BSW_CONFIG_FIELD_MASK)
#define BSW_CONFIG_SLICES(value) (((value) >> BSW_CONFIG_SLICES_SHIFT) & BSW_CONFIG_FIELD_MASK)
#define BSW_CONFIG_WALKERS(value) (((value) >> BSW_CONFIG_WALKERS_SHIFT) & BSW_CONFIG_FIELD_MASK)

/* BCAST_EN */
#define BSW_BCAST_EN_HART(hart) (1u << (hart))

/* SPACE */
#define BSW_SPACE_WIDTH 3u
#define BSW_SPACE_MASK 0x7u
#define BSW_SPACE_SHIFT(hart) (BSW_SPACE_WIDTH * (uint32_t)(hart))
#define BSW_SPACE_GET(value, hart) (((value) >> BSW_SPACE_SHIFT(hart)) & BSW_SPACE_MASK)
#define BSW_SPACE_SET(value, hart, space)                    \
  (((value) & ~(BSW_SPACE_MASK << BSW_SPACE_SHIFT(hart))) | \
   (((uint32_t)(space) & BSW_SPACE_MASK) << BSW_SPACE_SHIFT(hart)))

/* SHOOT_LAST and SHOOT_MAX */
#define BSW_SHOOT_CYCLES_MASK 0xFFFFu

#endif
