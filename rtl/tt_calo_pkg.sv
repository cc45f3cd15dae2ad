// Shared parameters, word layouts and structures of the calorimeter trigger.

`ifndef TT_CALO_N_ETA
`define TT_CALO_N_ETA 16
`endif
`ifndef TT_CALO_ALIGN_DEPTH
`define TT_CALO_ALIGN_DEPTH 16
`endif
`ifndef TT_CALO_RING_DEPTH
`define TT_CALO_RING_DEPTH 256
`endif
`ifndef TT_CALO_HOT_WINDOW_LOG2
`define TT_CALO_HOT_WINDOW_LOG2 16
`endif

package tt_calo_pkg;

  // BUILD PARAMETERS
  localparam int unsigned N_ETA = `TT_CALO_N_ETA;  // 8 to 16, a multiple of 4
  localparam int unsigned ALIGN_DEPTH = `TT_CALO_ALIGN_DEPTH;  // 4 to 32
  localparam int unsigned RING_DEPTH = `TT_CALO_RING_DEPTH;  // 64 to 1024, a power of two
  localparam int unsigned HOT_WINDOW_LOG2 = `TT_CALO_HOT_WINDOW_LOG2;  // 8 to 16

  // GRID
  localparam int unsigned MAX_ETA = 16;
  localparam int unsigned N_PHI = 16;
  localparam int unsigned TOWER_BITS = 8;
  localparam int unsigned N_TOWERS = N_ETA * N_PHI;
  localparam int unsigned TOWER_INDEX_BITS = 8;  // index 16r+c
  localparam int unsigned ROW_BITS = N_PHI * TOWER_BITS;  // one link payload
  localparam int unsigned N_LANES = 2 * N_ETA;  // lane 2r+(c/8)
  localparam int unsigned LANE_TOWERS = 8;
  localparam int unsigned COLUMN_BITS = N_LANES * TOWER_BITS;  // one look-up cycle
  localparam int unsigned N_COLUMNS = 8;  // look-up cycles per crossing
  localparam int unsigned COLUMN_INDEX_BITS = 3;

  // SUMS AND RESULTS
  localparam int unsigned CLUSTER_BITS = 10;  // 2x2 sum
  localparam int unsigned BLOCK_BITS = 12;  // 4x4 sum
  localparam int unsigned PATCH_BITS = 14;  // 8x8 sum
  localparam int unsigned TOTAL_BITS = 16;
  localparam int unsigned N_BLOCK_ROWS = N_ETA / 4;
  localparam int unsigned N_BLOCK_COLUMNS = 4;
  localparam int unsigned N_PATCHES = (N_BLOCK_ROWS - 1) * N_BLOCK_COLUMNS;
  localparam int unsigned MAX_PATCHES = 12;
  localparam int unsigned PATCH_INDEX_BITS = 4;
  localparam int unsigned N_THRESHOLDS = 3;
  localparam int unsigned MULT_BITS = 4;  // thermometer of at least 1, 2, 3 and 4

  // CROSSINGS
  localparam int unsigned PHASES = 9;
  localparam int unsigned PHASE_BITS = 4;
  localparam int unsigned SW_PHASE = 8;  // software slot of the lane RAMs
  localparam int unsigned XID_BITS = 12;
  localparam int unsigned EVT_BITS = 16;
  localparam int unsigned XNUM_BITS = 32;
  localparam int unsigned INIT_XINGS = 256;  // first running crossing
  localparam int unsigned SWAP_SPACING = 8;  // crossings between two swaps or two snapshots
  localparam int unsigned HOT_COUNT_BITS = HOT_WINDOW_LOG2 + 1;
  localparam int unsigned HOT_LIMIT_BITS = 17;
  localparam int unsigned COUNT_BITS = 32;
  localparam int unsigned MAX_DELAY = 31;
  localparam int unsigned DELAY_BITS = 5;

  // LINKS
  localparam int unsigned IN_FRAME_BITS = ROW_BITS + XID_BITS + 16;  // 156
  localparam int unsigned OUT_WORD_BITS = 16;
  localparam int unsigned OUT_FRAME_BITS = OUT_WORD_BITS + XID_BITS + 16;  // 44
  localparam int unsigned N_OUT = 8;
  localparam logic [15:0] CRC_POLY = 16'h1021;  // x^16+x^12+x^5+1
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  // READOUT
  localparam int unsigned REQ_BITS = 32;
  localparam int unsigned TAG_BITS = 8;
  localparam int unsigned REQ_DEPTH = 16;
  localparam int unsigned RECORD_BITS = 256;
  localparam int unsigned N_RECORD_BUFFERS = 2;
  localparam int unsigned RING_INDEX_BITS = $clog2(RING_DEPTH);
  localparam logic [3:0] STATUS_OK = 4'd0;
  localparam logic [3:0] STATUS_NOT_HELD = 4'd1;

  // APB PAGES
  localparam int unsigned APB_ADDR_BITS = 16;
  localparam logic [3:0] PAGE_REGS = 4'h0;
  localparam logic [3:0] PAGE_LINK = 4'h1;
  localparam logic [3:0] PAGE_LUT = 4'h2;
  localparam logic [3:0] PAGE_OUT = 4'h3;
  localparam logic [3:0] PAGE_RING = 4'h4;

  // INTERNAL BUS TARGETS
  localparam int unsigned BUS_LINK = 0;
  localparam int unsigned BUS_LUT = 1;
  localparam int unsigned BUS_OUT = 2;
  localparam int unsigned BUS_RING = 3;
  localparam int unsigned N_BUS_UNITS = 4;

  // INPUT FRAME
  typedef struct packed {
    logic [ROW_BITS-1:0] payload;  // column c in bits 8c+7 to 8c
    logic [XID_BITS-1:0] xid;
    logic [15:0]         crc;
  } tt_calo_in_frame_t;

  // OUTPUT FRAME (the trigger control unit's link frame)
  typedef struct packed {
    logic [OUT_WORD_BITS-1:0] payload;
    logic [XID_BITS-1:0]      xid;
    logic [15:0]              crc;
  } tt_calo_out_frame_t;

  // CROSSING MARKER
  typedef struct packed {
    logic                 valid;     // phase locked, crossing 0 or later
    logic                 run;       // crossing number at or past INIT_XINGS
    logic                 swap;
    logic                 snap;
    logic                 xid_jump;  // aligned ID is not the previous one plus one
    logic [XNUM_BITS-1:0] xnum;
    logic [EVT_BITS-1:0]  evt_addr;
    logic [XID_BITS-1:0]  xid;       // aligned crossing ID
  } tt_calo_marker_t;

  // RUN CONFIGURATION (shadowed in tt_calo_regs, taken per unit at the swap)
  typedef struct packed {
    logic [XID_BITS-1:0]                               align_latency;
    logic [TOWER_BITS-1:0]                             hot_threshold;
    logic [HOT_LIMIT_BITS-1:0]                         hot_limit;
    logic                                              auto_mask_en;
    logic [N_THRESHOLDS-1:0][TOWER_BITS-1:0]           ht;
    logic [CLUSTER_BITS-1:0]                           cluster_seed;
    logic [N_THRESHOLDS-1:0][CLUSTER_BITS-1:0]         ct;
    logic [N_THRESHOLDS-1:0][PATCH_BITS-1:0]           jp;
    logic [1:0][TOTAL_BITS-1:0]                        et;
    logic [DELAY_BITS-1:0]                             out_delay;
    logic [MAX_ETA-1:0][N_PHI-1:0]                     sw_mask;  // bit c of row r
  } tt_calo_cfg_t;

  // INTERNAL REGISTER BUS
  typedef struct packed {
    logic                     valid;  // held until the unit answers
    logic                     write;
    logic [APB_ADDR_BITS-1:0] addr;   // full APB byte address
    logic [31:0]              wdata;
  } tt_calo_bus_req_t;

  typedef struct packed {
    logic        ready;  // one-cycle answer
    logic        err;
    logic [31:0] rdata;
  } tt_calo_bus_rsp_t;

  // STAGE A TO L: ALIGNED TOWERS (changes at phase 0 of stage L)
  typedef struct packed {
    tt_calo_marker_t                           marker;
    logic [MAX_ETA-1:0]                        link_valid;
    logic [N_ETA-1:0][N_PHI-1:0][TOWER_BITS-1:0] towers;  // raw, zero for an invalid link
  } tt_calo_aligned_t;

  // STAGE L: CALIBRATED COLUMN WORDS
  // Marker and link status hold from phase 0 to phase 8 of stage L; column p is valid at phase
  // p+1 and holds towers (r, p) in lane 2r and (r, p+8) in lane 2r+1.
  typedef struct packed {
    tt_calo_marker_t                         marker;
    logic [MAX_ETA-1:0]                      link_status;  // invalid or fully masked
    logic                                    col_valid;
    logic [COLUMN_INDEX_BITS-1:0]            col_index;
    logic [N_LANES-1:0][TOWER_BITS-1:0]      col_towers;
  } tt_calo_columns_t;

  // STAGE M TO O: CLUSTER RESULT (changes at phase 0 of stage O)
  typedef struct packed {
    tt_calo_marker_t                       marker;
    logic [MAX_ETA-1:0]                    link_status;
    logic [N_THRESHOLDS-1:0]               ht_flags;
    logic [TOWER_BITS-1:0]                 max_tower;
    logic [N_THRESHOLDS-1:0][MULT_BITS-1:0] cluster_mult;  // CT0 in [0]
  } tt_calo_cluster_res_t;

  // STAGE M TO O: JET RESULT (changes at phase 0 of stage O)
  typedef struct packed {
    logic [MAX_PATCHES-1:0]                 jp0_mask;
    logic [MAX_PATCHES-1:0]                 jp1_mask;
    logic [N_THRESHOLDS-1:0][MULT_BITS-1:0] jet_mult;  // JP0 in [0]
    logic [PATCH_BITS-3:0]                  max_patch;  // largest patch Et / 4
    logic [PATCH_INDEX_BITS-1:0]            max_patch_index;
    logic [TOTAL_BITS-1:0]                  total_et;
    logic [1:0]                             et_flags;
  } tt_calo_jet_res_t;

  // STAGE O: TRIGGER WORDS OF ONE CROSSING (valid at phases 1 to 8 of stage O)
  typedef struct packed {
    tt_calo_marker_t                      marker;
    logic [N_OUT-1:0][OUT_WORD_BITS-1:0]  words;  // word 7 is the link status
  } tt_calo_trigger_t;

  // FAULT EVENTS OF ONE PORT CROSSING (held for the whole next crossing)
  typedef struct packed {
    logic not_held;
    logic dropped;
    logic hot;
    logic missing;
    logic slip;
    logic crc;
    logic late_request;
    logic timing;
  } tt_calo_fault_t;

  localparam int unsigned N_FAULTS = $bits(tt_calo_fault_t);

endpackage
