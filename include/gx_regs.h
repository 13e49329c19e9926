/* Guadix-NoC APB register offsets and fields (masks are in place) */
#ifndef GX_REGS_H
#define GX_REGS_H

/* Build identification */
#define GX_BUILD_ID                       0x000u
#define GX_BUILD_ID_VALUE                 0x47584E43u

#define GX_BUILD_VERSION                  0x004u
#define GX_BUILD_VERSION_MINOR_SHIFT      0
#define GX_BUILD_VERSION_MINOR_MASK       0x000000FFu
#define GX_BUILD_VERSION_MAJOR_SHIFT      8
#define GX_BUILD_VERSION_MAJOR_MASK       0x0000FF00u
#define GX_BUILD_VERSION_VALUE            0x00000100u

#define GX_BUILD_MESH                     0x008u
#define GX_BUILD_MESH_MESH_X_SHIFT        0
#define GX_BUILD_MESH_MESH_X_MASK         0x0000000Fu
#define GX_BUILD_MESH_MESH_Y_SHIFT        4
#define GX_BUILD_MESH_MESH_Y_MASK         0x000000F0u
#define GX_BUILD_MESH_VC_DEPTH_SHIFT      8
#define GX_BUILD_MESH_VC_DEPTH_MASK       0x00000F00u
#define GX_BUILD_MESH_LINK_STAGES_SHIFT   12
#define GX_BUILD_MESH_LINK_STAGES_MASK    0x00003000u
#define GX_BUILD_MESH_FLIT_WIDTH_SHIFT    16
#define GX_BUILD_MESH_FLIT_WIDTH_MASK     0xFFFF0000u

#define GX_BUILD_SIZES                    0x00Cu
#define GX_BUILD_SIZES_REGIONS_SHIFT      0
#define GX_BUILD_SIZES_REGIONS_MASK       0x000000FFu
#define GX_BUILD_SIZES_RET_ID_SHARE_SHIFT 8
#define GX_BUILD_SIZES_RET_ID_SHARE_MASK  0x0000FF00u
#define GX_BUILD_SIZES_IDS_SHIFT          16
#define GX_BUILD_SIZES_IDS_MASK           0x00FF0000u
#define GX_BUILD_SIZES_ID_WIDTH_SHIFT     24
#define GX_BUILD_SIZES_ID_WIDTH_MASK      0xFF000000u

#define GX_BUILD_BUFFERS                  0x010u
#define GX_BUILD_BUFFERS_ROB_SLOTS_SHIFT  0
#define GX_BUILD_BUFFERS_ROB_SLOTS_MASK   0x0000FFFFu
#define GX_BUILD_BUFFERS_RESP_SLOTS_SHIFT 16
#define GX_BUILD_BUFFERS_RESP_SLOTS_MASK  0xFFFF0000u

#define GX_BUILD_INIT_WIDTH               0x014u
#define GX_BUILD_TGT_WIDTH                0x018u
#define GX_BUILD_WIDTH_SHIFT(n)           (2u * (n))
#define GX_BUILD_WIDTH_MASK(n)            (0x3u << (2u * (n)))
#define GX_WIDTH_64                       0u
#define GX_WIDTH_128                      1u
#define GX_WIDTH_256                      2u
#define GX_WIDTH_512                      3u

#define GX_BUILD_ASYNC                    0x01Cu
#define GX_BUILD_ASYNC_INIT_SHIFT         0
#define GX_BUILD_ASYNC_INIT_MASK          0x0000FFFFu
#define GX_BUILD_ASYNC_TGT_SHIFT          16
#define GX_BUILD_ASYNC_TGT_MASK           0xFFFF0000u

/* Interrupts */
#define GX_IRQ_STATUS                     0x020u
#define GX_IRQ_ENABLE                     0x024u
#define GX_IRQ_DECODE_SHIFT               0
#define GX_IRQ_DECODE_MASK                0x00000001u
#define GX_IRQ_SUB_SHIFT                  1
#define GX_IRQ_SUB_MASK                   0x00000002u
#define GX_IRQ_PROTO_SHIFT                2
#define GX_IRQ_PROTO_MASK                 0x00000004u

/* Error log */
#define GX_ERR_INFO                       0x030u
#define GX_ERR_INFO_NODE_SHIFT            0
#define GX_ERR_INFO_NODE_MASK             0x0000000Fu
#define GX_ERR_INFO_WRITE_SHIFT           4
#define GX_ERR_INFO_WRITE_MASK            0x00000010u
#define GX_ERR_INFO_CRIT_SHIFT            5
#define GX_ERR_INFO_CRIT_MASK             0x00000020u
#define GX_ERR_INFO_KIND_SHIFT            8
#define GX_ERR_INFO_KIND_MASK             0x00000700u
#define GX_ERR_INFO_VALID_SHIFT           31
#define GX_ERR_INFO_VALID_MASK            0x80000000u
#define GX_ERR_KIND_DECODE                1u
#define GX_ERR_KIND_SLVERR                2u
#define GX_ERR_KIND_DECERR                3u
#define GX_ERR_KIND_BAD_ID                4u
#define GX_ERR_KIND_EXOKAY                5u

#define GX_ERR_ADDR_LO                    0x034u
#define GX_ERR_ADDR_HI                    0x038u
#define GX_ERR_ADDR_HI_ADDR_SHIFT         0
#define GX_ERR_ADDR_HI_ADDR_MASK          0x000000FFu

#define GX_ERR_COUNT_DECODE               0x03Cu
#define GX_ERR_COUNT_SUB                  0x040u
#define GX_ERR_COUNT_PROTO                0x044u
#define GX_ERR_COUNT_SHIFT                0
#define GX_ERR_COUNT_MASK                 0x0000FFFFu

#define GX_ERR_CLEAR                      0x048u
#define GX_ERR_CLEAR_RECORD_SHIFT         0
#define GX_ERR_CLEAR_RECORD_MASK          0x00000001u
#define GX_ERR_CLEAR_COUNTS_SHIFT         1
#define GX_ERR_CLEAR_COUNTS_MASK          0x00000002u

/* Anchoring */
#define GX_ANCHOR_TIMEOUT                 0x050u
#define GX_ANCHOR_TIMEOUT_CYCLES_SHIFT    0
#define GX_ANCHOR_TIMEOUT_CYCLES_MASK     0x000000FFu
#define GX_ANCHOR_TIMEOUT_RESET           16u

#define GX_ANCHOR_EN(n)                   (0x200u + 4u * (n))
#define GX_ANCHOR_EN_PORT_SHIFT           0
#define GX_ANCHOR_EN_PORT_MASK            0x0000001Fu
#define GX_PORT_NORTH                     0u
#define GX_PORT_EAST                      1u
#define GX_PORT_SOUTH                     2u
#define GX_PORT_WEST                      3u
#define GX_PORT_LOCAL                     4u

/* Region table */
#define GX_REGION_BASE(k)                 (0x100u + 16u * (k))
#define GX_REGION_LIMIT(k)                (0x104u + 16u * (k))
#define GX_REGION_PAGE_SHIFT              0
#define GX_REGION_PAGE_MASK               0x0FFFFFFFu
#define GX_REGION_ADDR_TO_PAGE(a)         ((unsigned int)((a) >> 12) & GX_REGION_PAGE_MASK)
#define GX_REGION_CTRL(k)                 (0x108u + 16u * (k))
#define GX_REGION_CTRL_TARGET_SHIFT       0
#define GX_REGION_CTRL_TARGET_MASK        0x0000000Fu
#define GX_REGION_CTRL_ENABLE_SHIFT       31
#define GX_REGION_CTRL_ENABLE_MASK        0x80000000u

/* QoS */
#define GX_QOS_THRESH(n)                  (0x300u + 8u * (n))
#define GX_QOS_THRESH_THRESH_SHIFT        0
#define GX_QOS_THRESH_THRESH_MASK         0x0000000Fu
#define GX_QOS_THRESH_RESET               15u

#define GX_QOS_REG(n)                     (0x304u + 8u * (n))
#define GX_QOS_REG_RATE_SHIFT             0
#define GX_QOS_REG_RATE_MASK              0x000007FFu
#define GX_QOS_REG_DEPTH_SHIFT            16
#define GX_QOS_REG_DEPTH_MASK             0x03FF0000u
#define GX_QOS_RATE_ONE_FLIT              1024u
#define GX_QOS_DEPTH_MIN                  18u

/* Latency capture */
#define GX_LAT_CRIT(n)                    (0x400u + 8u * (n))
#define GX_LAT_BULK(n)                    (0x404u + 8u * (n))
#define GX_LAT_WORST_SHIFT                0
#define GX_LAT_WORST_MASK                 0x0000FFFFu
#define GX_LAT_SOURCE_SHIFT               16
#define GX_LAT_SOURCE_MASK                0x000F0000u
#define GX_LAT_RESPONSE_SHIFT             20
#define GX_LAT_RESPONSE_MASK              0x00100000u
#define GX_LAT_VALID_SHIFT                31
#define GX_LAT_VALID_MASK                 0x80000000u

#endif
