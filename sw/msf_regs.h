/* Medway-SF register map */

#ifndef MSF_REGS_H
#define MSF_REGS_H

/* Address ranges */
#define MSF_SHADOW_BASE 0x0000u
#define MSF_LIVE_BASE 0x4000u
#define MSF_BANK_SIZE 0x4000u
#define MSF_GLOBAL_BASE 0x8000u
#define MSF_COUNTER_BASE 0x8100u

/* Build sizes */
#define MSF_LARGE_LAYERS 8u
#define MSF_LARGE_STRIPS 512u
#define MSF_LARGE_SLOPES 64u
#define MSF_LARGE_OFFSET_BITS 13u
#define MSF_SMALL_LAYERS 4u
#define MSF_SMALL_STRIPS 256u
#define MSF_SMALL_SLOPES 32u
#define MSF_SMALL_OFFSET_BITS 12u

/* Strip masks, one bit per strip, 1 masks the strip */
#define MSF_STRIP_MASK_BASE 0x0000u
#define MSF_STRIP_MASK_STRIDE 64u
#define MSF_STRIP_MASK(layer) (MSF_STRIP_MASK_BASE + MSF_STRIP_MASK_STRIDE * (layer))
#define MSF_STRIP_MASK_BYTE(layer, strip) (MSF_STRIP_MASK(layer) + (strip) / 8u)
#define MSF_STRIP_MASK_BIT(strip) (1u << ((strip) % 8u))

/* Hough offsets, signed, in 1/8 strips, two bytes little-endian */
#define MSF_OFFSET_BASE 0x0200u
#define MSF_OFFSET_SLOPES 64u
#define MSF_OFFSET_STRIDE 2u
#define MSF_OFFSET(layer, slope) \
  (MSF_OFFSET_BASE + MSF_OFFSET_STRIDE * (MSF_OFFSET_SLOPES * (layer) + (slope)))

/* Layer positions, signed 8 bits */
#define MSF_Z_POS_BASE 0x0600u
#define MSF_Z_POS(layer) (MSF_Z_POS_BASE + (layer))
#define MSF_Z_POS_BITS 8u

/* Banked single-byte registers */
#define MSF_THRESHOLD 0x0610u
#define MSF_THRESHOLD_BITS 4u
#define MSF_CLUSTER_WIDTH 0x0611u
#define MSF_CLUSTER_WIDTH_BITS 4u
#define MSF_ROAD_WIDTH 0x0612u
#define MSF_ROAD_WIDTH_BITS 8u
#define MSF_MIN_LAYERS 0x0613u
#define MSF_MIN_LAYERS_BITS 4u
#define MSF_QUAL_LAYERS 0x0614u
#define MSF_QUAL_LAYERS_BITS 4u
#define MSF_QUAL_CHI2 0x0615u
#define MSF_QUAL_CHI2_BITS 8u

/*
 * Fit coefficients of a layer mask, signed 40 bits each, scaled by 2^28.
 * Byte 14 commits the whole entry, so write bytes 0 to 14 in ascending order.
 */
#define MSF_COEF_BASE 0x1000u
#define MSF_COEF_STRIDE 16u
#define MSF_COEF(mask) (MSF_COEF_BASE + MSF_COEF_STRIDE * (mask))
#define MSF_COEF_CA 0u
#define MSF_COEF_CB 5u
#define MSF_COEF_CC 10u
#define MSF_COEF_BYTES 5u
#define MSF_COEF_COMMIT_BYTE 14u
#define MSF_COEF_BITS 40u
#define MSF_COEF_FRAC_BITS 28u

/* Global registers */
#define MSF_ID 0x8000u
#define MSF_ID_VALUE 0x5346u
#define MSF_BUILD 0x8002u
#define MSF_BUILD_LARGE 0u
#define MSF_BUILD_SMALL 1u
#define MSF_ORBIT_LENGTH 0x8004u
#define MSF_ORBIT_LENGTH_BITS 12u
#define MSF_ORBIT_LENGTH_RESET 3564u
#define MSF_ORBIT_LENGTH_MIN 16u
#define MSF_BCR_VALUE 0x8006u
#define MSF_BCR_VALUE_BITS 12u
#define MSF_CAL_DELAY 0x8008u
#define MSF_WATCHDOG 0x8009u
#define MSF_SCRUB 0x800Au
#define MSF_SCRUB_ENABLE 0x01u
#define MSF_STATUS 0x8010u
#define MSF_EPOCH 0x8011u

/* STATUS bits; ORBIT_REFUSED and APPLY_REFUSED clear when read */
#define MSF_STATUS_LIVE_BANK 0x01u
#define MSF_STATUS_DRAIN 0x02u
#define MSF_STATUS_COPY 0x04u
#define MSF_STATUS_INIT 0x08u
#define MSF_STATUS_ORBIT_REFUSED 0x10u
#define MSF_STATUS_APPLY_REFUSED 0x20u

/* Counters, 16 bits little-endian, saturating */
#define MSF_COUNTER_COUNT 32u
#define MSF_COUNTER_STRIDE 2u
#define MSF_COUNTER(index) (MSF_COUNTER_BASE + MSF_COUNTER_STRIDE * (index))
#define MSF_LATE_HITS 0x8100u
#define MSF_OUT_OF_WINDOW_HITS 0x8102u
#define MSF_QUEUE_DROPS 0x8104u
#define MSF_HITBUF_OVERFLOWS 0x8106u
#define MSF_FORCED_CLOSES 0x8108u
#define MSF_CANDIDATE_OVERFLOWS 0x810Au
#define MSF_QUEUE_PARITY_DROPS 0x810Cu
#define MSF_PIPE_PARITY_DROPS 0x810Eu
#define MSF_CELL_PARITY_ERRORS 0x8110u
#define MSF_VOTE_MISMATCHES 0x8112u
#define MSF_ECC_CORRECTED 0x8114u
#define MSF_ECC_UNCORRECTABLE 0x8116u
#define MSF_APPLIES 0x8118u
#define MSF_APPLIES_REFUSED 0x811Au
#define MSF_RESYNCS 0x811Cu
#define MSF_WATCHDOG_RESYNCS 0x811Eu
#define MSF_FCMD_CORRECTED 0x8120u
#define MSF_FCMD_DROPPED 0x8122u
#define MSF_ORBITS 0x8124u
#define MSF_ORBIT_ERRORS 0x8126u
#define MSF_VOTES_TIMER 0x8128u
#define MSF_VOTES_INTAKE 0x812Au
#define MSF_VOTES_MERGE 0x812Cu
#define MSF_VOTES_VOTER 0x812Eu
#define MSF_VOTES_COLLECTOR 0x8130u
#define MSF_VOTES_FITTER 0x8132u
#define MSF_VOTES_FRAMER 0x8134u
#define MSF_VOTES_CONFIG 0x8136u
#define MSF_VOTES_FCMD 0x8138u
#define MSF_VOTES_I2C 0x813Au
#define MSF_VOTES_COUNTERS 0x813Cu
#define MSF_I2C_TIMEOUTS 0x813Eu
#define MSF_PAIRS_AT_LAST_STRIP 0x8140u

/* Fast-command codes and their extended Hamming (8,4) codewords */
#define MSF_FCMD_BCR 0x1u
#define MSF_FCMD_ORBIT 0x2u
#define MSF_FCMD_APPLY 0x3u
#define MSF_FCMD_CAL 0x4u
#define MSF_FCMD_RESYNC 0x5u
#define MSF_FCMD_WORD_BCR 0x0Fu
#define MSF_FCMD_WORD_ORBIT 0x33u
#define MSF_FCMD_WORD_APPLY 0x3Cu
#define MSF_FCMD_WORD_CAL 0x55u
#define MSF_FCMD_WORD_RESYNC 0x5Au

#endif /* MSF_REGS_H */
