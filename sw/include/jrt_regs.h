/* Jonkoping-RTU register map, written by scripts/gen_regs.py from its table. Do not edit. */
#ifndef JRT_REGS_H
#define JRT_REGS_H

#define JRT_ID_VALUE            0x4A525430u

/* Global registers */
#define JRT_REG_ID              0x000u
#define JRT_REG_ESC_AGE_SETUP   0x004u
#define JRT_REG_IRQ_STATUS      0x008u
#define JRT_REG_IRQ_ENABLE      0x00Cu
#define JRT_REG_MIN_SUM         0x010u
#define JRT_REG_CAP_SUM         0x014u
#define JRT_REG_FREE_SLOTS      0x018u
#define JRT_REG_FREE_MSHRS      0x01Cu
#define JRT_REG_ESC_AGE_BOX     0x020u
#define JRT_REG_ESC_AGE_LEAF    0x024u

/* Context registers */
#define JRT_NUM_CTX             16u
#define JRT_CTX_BASE(c)         (0x100u + 0x40u * (unsigned)(c))
#define JRT_CREG_CMD            0x00u
#define JRT_CREG_STATE          0x04u
#define JRT_CREG_EVENT          0x08u
#define JRT_CREG_ROOT_LO        0x0Cu
#define JRT_CREG_ROOT_HI        0x10u
#define JRT_CREG_SPILL_LO       0x14u
#define JRT_CREG_SPILL_HI       0x18u
#define JRT_CREG_WEIGHT         0x1Cu
#define JRT_CREG_SLOTS          0x20u
#define JRT_CREG_WAYMASK        0x24u
#define JRT_CREG_AXICAP         0x28u
#define JRT_CREG_ERR_INFO       0x2Cu
#define JRT_CREG_ERR_ADDR_LO    0x30u
#define JRT_CREG_ERR_ADDR_HI    0x34u
#define JRT_CREG_IN_FLIGHT      0x38u
#define JRT_CREG_RESUME_DROPS   0x3Cu
#define JRT_CTX_REG(c, off)     (JRT_CTX_BASE(c) + (off))

/* Context counters: the offset names the block and the word */
#define JRT_CNT_BASE(c)         (0x800u + 0x10u * (unsigned)(c))
#define JRT_CNT_RAYS_DONE       0x000u
#define JRT_CNT_BOX_ISSUES      0x004u
#define JRT_CNT_LEAF_ISSUES     0x008u
#define JRT_CNT_ESCALATIONS     0x00Cu
#define JRT_CNT_CACHE_MISSES    0x100u
#define JRT_CNT_SPILLS          0x104u
#define JRT_CNT_FILLS           0x108u
#define JRT_CNT_ANYHITS         0x10Cu
#define JRT_CNT_REG(c, off)     (JRT_CNT_BASE(c) + (off))

/* Context occupancy */
#define JRT_OCC_BASE(c)         (0xA00u + 0x10u * (unsigned)(c))
#define JRT_OCC_MSHRS_HELD      0x0u
#define JRT_OCC_AXI_OUTSTANDING 0x4u
#define JRT_OCC_REG(c, off)     (JRT_OCC_BASE(c) + (off))

/* CMD values */
#define JRT_CMD_ENABLE          1u
#define JRT_CMD_DRAIN           2u
#define JRT_CMD_RESET           3u

/* STATE values */
#define JRT_STATE_DISABLED      0u
#define JRT_STATE_RUNNING       1u
#define JRT_STATE_DRAINING      2u
#define JRT_STATE_RESETTING     3u
#define JRT_STATE_ERROR         4u

/* EVENT bits */
#define JRT_EVENT_ERROR         (1u << 0)
#define JRT_EVENT_DRAINED       (1u << 1)
#define JRT_EVENT_RSM_MISMATCH  (1u << 2)
#define JRT_EVENT_RESET_DONE    (1u << 3)

/* Field helpers */
#define JRT_SLOTS_MIN(v)        ((unsigned)(v) & 0x1FFu)
#define JRT_SLOTS_MAX(v)        (((unsigned)(v) >> 16) & 0x1FFu)
#define JRT_SLOTS(min, max)     ((((unsigned)(max) & 0x1FFu) << 16) | ((unsigned)(min) & 0x1FFu))
#define JRT_ERR_KIND(v)         ((unsigned)(v) & 0x3u)
#define JRT_ERR_IS_WRITE(v)     (((unsigned)(v) >> 2) & 0x1u)
#define JRT_ERR_NONE            0u
#define JRT_ERR_SLVERR          1u
#define JRT_ERR_DECERR          2u

/* Result status codes */
#define JRT_ST_HIT              0u
#define JRT_ST_MISS             1u
#define JRT_ST_ANYHIT           2u
#define JRT_ST_RETRY            3u
#define JRT_ST_REJECTED         4u
#define JRT_ST_INVALID          5u
#define JRT_ST_MEM_ERROR        6u
#define JRT_ST_STACK_OVERFLOW   7u
#define JRT_ST_BVH_ERROR        8u
#define JRT_ST_ABORTED          9u

/* Ray flags */
#define JRT_RAY_FORCE_OPAQUE      (1u << 0)
#define JRT_RAY_FORCE_NON_OPAQUE  (1u << 1)
#define JRT_RAY_TERMINATE         (1u << 2)
#define JRT_RAY_CULL_BACK         (1u << 3)
#define JRT_RAY_CULL_FRONT        (1u << 4)
#define JRT_RAY_CULL_OPAQUE       (1u << 5)
#define JRT_RAY_CULL_NON_OPAQUE   (1u << 6)

/* Instance flags */
#define JRT_INST_FORCE_OPAQUE     (1u << 0)
#define JRT_INST_FORCE_NON_OPAQUE (1u << 1)
#define JRT_INST_NO_CULL          (1u << 2)
#define JRT_INST_FLIP             (1u << 3)

/* Resume decisions */
#define JRT_DECISION_IGNORE       0u
#define JRT_DECISION_ACCEPT       1u
#define JRT_DECISION_ACCEPT_TERM  2u

#endif
