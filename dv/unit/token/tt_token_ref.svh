class tt_token_ref;

  typedef enum int {
    TOKEN_FREE,
    TOKEN_OUTSTANDING,
    TOKEN_RETURNED
  } state_e;

  typedef enum int {
    CLASS_UNKNOWN,
    CLASS_DUPLICATE,
    CLASS_VALID
  } class_e;

  typedef struct {
    bit        is_marker;
    bit [11:0] token;
  } entry_t;

  typedef struct {
    bit [11:0]   token;
    bit [11:0]   xid;
    int unsigned found;  // crossing of the scan that marked it
  } stale_t;

  typedef struct {
    int unsigned src;
    bit [31:0]   data;
  } ret_t;

  // Expected behaviour of one port crossing
  typedef struct {
    int unsigned q;
    bit          issue;
    bit [11:0]   issue_token;
    bit          check;
    bit          check_ok;
    bit          empty_after_check;
    int unsigned n_returns;
    class_e      ret_class[2];
    int unsigned n_markers;
    bit [11:0]   marker_token[2];
    bit          release_valid;
    bit [11:0]   release_token;
    bit          stale_valid;
    bit [11:0]   stale_token;
    bit          avail;
    int unsigned n_unknown;
    int unsigned n_duplicate;
    int unsigned free_start;
    int unsigned free_issue;
    int unsigned free_end;
  } xing_t;

  localparam int unsigned N = tt_pkg::N_TOKENS;
  localparam int unsigned STALE_DEPTH = tt_pkg::STALE_DEPTH;

  // TOKEN STATE
  state_e             state            [N];
  bit                 known            [N];
  bit                 stale            [N];
  bit          [11:0] xid              [N];
  bit          [15:0] issue_time       [N];
  int unsigned        free_list        [$];

  // Allocated tokens 1 to N-1 for random picks, with the position of each
  bit          [11:0] alloc_list       [$];
  int                 alloc_pos        [N];

  // RESPONSE FIFO AND STALE FIFO
  entry_t             fifo             [$];
  stale_t             stale_q          [$];

  // ACTIVE CONFIGURATION
  bit          [15:0] age_limit;

  // COUNTERS, LIVE AND SNAPSHOT
  int unsigned        ret_valid        [4];
  int unsigned        ret_unknown      [4];
  int unsigned        ret_duplicate    [4];
  int unsigned        stale_found;
  int unsigned        snap_valid       [4];
  int unsigned        snap_unknown     [4];
  int unsigned        snap_duplicate   [4];
  int unsigned        snap_stale_found;

  function new();
    for (int unsigned t = 0; t < N; t++) begin
      state[t] = (t == 0) ? TOKEN_OUTSTANDING : TOKEN_FREE;
      known[t] = 0;
      stale[t] = 0;
      xid[t] = '0;
      issue_time[t] = '0;
      alloc_pos[t] = -1;
    end
    for (int unsigned t = 1; t < N; t++) free_list.push_back(t);
    age_limit = '0;
    for (int s = 0; s < 4; s++) begin
      ret_valid[s] = 0;
      ret_unknown[s] = 0;
      ret_duplicate[s] = 0;
      snap_valid[s] = 0;
      snap_unknown[s] = 0;
      snap_duplicate[s] = 0;
    end
    stale_found = 0;
    snap_stale_found = 0;
  endfunction

  function int unsigned free_count();
    return free_list.size();
  endfunction

  function void take_snapshot();
    for (int s = 0; s < 4; s++) begin
      snap_valid[s] = ret_valid[s];
      snap_unknown[s] = ret_unknown[s];
      snap_duplicate[s] = ret_duplicate[s];
    end
    snap_stale_found = stale_found;
  endfunction

  // Snapshot value behind a page 4 counter address, -1 when the address is no counter
  function longint counter_value(bit [15:0] addr);
    bit [11:0] offset = addr[11:0];
    if (offset >= 12'h100 && offset < 12'h110) return snap_valid[offset[3:2]];
    if (offset >= 12'h120 && offset < 12'h130) return snap_unknown[offset[3:2]];
    if (offset >= 12'h140 && offset < 12'h150) return snap_duplicate[offset[3:2]];
    if (offset == 12'h160) return snap_stale_found;
    return -1;
  endfunction

  function class_e classify(bit [11:0] token, bit [11:0] ret_xid);
    if (token == 0 || token >= N) return CLASS_UNKNOWN;
    if (!known[token]) return CLASS_UNKNOWN;
    if (state[token] != TOKEN_OUTSTANDING || xid[token] != ret_xid) return CLASS_DUPLICATE;
    return CLASS_VALID;
  endfunction

  function bit response_ok(bit [11:0] token, bit [11:0] resp_xid);
    if (token == 0 || token >= N) return 0;
    return state[token] == TOKEN_OUTSTANDING && xid[token] == resp_xid;
  endfunction

  function void alloc_add(bit [11:0] token);
    alloc_pos[token] = alloc_list.size();
    alloc_list.push_back(token);
  endfunction

  function void alloc_remove(bit [11:0] token);
    int        pos = alloc_pos[token];
    bit [11:0] last = alloc_list[alloc_list.size()-1];
    alloc_list[pos] = last;
    alloc_pos[last] = pos;
    void'(alloc_list.pop_back());
    alloc_pos[token] = -1;
  endfunction

  function void free_token(bit [11:0] token);
    state[token] = TOKEN_FREE;
    stale[token] = 0;
    free_list.push_back(token);
    alloc_remove(token);
  endfunction

  // ORDER OF EVENTS OF PORT CROSSING Q
  function xing_t crossing(int unsigned q, bit run, bit initiate, bit [11:0] slot_xid,
                           bit check_valid, bit [11:0] check_token, bit [11:0] check_xid,
                           ret_t rets[$]);
    xing_t x;
    x = '{default: 0};
    x.q = q;
    x.free_start = free_list.size();

    // Step 1, issue
    if (initiate) begin
      bit [11:0] token;
      if (free_list.size() == 0) begin
        $error("reference: Initiate decided with an empty free list in crossing %0d", q);
      end else begin
        token = free_list.pop_front();
        state[token] = TOKEN_OUTSTANDING;
        known[token] = 1;
        stale[token] = 0;
        xid[token] = slot_xid;
        issue_time[token] = 16'(q >> tt_pkg::AGE_SHIFT);
        alloc_add(token);
        x.issue = 1;
        x.issue_token = token;
      end
    end
    x.free_issue = free_list.size();

    // Step 2, response check
    if (check_valid) begin
      x.check = 1;
      x.check_ok = response_ok(check_token, check_xid);
      if (x.check_ok) fifo.push_back('{is_marker: 0, token: check_token});
    end
    x.empty_after_check = (fifo.size() == 0);

    // Step 3, returns in order of acceptance
    x.n_returns = rets.size();
    foreach (rets[i]) begin
      bit          [11:0] token = rets[i].data[23:12];
      bit          [11:0] ret_xid = rets[i].data[11:0];
      int unsigned        src = rets[i].src;
      class_e             kind = classify(token, ret_xid);
      if (i < 2) x.ret_class[i] = kind;
      case (kind)
        CLASS_UNKNOWN: begin
          ret_unknown[src]++;
          x.n_unknown++;
        end
        CLASS_DUPLICATE: begin
          ret_duplicate[src]++;
          x.n_duplicate++;
        end
        default: begin
          ret_valid[src]++;
          if (fifo.size() == 0) begin
            free_token(token);
          end else begin
            state[token] = TOKEN_RETURNED;
            fifo.push_back('{is_marker: 1, token: token});
            if (x.n_markers < 2) x.marker_token[x.n_markers] = token;
            x.n_markers++;
          end
        end
      endcase
    end

    // Step 4, FIFO head
    if (fifo.size() > 0) begin
      if (fifo[0].is_marker) begin
        x.release_valid = 1;
        x.release_token = fifo[0].token;
        if (state[fifo[0].token] != TOKEN_RETURNED) begin
          $error("reference: marker of token %0d that is not returned", fifo[0].token);
        end
        free_token(fifo[0].token);
        void'(fifo.pop_front());
      end else if (!initiate) begin
        void'(fifo.pop_front());
      end
    end

    // Step 5, age scan
    if (run) begin
      int unsigned token = q % N;
      if (token != 0 && state[token] == TOKEN_OUTSTANDING && !stale[token] && age_limit != 0) begin
        bit [15:0] age = 16'(q >> tt_pkg::AGE_SHIFT) - issue_time[token];
        if (age > age_limit && stale_q.size() < STALE_DEPTH) begin
          stale[token] = 1;
          stale_q.push_back('{token: 12'(token), xid: xid[token], found: q});
          stale_found++;
          x.stale_valid = 1;
          x.stale_token = 12'(token);
        end
      end
    end

    // Step 6, token for the next decision
    x.avail = (free_list.size() != 0);
    x.free_end = free_list.size();
    return x;
  endfunction

endclass
