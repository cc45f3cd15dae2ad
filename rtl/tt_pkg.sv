// Shared parameters, encodings and structures of the trigger control unit.

`ifndef TT_N_CHANNELS
`define TT_N_CHANNELS 16
`endif
`ifndef TT_N_CLASSES
`define TT_N_CLASSES 64
`endif
`ifndef TT_N_TOKENS
`define TT_N_TOKENS 4096
`endif
`ifndef TT_ALIGN_DEPTH
`define TT_ALIGN_DEPTH 32
`endif

package tt_pkg;

  // BUILD PARAMETERS
  localparam int unsigned N_CHANNELS = `TT_N_CHANNELS;  // 4 to 16
  localparam int unsigned N_CLASSES = `TT_N_CLASSES;  // 16 to 64, steps of 8
  localparam int unsigned N_TOKENS = `TT_N_TOKENS;  // 256 to 4096, power of two
  localparam int unsigned ALIGN_DEPTH = `TT_ALIGN_DEPTH;  // 4 to 32

  // FIXED SIZES
  localparam int unsigned MAX_CHANNELS = 16;
  localparam int unsigned MAX_CLASSES = 64;
  localparam int unsigned CHANNEL_BITS = 16;
  localparam int unsigned WORD_BITS = N_CHANNELS * CHANNEL_BITS;
  localparam int unsigned N_LANES = 8;
  localparam int unsigned N_CLASS_CYCLES = N_CLASSES / N_LANES;
  localparam int unsigned N_PARTITIONS = 32;
  localparam int unsigned N_BUSY_GROUPS = 8;
  localparam int unsigned POL_BITS = 4;
  localparam int unsigned LUMI_BITS = 16;
  localparam int unsigned LUMI_BINS = 4096;
  localparam int unsigned LUMI_BIN_BITS = 12;
  localparam int unsigned PHASES = 9;
  localparam int unsigned PHASE_BITS = 4;
  localparam int unsigned XID_BITS = 12;
  localparam int unsigned EVT_BITS = 16;
  localparam int unsigned XNUM_BITS = 32;
  localparam int unsigned TOKEN_BITS = 12;
  localparam int unsigned TOKEN_INDEX_BITS = $clog2(N_TOKENS);
  localparam int unsigned CLASS_BITS = 6;
  localparam int unsigned DAQ_BITS = 4;
  localparam int unsigned CMD_BITS = 4;
  localparam int unsigned FRAME_BITS = 44;
  localparam int unsigned PRESCALE_BITS = 24;
  localparam int unsigned MINBIAS_BITS = 24;
  localparam int unsigned EVENT_COUNT_BITS = 48;
  localparam int unsigned FAULT_COUNT_BITS = 32;
  localparam int unsigned WINDOW_BITS = 11;
  localparam int unsigned GAP_BITS = 12;
  localparam int unsigned BUCKET_BITS = 12;
  localparam int unsigned PERIOD_BITS = 16;
  localparam int unsigned AGE_BITS = 16;
  localparam int unsigned HOLD_BITS = 16;
  localparam int unsigned RATE_BITS = 17;
  localparam int unsigned RESP_DEPTH = 256;
  localparam int unsigned HIST_DEPTH = 64;
  localparam int unsigned STALE_DEPTH = 16;
  localparam int unsigned N_RETURN_PORTS = 4;  // Level-1, Level-2, DAQ, software reclaim
  localparam int unsigned N_BUCKETS = 2;
  localparam int unsigned MINBIAS_ENTRY = 64;  // action-table row of minimum bias
  localparam int unsigned ACTION_ROWS = 65;

  // TIMEBASE CONSTANTS
  localparam int unsigned INIT_XINGS = 1024;  // first crossing that runs
  localparam int unsigned RATE_WINDOW_LOG2 = 16;
  localparam int unsigned AGE_SHIFT = 8;  // coarse issue time is crossing number / 256

  // CRC-16, x^16+x^12+x^5+1
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  // APB PAGES
  localparam int unsigned APB_ADDR_BITS = 16;
  localparam logic [3:0] PAGE_REGS = 4'h0;
  localparam logic [3:0] PAGE_LINK = 4'h1;
  localparam logic [3:0] PAGE_CLASS = 4'h2;
  localparam logic [3:0] PAGE_PRESCALE = 4'h3;
  localparam logic [3:0] PAGE_TOKEN = 4'h4;
  localparam logic [3:0] PAGE_CMD = 4'h5;
  localparam logic [3:0] PAGE_HISTORY = 4'h6;
  localparam logic [3:0] PAGE_LUMI = 4'h7;  // pages 8 to 15 are the luminosity bins

  // INTERNAL BUS TARGETS
  localparam int unsigned BUS_LINK = 0;
  localparam int unsigned BUS_CLASS = 1;
  localparam int unsigned BUS_PRESCALE = 2;
  localparam int unsigned BUS_TOKEN = 3;
  localparam int unsigned BUS_CMD = 4;
  localparam int unsigned BUS_HISTORY = 5;
  localparam int unsigned BUS_LUMI = 6;
  localparam int unsigned N_BUS_UNITS = 7;

  // COMMAND ENCODINGS
  typedef enum logic [CMD_BITS-1:0] {
    CMD_IGNORE   = 4'b0000,
    CMD_INITIATE = 4'b0001,
    CMD_ABORT    = 4'b0010,
    CMD_ACCEPT   = 4'b0011
  } tt_cmd_e;

  // RETURN SOURCES
  typedef enum logic [1:0] {
    RET_L1  = 2'd0,
    RET_L2  = 2'd1,
    RET_DAQ = 2'd2,
    RET_SW  = 2'd3
  } tt_ret_src_e;

  // LINK FRAME
  typedef struct packed {
    logic [CHANNEL_BITS-1:0] payload;
    logic [XID_BITS-1:0]     xid;
    logic [15:0]             crc;
  } tt_frame_t;

  // COMMAND WORD
  typedef struct packed {
    tt_cmd_e                 cmd;
    logic [DAQ_BITS-1:0]     daq;
    logic [N_PARTITIONS-1:0] mask;
    logic [TOKEN_BITS-1:0]   token;
    logic [XID_BITS-1:0]     xid;
  } tt_cmd_word_t;

  // RESPONSE (same layout as the command word)
  typedef tt_cmd_word_t tt_resp_t;

  // TOKEN RETURN
  typedef struct packed {
    logic [7:0]            reserved;
    logic [TOKEN_BITS-1:0] token;
    logic [XID_BITS-1:0]   xid;
  } tt_return_t;

  // ACTION WORD
  typedef struct packed {
    tt_cmd_e                 trig_cmd;
    logic [DAQ_BITS-1:0]     daq;
    logic [N_PARTITIONS-1:0] mask;
  } tt_action_t;

  // TRIGGER-TYPE RECORD
  typedef struct packed {
    logic [25:0]             xnum;           // aligned crossing number, low bits
    logic [MAX_CHANNELS-1:0] chan_valid;
    logic                    future;
    logic                    past;
    logic [N_PARTITIONS-1:0] mask;           // issued partition mask
    logic [DAQ_BITS-1:0]     daq;
    logic                    minbias;        // minimum bias requested on this crossing
    logic                    class_trigger;  // issued for the winning class
    logic [CLASS_BITS-1:0]   trigger_word;
    logic [EVT_BITS-1:0]     evt_addr;
    logic [XID_BITS-1:0]     xid;
    logic [TOKEN_BITS-1:0]   token;
  } tt_record_t;

  // CROSSING MARKER
  typedef struct packed {
    logic                 valid;      // phase locked
    logic                 run;        // crossing number at or past INIT_XINGS
    logic                 swap;
    logic                 snap;
    logic                 lumi_swap;
    logic                 xid_jump;   // aligned ID is not the previous one plus one
    logic [XNUM_BITS-1:0] xnum;
    logic [EVT_BITS-1:0]  evt_addr;
    logic [XID_BITS-1:0]  xid;        // aligned crossing ID
  } tt_marker_t;

  // RUN CONFIGURATION (shadowed in tt_regs, applied per unit at the swap)
  typedef struct packed {
    logic [XID_BITS-1:0]                       align_latency;
    logic [RATE_BITS-1:0]                      hot_threshold;
    logic                                      auto_mask_en;
    logic                                      stuck0_mask_en;
    logic [MAX_CHANNELS-1:0][CHANNEL_BITS-1:0] nofire;
  } tt_cfg_link_t;

  typedef struct packed {
    logic [HOLD_BITS-1:0]    busy_hold;
    logic [MINBIAS_BITS-1:0] minbias_factor;
    logic [MAX_CLASSES-1:0]  interaction_mask;
  } tt_cfg_class_t;

  typedef struct packed {
    logic [GAP_BITS-1:0]                   min_gap;
    logic [N_BUCKETS-1:0][BUCKET_BITS-1:0] bucket_size;
    logic [N_BUCKETS-1:0][PERIOD_BITS-1:0] bucket_period;
  } tt_cfg_cmd_t;

  typedef struct packed {
    logic [WINDOW_BITS-1:0] past_window;
    logic [WINDOW_BITS-1:0] future_window;
  } tt_cfg_history_t;

  typedef struct packed {logic [AGE_BITS-1:0] age_limit;} tt_cfg_token_t;

  typedef struct packed {logic [N_BUSY_GROUPS-1:0][N_PARTITIONS-1:0] group_mask;} tt_cfg_lumi_t;

  typedef struct packed {
    tt_cfg_link_t    link;
    tt_cfg_class_t   class_cfg;
    tt_cfg_cmd_t     cmd;
    tt_cfg_history_t history;
    tt_cfg_token_t   token;
    tt_cfg_lumi_t    lumi;
  } tt_cfg_t;

  // INTERNAL REGISTER BUS
  typedef struct packed {
    logic                     valid;  // held until the unit answers
    logic                     write;
    logic [APB_ADDR_BITS-1:0] addr;   // full APB byte address
    logic [31:0]              wdata;
  } tt_bus_req_t;

  typedef struct packed {
    logic        ready;  // one-cycle answer
    logic        err;
    logic [31:0] rdata;
  } tt_bus_rsp_t;

  // STAGE A TO C0: ALIGNED WORD
  typedef struct packed {
    tt_marker_t            marker;
    logic [WORD_BITS-1:0]  word;        // masked bits read as zero
    logic [WORD_BITS-1:0]  masked;
    logic [N_CHANNELS-1:0] chan_valid;
  } tt_aligned_t;

  // C0 TO C1: CLASS RESULT
  typedef struct packed {
    tt_marker_t              marker;
    logic                    winner_valid;
    logic [CLASS_BITS-1:0]   winner;
    logic                    minbias;
    logic                    interaction;
    logic [MAX_CLASSES-1:0]  input_match;   // match with valid, unmasked inputs
    logic [N_PARTITIONS-1:0] busy;          // filtered busy of this crossing
    logic [MAX_CHANNELS-1:0] chan_valid;
  } tt_class_res_t;

  // C1 TO C2: TRIGGER DECISION
  typedef struct packed {
    tt_marker_t              marker;
    logic                    initiate;
    logic                    class_trigger;
    logic [CLASS_BITS-1:0]   trigger_word;
    logic                    minbias;
    logic [DAQ_BITS-1:0]     daq;
    logic [N_PARTITIONS-1:0] mask;           // issued partition mask
    logic [MAX_CHANNELS-1:0] chan_valid;
  } tt_decision_t;

  // TOKEN HANDSHAKES BETWEEN TT_CMD AND TT_TOKEN
  typedef struct packed {
    logic                  valid;
    logic [TOKEN_BITS-1:0] token;
    logic [XID_BITS-1:0]   xid;
  } tt_check_req_t;

  typedef struct packed {
    logic                  valid;
    logic [TOKEN_BITS-1:0] token;
  } tt_token_msg_t;

  // FAULT EVENTS (one-cycle pulses; sticky bits live in tt_regs)
  typedef struct packed {
    logic veto_history;
    logic veto_token;
    logic veto_deadtime;
    logic token_stale;
    logic resp_invalid;
    logic ret_duplicate;
    logic ret_unknown;
    logic busy_glitch;
    logic link_stuck;
    logic link_hot;
    logic link_missing;
    logic link_slip;
    logic link_crc;
    logic late_request;
    logic timing;
  } tt_fault_t;

  localparam int unsigned N_FAULTS = $bits(tt_fault_t);

endpackage
