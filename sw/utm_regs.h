/* ==========================================================================
 * utm_regs.h
 * Uglich-TMU registers, beats and events for software
 * ========================================================================== */

#ifndef UTM_REGS_H
#define UTM_REGS_H

#include <stdint.h>

/* --------------------------------------------------------------------------
 * Global registers (byte offsets)
 * -------------------------------------------------------------------------- */

#define UTM_ID                  0x0000u
#define UTM_GEOMETRY            0x0004u
#define UTM_CTRL                0x0008u
#define UTM_STATUS              0x000Cu
#define UTM_PRESCALE            0x0010u
#define UTM_NOW                 0x0014u  /* writable only while disabled, idle and no command in flight */
#define UTM_ROOT_DL             0x0018u
#define UTM_ROOT_SLOT           0x001Cu
#define UTM_LEAF_BASE_LO        0x0020u
#define UTM_LEAF_BASE_HI        0x0024u
#define UTM_WRR_WEIGHT          0x0028u
#define UTM_PREFETCH_LEAD       0x002Cu  /* cycles ahead of a deadline's tick */
#define UTM_FENCE_CLEAR         0x0030u  /* write-only, block number */
#define UTM_SWEEP_CTRL          0x0034u
#define UTM_SWEEP_STATUS        0x0038u
#define UTM_IRQ_STATUS          0x0040u  /* write 1 to clear */
#define UTM_IRQ_ENABLE          0x0044u
#define UTM_ERR_INFO            0x0050u
#define UTM_ERR_ADDR_LO         0x0054u
#define UTM_ERR_ADDR_HI         0x0058u
#define UTM_ERR_COUNT           0x005Cu  /* saturates at 0xFFFFFFFF */

#define UTM_ID_VALUE            0x544D5531u

/* --------------------------------------------------------------------------
 * Owner table
 * -------------------------------------------------------------------------- */

#define UTM_OWNER_BASE          0x1000u
#define UTM_OWNER_STRIDE        0x40u
#define UTM_OWNER_REG(owner, reg) (UTM_OWNER_BASE + (uint32_t)(owner) * UTM_OWNER_STRIDE + (reg))

#define UTM_OWNER_CTRL          0x00u
#define UTM_QUOTA               0x04u
#define UTM_RING_BASE_LO        0x08u
#define UTM_RING_BASE_HI        0x0Cu
#define UTM_RING_SIZE           0x10u
#define UTM_PROD_ADDR_LO        0x14u
#define UTM_PROD_ADDR_HI        0x18u
#define UTM_MODERATION          0x1Cu
#define UTM_PROD_INDEX          0x20u
#define UTM_CONS_INDEX          0x24u
#define UTM_COUNT               0x28u
#define UTM_RING_STATUS         0x2Cu
#define UTM_START_COUNT         0x30u
#define UTM_STOP_COUNT          0x34u
#define UTM_EXPIRE_COUNT        0x38u
#define UTM_ERROR_COUNT         0x3Cu

/* --------------------------------------------------------------------------
 * Fields
 * -------------------------------------------------------------------------- */

#define UTM_GEOMETRY_D_SHIFT             0
#define UTM_GEOMETRY_D_MASK              0x000000FFu
#define UTM_GEOMETRY_LEVELS_SHIFT        8
#define UTM_GEOMETRY_LEVELS_MASK         0x00000F00u
#define UTM_GEOMETRY_PORTS_SHIFT         12
#define UTM_GEOMETRY_PORTS_MASK          0x0000F000u
#define UTM_GEOMETRY_OWNERS_SHIFT        16
#define UTM_GEOMETRY_OWNERS_MASK         0x00FF0000u
#define UTM_GEOMETRY_CACHE_BLOCKS_SHIFT  24
#define UTM_GEOMETRY_CACHE_BLOCKS_MASK   0xFF000000u

#define UTM_CTRL_ENABLE                  0x00000001u
#define UTM_STATUS_INIT_DONE             0x00000001u

#define UTM_ROOT_SLOT_SLOT_MASK          0x000FFFFFu
#define UTM_ROOT_SLOT_VALID              0x80000000u

#define UTM_LEAF_BASE_LO_MASK            0xFFFFF000u
#define UTM_ADDR_HI_MASK                 0x000000FFu

#define UTM_WRR_WEIGHT_SHIFT(port)       (4u * (uint32_t)(port))
#define UTM_WRR_WEIGHT_MASK(port)        (0xFu << UTM_WRR_WEIGHT_SHIFT(port))

#define UTM_PREFETCH_LEAD_MASK           0x0000FFFFu

#define UTM_FENCE_CLEAR_BLOCK_MASK       0x0000FFFFu  /* bits at or above BLOCK_BITS are ignored */

#define UTM_SWEEP_CTRL_OWNER_MASK        0x0000003Fu
#define UTM_SWEEP_CTRL_FLUSH             0x00000100u
#define UTM_SWEEP_CTRL_REBUILD           0x00000200u
#define UTM_SWEEP_STATUS_BUSY            0x00000001u
#define UTM_SWEEP_STATUS_KEPT_SHIFT      8
#define UTM_SWEEP_STATUS_KEPT_MASK       0xFFFFFF00u

#define UTM_IRQ_MEMORY_ERROR             0x00000001u

#define UTM_ERR_INFO_KIND_MASK           0x0000000Fu
#define UTM_ERR_INFO_OWNER_SHIFT         8
#define UTM_ERR_INFO_OWNER_MASK          0x00003F00u
#define UTM_ERR_INFO_OWNER_KNOWN         0x00010000u
#define UTM_ERR_INFO_VALID               0x80000000u
#define UTM_ERR_KIND_FILL                1u
#define UTM_ERR_KIND_WRITEBACK           2u
#define UTM_ERR_KIND_EVENT               3u
#define UTM_ERR_KIND_PROD_INDEX          4u

#define UTM_OWNER_CTRL_ENABLE            0x00000001u
#define UTM_OWNER_CTRL_PORTS_SHIFT       8
#define UTM_OWNER_CTRL_PORTS_MASK        0x0000FF00u
#define UTM_QUOTA_MASK                   0x001FFFFFu
#define UTM_RING_BASE_LO_MASK            0xFFFFFFF0u
#define UTM_RING_SIZE_MASK               0x0000001Fu
#define UTM_RING_SIZE_MIN                4u
#define UTM_RING_SIZE_MAX                20u
#define UTM_PROD_ADDR_LO_MASK            0xFFFFFFFCu
#define UTM_MODERATION_COUNT_MASK        0x000000FFu
#define UTM_MODERATION_TICKS_SHIFT       16
#define UTM_MODERATION_TICKS_MASK        0xFFFF0000u
#define UTM_RING_INDEX_MASK              0x001FFFFFu  /* PROD_INDEX, CONS_INDEX */
#define UTM_COUNT_MASK                   0x001FFFFFu
#define UTM_RING_STATUS_FAILED           0x00000001u
#define UTM_SWEEP_CTRL_MASK              0x0000033Fu

/* --------------------------------------------------------------------------
 * Reset values other than zero
 * -------------------------------------------------------------------------- */

#define UTM_PRESCALE_RESET               0x00000001u
#define UTM_WRR_WEIGHT_RESET             0x11111111u  /* fields of ports at or beyond PORTS read 0 */
#define UTM_PREFETCH_LEAD_RESET          0x00000140u
#define UTM_OWNER_CTRL_RESET             0x0000FF00u
#define UTM_RING_SIZE_RESET              0x00000004u

/* --------------------------------------------------------------------------
 * Commands and responses
 * -------------------------------------------------------------------------- */

#define UTM_OP_START             0x01u
#define UTM_OP_STOP              0x02u
#define UTM_OP_RESTART           0x03u

#define UTM_ST_OK                0x00u
#define UTM_ST_BAD_OPCODE        0x01u
#define UTM_ST_BAD_OWNER         0x02u
#define UTM_ST_BAD_HANDLE        0x03u
#define UTM_ST_HORIZON           0x04u
#define UTM_ST_QUOTA             0x05u
#define UTM_ST_STALE             0x06u
#define UTM_ST_NOT_OWNER         0x07u
#define UTM_ST_FULL              0x08u
#define UTM_ST_FENCED            0x09u

#define UTM_HANDLE_SLOT_MASK     0x000FFFFFu
#define UTM_HANDLE_GEN_SHIFT     20
#define UTM_HANDLE_GEN_MASK      0xFFF00000u
#define UTM_DURATION_MAX         0x7FFFFFFFu

/* word0: opcode [7:0], owner [15:8], cookie [31:16] */
#define UTM_CMD_OPCODE_MASK      0x000000FFu
#define UTM_CMD_OWNER_SHIFT      8
#define UTM_CMD_OWNER_MASK       0x0000FF00u
#define UTM_CMD_COOKIE_SHIFT     16
#define UTM_CMD_COOKIE_MASK      0xFFFF0000u
#define UTM_CMD_TAG_MASK         0x00000FFFu

struct utm_cmd {
  uint32_t word0;
  uint32_t handle;
  uint32_t duration;
  uint32_t tag;
};

/* word0: status [7:0], reserved [15:8], cookie [31:16] */
#define UTM_RSP_STATUS_MASK      0x000000FFu
#define UTM_RSP_COOKIE_SHIFT     16
#define UTM_RSP_COOKIE_MASK      0xFFFF0000u

struct utm_rsp {
  uint32_t word0;
  uint32_t handle;
};

static inline uint32_t utm_cmd_word0(uint32_t opcode, uint32_t owner, uint32_t cookie)
{
  return (opcode & UTM_CMD_OPCODE_MASK) | ((owner << UTM_CMD_OWNER_SHIFT) & UTM_CMD_OWNER_MASK) |
         ((cookie << UTM_CMD_COOKIE_SHIFT) & UTM_CMD_COOKIE_MASK);
}

/* --------------------------------------------------------------------------
 * Events
 * -------------------------------------------------------------------------- */

#define UTM_EV_EXPIRED           0x01u
#define UTM_EV_LOST              0x02u

/* word3: status [7:0], owner [15:8], tag [27:16] */
#define UTM_EV_STATUS_MASK       0x000000FFu
#define UTM_EV_OWNER_SHIFT       8
#define UTM_EV_OWNER_MASK        0x0000FF00u
#define UTM_EV_TAG_SHIFT         16
#define UTM_EV_TAG_MASK          0x0FFF0000u

struct utm_event {
  uint32_t handle;
  uint32_t deadline;
  uint32_t fire_tick;
  uint32_t info;
};

#define UTM_EVENT_BYTES          16u

#ifdef __cplusplus
#define UTM_STATIC_ASSERT static_assert
#else
#define UTM_STATIC_ASSERT _Static_assert
#endif

UTM_STATIC_ASSERT(sizeof(struct utm_cmd) == 16, "command beat is 16 bytes");
UTM_STATIC_ASSERT(sizeof(struct utm_rsp) == 8, "response beat is 8 bytes");
UTM_STATIC_ASSERT(sizeof(struct utm_event) == UTM_EVENT_BYTES, "event is 16 bytes");

#endif /* UTM_REGS_H */
