#ifndef DMSC_REGS_H
#define DMSC_REGS_H

#include <stdint.h>

/* Register offsets in bytes from the APB base */
#define DMSC_ID                     0x000u
#define DMSC_VERSION                0x004u
#define DMSC_PARAM0                 0x008u
#define DMSC_PARAM1                 0x00Cu
#define DMSC_PARAM2                 0x010u
#define DMSC_STATUS                 0x014u
#define DMSC_PARAM3                 0x018u
#define DMSC_HOST_ENABLE_LO         0x020u
#define DMSC_HOST_ENABLE_HI         0x024u
#define DMSC_SCRUB_INTERVAL         0x028u
#define DMSC_MAINT_CMD              0x030u
#define DMSC_MAINT_START_LO         0x034u
#define DMSC_MAINT_START_HI         0x038u
#define DMSC_MAINT_END_LO           0x03Cu
#define DMSC_MAINT_END_HI           0x040u
#define DMSC_MAINT_STATUS           0x044u
#define DMSC_IRQ_STATUS             0x050u
#define DMSC_IRQ_ENABLE             0x054u
#define DMSC_ERR_FIRST_INFO         0x060u
#define DMSC_ERR_FIRST_ADDR_LO      0x064u
#define DMSC_ERR_FIRST_ADDR_HI      0x068u
#define DMSC_ERR_FIRST_SYNDROME     0x06Cu
#define DMSC_ERR_LAST_INFO          0x070u
#define DMSC_ERR_LAST_ADDR_LO       0x074u
#define DMSC_ERR_LAST_ADDR_HI       0x078u
#define DMSC_ERR_LAST_SYNDROME      0x07Cu
#define DMSC_ERR_COUNT_CORRECTED    0x080u
#define DMSC_ERR_COUNT_UNCORRECTED  0x084u
#define DMSC_ERR_COUNT_OTHER        0x088u
#define DMSC_ERR_CONTROL            0x08Cu
#define DMSC_HITS_LO                0x100u
#define DMSC_HITS_HI                0x104u
#define DMSC_MISSES_LO              0x108u
#define DMSC_MISSES_HI              0x10Cu
#define DMSC_BROADCAST_SNOOPS_LO    0x110u
#define DMSC_BROADCAST_SNOOPS_HI    0x114u
#define DMSC_BACK_INVALIDATIONS_LO  0x118u
#define DMSC_BACK_INVALIDATIONS_HI  0x11Cu
#define DMSC_SNOOPS_LO              0x120u
#define DMSC_SNOOPS_HI              0x124u
#define DMSC_EVICTIONS_LO           0x128u
#define DMSC_EVICTIONS_HI           0x12Cu
#define DMSC_POISONED_READS_LO      0x130u
#define DMSC_POISONED_READS_HI      0x134u
#define DMSC_COUNTER_CONTROL        0x140u

/* Classes: host class fields, way masks, bandwidth limits and charged-line counters */
#define DMSC_HOST_CLASS(word)       (0x200u + 4u * (word))   /* hosts 8*word to 8*word+7 */
#define DMSC_CLASS_WAY_MASK(cls)    (0x240u + 4u * (cls))
#define DMSC_CLASS_BW(cls)          (0x280u + 4u * (cls))
#define DMSC_CLASS_LINES_LO(cls)    (0x300u + 8u * (cls))
#define DMSC_CLASS_LINES_HI(cls)    (0x304u + 8u * (cls))
#define DMSC_CLASS_MAX              16u

/* Prefetch counters, enables and configuration */
#define DMSC_PF_ISSUED_LO           0x380u
#define DMSC_PF_ISSUED_HI           0x384u
#define DMSC_PF_DROP_PORT_LO        0x388u
#define DMSC_PF_DROP_PORT_HI        0x38Cu
#define DMSC_PF_DROP_ROUTER_LO      0x390u
#define DMSC_PF_DROP_ROUTER_HI      0x394u
#define DMSC_PF_DROP_SLICE_LO       0x398u
#define DMSC_PF_DROP_SLICE_HI       0x39Cu
#define DMSC_PF_DROP_ORDER_LO       0x3A0u
#define DMSC_PF_DROP_ORDER_HI       0x3A4u
#define DMSC_PF_DROP_OUTCOME_LO     0x3A8u
#define DMSC_PF_DROP_OUTCOME_HI     0x3ACu
#define DMSC_PF_FILLED_LO           0x3B0u
#define DMSC_PF_FILLED_HI           0x3B4u
#define DMSC_PF_USEFUL_LO           0x3B8u
#define DMSC_PF_USEFUL_HI           0x3BCu
#define DMSC_PF_UNUSED_LO           0x3C0u
#define DMSC_PF_UNUSED_HI           0x3C4u
#define DMSC_PF_COUNTER_LO(n)       (0x380u + 8u * (n))   /* n from 0 (ISSUED) to 8 (UNUSED) */
#define DMSC_PF_COUNTER_HI(n)       (0x384u + 8u * (n))
#define DMSC_PF_COUNTERS            9u
#define DMSC_PREFETCH_ENABLE_LO     0x3D0u
#define DMSC_PREFETCH_ENABLE_HI     0x3D4u
#define DMSC_PREFETCH_CONFIG        0x3D8u

/* Fixed values */
#define DMSC_ID_VALUE               0x444D5343u
#define DMSC_VERSION_VALUE          0x00010200u

/* PARAM0 */
#define DMSC_PARAM0_HOSTS_SHIFT          0u
#define DMSC_PARAM0_HOSTS_MASK           0x000000FFu
#define DMSC_PARAM0_POINTERS_SHIFT       8u
#define DMSC_PARAM0_POINTERS_MASK        0x0000FF00u
#define DMSC_PARAM0_SLICES_SHIFT         16u
#define DMSC_PARAM0_SLICES_MASK          0x00FF0000u
#define DMSC_PARAM0_MEM_PORTS_SHIFT      24u
#define DMSC_PARAM0_MEM_PORTS_MASK       0xFF000000u

/* PARAM1 */
#define DMSC_PARAM1_CACHE_WAYS_SHIFT     0u
#define DMSC_PARAM1_CACHE_WAYS_MASK      0x000000FFu
#define DMSC_PARAM1_DIR_WAYS_SHIFT       8u
#define DMSC_PARAM1_DIR_WAYS_MASK        0x0000FF00u
#define DMSC_PARAM1_CACHE_SETS_LOG_SHIFT 16u
#define DMSC_PARAM1_CACHE_SETS_LOG_MASK  0x00FF0000u
#define DMSC_PARAM1_DIR_SETS_LOG_SHIFT   24u
#define DMSC_PARAM1_DIR_SETS_LOG_MASK    0xFF000000u

/* PARAM2 */
#define DMSC_PARAM2_TRACKERS_SHIFT       0u
#define DMSC_PARAM2_TRACKERS_MASK        0x0000FFFFu
#define DMSC_PARAM2_EVICT_TRACKERS_SHIFT 16u
#define DMSC_PARAM2_EVICT_TRACKERS_MASK  0x00FF0000u
#define DMSC_PARAM2_MAINT_TRACKERS_SHIFT 24u
#define DMSC_PARAM2_MAINT_TRACKERS_MASK  0xFF000000u

/* PARAM3 */
#define DMSC_PARAM3_CLASSES_SHIFT        0u
#define DMSC_PARAM3_CLASSES_MASK         0x000000FFu
#define DMSC_PARAM3_PF_STREAMS_SHIFT     8u
#define DMSC_PARAM3_PF_STREAMS_MASK      0x0000FF00u
#define DMSC_PARAM3_PF_TRACKERS_SHIFT    16u
#define DMSC_PARAM3_PF_TRACKERS_MASK     0x00FF0000u

/* STATUS */
#define DMSC_STATUS_INIT_DONE            0x00000001u
#define DMSC_STATUS_MAINT_BUSY           0x00000002u

/* SCRUB_INTERVAL counts in units of this many cycles, zero turns the background scrub off */
#define DMSC_SCRUB_INTERVAL_UNIT         1024u

/* MAINT_CMD */
#define DMSC_MAINT_CMD_OP_SHIFT          0u
#define DMSC_MAINT_CMD_OP_MASK           0x00000007u
#define DMSC_MAINT_CMD_HOST_SHIFT        8u
#define DMSC_MAINT_CMD_HOST_MASK         0x00003F00u
#define DMSC_MAINT_CMD_WORD(op, host) \
    ((((uint32_t)(op) << DMSC_MAINT_CMD_OP_SHIFT) & DMSC_MAINT_CMD_OP_MASK) | \
     (((uint32_t)(host) << DMSC_MAINT_CMD_HOST_SHIFT) & DMSC_MAINT_CMD_HOST_MASK))

/* Maintenance opcodes */
#define DMSC_MAINT_OP_FLUSH_RANGE        1u
#define DMSC_MAINT_OP_INVALIDATE_RANGE   2u
#define DMSC_MAINT_OP_DIRECTORY_SCRUB    3u
#define DMSC_MAINT_OP_REMOVE_HOST        4u
#define DMSC_MAINT_OP_RELEASE_FAILED     5u

/* MAINT_START_HI and MAINT_END_HI, line address bits 41:32 */
#define DMSC_MAINT_LA_HI_MASK            0x000003FFu

/* MAINT_STATUS */
#define DMSC_MAINT_STATUS_BUSY           0x00000001u
#define DMSC_MAINT_STATUS_DONE           0x00000002u
#define DMSC_MAINT_STATUS_WRITE_ERROR    0x00000004u

/* IRQ_STATUS and IRQ_ENABLE */
#define DMSC_IRQ_CORRECTED               0x00000001u
#define DMSC_IRQ_UNCORRECTABLE           0x00000002u
#define DMSC_IRQ_FATAL                   0x00000004u
#define DMSC_IRQ_MEMORY                  0x00000008u
#define DMSC_IRQ_PROTOCOL                0x00000010u
#define DMSC_IRQ_MAINT_DONE              0x00000020u
#define DMSC_IRQ_LOG_OVERFLOW            0x00000040u
#define DMSC_IRQ_ALL                     0x0000007Fu

/* ERR_FIRST_INFO and ERR_LAST_INFO */
#define DMSC_ERR_INFO_TYPE_SHIFT         0u
#define DMSC_ERR_INFO_TYPE_MASK          0x0000000Fu
#define DMSC_ERR_INFO_SOURCE_SHIFT       4u
#define DMSC_ERR_INFO_SOURCE_MASK        0x000000F0u
#define DMSC_ERR_INFO_WAY_SHIFT          8u
#define DMSC_ERR_INFO_WAY_MASK           0x00000F00u
#define DMSC_ERR_INFO_PREFETCH           0x00001000u /* memory read error of a prefetch */
#define DMSC_ERR_INFO_SET_SHIFT          16u
#define DMSC_ERR_INFO_SET_MASK           0xFFFF0000u
#define DMSC_ERR_INFO_REGISTER_SOURCE    0xFFFFu /* set field of a refused command */

/* ERR_*_ADDR_HI and ERR_*_SYNDROME */
#define DMSC_ERR_ADDR_HI_MASK            0x000003FFu
#define DMSC_ERR_SYNDROME_MASK           0x000000FFu

/* Error types */
#define DMSC_ERR_NONE                    0u
#define DMSC_ERR_TAG_CORRECTED           1u
#define DMSC_ERR_DIR_CORRECTED           2u
#define DMSC_ERR_DATA_CORRECTED          3u
#define DMSC_ERR_TAG_ADDRESS_FATAL       4u
#define DMSC_ERR_STATE_UNCORRECTABLE     5u
#define DMSC_ERR_DATA_UNCORRECTABLE_CLEAN 6u
#define DMSC_ERR_DATA_UNCORRECTABLE_DIRTY 7u
#define DMSC_ERR_MEMORY_READ             8u
#define DMSC_ERR_MEMORY_WRITE            9u
#define DMSC_ERR_HOST_PROTOCOL           10u

/* ERR_CONTROL and COUNTER_CONTROL */
#define DMSC_ERR_CONTROL_CLEAR           0x00000001u
#define DMSC_COUNTER_CONTROL_CLEAR       0x00000001u

/* HOST_CLASS: four bits a host, eight hosts a word */
#define DMSC_HOST_CLASS_BITS             4u
#define DMSC_HOST_CLASS_SHIFT(host)      (4u * ((host) % 8u))
#define DMSC_HOST_CLASS_MASK(host)       (0xFu << DMSC_HOST_CLASS_SHIFT(host))

/* CLASS_BW: rate in lines per 1024 cycles (0 is stored as 1), burst in lines */
#define DMSC_CLASS_BW_RATE_SHIFT         0u
#define DMSC_CLASS_BW_RATE_MASK          0x000007FFu
#define DMSC_CLASS_BW_BURST_SHIFT        16u
#define DMSC_CLASS_BW_BURST_MASK         0x0FFF0000u
#define DMSC_CLASS_BW_ENABLE             0x80000000u
#define DMSC_CLASS_BW_RATE_UNIT          1024u   /* cycles */
#define DMSC_CLASS_BW_RATE_MAX           1024u
#define DMSC_CLASS_BW_FLOOR_LINES        4096u   /* debt floor */

/* PREFETCH_CONFIG: region of 4 KiB << code, candidates per access, strides ahead */
#define DMSC_PF_CONFIG_REGION_SHIFT      0u
#define DMSC_PF_CONFIG_REGION_MASK       0x0000000Fu
#define DMSC_PF_CONFIG_DEGREE_SHIFT      8u
#define DMSC_PF_CONFIG_DEGREE_MASK       0x00000700u
#define DMSC_PF_CONFIG_DISTANCE_SHIFT    16u
#define DMSC_PF_CONFIG_DISTANCE_MASK     0x003F0000u
#define DMSC_PF_CONFIG_RESET             0x00100400u
#define DMSC_PF_REGION_MAX               9u      /* 2 MiB */
#define DMSC_PF_DEGREE_MAX               4u
#define DMSC_PF_DISTANCE_MAX             32u

/* Counter high words hold bits 47:32 */
#define DMSC_COUNTER_HI_MASK             0x0000FFFFu

#endif
