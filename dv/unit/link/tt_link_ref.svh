class tt_link_ref;

  localparam int unsigned NCH = tt_pkg::N_CHANNELS;
  localparam int unsigned DEPTH = tt_pkg::ALIGN_DEPTH;
  localparam int unsigned WB = tt_pkg::WORD_BITS;
  localparam int unsigned WINDOW = 1 << tt_pkg::RATE_WINDOW_LOG2;

  typedef struct packed {
    logic [WB-1:0]  word;
    logic [WB-1:0]  masked;
    logic [NCH-1:0] chan_valid;
    logic [WB-1:0]  raw;
  } aligned_t;

  // Events of one kind counted in the current crossing
  typedef struct {
    int unsigned crc;
    int unsigned slip;
    int unsigned missing;
    int unsigned hot;
    int unsigned stuck;
  } events_t;

  // ALIGNMENT STATE
  bit                   slot_full        [NCH] [DEPTH];
  bit          [  15:0] slot_data        [NCH] [DEPTH];
  bit                   offset_valid     [NCH];
  bit          [  11:0] offset           [NCH];
  bit          [  11:0] aligned_id;
  bit          [  11:0] local_id;
  bit                   running;

  // ACTIVE CONFIGURATION
  bit          [  15:0] nofire           [NCH];
  bit          [  16:0] hot_threshold;
  bit                   auto_mask_en;
  bit                   stuck0_mask_en;

  // MASKS, FLAGS AND RATE MONITORS
  bit          [WB-1:0] sw_mask;
  bit          [WB-1:0] auto_mask;
  bit          [WB-1:0] hot;
  bit          [WB-1:0] stuck1;
  bit          [WB-1:0] stuck0;
  int unsigned          rate             [ WB];
  int unsigned          window_ends;

  // COUNTERS, LIVE AND SNAPSHOT
  int unsigned          crc_errors       [NCH];
  int unsigned          slips            [NCH];
  int unsigned          missing          [NCH];
  int unsigned          hot_events       [NCH];
  int unsigned          stuck_events     [NCH];
  int unsigned          snap_crc_errors  [NCH];
  int unsigned          snap_slips       [NCH];
  int unsigned          snap_missing     [NCH];
  int unsigned          snap_hot_events  [NCH];
  int unsigned          snap_stuck_events[NCH];

  events_t              events;

  function new();
    for (int c = 0; c < NCH; c++) begin
      for (int i = 0; i < DEPTH; i++) begin
        slot_full[c][i] = 0;
        slot_data[c][i] = '0;
      end
      offset_valid[c] = 0;
      offset[c] = '0;
      nofire[c] = '0;
      crc_errors[c] = 0;
      slips[c] = 0;
      missing[c] = 0;
      hot_events[c] = 0;
      stuck_events[c] = 0;
      snap_crc_errors[c] = 0;
      snap_slips[c] = 0;
      snap_missing[c] = 0;
      snap_hot_events[c] = 0;
      snap_stuck_events[c] = 0;
    end
    aligned_id = '0;
    local_id = '0;
    running = 0;
    hot_threshold = 17'h10000;
    auto_mask_en = 0;
    stuck0_mask_en = 0;
    sw_mask = '0;
    auto_mask = '0;
    hot = '0;
    stuck1 = '0;
    stuck0 = '0;
    foreach (rate[b]) rate[b] = 0;
    window_ends = 0;
    events = '{default: 0};
  endfunction

  static function bit [15:0] crc16(bit [27:0] data);
    bit [15:0] crc = tt_pkg::CRC_INIT;
    for (int i = 27; i >= 0; i--) begin
      bit feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= tt_pkg::CRC_POLY;
    end
    return crc;
  endfunction

  static function bit [43:0] make_frame(bit [15:0] payload, bit [11:0] id);
    return {payload, id, crc16({payload, id})};
  endfunction

  // STAGE A OF ONE CROSSING
  function aligned_t crossing(tt_pkg::tt_marker_t marker, tt_pkg::tt_cfg_link_t cfg,
                              bit [11:0] local_xid);
    aligned_t out;
    bit [WB-1:0] mask;
    int unsigned index;

    events = '{default: 0};
    if (marker.snap) begin
      snap_crc_errors = crc_errors;
      snap_slips = slips;
      snap_missing = missing;
      snap_hot_events = hot_events;
      snap_stuck_events = stuck_events;
    end
    if (marker.swap) begin
      for (int c = 0; c < NCH; c++) nofire[c] = cfg.nofire[c];
      hot_threshold  = cfg.hot_threshold;
      auto_mask_en   = cfg.auto_mask_en;
      stuck0_mask_en = cfg.stuck0_mask_en;
    end
    if (marker.xid_jump) begin
      for (int c = 0; c < NCH; c++) begin
        for (int i = 0; i < DEPTH; i++) slot_full[c][i] = 0;
        offset_valid[c] = 0;
      end
    end

    // Read and refill the slot of A(m)
    index = marker.xid % DEPTH;
    out   = '0;
    for (int c = 0; c < NCH; c++) begin
      out.chan_valid[c]   = slot_full[c][index];
      out.raw[16*c+:16]   = slot_full[c][index] ? slot_data[c][index] : nofire[c];
      slot_full[c][index] = 0;
      if (marker.run && !out.chan_valid[c]) begin
        missing[c]++;
        events.missing++;
      end
    end
    mask = sw_mask | auto_mask;
    out.word = out.raw & ~mask;
    out.masked = mask;

    // Rate monitors over windows of running crossings
    if (marker.run) begin
      for (int b = 0; b < WB; b++) rate[b] += out.raw[b];
      if (((marker.xnum - tt_pkg::INIT_XINGS) % WINDOW) == WINDOW - 1) window_end();
    end

    aligned_id = marker.xid;
    local_id = local_xid;
    running = marker.run;
    return out;
  endfunction

  function void window_end();
    bit [WB-1:0] new_hot;
    bit [WB-1:0] new_stuck1;
    bit [WB-1:0] new_stuck0;
    for (int b = 0; b < WB; b++) begin
      new_hot[b] = rate[b] > hot_threshold;
      new_stuck1[b] = rate[b] == WINDOW;
      new_stuck0[b] = rate[b] == 0;
      if (new_hot[b] && !hot[b]) begin
        hot_events[b/16]++;
        events.hot++;
      end
      if ((new_stuck1[b] && !stuck1[b]) || (new_stuck0[b] && !stuck0[b])) begin
        stuck_events[b/16]++;
        events.stuck++;
      end
      rate[b] = 0;
    end
    hot = new_hot;
    stuck1 = new_stuck1;
    stuck0 = new_stuck0;
    if (auto_mask_en) auto_mask |= hot;
    if (stuck0_mask_en) auto_mask |= stuck0;
    window_ends++;
  endfunction

  // ONE FRAME, IN THE CROSSING OF THE LAST CALL TO crossing()
  function void frame(int unsigned channel, bit [43:0] data);
    bit [15:0] payload = data[43:28];
    bit [11:0] id = data[27:16];
    bit [11:0] distance = id - aligned_id;
    bit [11:0] arrival = local_id - id;
    bit        slip = 0;
    if (crc16(data[43:16]) != data[15:0]) begin
      if (running) begin
        crc_errors[channel]++;
        events.crc++;
      end
      return;
    end
    if (distance >= 1 && distance <= DEPTH) begin
      int unsigned index = id % DEPTH;
      if (slot_full[channel][index]) begin
        slip = 1;
      end else begin
        slot_full[channel][index] = 1;
        slot_data[channel][index] = payload;
      end
    end else begin
      slip = 1;
    end
    if (offset_valid[channel] && offset[channel] != arrival) slip = 1;
    offset_valid[channel] = 1;
    offset[channel] = arrival;
    if (slip && running) begin
      slips[channel]++;
      events.slip++;
    end
  endfunction

  // REGISTER ACCESS, -1 FOR AN ACCESS THAT ENDS WITH AN ERROR
  function bit [31:0] vector_word(bit [WB-1:0] vector, int unsigned w);
    bit [255:0] wide = 256'(vector);
    return wide[32*w+:32];
  endfunction

  function longint read(bit [15:0] addr);
    int unsigned offset_in_page = addr[11:0];
    int unsigned w = offset_in_page[4:2];
    int unsigned c = offset_in_page[5:2];
    if (addr[15:12] != tt_pkg::PAGE_LINK) return -1;
    if (offset_in_page < 12'h020) return vector_word(sw_mask, w);
    if (offset_in_page < 12'h040) return vector_word(auto_mask, w);
    if (offset_in_page < 12'h060) return vector_word(hot, w);
    if (offset_in_page < 12'h080) return vector_word(stuck1, w);
    if (offset_in_page < 12'h0A0) return vector_word(stuck0, w);
    if (offset_in_page < 12'h100) return -1;
    if (offset_in_page >= 12'h240) return -1;
    if (c >= NCH) return 0;
    case (offset_in_page[11:6])
      6'h04:   return snap_crc_errors[c];
      6'h05:   return snap_slips[c];
      6'h06:   return snap_missing[c];
      6'h07:   return snap_hot_events[c];
      default: return snap_stuck_events[c];
    endcase
  endfunction

  function bit write(bit [15:0] addr, bit [31:0] data);
    int unsigned offset_in_page = addr[11:0];
    int unsigned w = offset_in_page[4:2];
    bit [255:0] wide;
    if (addr[15:12] != tt_pkg::PAGE_LINK) return 0;
    if (offset_in_page < 12'h020) begin
      wide = 256'(sw_mask);
      wide[32*w+:32] = data;
      sw_mask = WB'(wide);
      return 1;
    end
    if (offset_in_page < 12'h040) begin
      wide = '0;
      wide[32*w+:32] = data;
      auto_mask &= ~WB'(wide);
      return 1;
    end
    return 0;
  endfunction

endclass
