/* Juvisy-MUD register map */
#ifndef JMD_REGS_H
#define JMD_REGS_H

#include <stdint.h>

/* Register field helpers */
#define JMD_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define JMD_FIELD_PREP(name, val) \
  (((uint32_t)(val) << name##_SHIFT) & name##_MASK)

/* Global registers */
#define JMD_ID 0x000u
#define JMD_CAPS 0x004u
#define JMD_CTRL 0x008u
#define JMD_STATUS 0x00Cu
#define JMD_IRQ_STATUS 0x010u
#define JMD_POOLS 0x014u

#define JMD_ID_VALUE 0x4A4D4401u

#define JMD_CAPS_NUM_CTX_SHIFT 0
#define JMD_CAPS_NUM_CTX_MASK 0x0000001Fu
#define JMD_CAPS_NR_MAX_SHIFT 8
#define JMD_CAPS_NR_MAX_MASK 0x00001F00u
#define JMD_CAPS_NT_MAX_SHIFT 16
#define JMD_CAPS_NT_MAX_MASK 0x000F0000u
#define JMD_CAPS_K_MAX_SHIFT 24
#define JMD_CAPS_K_MAX_MASK 0x1F000000u
#define JMD_CAPS_APRI_SHIFT 31
#define JMD_CAPS_APRI_MASK 0x80000000u

#define JMD_CTRL_QUIESCE_SHIFT 0
#define JMD_CTRL_QUIESCE_MASK 0x00000001u

#define JMD_STATUS_QUIESCED_SHIFT 0
#define JMD_STATUS_QUIESCED_MASK 0x00000001u

#define JMD_POOLS_SMP_SHIFT 0
#define JMD_POOLS_SMP_MASK 0x000000FFu
#define JMD_POOLS_APR_SHIFT 8
#define JMD_POOLS_APR_MASK 0x0000FF00u
#define JMD_POOLS_EGR_SHIFT 16
#define JMD_POOLS_EGR_MASK 0x00FF0000u

/* Context register blocks */
#define JMD_CTX_BASE 0x100u
#define JMD_CTX_STRIDE 0x080u
#define JMD_CTX_REG(ctx, reg) \
  (JMD_CTX_BASE + (uint32_t)(ctx) * JMD_CTX_STRIDE + (reg))

#define JMD_CFG 0x00u
#define JMD_CFG_CLAMP 0x04u
#define JMD_CFG_COMMIT 0x08u
#define JMD_CFG_STATUS 0x0Cu
#define JMD_CFG_ACTIVE 0x10u
#define JMD_CFG_ACT_CLMP 0x14u
#define JMD_WEIGHT 0x18u
#define JMD_RATE 0x1Cu
#define JMD_SMP_CEIL 0x20u
#define JMD_EGR_RSV 0x24u
#define JMD_RING_BASE_LO 0x28u
#define JMD_RING_BASE_HI 0x2Cu
#define JMD_RING_SIZE 0x30u
#define JMD_RING_PROD 0x34u
#define JMD_RING_CONS 0x38u
#define JMD_AXI_LIMIT 0x3Cu
#define JMD_CTX_CMD 0x40u
#define JMD_CTX_STATE 0x44u
#define JMD_FAULT 0x48u
#define JMD_EVENT 0x4Cu
#define JMD_EVENT_EN 0x50u
#define JMD_STAT_VEC 0x54u
#define JMD_STAT_BLK 0x58u
#define JMD_STAT_DROP 0x5Cu
#define JMD_STAT_PROTO 0x60u
#define JMD_STAT_QR 0x64u
#define JMD_STAT_CLR 0x68u
#define JMD_APR_CEIL 0x6Cu
#define JMD_STAT_APR_DROP 0x70u
#define JMD_STAT_APR_LEN 0x74u

/* CFG and CFG_ACTIVE */
#define JMD_CFG_NR_SHIFT 0
#define JMD_CFG_NR_MASK 0x0000001Fu
#define JMD_CFG_NT_SHIFT 8
#define JMD_CFG_NT_MASK 0x00000F00u
#define JMD_CFG_MOD_SHIFT 12
#define JMD_CFG_MOD_MASK 0x00003000u
#define JMD_CFG_K_SHIFT 16
#define JMD_CFG_K_MASK 0x00030000u
#define JMD_CFG_LLR_SCALE_SHIFT 24
#define JMD_CFG_LLR_SCALE_MASK 0xFF000000u

#define JMD_MOD_QPSK 0u
#define JMD_MOD_QAM16 1u
#define JMD_MOD_QAM64 2u
#define JMD_K_4 0u
#define JMD_K_8 1u
#define JMD_K_16 2u

/* CFG_CLAMP and CFG_ACT_CLMP */
#define JMD_CFG_CLAMP_CLAMP_SHIFT 0
#define JMD_CFG_CLAMP_CLAMP_MASK 0x0000007Fu

/* CFG_COMMIT */
#define JMD_CFG_COMMIT_COMMIT_SHIFT 0
#define JMD_CFG_COMMIT_COMMIT_MASK 0x00000001u

/* CFG_STATUS */
#define JMD_CFG_STATUS_PENDING_SHIFT 0
#define JMD_CFG_STATUS_PENDING_MASK 0x00000001u
#define JMD_CFG_STATUS_PENDING_IDX_SHIFT 16
#define JMD_CFG_STATUS_PENDING_IDX_MASK 0xFFFF0000u

/* WEIGHT */
#define JMD_WEIGHT_WEIGHT_SHIFT 0
#define JMD_WEIGHT_WEIGHT_MASK 0x0000001Fu

/* RATE */
#define JMD_RATE_COMMIT_SHIFT 0
#define JMD_RATE_COMMIT_MASK 0x000000FFu
#define JMD_RATE_CEIL_SHIFT 16
#define JMD_RATE_CEIL_MASK 0x00FF0000u
/* Committed shares: sum of (2 COMMIT + 3) over contexts with COMMIT > 0 */
#define JMD_RATE_COMMIT_SUM_MAX 512u
/* Least ceiling above a nonzero COMMIT, unless the ceiling is 0 */
#define JMD_RATE_CEIL_MARGIN 2u

/* SMP_CEIL */
#define JMD_SMP_CEIL_PAGES_SHIFT 0
#define JMD_SMP_CEIL_PAGES_MASK 0x000000FFu

/* EGR_RSV */
#define JMD_EGR_RSV_RESERVE_SHIFT 0
#define JMD_EGR_RSV_RESERVE_MASK 0x000000FFu
#define JMD_EGR_RSV_CEIL_SHIFT 16
#define JMD_EGR_RSV_CEIL_MASK 0x00FF0000u

/* Smallest EGR_RSV reserve for a mode (MOD 0, 1 or 2) */
#define JMD_EGR_RSV_MIN(nt, mod) \
  (((uint32_t)(nt) * ((uint32_t)(mod) + 1u) + 15u) / 16u + 1u)

/* APR_CEIL */
#define JMD_APR_CEIL_PAGES_SHIFT 0
#define JMD_APR_CEIL_PAGES_MASK 0x000000FFu

/* RING_BASE_LO, RING_BASE_HI */
#define JMD_RING_BASE_LO_ADDR_SHIFT 4
#define JMD_RING_BASE_LO_ADDR_MASK 0xFFFFFFF0u
#define JMD_RING_BASE_HI_ADDR_SHIFT 0
#define JMD_RING_BASE_HI_ADDR_MASK 0x000000FFu

/* RING_SIZE */
#define JMD_RING_SIZE_LOG2_SHIFT 0
#define JMD_RING_SIZE_LOG2_MASK 0x0000000Fu

/* RING_PROD, RING_CONS */
#define JMD_RING_IDX_SHIFT 0
#define JMD_RING_IDX_MASK 0x0000FFFFu

/* AXI_LIMIT */
#define JMD_AXI_LIMIT_READS_SHIFT 0
#define JMD_AXI_LIMIT_READS_MASK 0x0000000Fu

/* CTX_CMD */
#define JMD_CTX_CMD_ENABLE 0x00000001u
#define JMD_CTX_CMD_DRAIN 0x00000002u
#define JMD_CTX_CMD_RESET 0x00000004u

/* CTX_STATE */
#define JMD_CTX_STATE_STATE_SHIFT 0
#define JMD_CTX_STATE_STATE_MASK 0x00000007u
#define JMD_CTX_STATE_EPOCH_SHIFT 8
#define JMD_CTX_STATE_EPOCH_MASK 0x00000F00u

#define JMD_STATE_DISABLED 0u
#define JMD_STATE_RUNNING 1u
#define JMD_STATE_DRAINING 2u
#define JMD_STATE_RESETTING 3u
#define JMD_STATE_FAULTED 4u

/* FAULT */
#define JMD_FAULT_AXI_ERR 0x00000001u
#define JMD_FAULT_DESC_ERR 0x00000002u
#define JMD_FAULT_RING_ERR 0x00000004u
#define JMD_FAULT_LEN_ERR 0x00000008u
#define JMD_FAULT_APRI_ERR 0x00000010u

/* EVENT and EVENT_EN */
#define JMD_EVENT_FAULT 0x00000001u
#define JMD_EVENT_RESET_DONE 0x00000002u
#define JMD_EVENT_DRAIN_DONE 0x00000004u
#define JMD_EVENT_CFG_ERR 0x00000008u
#define JMD_EVENT_CFG_BUSY 0x00000010u
#define JMD_EVENT_RSV_ERR 0x00000020u
#define JMD_EVENT_RATE_ERR 0x00000040u

/* STAT_CLR */
#define JMD_STAT_CLR_CLEAR 0x00000001u

/* Descriptor, 16 bytes little endian, as four 32-bit words */
#define JMD_DESC_BYTES 16u
#define JMD_DESC_ADDR_LO_WORD 0u
#define JMD_DESC_ADDR_HI_WORD 1u
#define JMD_DESC_ADDR_HI_MASK 0x000000FFu
#define JMD_DESC_LEN_WORD 2u
#define JMD_DESC_LEN_MASK 0x0000FFFFu
#define JMD_DESC_APRI_WORD 2u
#define JMD_DESC_APRI_MASK 0x00010000u

struct jmd_desc {
  uint32_t word[4];
};

/* Channel block: noise variance in beat 0, then H[i][j] at 16 + 4 (j Nr + i) */
#define JMD_CHAN_NV_OFFSET 0u
#define JMD_CHAN_H_OFFSET 16u
#define JMD_CHAN_BYTES(nr, nt) \
  ((JMD_CHAN_H_OFFSET + 4u * (uint32_t)(nr) * (uint32_t)(nt) + 15u) & ~15u)

/* A priori stream: beats of 16 LLRs, pages of 32 beats */
#define JMD_APR_LLRS_PER_BEAT 16u
#define JMD_APR_PAGE_BEATS 32u
#define JMD_APR_RSV_CREDITS 192u
#define JMD_APR_LLRS(len, nt, mod) \
  ((uint32_t)(len) * (uint32_t)(nt) * 2u * ((uint32_t)(mod) + 1u))
#define JMD_APR_BEATS(llrs) (((uint32_t)(llrs) + 15u) / 16u)

#endif
