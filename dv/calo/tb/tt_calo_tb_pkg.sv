package tt_calo_tb_pkg;

  import tt_calo_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void tt_calo_model_init(
    input int n_eta,
    input int align_depth,
    input int ring_depth,
    input int hot_window_log2
  );
  import "DPI-C" function void tt_calo_model_begin_crossing();
  import "DPI-C" function void tt_calo_model_lock();
  import "DPI-C" function void tt_calo_model_bad_strobe(input int phase);
  import "DPI-C" function void tt_calo_model_frame(
    input int         phase,
    input int         link,
    input bit [155:0] frame156
  );
  import "DPI-C" function void tt_calo_model_request(
    input int phase,
    input int tdata32
  );
  import "DPI-C" function int tt_calo_model_apb_write(
    input int phase,
    input int addr,
    input int data,
    input int strobe
  );
  import "DPI-C" function int tt_calo_model_apb_read(
    input  int phase,
    input  int addr,
    output int data
  );
  import "DPI-C" function int tt_calo_model_read_alt();
  import "DPI-C" function int tt_calo_model_record_beat(
    input  int         phase,
    output bit [255:0] beat256,
    output int         last
  );
  import "DPI-C" function int tt_calo_model_frames(output bit [351:0] frames352);
  import "DPI-C" function int tt_calo_model_tready(input int phase);
  import "DPI-C" function int tt_calo_model_irq(input int phase);
  import "DPI-C" function longint tt_calo_model_crossing();
  import "DPI-C" function int tt_calo_model_evt_addr(input longint crossing);
  import "DPI-C" function int tt_calo_model_aligned_xid(input longint crossing);
  import "DPI-C" function int tt_calo_model_table(
    input int tower,
    input int raw
  );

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
  localparam int unsigned REG_PTR_RESET_AT = 'h004C;
  localparam int unsigned REG_XID_LOAD_AT = 'h0050;
  localparam int unsigned REG_EVT_RESET_VALUE = 'h0054;
  localparam int unsigned REG_XID_LOAD_VALUE = 'h0058;
  localparam int unsigned REG_TIMING_FAULTS = 'h0060;
  localparam int unsigned REG_LATE_REQUESTS = 'h0064;
  localparam int unsigned REG_ALIGN_LATENCY = 'h0100;
  localparam int unsigned REG_HOT_THRESHOLD = 'h0104;
  localparam int unsigned REG_HOT_LIMIT = 'h0108;
  localparam int unsigned REG_HOT_CTRL = 'h010C;
  localparam int unsigned REG_HT0 = 'h0110;
  localparam int unsigned REG_CLUSTER_SEED = 'h011C;
  localparam int unsigned REG_CT0 = 'h0120;
  localparam int unsigned REG_JP0 = 'h012C;
  localparam int unsigned REG_ET0 = 'h0138;
  localparam int unsigned REG_OUT_DELAY = 'h0140;
  localparam int unsigned REG_SW_MASK = 'h0180;

  // PAGES 1 TO 4
  localparam int unsigned REG_CRC_ERRORS = 'h1000;
  localparam int unsigned REG_SLIPS = 'h1040;
  localparam int unsigned REG_MISSING = 'h1080;
  localparam int unsigned REG_AUTO_MASK = 'h2000;
  localparam int unsigned REG_HOT = 'h2040;
  localparam int unsigned REG_HOT_EVENTS = 'h2080;
  localparam int unsigned REG_TABLE_ADDR = 'h2100;
  localparam int unsigned REG_TABLE_DATA = 'h2104;
  localparam int unsigned REG_CROSSINGS_SENT = 'h3000;
  localparam int unsigned REG_DROPPED = 'h3004;
  localparam int unsigned REG_RECORDS_OK = 'h4000;
  localparam int unsigned REG_RECORDS_NOT_HELD = 'h4004;

  // STATUS BITS
  localparam int unsigned ST_LOCKED = 0;
  localparam int unsigned ST_RUNNING = 1;
  localparam int unsigned ST_SWAP_PENDING = 2;
  localparam int unsigned ST_STARTED = 3;
  localparam int unsigned ST_SNAP_PENDING = 4;
  localparam int unsigned ST_PTR_PENDING = 8;
  localparam int unsigned ST_XID_PENDING = 9;

  // ACCESS WAITS, setup cycle to completing cycle
  localparam int unsigned WAIT_REFUSED = 2;
  localparam int unsigned WAIT_PAGE0 = 3;
  localparam int unsigned WAIT_UNIT = 4;
  localparam int unsigned WAIT_TABLE = 14;

  // REGISTER MAP
  function automatic bit reg_mapped(logic [15:0] addr);
    logic [11:0] offset;
    offset = addr[11:0];
    if (addr[1:0] != 2'd0) return 1'b0;
    case (addr[15:12])
      4'h0: begin
        if (offset <= 12'h01C) return offset != 12'h008;
        if (offset >= 12'h040 && offset <= 12'h064) return offset != 12'h048 && offset != 12'h05C;
        if (offset >= 12'h100 && offset <= 12'h140) return 1'b1;
        return offset >= 12'h180 && offset <= 12'h1BC;
      end
      4'h1: return offset <= 12'h0BC;
      4'h2: return offset <= 12'h080 || offset == 12'h100 || offset == 12'h104;
      4'h3, 4'h4: return offset <= 12'h004;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit reg_read_only(logic [15:0] addr);
    case (addr[15:12])
      4'h0: return addr[11:0] <= 12'h00C || addr[11:0] == 12'h018 || addr[11:0] == 12'h01C ||
                   addr[11:0] == 12'h060 || addr[11:0] == 12'h064;
      4'h1, 4'h3, 4'h4: return 1'b1;
      4'h2: return addr[11:0] >= 12'h040 && addr[11:0] <= 12'h080;
      default: return 1'b0;
    endcase
  endfunction

  // Longest wait of an access, from the access waits table of the specification. A TABLE_DATA
  // access refused in the start-up interval is refused in its software slot, so it keeps the
  // bound of a table access.
  function automatic int unsigned access_wait_limit(bit write, logic [15:0] addr, logic [3:0] strb);
    if (!reg_mapped(addr)) return WAIT_REFUSED;
    if (write && (strb != 4'hF || reg_read_only(addr))) return WAIT_REFUSED;
    if (addr == 16'(REG_TABLE_DATA)) return WAIT_TABLE;
    if (addr[15:12] == 4'h0) return WAIT_PAGE0;
    return WAIT_UNIT;
  endfunction

  // LINK FRAMES
  // Bitwise CRC-16, polynomial 0x1021, seeded with 0xFFFF, over the low bits of the message, MSB
  // first.
  function automatic logic [15:0] crc16(logic [139:0] message, int unsigned bits);
    logic [15:0] crc;
    logic        feedback;
    crc = 16'hFFFF;
    for (int i = int'(bits) - 1; i >= 0; i--) begin
      feedback = crc[15] ^ message[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ CRC_POLY;
    end
    return crc;
  endfunction

  function automatic logic [155:0] make_tower_frame(logic [127:0] payload, logic [11:0] xid);
    return {payload, xid, crc16({payload, xid}, 140)};
  endfunction

  `include "tt_tb_random.svh"

endpackage
