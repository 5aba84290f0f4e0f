#ifndef CHD_REGS_H
#define CHD_REGS_H

#include <stdint.h>

/* register byte offsets */
#define CHD_REG_ID              0x000u
#define CHD_REG_BUILD           0x004u
#define CHD_REG_CONTROL         0x008u
#define CHD_REG_STATUS          0x00Cu
#define CHD_REG_IRQ_STATUS      0x010u
#define CHD_REG_IRQ_ENABLE      0x014u
#define CHD_REG_RING_BASE       0x020u
#define CHD_REG_RING_SIZE       0x024u
#define CHD_REG_RING_HEAD       0x028u
#define CHD_REG_RING_TAIL       0x02Cu
#define CHD_REG_PASS_BASE0      0x030u
#define CHD_REG_PASS_BASE1      0x034u
#define CHD_REG_BIN_WIN_BASE    0x038u
#define CHD_REG_BIN_WIN_LIMIT   0x03Cu
#define CHD_REG_RT_WIN_BASE     0x040u
#define CHD_REG_RT_WIN_LIMIT    0x044u
#define CHD_REG_CONTEXT         0x048u
#define CHD_REG_FRAME_COUNT     0x04Cu
#define CHD_REG_WATCHDOG        0x050u
#define CHD_REG_FAULT_STATUS    0x060u
#define CHD_REG_FAULT_CODE      0x064u
#define CHD_REG_FAULT_CONTEXT   0x068u
#define CHD_REG_FAULT_PRIM      0x06Cu
#define CHD_REG_FAULT_ADDR      0x070u
#define CHD_REG_FAULT_POP       0x074u
#define CHD_REG_CNT_PRIMS       0x080u
#define CHD_REG_CNT_NAN         0x084u
#define CHD_REG_CNT_CULLED      0x088u
#define CHD_REG_CNT_CLIPPED     0x08Cu
#define CHD_REG_CNT_ZERO_AREA   0x090u
#define CHD_REG_CNT_FACE        0x094u
#define CHD_REG_CNT_OFF_TARGET  0x098u
#define CHD_REG_CNT_PASSES      0x09Cu

#define CHD_ID_VALUE            0x43484454u

/* CONTROL */
#define CHD_CONTROL_ENABLE      (1u << 0)
#define CHD_CONTROL_FAULT_CLEAR (1u << 1)

/* STATUS */
#define CHD_STATUS_BUSY         (1u << 0)
#define CHD_STATUS_IDLE         (1u << 1)
#define CHD_STATUS_FAULT        (1u << 2)
#define CHD_STATUS_ERROR        (1u << 3)
#define CHD_STATUS_DRAINING     (1u << 4)

/* IRQ_STATUS and IRQ_ENABLE */
#define CHD_IRQ_FRAME_DONE      (1u << 0)
#define CHD_IRQ_FAULT           (1u << 1)
#define CHD_IRQ_RING_EMPTY      (1u << 2)

/* BUILD */
#define CHD_BUILD_TILE_SIZE(v)        ((v) & 0xFFu)
#define CHD_BUILD_PASS_PRIMS(v)       (512u << (((v) >> 8) & 0xFu))
#define CHD_BUILD_SAMPLES(v)          (((v) >> 12) & 0xFu)
#define CHD_BUILD_QUADS_PER_CLOCK(v)  (((v) >> 16) & 0xFu)

/* FAULT_STATUS and the oldest fault record */
#define CHD_FAULT_HELD(v)       ((v) & 0xFu)
#define CHD_FAULT_LOST(v)       (((v) >> 8) & 0xFFu)
#define CHD_FAULT_CODE(v)       ((v) & 0xFFu)
#define CHD_FAULT_PASS(v)       (((v) >> 8) & 0xFFu)
#define CHD_FAULT_NO_PRIM       0xFFFFu

/* low address bits the registers drop; RING_HEAD takes a write only with
   CONTROL.enable clear */
#define CHD_RING_BASE_MASK      0xFFFFFFE0u
#define CHD_RING_SIZE_MASK      0x01FFFFE0u
#define CHD_RING_OFFSET_MASK    0x00FFFFFCu
#define CHD_PASS_BASE_MASK      0xFFFFF000u

/* fault codes */
#define CHD_FAULT_ILLEGAL_OPCODE  1u
#define CHD_FAULT_PAST_TAIL       2u
#define CHD_FAULT_STATE_RANGE     3u
#define CHD_FAULT_STREAM_FRAMING  4u
#define CHD_FAULT_BIN_WINDOW      5u
#define CHD_FAULT_RT_WINDOW       6u
#define CHD_FAULT_FE_BUS          7u
#define CHD_FAULT_BE_BUS          8u
#define CHD_FAULT_SHADER_TAG      9u
#define CHD_FAULT_WATCHDOG        10u
#define CHD_FAULT_SHADER_TIMEOUT  11u

/* command packets */
#define CHD_OP_NOP              0x00u
#define CHD_OP_SET_STATE        0x01u
#define CHD_OP_DRAW             0x02u
#define CHD_OP_END_FRAME        0x03u

#define CHD_PKT_NOP(dwords)             (CHD_OP_NOP | ((uint32_t)(dwords) << 8))
#define CHD_PKT_SET_STATE(first, count) \
  (CHD_OP_SET_STATE | ((uint32_t)(first) << 8) | ((uint32_t)(count) << 16))
#define CHD_PKT_DRAW(topology)          (CHD_OP_DRAW | ((uint32_t)(topology) << 8))
#define CHD_PKT_END_FRAME               CHD_OP_END_FRAME

/* draw topologies */
#define CHD_TOPO_TRI_LIST       0u
#define CHD_TOPO_TRI_STRIP      1u
#define CHD_TOPO_TRI_FAN        2u
#define CHD_TOPO_POINT_LIST     3u
#define CHD_TOPO_LINE_LIST      4u
#define CHD_TOPO_LINE_STRIP     5u

/* state words */
#define CHD_SW_RASTER           0u
#define CHD_SW_DEPTH            1u
#define CHD_SW_STENCIL          2u
#define CHD_SW_STENCIL_OPS      3u
#define CHD_SW_BLEND            4u
#define CHD_SW_BLEND_CONST_RG   5u
#define CHD_SW_BLEND_CONST_BA   6u
#define CHD_SW_POINT_SIZE       7u
#define CHD_SW_VP_SCALE_X       8u
#define CHD_SW_VP_OFFSET_X      9u
#define CHD_SW_VP_SCALE_Y       10u
#define CHD_SW_VP_OFFSET_Y      11u
#define CHD_SW_RT_SIZE          12u
#define CHD_SW_RT_FORMAT        13u
#define CHD_SW_RT_COLOR_BASE    14u
#define CHD_SW_RT_COLOR_PITCH   15u
#define CHD_SW_RT_DEPTH_BASE    16u
#define CHD_SW_SCRATCH_COLOR_BASE 17u
#define CHD_SW_SCRATCH_DEPTH_BASE 18u
#define CHD_SW_CLEAR_COLOR_RG   19u
#define CHD_SW_CLEAR_COLOR_BA   20u
#define CHD_SW_CLEAR_DEPTH      21u
#define CHD_STATE_WORDS         22u

/* every state word resets to zero, also at a fault clear, except POINT_SIZE */
#define CHD_POINT_SIZE_RESET    0x00000100u

/* RASTER */
#define CHD_RASTER(cull, front_negative) \
  (((uint32_t)(cull) & 3u) | ((uint32_t)(front_negative) << 2))
#define CHD_CULL_NONE           0u
#define CHD_CULL_FRONT          1u
#define CHD_CULL_BACK           2u

/* DEPTH */
#define CHD_DEPTH(func, test, write, discard, shader_depth) \
  (((uint32_t)(func) & 7u) | ((uint32_t)(test) << 3) | ((uint32_t)(write) << 4) | \
   ((uint32_t)(discard) << 5) | ((uint32_t)(shader_depth) << 6))

/* STENCIL and STENCIL_OPS */
#define CHD_STENCIL(enable, func, ref, read_mask, write_mask) \
  ((uint32_t)(enable) | (((uint32_t)(func) & 7u) << 1) | (((uint32_t)(ref) & 0xFFu) << 4) | \
   (((uint32_t)(read_mask) & 0xFFu) << 12) | (((uint32_t)(write_mask) & 0xFFu) << 20))
#define CHD_STENCIL_OPS(fail, depth_fail, depth_pass) \
  (((uint32_t)(fail) & 7u) | (((uint32_t)(depth_fail) & 7u) << 3) | \
   (((uint32_t)(depth_pass) & 7u) << 6))

/* compare functions */
#define CHD_CMP_NEVER           0u
#define CHD_CMP_LESS            1u
#define CHD_CMP_EQUAL           2u
#define CHD_CMP_LEQUAL          3u
#define CHD_CMP_GREATER         4u
#define CHD_CMP_NOTEQUAL        5u
#define CHD_CMP_GEQUAL          6u
#define CHD_CMP_ALWAYS          7u

/* stencil operations */
#define CHD_SOP_KEEP            0u
#define CHD_SOP_ZERO            1u
#define CHD_SOP_REPLACE         2u
#define CHD_SOP_INCR_SAT        3u
#define CHD_SOP_DECR_SAT        4u
#define CHD_SOP_INVERT          5u
#define CHD_SOP_INCR_WRAP       6u
#define CHD_SOP_DECR_WRAP       7u

/* BLEND */
#define CHD_BLEND(enable, color_eq, alpha_eq, src_color, dst_color, src_alpha, dst_alpha, mask) \
  ((uint32_t)(enable) | (((uint32_t)(color_eq) & 7u) << 1) | (((uint32_t)(alpha_eq) & 7u) << 4) | \
   (((uint32_t)(src_color) & 15u) << 7) | (((uint32_t)(dst_color) & 15u) << 11) | \
   (((uint32_t)(src_alpha) & 15u) << 15) | (((uint32_t)(dst_alpha) & 15u) << 19) | \
   (((uint32_t)(mask) & 15u) << 23))

/* blend equations */
#define CHD_BEQ_ADD             0u
#define CHD_BEQ_SUBTRACT        1u
#define CHD_BEQ_REV_SUBTRACT    2u
#define CHD_BEQ_MIN             3u
#define CHD_BEQ_MAX             4u

/* blend factors */
#define CHD_BF_ZERO                     0u
#define CHD_BF_ONE                      1u
#define CHD_BF_SRC_COLOR                2u
#define CHD_BF_ONE_MINUS_SRC_COLOR      3u
#define CHD_BF_DST_COLOR                4u
#define CHD_BF_ONE_MINUS_DST_COLOR      5u
#define CHD_BF_SRC_ALPHA                6u
#define CHD_BF_ONE_MINUS_SRC_ALPHA      7u
#define CHD_BF_DST_ALPHA                8u
#define CHD_BF_ONE_MINUS_DST_ALPHA      9u
#define CHD_BF_CONSTANT_COLOR           10u
#define CHD_BF_ONE_MINUS_CONSTANT_COLOR 11u
#define CHD_BF_CONSTANT_ALPHA           12u
#define CHD_BF_ONE_MINUS_CONSTANT_ALPHA 13u
#define CHD_BF_SRC_ALPHA_SATURATE       14u

/* render target */
#define CHD_RT_SIZE(width, height) \
  ((((uint32_t)(width) - 1u) & 0x7FFu) | ((((uint32_t)(height) - 1u) & 0x7FFu) << 16))
#define CHD_RT_FORMAT(format, depth_store) \
  (((uint32_t)(format) & 3u) | ((uint32_t)(depth_store) << 2))
#define CHD_FMT_RGBA8           0u
#define CHD_FMT_RGB565          1u
#define CHD_FMT_RGBA16F         2u
#define CHD_CLEAR_DEPTH(depth, stencil) \
  (((uint32_t)(depth) & 0xFFFFFFu) | ((uint32_t)(stencil) << 24))

#endif
