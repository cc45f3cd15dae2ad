#ifndef TT_CALO_REGS_H
#define TT_CALO_REGS_H

/* PAGES */
#define TT_CALO_PAGE_REGS 0x0000u
#define TT_CALO_PAGE_LINK 0x1000u
#define TT_CALO_PAGE_LUT  0x2000u
#define TT_CALO_PAGE_OUT  0x3000u
#define TT_CALO_PAGE_RING 0x4000u
#define TT_CALO_PAGE_SIZE 0x1000u

/* MAP SIZES */
/* Row registers exist for 16 rows in every build. Those beyond N_ETA in PARAMS read as zero and
   ignore writes. */
#define TT_CALO_MAX_ETA     16
#define TT_CALO_N_PHI       16
#define TT_CALO_MAX_TOWERS  256
#define TT_CALO_MAX_PATCHES 12
#define TT_CALO_N_OUT       8
#define TT_CALO_N_LANES_MAX 32

/* CROSSINGS */
#define TT_CALO_PHASES        9
#define TT_CALO_INIT_XINGS    256
#define TT_CALO_SWAP_SPACING  8
#define TT_CALO_REQ_DEPTH     16
#define TT_CALO_HELD_RECORDS  2
#define TT_CALO_MAX_OUT_DELAY 31

/* PAGE 0, CONTROL AND CONFIGURATION */
#define TT_CALO_ID              0x0000u
#define TT_CALO_PARAMS          0x0004u
#define TT_CALO_STATUS          0x000Cu
#define TT_CALO_IRQ_STATUS      0x0010u
#define TT_CALO_IRQ_ENABLE      0x0014u
#define TT_CALO_XNUM            0x0018u
#define TT_CALO_XID             0x001Cu
#define TT_CALO_SWAP_AT         0x0040u
#define TT_CALO_SNAP_AT         0x0044u
#define TT_CALO_PTR_RESET_AT    0x004Cu
#define TT_CALO_XID_LOAD_AT     0x0050u
#define TT_CALO_EVT_RESET_VALUE 0x0054u
#define TT_CALO_XID_LOAD_VALUE  0x0058u
#define TT_CALO_TIMING_FAULTS   0x0060u
#define TT_CALO_LATE_REQUESTS   0x0064u
#define TT_CALO_ALIGN_LATENCY   0x0100u
#define TT_CALO_HOT_THRESHOLD   0x0104u
#define TT_CALO_HOT_LIMIT       0x0108u
#define TT_CALO_HOT_CTRL        0x010Cu
#define TT_CALO_HT(i)           (0x0110u + 4u * (unsigned)(i))
#define TT_CALO_CLUSTER_SEED    0x011Cu
#define TT_CALO_CT(i)           (0x0120u + 4u * (unsigned)(i))
#define TT_CALO_JP(i)           (0x012Cu + 4u * (unsigned)(i))
#define TT_CALO_ET(i)           (0x0138u + 4u * (unsigned)(i))
#define TT_CALO_OUT_DELAY       0x0140u
#define TT_CALO_SW_MASK(r)      (0x0180u + 4u * (unsigned)(r))

/* ID fields */
#define TT_CALO_ID_MAGIC          0x5443u
#define TT_CALO_VERSION_MAJOR     0u
#define TT_CALO_VERSION_MINOR     1u
#define TT_CALO_ID_VALUE          0x54430001u
#define TT_CALO_ID_MAGIC_FIELD(x) (((unsigned)(x) >> 16) & 0xFFFFu)
#define TT_CALO_ID_MAJOR(x)       (((unsigned)(x) >> 8) & 0xFFu)
#define TT_CALO_ID_MINOR(x)       ((unsigned)(x) & 0xFFu)

#define TT_CALO_PARAMS_N_ETA_SHIFT           0
#define TT_CALO_PARAMS_N_ETA_MASK            0x0000001Fu
#define TT_CALO_PARAMS_ALIGN_DEPTH_SHIFT     8
#define TT_CALO_PARAMS_ALIGN_DEPTH_MASK      0x00003F00u
#define TT_CALO_PARAMS_RING_DEPTH_SHIFT      16
#define TT_CALO_PARAMS_RING_DEPTH_MASK       0x07FF0000u
#define TT_CALO_PARAMS_HOT_WINDOW_LOG2_SHIFT 27
#define TT_CALO_PARAMS_HOT_WINDOW_LOG2_MASK  0xF8000000u

#define TT_CALO_STATUS_LOCKED            (1u << 0)
#define TT_CALO_STATUS_RUNNING           (1u << 1)
#define TT_CALO_STATUS_SWAP_PENDING      (1u << 2)
#define TT_CALO_STATUS_STARTED           (1u << 3)
#define TT_CALO_STATUS_SNAP_PENDING      (1u << 4)
#define TT_CALO_STATUS_PTR_RESET_PENDING (1u << 8)
#define TT_CALO_STATUS_XID_LOAD_PENDING  (1u << 9)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define TT_CALO_IRQ_TIMING_BIT       0
#define TT_CALO_IRQ_LATE_REQUEST_BIT 1
#define TT_CALO_IRQ_CRC_ERROR_BIT    2
#define TT_CALO_IRQ_SLIP_BIT         3
#define TT_CALO_IRQ_MISSING_BIT      4
#define TT_CALO_IRQ_HOT_BIT          5
#define TT_CALO_IRQ_DROPPED_BIT      6
#define TT_CALO_IRQ_NOT_HELD_BIT     7
#define TT_CALO_IRQ_TIMING           (1u << TT_CALO_IRQ_TIMING_BIT)
#define TT_CALO_IRQ_LATE_REQUEST     (1u << TT_CALO_IRQ_LATE_REQUEST_BIT)
#define TT_CALO_IRQ_CRC_ERROR        (1u << TT_CALO_IRQ_CRC_ERROR_BIT)
#define TT_CALO_IRQ_SLIP             (1u << TT_CALO_IRQ_SLIP_BIT)
#define TT_CALO_IRQ_MISSING          (1u << TT_CALO_IRQ_MISSING_BIT)
#define TT_CALO_IRQ_HOT              (1u << TT_CALO_IRQ_HOT_BIT)
#define TT_CALO_IRQ_DROPPED          (1u << TT_CALO_IRQ_DROPPED_BIT)
#define TT_CALO_IRQ_NOT_HELD         (1u << TT_CALO_IRQ_NOT_HELD_BIT)
#define TT_CALO_IRQ_ALL              0x000000FFu

#define TT_CALO_XID_LOCAL_MASK  0x00000FFFu
#define TT_CALO_XID_EVENT_SHIFT 16
#define TT_CALO_XID_EVENT_MASK  0xFFFF0000u

/* Field masks of page 0 */
#define TT_CALO_EVT_RESET_VALUE_MASK 0x0000FFFFu
#define TT_CALO_XID_LOAD_VALUE_MASK  0x00000FFFu
#define TT_CALO_ALIGN_LATENCY_MASK   0x00000FFFu
#define TT_CALO_ALIGN_LATENCY_RESET  4u
#define TT_CALO_HOT_THRESHOLD_MASK   0x000000FFu
#define TT_CALO_HOT_LIMIT_MASK       0x0001FFFFu
#define TT_CALO_HOT_LIMIT_RESET      0x00010000u
#define TT_CALO_HOT_CTRL_AUTO_MASK_EN (1u << 0)
#define TT_CALO_HT_MASK              0x000000FFu
#define TT_CALO_CLUSTER_SEED_MASK    0x000003FFu
#define TT_CALO_CT_MASK              0x000003FFu
#define TT_CALO_JP_MASK              0x00003FFFu
#define TT_CALO_ET_MASK              0x0000FFFFu
#define TT_CALO_OUT_DELAY_MASK       0x0000001Fu
#define TT_CALO_SW_MASK_MASK         0x0000FFFFu

/* PAGE 1, INPUT LINKS */
#define TT_CALO_CRC_ERRORS(r) (0x1000u + 4u * (unsigned)(r))
#define TT_CALO_SLIPS(r)      (0x1040u + 4u * (unsigned)(r))
#define TT_CALO_MISSING(r)    (0x1080u + 4u * (unsigned)(r))

/* PAGE 2, LOOK-UP TABLES AND HOT TOWERS */
#define TT_CALO_AUTO_MASK(r) (0x2000u + 4u * (unsigned)(r))
#define TT_CALO_HOT(r)       (0x2040u + 4u * (unsigned)(r))
#define TT_CALO_HOT_EVENTS   0x2080u
#define TT_CALO_TABLE_ADDR   0x2100u
#define TT_CALO_TABLE_DATA   0x2104u

#define TT_CALO_TABLE_ADDR_TOWER_SHIFT 8
#define TT_CALO_TABLE_ADDR_TOWER_MASK  0x0000FF00u
#define TT_CALO_TABLE_ADDR_RAW_SHIFT   0
#define TT_CALO_TABLE_ADDR_RAW_MASK    0x000000FFu
#define TT_CALO_TABLE_DATA_MASK        0x000000FFu
#define TT_CALO_TOWER_INDEX(r, c)      (16u * (unsigned)(r) + (unsigned)(c))

/* PAGE 3, OUTPUT */
#define TT_CALO_CROSSINGS_SENT 0x3000u
#define TT_CALO_DROPPED        0x3004u

/* PAGE 4, STORAGE RING */
#define TT_CALO_RECORDS_OK       0x4000u
#define TT_CALO_RECORDS_NOT_HELD 0x4004u

/* INPUT FRAME, 156 BITS */
#define TT_CALO_IN_FRAME_BITS     156
#define TT_CALO_IN_PAYLOAD_LSB    28
#define TT_CALO_IN_TOWER_LSB(c)   (28 + 8 * (c))
#define TT_CALO_IN_XID_LSB        16
#define TT_CALO_IN_CRC_LSB        0
#define TT_CALO_IN_CRC_BITS       140

/* OUTPUT FRAME, 44 BITS */
#define TT_CALO_OUT_FRAME_BITS  44
#define TT_CALO_OUT_WORD_LSB    28
#define TT_CALO_OUT_XID_LSB     16
#define TT_CALO_OUT_CRC_LSB     0
#define TT_CALO_OUT_CRC_BITS    28

/* CRC-16 of both frame kinds, most significant bit first */
#define TT_CALO_CRC_POLY 0x1021u
#define TT_CALO_CRC_INIT 0xFFFFu

/* TRIGGER WORDS */
#define TT_CALO_WORD_FLAGS        0
#define TT_CALO_WORD_CLUSTERS     1
#define TT_CALO_WORD_JET_MASK0    2
#define TT_CALO_WORD_JET_MASK1    3
#define TT_CALO_WORD_JETS         4
#define TT_CALO_WORD_TOTAL_ET     5
#define TT_CALO_WORD_MAX_PATCH    6
#define TT_CALO_WORD_LINK_STATUS  7

#define TT_CALO_FLAGS_HT_SHIFT        0
#define TT_CALO_FLAGS_HT_MASK         0x0007u
#define TT_CALO_FLAGS_ET0             (1u << 3)
#define TT_CALO_FLAGS_ET1             (1u << 4)
#define TT_CALO_FLAGS_MAX_TOWER_SHIFT 8
#define TT_CALO_FLAGS_MAX_TOWER_MASK  0xFF00u
#define TT_CALO_MULT_SHIFT(i)         (4 * (i))
#define TT_CALO_MULT_MASK(i)          (0xFu << (4 * (i)))
#define TT_CALO_MAX_PATCH_SUM_MASK    0x0FFFu
#define TT_CALO_MAX_PATCH_INDEX_SHIFT 12
#define TT_CALO_MAX_PATCH_INDEX_MASK  0xF000u

/* READOUT REQUEST */
#define TT_CALO_REQ_EVT_SHIFT 0
#define TT_CALO_REQ_EVT_MASK  0x0000FFFFu
#define TT_CALO_REQ_TAG_SHIFT 16
#define TT_CALO_REQ_TAG_MASK  0x00FF0000u

/* RECORD HEADER, BIT POSITIONS IN THE 256-BIT BEAT */
#define TT_CALO_REC_EVT_LSB         0
#define TT_CALO_REC_TAG_LSB         16
#define TT_CALO_REC_XID_LSB         24
#define TT_CALO_REC_STATUS_LSB      36
#define TT_CALO_REC_LINK_STATUS_LSB 48
#define TT_CALO_REC_WORD_LSB(w)     (64 + 16 * (w))
#define TT_CALO_REC_STATUS_OK       0u
#define TT_CALO_REC_STATUS_NOT_HELD 1u
#define TT_CALO_REC_TOWER_BEATS     8
#define TT_CALO_REC_LANE_LSB(l)     (8 * (l))

#endif
