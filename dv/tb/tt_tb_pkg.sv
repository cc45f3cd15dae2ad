package tt_tb_pkg;

  import tt_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" context function void tt_model_init(
    input int n_channels,
    input int n_classes,
    input int n_tokens,
    input int align_depth
  );
  import "DPI-C" context function void tt_model_early_cycle(
    input int phase,
    input int busy32
  );
  import "DPI-C" context function void tt_model_bad_strobe();
  import "DPI-C" context function void tt_model_frame(
    input int     channel,
    input longint frame44
  );
  import "DPI-C" context function void tt_model_busy(
    input int phase,
    input int busy32
  );
  import "DPI-C" context function void tt_model_lumi(
    input int lumi16,
    input int pol4
  );
  import "DPI-C" context function void tt_model_response(input longint tdata64);
  import "DPI-C" context function void tt_model_return(
    input int source,
    input int tdata32
  );
  import "DPI-C" context function void tt_model_record_taken();
  import "DPI-C" context function int tt_model_apb_write(
    input int addr,
    input int data
  );
  import "DPI-C" context function int tt_model_apb_write_strobe(
    input int addr,
    input int data,
    input int strobe
  );
  import "DPI-C" context function int tt_model_apb_read(
    input  int addr,
    output int data
  );
  import "DPI-C" context function int tt_model_read_care();
  import "DPI-C" context function int tt_model_irq();
  import "DPI-C" context function void tt_model_end_crossing();
  import "DPI-C" context function longint tt_model_slot();
  import "DPI-C" context function int tt_model_record_pop(output bit [127:0] rec128);
  import "DPI-C" context function int tt_model_free_count();
  import "DPI-C" context function int tt_model_resp_ahead();
  import "DPI-C" context function int tt_model_protocol_errors();

  // SIMULATOR ERROR COUNT
  import "DPI-C" function void tt_tb_error_limit(input int limit);
  import "DPI-C" function int tt_tb_error_count();

  // PAGE 0
  localparam int unsigned REG_ID = 'h0000;
  localparam int unsigned REG_PARAMS = 'h0004;
  localparam int unsigned REG_STATUS = 'h000C;
  localparam int unsigned REG_IRQ_STATUS = 'h0010;
  localparam int unsigned REG_IRQ_ENABLE = 'h0014;
  localparam int unsigned REG_XNUM = 'h0018;
  localparam int unsigned REG_XID = 'h001C;
  localparam int unsigned REG_SWAP_AT = 'h0040;
  localparam int unsigned REG_SNAP_AT = 'h0044;
  localparam int unsigned REG_LUMI_SWAP_AT = 'h0048;
  localparam int unsigned REG_PTR_RESET_AT = 'h004C;
  localparam int unsigned REG_XID_LOAD_AT = 'h0050;
  localparam int unsigned REG_EVT_RESET_VALUE = 'h0054;
  localparam int unsigned REG_XID_LOAD_VALUE = 'h0058;
  localparam int unsigned REG_TIMING_FAULTS = 'h0060;
  localparam int unsigned REG_LATE_REQUESTS = 'h0064;
  localparam int unsigned REG_ALIGN_LATENCY = 'h0100;
  localparam int unsigned REG_HOT_THRESHOLD = 'h0104;
  localparam int unsigned REG_LINK_CTRL = 'h0108;
  localparam int unsigned REG_BUSY_HOLD = 'h010C;
  localparam int unsigned REG_MINBIAS_FACTOR = 'h0110;
  localparam int unsigned REG_INTERACTION_LO = 'h0114;
  localparam int unsigned REG_INTERACTION_HI = 'h0118;
  localparam int unsigned REG_MIN_GAP = 'h011C;
  localparam int unsigned REG_BUCKET0_SIZE = 'h0120;
  localparam int unsigned REG_BUCKET0_PERIOD = 'h0124;
  localparam int unsigned REG_BUCKET1_SIZE = 'h0128;
  localparam int unsigned REG_BUCKET1_PERIOD = 'h012C;
  localparam int unsigned REG_PAST_WINDOW = 'h0130;
  localparam int unsigned REG_FUTURE_WINDOW = 'h0134;
  localparam int unsigned REG_AGE_LIMIT = 'h0138;
  localparam int unsigned REG_NOFIRE = 'h0140;
  localparam int unsigned REG_GROUP_MASK = 'h0180;

  // STATUS BITS
  localparam int unsigned ST_LOCKED = 0;
  localparam int unsigned ST_RUNNING = 1;
  localparam int unsigned ST_SWAP_PENDING = 2;
  localparam int unsigned ST_SWAP_BUSY = 3;
  localparam int unsigned ST_SNAP_PENDING = 4;
  localparam int unsigned ST_SNAP_BUSY = 5;
  localparam int unsigned ST_LUMI_PENDING = 6;
  localparam int unsigned ST_LUMI_BUSY = 7;
  localparam int unsigned ST_PTR_PENDING = 8;
  localparam int unsigned ST_XID_PENDING = 9;
  localparam int unsigned ST_LUMI_TABLE = 10;

  // IRQ_STATUS BITS
  localparam int unsigned IRQ_TIMING = 0;
  localparam int unsigned IRQ_LATE = 1;
  localparam int unsigned IRQ_CRC = 2;
  localparam int unsigned IRQ_SLIP = 3;
  localparam int unsigned IRQ_MISSING = 4;
  localparam int unsigned IRQ_HOT = 5;
  localparam int unsigned IRQ_STUCK = 6;
  localparam int unsigned IRQ_GLITCH = 7;
  localparam int unsigned IRQ_UNKNOWN_RET = 8;
  localparam int unsigned IRQ_DUPLICATE_RET = 9;
  localparam int unsigned IRQ_INVALID_RESP = 10;
  localparam int unsigned IRQ_STALE = 11;
  localparam int unsigned IRQ_DEADTIME = 12;
  localparam int unsigned IRQ_TOKEN_VETO = 13;
  localparam int unsigned IRQ_HISTORY_VETO = 14;
  localparam logic [31:0] IRQ_ALL = 32'h0000_7FFF;

  // PAGE 1, LINK RECEIVER
  localparam int unsigned REG_SW_MASK = 'h1000;
  localparam int unsigned REG_AUTO_MASK = 'h1020;
  localparam int unsigned REG_HOT = 'h1040;
  localparam int unsigned REG_STUCK1 = 'h1060;
  localparam int unsigned REG_STUCK0 = 'h1080;
  localparam int unsigned REG_CRC_ERRORS = 'h1100;
  localparam int unsigned REG_SLIPS = 'h1140;
  localparam int unsigned REG_MISSING = 'h1180;
  localparam int unsigned REG_HOT_EVENTS = 'h11C0;
  localparam int unsigned REG_STUCK_EVENTS = 'h1200;

  // PAGE 2, CLASSES
  localparam int unsigned REG_STAGE_MASK = 'h2000;
  localparam int unsigned REG_STAGE_VALUE = 'h2020;
  localparam int unsigned REG_STAGE_IDLE = 'h2040;
  localparam int unsigned REG_STAGE_ENABLE = 'h2044;
  localparam int unsigned REG_ROW_WRITE = 'h2080;
  localparam int unsigned REG_ROW_READ = 'h2084;
  localparam int unsigned REG_GLITCHES = 'h2100;

  // PAGE 3, PRESCALE
  localparam int unsigned REG_FACTOR = 'h3000;
  localparam int unsigned REG_RAW = 'h3100;
  localparam int unsigned REG_ACCEPTED = 'h3300;
  localparam int unsigned REG_MB_RAW = 'h3500;
  localparam int unsigned REG_MB_ACCEPTED = 'h3508;

  // PAGE 4, TOKENS
  localparam int unsigned REG_RECLAIM = 'h4000;
  localparam int unsigned REG_STALE = 'h4004;
  localparam int unsigned REG_FREE_COUNT = 'h4008;
  localparam int unsigned REG_ALLOCATED_COUNT = 'h400C;
  localparam int unsigned REG_RET_VALID = 'h4100;
  localparam int unsigned REG_RET_UNKNOWN = 'h4120;
  localparam int unsigned REG_RET_DUPLICATE = 'h4140;
  localparam int unsigned REG_STALE_FOUND = 'h4160;

  // PAGE 5, COMMAND
  localparam int unsigned REG_ACTION_CMD = 'h5000;
  localparam int unsigned REG_ACTION_MASK = 'h5004;
  localparam int unsigned REG_CMD_COUNTERS = 'h5400;
  localparam int unsigned N_CMD_COUNTERS = 14;
  localparam int unsigned REG_INITIATES = 'h5400;
  localparam int unsigned REG_RESP_BAD_CMD = 'h5410;
  localparam int unsigned REG_RESP_BAD_TOKEN = 'h5414;
  localparam int unsigned REG_VETO_TOKEN = 'h5418;
  localparam int unsigned REG_VETO_HISTORY = 'h541C;
  localparam int unsigned REG_VETO_GAP = 'h5420;
  localparam int unsigned REG_VETO_BUCKET0 = 'h5424;
  localparam int unsigned REG_VETO_BUCKET1 = 'h5428;
  localparam int unsigned REG_VETO_RUN = 'h542C;
  localparam int unsigned REG_VETO_RESPONSE = 'h5430;
  localparam int unsigned REG_RESP_OCCUPANCY = 'h5440;

  // PAGE 6, HISTORY
  localparam int unsigned REG_HIST_OCCUPANCY = 'h6000;
  localparam int unsigned REG_RECORDS_SENT = 'h6004;

  // PAGES 7 TO 15, LUMINOSITY
  localparam int unsigned REG_INPUT_COUNT = 'h7000;
  localparam int unsigned REG_LUMI_BIN = 'h8000;

  localparam int unsigned ID_VALUE = 'h54540101;

  // TIMING RULES
  localparam longint LUMI_SWAP_SPACING = 1024;  // crossings between two luminosity swaps
  localparam longint SWAP_BUSY_XINGS = 60;  // swap and snapshot busy never from s+60 on
  localparam longint LUMI_BUSY_XINGS = 1024;

  // Token and luminosity pages refuse every access before the first running crossing.
  function automatic bit refused_until_running(logic [15:0] addr);
    return addr[15:12] == 4'd4 || addr[15:12] >= 4'd7;
  endfunction

  // COMMAND WORD FIELDS
  function automatic int unsigned cmd_of(logic [63:0] word);
    return int'(word[63:60]);
  endfunction

  function automatic int unsigned token_of(logic [63:0] word);
    return int'(word[23:12]);
  endfunction

  function automatic int unsigned xid_of(logic [63:0] word);
    return int'(word[11:0]);
  endfunction

  function automatic logic [63:0] make_word(int unsigned cmd, int unsigned daq,
                                            logic [31:0] mask, int unsigned token,
                                            int unsigned xid);
    return {cmd[3:0], daq[3:0], mask, token[11:0], xid[11:0]};
  endfunction

  // LINK FRAMES
  // Bitwise CRC-16, polynomial 0x1021, seeded with 0xFFFF, message bits 43:16 taken MSB first.
  function automatic logic [15:0] frame_crc(logic [27:0] message);
    logic [15:0] crc;
    logic        feedback;
    crc = 16'hFFFF;
    for (int i = 27; i >= 0; i--) begin
      feedback = crc[15] ^ message[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  function automatic logic [43:0] make_frame(logic [15:0] payload, logic [11:0] xid);
    return {payload, xid, frame_crc({payload, xid})};
  endfunction

  function automatic bit frame_good(logic [43:0] frame);
    return frame_crc(frame[43:16]) == frame[15:0];
  endfunction

  `include "tt_tb_random.svh"

  function automatic bit chance_permille(int unsigned permille);
    return rnd(1000) < permille;
  endfunction

endpackage
