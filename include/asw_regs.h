/* Anandpur-ASW register map and descriptor layout */
#ifndef ASW_REGS_H
#define ASW_REGS_H

#include <stdint.h>

/* Field helpers: a mask is given in place, at its shift */
#define ASW_FIELD_GET(value, name) (((value) & name##_MASK) >> name##_SHIFT)
#define ASW_FIELD_SET(name, field) (((uint32_t)(field) << name##_SHIFT) & name##_MASK)

/* Global registers */
#define ASW_ID                          0x000u
#define ASW_ID_VALUE                    0x41530100u

#define ASW_CONFIG                      0x004u
#define ASW_CONFIG_VARIANT_SHIFT        0u
#define ASW_CONFIG_VARIANT_MASK         0x00000001u
#define ASW_CONFIG_CONTEXTS_SHIFT       8u
#define ASW_CONFIG_CONTEXTS_MASK        0x00000F00u
#define ASW_VARIANT_FLOW                0u
#define ASW_VARIANT_MV                  1u

#define ASW_CONTROL                     0x008u
#define ASW_CONTROL_ENABLE              0x00000001u

#define ASW_STATUS                      0x00Cu
#define ASW_STATUS_IDLE                 0x00000001u

#define ASW_IRQ_STATUS                  0x010u
#define ASW_IRQ_ENABLE                  0x014u
#define ASW_IRQ_CONTEXT(c)              (1u << (c))
#define ASW_IRQ_CONTEXTS_MASK           0x000000FFu
#define ASW_IRQ_STREAM_WATCHDOG         0x00000100u
#define ASW_IRQ_AXI_PROTOCOL            0x00000200u

#define ASW_BE_CAP                      0x018u
#define ASW_BE_CAP_READ_SHIFT           0u
#define ASW_BE_CAP_READ_MASK            0x0000003Fu
#define ASW_BE_CAP_WRITE_SHIFT          16u
#define ASW_BE_CAP_WRITE_MASK           0x001F0000u

#define ASW_DRR_QUANTUM                 0x01Cu
#define ASW_DRR_QUANTUM_MASK            0x00FFFFFFu

#define ASW_STREAM_WATCHDOG             0x020u

#define ASW_FLOW_QUANTUM                0x024u
#define ASW_FLOW_QUANTUM_MASK           0x00FFFFFFu

/* Context blocks, c from 0 to 7 */
#define ASW_NUM_CONTEXTS                8u
#define ASW_CTX_BASE(c)                 (0x100u * ((uint32_t)(c) + 1u))
#define ASW_CTX_REG(c, offset)          (ASW_CTX_BASE(c) + (offset))

#define ASW_CTX_RING_BASE_LO            0x00u
#define ASW_CTX_RING_BASE_HI            0x04u
#define ASW_CTX_RING_SIZE               0x08u
#define ASW_CTX_RING_SIZE_MIN           1u
#define ASW_CTX_RING_SIZE_MAX           12u
#define ASW_CTX_RING_HEAD               0x0Cu
#define ASW_CTX_RING_TAIL               0x10u
#define ASW_CTX_RING_INDEX_MASK         0x00000FFFu

#define ASW_CTX_CONTROL                 0x14u
#define ASW_CTX_CONTROL_ENABLE          0x00000001u
#define ASW_CTX_CONTROL_ABORT           0x00000002u
#define ASW_CTX_CONTROL_RESET           0x00000004u
#define ASW_CTX_CONTROL_COMMIT          0x00000008u

#define ASW_CTX_STATUS                  0x18u
#define ASW_CTX_STATUS_STATE_SHIFT      0u
#define ASW_CTX_STATUS_STATE_MASK       0x00000003u
#define ASW_CTX_STATUS_COMMIT_PENDING   0x00000010u
#define ASW_CTX_STATUS_BUSY             0x00000100u
#define ASW_CTX_STATE_IDLE              0u
#define ASW_CTX_STATE_RUN               1u
#define ASW_CTX_STATE_STOPPING          2u
#define ASW_CTX_STATE_STOPPED           3u
/* Longest time a commit stays pending, in clocks */
#define ASW_CTX_COMMIT_WAIT_CYCLES      1024u

#define ASW_CTX_EVENT                   0x1Cu
#define ASW_CTX_EVENT_ENABLE            0x20u
#define ASW_EVENT_FENCE                 0x00000001u
#define ASW_EVENT_FAULT                 0x00000002u
#define ASW_EVENT_STOPPED               0x00000004u
#define ASW_EVENT_MISS                  0x00000008u

#define ASW_CTX_FENCE                   0x24u
#define ASW_CTX_FENCE_ADDR_LO           0x28u
#define ASW_CTX_FENCE_ADDR_HI           0x2Cu

#define ASW_CTX_FAULT_CAUSE             0x30u
#define ASW_CTX_FAULT_ADDR_LO           0x34u
#define ASW_CTX_FAULT_ADDR_HI           0x38u
#define ASW_FAULT_NONE                  0u
#define ASW_FAULT_WINDOW_RD             1u
#define ASW_FAULT_WINDOW_WR             2u
#define ASW_FAULT_RESP_RD               3u
#define ASW_FAULT_RESP_WR               4u
#define ASW_FAULT_DESC_TYPE             5u
#define ASW_FAULT_DESC_ALIGN            6u
#define ASW_FAULT_DESC_SIZE             7u

#define ASW_CTX_MISS_COUNT              0x3Cu

/* Shadowed registers, copied to the active set by COMMIT */
#define ASW_CTX_CLASS                   0x40u
#define ASW_CTX_CLASS_DEADLINE          0x00000001u
#define ASW_CTX_CLASS_BUCKET_ENABLE     0x00000002u

#define ASW_CTX_WEIGHT                  0x44u
#define ASW_CTX_WEIGHT_MASK             0x000000FFu

#define ASW_CTX_QUOTA                   0x48u
#define ASW_CTX_QUOTA_READ_SHIFT        0u
#define ASW_CTX_QUOTA_READ_MASK         0x0000003Fu
#define ASW_CTX_QUOTA_WRITE_SHIFT       16u
#define ASW_CTX_QUOTA_WRITE_MASK        0x001F0000u

#define ASW_CTX_BUCKET_RATE             0x4Cu
#define ASW_CTX_BUCKET_RATE_MASK        0x0000FFFFu
#define ASW_CTX_BUCKET_DEPTH            0x50u
#define ASW_CTX_BUCKET_DEPTH_MASK       0x00FFFFFFu

#define ASW_CTX_SAVE_BASE_LO            0x54u
#define ASW_CTX_SAVE_BASE_HI            0x58u
#define ASW_CTX_FLOW_THRESHOLD          0x5Cu
#define ASW_CTX_FLOW_THRESHOLD_MASK     0x0000FFFFu

#define ASW_NUM_WINDOWS                 4u
#define ASW_CTX_WINDOW_BASE_LO(w)       (0x60u + 16u * (uint32_t)(w))
#define ASW_CTX_WINDOW_BASE_HI(w)       (0x64u + 16u * (uint32_t)(w))
#define ASW_CTX_WINDOW_LIMIT_LO(w)      (0x68u + 16u * (uint32_t)(w))
#define ASW_CTX_WINDOW_LIMIT_HI(w)      (0x6Cu + 16u * (uint32_t)(w))
#define ASW_WINDOW_READ_ENABLE          0x00010000u
#define ASW_WINDOW_WRITE_ENABLE         0x00020000u

#define ASW_CTX_HOMOGRAPHY(i)           (0xA0u + 4u * (uint32_t)(i))
#define ASW_HOMOGRAPHY_ONE              0x10000000u

/* Parallax counters: read-only, wrapping, not shadowed */
#define ASW_CTX_PARALLAX_SATURATED      0xC4u
#define ASW_CTX_PARALLAX_NEAR           0xC8u

/* Address registers hold bits 31:8 (or 31:2 for the fence) and bits 39:32 */
#define ASW_ADDR_LO(addr)               ((uint32_t)(addr))
#define ASW_ADDR_HI(addr)               ((uint32_t)((uint64_t)(addr) >> 32) & 0xFFu)

/* Descriptors: 32 little-endian words, 128 bytes */
#define ASW_DESC_BYTES                  128u
#define ASW_DESC_WORDS                  32u

#define ASW_DESC_CONTROL                0u
#define ASW_DESC_TYPE_SHIFT             0u
#define ASW_DESC_TYPE_MASK              0x0000000Fu
#define ASW_DESC_WAIT                   0x00000010u
#define ASW_DESC_SIGNAL                 0x00000020u
#define ASW_DESC_IRQ                    0x00000040u
#define ASW_JOB_PYRAMID                 1u
#define ASW_JOB_FLOW                    2u
#define ASW_JOB_SCATTER                 3u
#define ASW_JOB_WARP                    4u
#define ASW_JOB_DEPTH                   5u

#define ASW_DESC_WAIT_VALUE             1u
#define ASW_DESC_DEADLINE_LO            2u
#define ASW_DESC_DEADLINE_HI            3u
#define ASW_DESC_STRIP_INTERVAL         4u

/* Word 8 of warp, pyramid, flow and depth jobs */
#define ASW_DESC_SIZE                   8u
#define ASW_DESC_WIDTH_SHIFT            0u
#define ASW_DESC_WIDTH_MASK             0x00000FFFu
#define ASW_DESC_HEIGHT_SHIFT           16u
#define ASW_DESC_HEIGHT_MASK            0x0FFF0000u

/* Word 9 */
#define ASW_DESC_MODE                   9u
#define ASW_DESC_FORMAT_RGB10A2         0x00000001u
#define ASW_DESC_WARP_ZERO_FIELD        0x00000002u
#define ASW_DESC_WARP_STREAM            0x00000004u
#define ASW_DESC_WARP_CHANNEL_SHIFT     4u
#define ASW_DESC_WARP_CHANNEL_MASK      0x00000030u
#define ASW_DESC_WARP_STRIP_ROWS_SHIFT  8u
#define ASW_DESC_WARP_STRIP_ROWS_MASK   0x00007F00u
#define ASW_DESC_LEVEL_SHIFT            4u
#define ASW_DESC_LEVEL_MASK             0x00000030u

/* Warp surfaces */
#define ASW_DESC_WARP_SRC_LO            10u
#define ASW_DESC_WARP_SRC_HI            11u
#define ASW_DESC_WARP_SRC_PITCH         12u
#define ASW_DESC_WARP_FIELD_LO          13u
#define ASW_DESC_WARP_FIELD_HI          14u
#define ASW_DESC_WARP_FIELD_PITCH       15u
#define ASW_DESC_WARP_OUT_LO            16u
#define ASW_DESC_WARP_OUT_HI            17u
#define ASW_DESC_WARP_OUT_PITCH         18u

/* Scatter job */
#define ASW_DESC_SCAT_BLOCKS_WIDE_SHIFT 0u
#define ASW_DESC_SCAT_BLOCKS_WIDE_MASK  0x000001FFu
#define ASW_DESC_SCAT_BLOCKS_HIGH_SHIFT 16u
#define ASW_DESC_SCAT_BLOCKS_HIGH_MASK  0x01FF0000u
#define ASW_DESC_SCAT_PHASE_SHIFT       0u
#define ASW_DESC_SCAT_PHASE_MASK        0x000003FFu
#define ASW_DESC_SCAT_DEPTH_ENABLE      0x00010000u
#define ASW_DESC_SCAT_PARALLAX_ENABLE   0x00020000u
#define ASW_DESC_SCAT_MOTION_ENABLE     0x00040000u
#define ASW_DESC_SCAT_SRC_LO            10u
#define ASW_DESC_SCAT_SRC_HI            11u
#define ASW_DESC_SCAT_SRC_PITCH         12u
#define ASW_DESC_SCAT_DEPTH_LO          13u
#define ASW_DESC_SCAT_DEPTH_HI          14u
#define ASW_DESC_SCAT_DEPTH_PITCH       15u
#define ASW_DESC_SCAT_DST_LO            16u
#define ASW_DESC_SCAT_DST_HI            17u
#define ASW_DESC_SCAT_DST_PITCH         18u

/* Scatter parallax words: translation in 1/16 mm, f and centre in 1/16 pixel */
#define ASW_DESC_SCAT_TXY               19u
#define ASW_DESC_SCAT_TX_SHIFT          0u
#define ASW_DESC_SCAT_TX_MASK           0x0000FFFFu
#define ASW_DESC_SCAT_TY_SHIFT          16u
#define ASW_DESC_SCAT_TY_MASK           0xFFFF0000u
#define ASW_DESC_SCAT_TZ                20u
#define ASW_DESC_SCAT_TZ_SHIFT          0u
#define ASW_DESC_SCAT_TZ_MASK           0x0000FFFFu
#define ASW_DESC_SCAT_FOCAL             21u
#define ASW_DESC_SCAT_FOCAL_SHIFT       0u
#define ASW_DESC_SCAT_FOCAL_MASK        0x0000FFFFu
#define ASW_DESC_SCAT_CENTRE            22u
#define ASW_DESC_SCAT_CX_SHIFT          0u
#define ASW_DESC_SCAT_CX_MASK           0x0000FFFFu
#define ASW_DESC_SCAT_CY_SHIFT          16u
#define ASW_DESC_SCAT_CY_MASK           0xFFFF0000u

/* Pyramid job */
#define ASW_DESC_PYR_SRC_LO             10u
#define ASW_DESC_PYR_SRC_HI             11u
#define ASW_DESC_PYR_SRC_PITCH          12u
#define ASW_DESC_PYR_BASE_LO            13u
#define ASW_DESC_PYR_BASE_HI            14u

/* Flow job */
#define ASW_DESC_FLOW_NEW_LO            10u
#define ASW_DESC_FLOW_NEW_HI            11u
#define ASW_DESC_FLOW_OLD_LO            12u
#define ASW_DESC_FLOW_OLD_HI            13u
#define ASW_DESC_FLOW_SCRATCH_LO        14u
#define ASW_DESC_FLOW_SCRATCH_HI        15u
#define ASW_DESC_FLOW_FIELD_LO          16u
#define ASW_DESC_FLOW_FIELD_HI          17u
#define ASW_DESC_FLOW_FIELD_PITCH       18u

/* Depth job */
#define ASW_DESC_DEPTH_FORMAT_D32F      0x00000001u
#define ASW_DESC_DEPTH_REVERSED         0x00000002u
#define ASW_DESC_DEPTH_SRC_LO           10u
#define ASW_DESC_DEPTH_SRC_HI           11u
#define ASW_DESC_DEPTH_SRC_PITCH        12u
#define ASW_DESC_DEPTH_DST_LO           13u
#define ASW_DESC_DEPTH_DST_HI           14u
#define ASW_DESC_DEPTH_DST_PITCH        15u
#define ASW_DESC_DEPTH_A                16u
#define ASW_DESC_DEPTH_B                17u
#define ASW_DESC_DEPTH_PROJ             18u
#define ASW_DESC_DEPTH_PROJ_MINUS       0x00000001u

/* Block depth code: unsigned float of millimetres */
#define ASW_DEPTH_CODE_EXP_SHIFT        11u
#define ASW_DEPTH_CODE_EXP_MASK         0x0000F800u
#define ASW_DEPTH_CODE_MANT_SHIFT       0u
#define ASW_DEPTH_CODE_MANT_MASK        0x000007FFu
#define ASW_DEPTH_CODE_MAX              0xFFFEu
#define ASW_DEPTH_CODE_FAR              0xFFFFu

/* Surface bases and pitches are multiples of 256 */
#define ASW_SURFACE_ALIGN               256u

#endif /* ASW_REGS_H */
