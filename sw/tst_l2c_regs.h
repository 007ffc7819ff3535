/* Thisted-L2C agent registers: APB, 32-bit registers at word offsets */
#ifndef TST_L2C_REGS_H
#define TST_L2C_REGS_H

#include <stdint.h>

/* Register offsets */
#define TST_L2C_ID              0x000u
#define TST_L2C_CONFIG          0x004u
#define TST_L2C_STOP_ID         0x008u
#define TST_L2C_STATUS          0x00Cu
#define TST_L2C_ERR_STATUS      0x010u
#define TST_L2C_ERR_MASK        0x014u
#define TST_L2C_ERR_CAPTURE     0x018u
#define TST_L2C_ERR_ADDR_LO     0x01Cu
#define TST_L2C_ERR_ADDR_HI     0x020u
#define TST_L2C_COUNTER_CLEAR   0x03Cu
#define TST_L2C_COUNTER(n)      (0x040u + 4u * (uint32_t)(n))

/* ID */
#define TST_L2C_ID_VALUE        0x74324C01u

/* CONFIG fields */
#define TST_L2C_CONFIG_NUM_STOPS_SHIFT        0u
#define TST_L2C_CONFIG_NUM_STOPS_MASK         0x0000001Fu
#define TST_L2C_CONFIG_TWO_RINGS              0x00000020u
#define TST_L2C_CONFIG_EXCLUSIVE_GRANT        0x00000040u
#define TST_L2C_CONFIG_MEM_STOP_ID0_SHIFT     8u
#define TST_L2C_CONFIG_MEM_STOP_ID0_MASK      0x00000F00u
#define TST_L2C_CONFIG_MEM_STOP_ID1_SHIFT     12u
#define TST_L2C_CONFIG_MEM_STOP_ID1_MASK      0x0000F000u
#define TST_L2C_CONFIG_LOG2_SETS_SHIFT        16u
#define TST_L2C_CONFIG_LOG2_SETS_MASK         0x000F0000u
#define TST_L2C_CONFIG_MSHRS_SHIFT            24u
#define TST_L2C_CONFIG_MSHRS_MASK             0xFF000000u

/* STOP_ID and STATUS */
#define TST_L2C_STOP_ID_MASK                  0x0000000Fu
#define TST_L2C_STATUS_ACTIVE                 0x00000001u

/* Error kinds: bit n of ERR_STATUS and ERR_MASK, and the ERR_CAPTURE kind */
#define TST_L2C_ERR_TOKEN_COUNT               0u
#define TST_L2C_ERR_PRIO_ON_TOKEN_RING        1u
#define TST_L2C_ERR_PRIO_RETURN               2u
#define TST_L2C_ERR_MERGE_OVERFLOW            3u
#define TST_L2C_ERR_UNEXPECTED_MESSAGE        4u
#define TST_L2C_ERR_L1_PROTOCOL               5u
#define TST_L2C_ERR_KINDS                     6u
#define TST_L2C_ERR_ALL                       0x0000003Fu

/* ERR_CAPTURE and ERR_ADDR_HI */
#define TST_L2C_ERR_CAPTURE_VALID             0x80000000u
#define TST_L2C_ERR_CAPTURE_KIND_MASK         0x0000000Fu
#define TST_L2C_ERR_ADDR_HI_MASK              0x00000003u

/* Event counters: index n of TST_L2C_COUNTER(n) and bit n of COUNTER_CLEAR */
#define TST_L2C_COUNT_HITS                    0u
#define TST_L2C_COUNT_MISSES                  1u
#define TST_L2C_COUNT_SNOOP_RESPONSES         2u
#define TST_L2C_COUNT_FORWARDS                3u
#define TST_L2C_COUNT_EVICTIONS               4u
#define TST_L2C_COUNT_COLLECTS                5u
#define TST_L2C_COUNT_RETURNS                 6u
#define TST_L2C_COUNTERS                      7u

#endif
