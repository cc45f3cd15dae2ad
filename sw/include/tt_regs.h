#ifndef TT_REGS_H
#define TT_REGS_H

/* PAGES */
#define TT_PAGE_REGS     0x0000u
#define TT_PAGE_LINK     0x1000u
#define TT_PAGE_CLASS    0x2000u
#define TT_PAGE_PRESCALE 0x3000u
#define TT_PAGE_TOKEN    0x4000u
#define TT_PAGE_CMD      0x5000u
#define TT_PAGE_HISTORY  0x6000u
#define TT_PAGE_LUMI     0x7000u
#define TT_PAGE_LUMI_BIN 0x8000u
#define TT_PAGE_SIZE     0x1000u

/* Registers of 48-bit counters are pairs, low word first. */
#define TT_HIGH_WORD 0x4u

/* MAP SIZES */
/* Channel and class registers exist up to these counts in every build. Those beyond the sizes
   in PARAMS read as zero and ignore writes. */
#define TT_MAX_CHANNELS 16
#define TT_MAX_CLASSES  64
#define TT_PARTITIONS   32
#define TT_LUMI_GROUPS  8

/* A counter read from crossing s+4 of a snapshot at s returns the new snapshot, and a LUMI_BIN
   read from crossing s+4 of a luminosity swap at s the newly frozen table. */
#define TT_SNAP_SETTLE_XINGS 4
#define TT_LUMI_SETTLE_XINGS 4

/* Accesses to the token and luminosity pages end with an error until STATUS.RUNNING reads one,
   from crossing TT_INIT_XINGS on. A luminosity swap is raised no earlier than
   TT_LUMI_SWAP_SPACING crossings after the previous one. */
#define TT_INIT_XINGS        1024
#define TT_LUMI_SWAP_SPACING 1024

/* PAGE 0, CONTROL AND CONFIGURATION */
#define TT_ID                  0x0000u
#define TT_PARAMS              0x0004u
#define TT_STATUS              0x000Cu
#define TT_IRQ_STATUS          0x0010u
#define TT_IRQ_ENABLE          0x0014u
#define TT_XNUM                0x0018u
#define TT_XID                 0x001Cu
#define TT_SWAP_AT             0x0040u
#define TT_SNAP_AT             0x0044u
#define TT_LUMI_SWAP_AT        0x0048u
#define TT_PTR_RESET_AT        0x004Cu
#define TT_XID_LOAD_AT         0x0050u
#define TT_EVT_RESET_VALUE     0x0054u
#define TT_XID_LOAD_VALUE      0x0058u
#define TT_TIMING_FAULTS       0x0060u
#define TT_LATE_REQUESTS       0x0064u
#define TT_ALIGN_LATENCY       0x0100u
#define TT_HOT_THRESHOLD       0x0104u
#define TT_LINK_CTRL           0x0108u
#define TT_BUSY_HOLD           0x010Cu
#define TT_MINBIAS_FACTOR      0x0110u
#define TT_INTERACTION_MASK_LO 0x0114u
#define TT_INTERACTION_MASK_HI 0x0118u
#define TT_MIN_GAP             0x011Cu
#define TT_BUCKET0_SIZE        0x0120u
#define TT_BUCKET0_PERIOD      0x0124u
#define TT_BUCKET1_SIZE        0x0128u
#define TT_BUCKET1_PERIOD      0x012Cu
#define TT_PAST_WINDOW         0x0130u
#define TT_FUTURE_WINDOW       0x0134u
#define TT_AGE_LIMIT           0x0138u
#define TT_NOFIRE(c)           (0x0140u + 4u * (unsigned)(c))
#define TT_GROUP_MASK(g)       (0x0180u + 4u * (unsigned)(g))

/* ID fields */
#define TT_ID_VALUE          0x54540101u
#define TT_ID_MAGIC          0x5454u
#define TT_ID_MAGIC_FIELD(x) (((unsigned)(x) >> 16) & 0xFFFFu)
#define TT_ID_MAJOR(x)       (((unsigned)(x) >> 8) & 0xFFu)
#define TT_ID_MINOR(x)       ((unsigned)(x) & 0xFFu)
#define TT_VERSION_MAJOR     1u
#define TT_VERSION_MINOR     1u

#define TT_PARAMS_CHANNELS_SHIFT    0
#define TT_PARAMS_CHANNELS_MASK     0x0000001Fu
#define TT_PARAMS_CLASSES_SHIFT     8
#define TT_PARAMS_CLASSES_MASK      0x00007F00u
#define TT_PARAMS_TOKENS_LOG2_SHIFT 16
#define TT_PARAMS_TOKENS_LOG2_MASK  0x000F0000u
#define TT_PARAMS_ALIGN_DEPTH_SHIFT 24
#define TT_PARAMS_ALIGN_DEPTH_MASK  0x3F000000u

#define TT_STATUS_LOCKED            (1u << 0)
#define TT_STATUS_RUNNING           (1u << 1)
#define TT_STATUS_SWAP_PENDING      (1u << 2)
#define TT_STATUS_SWAP_BUSY         (1u << 3)
#define TT_STATUS_SNAP_PENDING      (1u << 4)
#define TT_STATUS_SNAP_BUSY         (1u << 5)
#define TT_STATUS_LUMI_SWAP_PENDING (1u << 6)
#define TT_STATUS_LUMI_BUSY         (1u << 7)
#define TT_STATUS_PTR_RESET_PENDING (1u << 8)
#define TT_STATUS_XID_LOAD_PENDING  (1u << 9)
#define TT_STATUS_LUMI_TABLE        (1u << 10)

#define TT_IRQ_TIMING         (1u << 0)
#define TT_IRQ_LATE_REQUEST   (1u << 1)
#define TT_IRQ_CRC_ERROR      (1u << 2)
#define TT_IRQ_SLIP           (1u << 3)
#define TT_IRQ_MISSING_FRAME  (1u << 4)
#define TT_IRQ_HOT_BIT        (1u << 5)
#define TT_IRQ_STUCK_BIT      (1u << 6)
#define TT_IRQ_BUSY_GLITCH    (1u << 7)
#define TT_IRQ_UNKNOWN_RETURN   (1u << 8)
#define TT_IRQ_DUPLICATE_RETURN (1u << 9)
#define TT_IRQ_INVALID_RESP   (1u << 10)
#define TT_IRQ_STALE_TOKEN    (1u << 11)
#define TT_IRQ_DEADTIME_VETO  (1u << 12)
#define TT_IRQ_TOKEN_VETO     (1u << 13)
#define TT_IRQ_HISTORY_VETO   (1u << 14)
#define TT_IRQ_ALL            0x00007FFFu

#define TT_XID_LOCAL_MASK  0x00000FFFu
#define TT_XID_EVENT_SHIFT 16
#define TT_XID_EVENT_MASK  0xFFFF0000u

#define TT_EVT_RESET_VALUE_MASK 0x0000FFFFu
#define TT_XID_LOAD_VALUE_MASK  0x00000FFFu
#define TT_ALIGN_LATENCY_MASK   0x00000FFFu
#define TT_ALIGN_LATENCY_RESET  4u
#define TT_HOT_THRESHOLD_MASK   0x0001FFFFu
#define TT_HOT_THRESHOLD_RESET  0x00010000u
#define TT_LINK_CTRL_AUTO_MASK_EN   (1u << 0)
#define TT_LINK_CTRL_STUCK0_MASK_EN (1u << 1)
#define TT_BUSY_HOLD_MASK       0x0000FFFFu
#define TT_MINBIAS_FACTOR_MASK  0x00FFFFFFu
#define TT_MIN_GAP_MASK         0x00000FFFu
#define TT_BUCKET_SIZE_MASK     0x00000FFFu
#define TT_BUCKET_PERIOD_MASK   0x0000FFFFu
#define TT_WINDOW_MASK          0x000007FFu
#define TT_AGE_LIMIT_MASK       0x0000FFFFu
#define TT_NOFIRE_MASK          0x0000FFFFu

/* PAGE 1, LINK RECEIVER */
#define TT_SW_MASK(w)       (0x1000u + 4u * (unsigned)(w))
#define TT_AUTO_MASK(w)     (0x1020u + 4u * (unsigned)(w))
#define TT_HOT(w)           (0x1040u + 4u * (unsigned)(w))
#define TT_STUCK1(w)        (0x1060u + 4u * (unsigned)(w))
#define TT_STUCK0(w)        (0x1080u + 4u * (unsigned)(w))
#define TT_CRC_ERRORS(c)    (0x1100u + 4u * (unsigned)(c))
#define TT_SLIPS(c)         (0x1140u + 4u * (unsigned)(c))
#define TT_MISSING(c)       (0x1180u + 4u * (unsigned)(c))
#define TT_HOT_EVENTS(c)    (0x11C0u + 4u * (unsigned)(c))
#define TT_STUCK_EVENTS(c)  (0x1200u + 4u * (unsigned)(c))
#define TT_MASK_WORDS 8

/* PAGE 2, CLASSES */
#define TT_STAGE_MASK(w)    (0x2000u + 4u * (unsigned)(w))
#define TT_STAGE_VALUE(w)   (0x2020u + 4u * (unsigned)(w))
#define TT_STAGE_IDLE       0x2040u
#define TT_STAGE_ENABLE     0x2044u
#define TT_ROW_WRITE        0x2080u
#define TT_ROW_READ         0x2084u
#define TT_GLITCHES(p)      (0x2100u + 4u * (unsigned)(p))
#define TT_STAGE_ENABLE_BIT (1u << 0)
#define TT_ROW_CLASS_MASK   0x0000003Fu

/* PAGE 3, PRESCALE */
#define TT_FACTOR(k)        (0x3000u + 4u * (unsigned)(k))
#define TT_RAW(k)           (0x3100u + 8u * (unsigned)(k))
#define TT_ACCEPTED(k)      (0x3300u + 8u * (unsigned)(k))
#define TT_MB_RAW           0x3500u
#define TT_MB_ACCEPTED      0x3508u
#define TT_FACTOR_MASK      0x00FFFFFFu

/* PAGE 4, TOKENS */
#define TT_RECLAIM          0x4000u
#define TT_STALE            0x4004u
#define TT_FREE_COUNT       0x4008u
#define TT_ALLOCATED_COUNT  0x400Cu
#define TT_RET_VALID(s)     (0x4100u + 4u * (unsigned)(s))
#define TT_RET_UNKNOWN(s)   (0x4120u + 4u * (unsigned)(s))
#define TT_RET_DUPLICATE(s) (0x4140u + 4u * (unsigned)(s))
#define TT_STALE_FOUND      0x4160u

#define TT_RET_SOURCE_L1      0
#define TT_RET_SOURCE_L2      1
#define TT_RET_SOURCE_DAQ     2
#define TT_RET_SOURCE_RECLAIM 3
#define TT_RET_SOURCES        4

#define TT_STALE_VALID       (1u << 31)
#define TT_STALE_TOKEN_SHIFT 12
#define TT_STALE_TOKEN_MASK  0x00FFF000u
#define TT_STALE_XID_MASK    0x00000FFFu

/* PAGE 5, COMMAND */
#define TT_ACTION_CMD(e)     (0x5000u + 8u * (unsigned)(e))
#define TT_ACTION_MASK(e)    (0x5004u + 8u * (unsigned)(e))
#define TT_INITIATES         0x5400u
#define TT_ABORTS            0x5404u
#define TT_ACCEPTS           0x5408u
#define TT_RESP_VALID        0x540Cu
#define TT_RESP_BAD_CMD      0x5410u
#define TT_RESP_BAD_TOKEN    0x5414u
#define TT_VETO_TOKEN        0x5418u
#define TT_VETO_HISTORY      0x541Cu
#define TT_VETO_GAP          0x5420u
#define TT_VETO_BUCKET0      0x5424u
#define TT_VETO_BUCKET1      0x5428u
#define TT_VETO_RUN          0x542Cu
#define TT_VETO_RESPONSE     0x5430u
#define TT_BUSY_SUPPRESSED   0x5434u
#define TT_RESP_OCCUPANCY    0x5440u

#define TT_ACTION_ROWS         65
#define TT_ACTION_MINBIAS      64
#define TT_ACTION_TRIG_SHIFT   0
#define TT_ACTION_TRIG_MASK    0x0000000Fu
#define TT_ACTION_DAQ_SHIFT    4
#define TT_ACTION_DAQ_MASK     0x000000F0u

/* PAGE 6, HISTORY */
#define TT_HIST_OCCUPANCY   0x6000u
#define TT_RECORDS_SENT     0x6004u

/* PAGES 7 TO 15, LUMINOSITY */
#define TT_INPUT_COUNT(k)   (0x7000u + 8u * (unsigned)(k))
#define TT_LUMI_BIN(b)      (0x8000u + 8u * (unsigned)(b))
#define TT_LUMI_BINS        4096
#define TT_LUMI_POL_BITS    4

/* COMMAND ENCODINGS */
#define TT_CMD_IGNORE   0x0u
#define TT_CMD_INITIATE 0x1u
#define TT_CMD_ABORT    0x2u
#define TT_CMD_ACCEPT   0x3u

/* COMMAND WORD AND RESPONSE */
#define TT_CMD_WORD_CMD_SHIFT   60
#define TT_CMD_WORD_DAQ_SHIFT   56
#define TT_CMD_WORD_MASK_SHIFT  24
#define TT_CMD_WORD_TOKEN_SHIFT 12
#define TT_CMD_WORD_XID_SHIFT   0

/* TOKEN RETURN */
#define TT_RETURN_TOKEN_SHIFT 12
#define TT_RETURN_TOKEN_MASK  0x00FFF000u
#define TT_RETURN_XID_MASK    0x00000FFFu

/* TRIGGER-TYPE RECORD, BIT POSITIONS IN THE 128-BIT BEAT */
#define TT_REC_TOKEN_LSB        0
#define TT_REC_XID_LSB          12
#define TT_REC_EVT_LSB          24
#define TT_REC_TRIGGER_WORD_LSB 40
#define TT_REC_CLASS_TRIGGER    46
#define TT_REC_MINBIAS          47
#define TT_REC_DAQ_LSB          48
#define TT_REC_MASK_LSB         52
#define TT_REC_PAST             84
#define TT_REC_FUTURE           85
#define TT_REC_CHAN_VALID_LSB   86
#define TT_REC_XNUM_LSB         102

#endif
