  // BUSY FILTER FROM THE DRIVEN LINES
  logic [15:0]             spec_hold = '0;  // BUSY_HOLD of the cycle being sampled
  logic [15:0]             spec_hold_shadow = '0;
  logic [15:0]             spec_hold_next = '0;
  longint                  spec_hold_at = -1;  // first cycle of port crossing s+1
  int unsigned             spec_low_run[N_PARTITIONS];
  logic [N_PARTITIONS-1:0] spec_busy[RING];  // filtered vector of each crossing
  logic [N_PARTITIONS-1:0] spec_busy_raw[RING];  // busy_i of its last cycle
  longint                  spec_glitches[N_PARTITIONS];
  longint                  spec_glitches_snap[N_PARTITIONS];
  longint                  busy_initiates_checked = 0;
  longint                  busy_initiates_held = 0;  // a partition held busy while its line was low
  longint                  busy_glitches_total = 0;

  // MINIMUM BIAS AND MINIMUM GAP OF EVERY ALIGNED CROSSING
  int unsigned             spec_mb_factor_shadow = 0;
  int unsigned             spec_mb_factor = 0;
  int unsigned             spec_mb_count = 0;
  int unsigned             spec_gap_shadow = 0;
  int unsigned             spec_gap_active = 0;
  bit                      spec_mb_request[RING];
  int unsigned             spec_gap[RING];
  longint                  spec_mb_raw = 0;
  longint                  spec_mb_raw_snap = 0;
  bit                      mb_slot_check = 1'b0;  // every slot predicted from minimum bias alone
  longint                  mb_slots_checked = 0;
  longint                  mb_records_checked = 0;

  // REQUESTS AND STATUS
  longint                  last_lumi_raised = -1000;
  longint                  lumi_swaps_raised = 0;
  longint                  last_snap_raised = -1000;
  longint                  last_ptr_raised = -1000;
  longint                  last_xid_raised = -1000;
  longint                  status_set_checks[11];
  longint                  status_clear_checks[11];

  // INTERRUPT
  logic [31:0]             spec_irq_enable = '0;
  longint                  spec_irq_enable_cycle = 0;
  longint                  spec_irq_due = -1;
  bit                      spec_irq_reported = 1'b0;
  longint                  irq_line_checks = 0;

  // RECORDS KEPT FOR COUNTER CHECKS
  typedef struct {
    longint crossing;
    bit     class_trigger;
    int     trigger_word;
  } record_note_t;

  bit           keep_record_notes = 1'b0;
  record_note_t record_notes[$];

  // SHADOW REGISTERS TAKEN THROUGH A SWAP
  localparam int SHADOW_GROUPS = 20;
  bit     shadow_dirty[SHADOW_GROUPS];
  longint shadow_swapped[SHADOW_GROUPS];

  function automatic string shadow_name(int group);
    case (group)
      0: return "ALIGN_LATENCY";
      1: return "HOT_THRESHOLD";
      2: return "LINK_CTRL";
      3: return "BUSY_HOLD";
      4: return "MINBIAS_FACTOR";
      5: return "INTERACTION_MASK_LO";
      6: return "INTERACTION_MASK_HI";
      7: return "MIN_GAP";
      8: return "BUCKET0_SIZE";
      9: return "BUCKET0_PERIOD";
      10: return "BUCKET1_SIZE";
      11: return "BUCKET1_PERIOD";
      12: return "PAST_WINDOW";
      13: return "FUTURE_WINDOW";
      14: return "AGE_LIMIT";
      15: return "NOFIRE";
      16: return "GROUP_MASK";
      17: return "FACTOR";
      18: return "class table";
      default: return "action table";
    endcase
  endfunction

  function automatic int shadow_group(int unsigned addr);
    if (addr >= REG_ALIGN_LATENCY && addr <= REG_AGE_LIMIT) begin
      return int'((addr - REG_ALIGN_LATENCY) / 4);
    end
    if (addr >= REG_NOFIRE && addr < REG_NOFIRE + 4 * MAX_CHANNELS) return 15;
    if (addr >= REG_GROUP_MASK && addr < REG_GROUP_MASK + 4 * N_BUSY_GROUPS) return 16;
    if (addr >= REG_FACTOR && addr < REG_FACTOR + 4 * MAX_CLASSES) return 17;
    if (addr == REG_ROW_WRITE) return 18;
    if (addr >= REG_ACTION_CMD && addr < REG_ACTION_CMD + 8 * ACTION_ROWS && addr % 8 == 0) return 19;
    return -1;
  endfunction

  // Fails for every group of the list that no swap after start-up has taken.
  function automatic void require_shadow_groups(int groups[$]);
    foreach (groups[i]) begin
      if (shadow_swapped[groups[i]] == 0) begin
        fail($sformatf("shadow register %s never written and swapped after start-up",
                       shadow_name(groups[i])));
      end
    end
  endfunction

  function automatic void print_shadow_figure();
    string taken;
    string missing;
    int    count;
    taken = "";
    missing = "";
    count = 0;
    for (int g = 0; g < SHADOW_GROUPS; g++) begin
      if (shadow_swapped[g] > 0) begin
        count++;
        taken = {taken, " ", shadow_name(g)};
      end else begin
        missing = {missing, " ", shadow_name(g)};
      end
    end
    $display("FIGURE shadow registers written and swapped after start-up: %0d of %0d (taken:%s; not taken:%s)",
             count, SHADOW_GROUPS, taken, missing == "" ? " none" : missing);
  endfunction

  // RESET
  function automatic void spec_reset();
    spec_hold = '0;
    spec_hold_shadow = '0;
    spec_hold_next = '0;
    spec_hold_at = -1;
    for (int p = 0; p < N_PARTITIONS; p++) begin
      spec_low_run[p] = 16'hFFFF;
      spec_glitches[p] = 0;
      spec_glitches_snap[p] = 0;
    end
    spec_mb_factor_shadow = 0;
    spec_mb_factor = 0;
    spec_mb_count = 0;
    spec_gap_shadow = 0;
    spec_gap_active = 0;
    spec_mb_raw = 0;
    spec_mb_raw_snap = 0;
    lumi_pending = 1'b0;
    last_lumi_raised = -1000;
    lumi_swaps_raised = 0;
    last_snap_raised = -1000;
    last_ptr_raised = -1000;
    last_xid_raised = -1000;
    spec_irq_enable = '0;
    spec_irq_enable_cycle = cycle_count;
    spec_irq_due = -1;
    record_notes.delete();
  endfunction

  // A luminosity swap due earlier than 1024 crossings after the previous one, or late, is
  // raised at that crossing. The first one after a reset is not held.
  function automatic longint spaced_lumi_raise(longint raise);
    if (lumi_swaps_raised > 0 && raise < last_lumi_raised + LUMI_SWAP_SPACING) begin
      return last_lumi_raised + LUMI_SWAP_SPACING;
    end
    return raise;
  endfunction

  // CROSSING START
  // Called once the raises of crossing q are known and before any cycle of it is sampled.
  function automatic void spec_crossing_start(bit swap_now, bit snap_now, bit lumi_now,
                                              bit ptr_now, bit xid_now);
    int index;
    index = int'(q % RING);
    if (swap_now) begin
      spec_mb_factor = spec_mb_factor_shadow;
      spec_gap_active = spec_gap_shadow;
      spec_hold_next = spec_hold_shadow;
      spec_hold_at = q + 1;
      for (int g = 0; g < SHADOW_GROUPS; g++) begin
        if (shadow_dirty[g] && q > longint'(INIT_XINGS)) shadow_swapped[g]++;
        shadow_dirty[g] = 1'b0;
      end
    end
    if (snap_now) begin
      last_snap_raised = q;
      spec_mb_raw_snap = spec_mb_raw;
      for (int p = 0; p < N_PARTITIONS; p++) spec_glitches_snap[p] = spec_glitches[p];
    end
    if (lumi_now) begin
      last_lumi_raised = q;
      lumi_swaps_raised++;
    end
    if (ptr_now) last_ptr_raised = q;
    if (xid_now) last_xid_raised = q;

    // minimum bias of aligned crossing q
    spec_mb_request[index] = 1'b0;
    if (q >= longint'(INIT_XINGS)) begin
      if (spec_mb_factor == 0) begin
        spec_mb_count = 0;
      end else if (spec_mb_count + 1 >= spec_mb_factor) begin
        spec_mb_request[index] = 1'b1;
        spec_mb_count = 0;
        spec_mb_raw++;
      end else begin
        spec_mb_count++;
      end
    end
    spec_gap[index] = spec_gap_active;
  endfunction

  // EVERY CYCLE, AT THE RISING EDGE
  function automatic void spec_cycle();
    logic [N_PARTITIONS-1:0] filtered;
    bit                      running;
    running = locked && q >= 0;
    if (running && phase == 0 && q == spec_hold_at) spec_hold = spec_hold_next;
    for (int p = 0; p < N_PARTITIONS; p++) begin
      if (busy_i[p]) begin
        if (spec_low_run[p] > 0 && spec_low_run[p] < spec_hold && running && q >= longint'(INIT_XINGS)) begin
          spec_glitches[p]++;
          busy_glitches_total++;
        end
        spec_low_run[p] = 0;
        filtered[p] = 1'b1;
      end else begin
        if (spec_low_run[p] < 16'hFFFF) spec_low_run[p]++;
        filtered[p] = spec_low_run[p] < spec_hold;
      end
    end
    if (running && phase == PHASES - 1) begin
      spec_busy[int'(q % RING)] = filtered;
      spec_busy_raw[int'(q % RING)] = busy_i;
    end

    // irq_o is the OR of IRQ_STATUS AND IRQ_ENABLE
    if (spec_irq_due >= 0) begin
      if (irq_o) begin
        spec_irq_due = -1;
      end else if (cycle_count >= spec_irq_due) begin
        fail("irq_o low after an IRQ_STATUS read with an enabled bit set");
        spec_irq_due = -1;
      end
    end
    if (spec_irq_enable == 0 && cycle_count > spec_irq_enable_cycle + 2 && irq_o &&
        !spec_irq_reported) begin
      spec_irq_reported = 1'b1;
      fail("irq_o high while IRQ_ENABLE is zero");
    end
  endfunction

  // SLOT CHECKS
  function automatic void spec_initiate(longint slot, logic [63:0] word);
    longint                  crossing;
    logic [N_PARTITIONS-1:0] busy;
    crossing = slot - 4;
    busy = spec_busy[int'(crossing % RING)];
    busy_initiates_checked++;
    if ((word[55:24] & busy) != 0) begin
      fail($sformatf("slot %0d Initiate %016h issues partitions %08h that the busy filter holds busy in crossing %0d (busy_i history, BUSY_HOLD %0d)",
                     slot, word, word[55:24] & busy, crossing, spec_hold));
    end
    if ((busy & ~spec_busy_raw[int'(crossing % RING)]) != 0) busy_initiates_held++;
  endfunction

  // Used with minimum bias alone, where only the run of four and the minimum gap can veto.
  function automatic void spec_mb_slot(longint slot, int unsigned command);
    longint crossing;
    bit     expected;
    bit     run;
    crossing = slot - 4;
    if (!mb_slot_check || crossing < longint'(INIT_XINGS)) return;
    run = previous_cmd[0] == CMD_INITIATE && previous_cmd[1] == CMD_INITIATE &&
          previous_cmd[2] == CMD_INITIATE;
    expected = spec_mb_request[int'(crossing % RING)] && !run &&
               slot - last_initiate_slot - 1 >= longint'(spec_gap[int'(crossing % RING)]);
    mb_slots_checked++;
    if ((command == CMD_INITIATE) != expected) begin
      fail($sformatf("slot %0d carries command %0d, minimum bias of crossing %0d (request %0d, gap %0d) expects %s",
                     slot, command, crossing, spec_mb_request[int'(crossing % RING)],
                     spec_gap[int'(crossing % RING)], expected ? "Initiate" : "no Initiate"));
    end
  endfunction

  function automatic void spec_record(logic [127:0] record, longint crossing);
    record_note_t note;
    if (record[47] != spec_mb_request[int'(crossing % RING)]) begin
      fail($sformatf("record %032h of crossing %0d has minimum-bias flag %0d, the minimum-bias counter gives %0d",
                     record, crossing, record[47], spec_mb_request[int'(crossing % RING)]));
    end
    if (mb_slot_check && record[46]) fail($sformatf("record %032h is a class trigger with no class set up", record));
    if (!record[46]) mb_records_checked++;
    if (keep_record_notes) begin
      note.crossing = crossing;
      note.class_trigger = record[46];
      note.trigger_word = int'(record[45:40]);
      record_notes.push_back(note);
    end
  endfunction

  // Initiates of class k (or of minimum bias when k < 0) in aligned crossings before s.
  function automatic longint class_initiates_before(int k, longint s);
    longint count;
    count = 0;
    foreach (record_notes[i]) begin
      if (record_notes[i].crossing >= s) continue;
      if (k < 0 ? !record_notes[i].class_trigger :
          record_notes[i].class_trigger && record_notes[i].trigger_word == k) begin
        count++;
      end
    end
    return count;
  endfunction

  // REGISTER READS
  function automatic bit snapshot_settled();
    return q >= last_snap_raised + 4 && !(snap_pending && snap_raise <= q);
  endfunction

  function automatic void status_bit(logic [31:0] data, int bit_index, bit expected, string why);
    if (expected) status_set_checks[bit_index]++;
    else status_clear_checks[bit_index]++;
    if (data[bit_index] != expected) begin
      fail($sformatf("STATUS %08h: bit %0d is %0d, expected %0d (%s)", data, bit_index,
                     data[bit_index], expected, why));
    end
  endfunction

  function automatic void status_request(logic [31:0] data, int bit_index, bit pending,
                                         longint raise, longint last_raised, string name);
    if (pending && q + 2 <= raise) begin
      status_bit(data, bit_index, 1'b1, $sformatf("%s armed for crossing %0d", name, raise));
    end else if (!pending && q >= last_raised + 1) begin
      status_bit(data, bit_index, 1'b0, $sformatf("%s last raised at crossing %0d", name, last_raised));
    end
  endfunction

  function automatic void spec_status(logic [31:0] data);
    if (!locked || q < 1) return;
    status_bit(data, ST_LOCKED, 1'b1, "phase locked");
    if (q + 2 <= longint'(INIT_XINGS)) status_bit(data, ST_RUNNING, 1'b0, "start-up interval");
    if (q >= longint'(INIT_XINGS) + 1) status_bit(data, ST_RUNNING, 1'b1, "running crossing");
    status_request(data, ST_SWAP_PENDING, swap_pending, swap_raise, last_swap_raised, "SWAP_AT");
    status_request(data, ST_SNAP_PENDING, snap_pending, snap_raise, last_snap_raised, "SNAP_AT");
    status_request(data, ST_LUMI_PENDING, lumi_pending, lumi_raise, last_lumi_raised, "LUMI_SWAP_AT");
    status_request(data, ST_PTR_PENDING, ptr_pending, ptr_raise, last_ptr_raised, "PTR_RESET_AT");
    status_request(data, ST_XID_PENDING, xid_pending, xid_raise, last_xid_raised, "XID_LOAD_AT");
    if (last_swap_raised < 0) status_bit(data, ST_SWAP_BUSY, 1'b0, "no swap since reset");
    if (last_snap_raised < 0) status_bit(data, ST_SNAP_BUSY, 1'b0, "no snapshot since reset");
    if (last_lumi_raised < 0) status_bit(data, ST_LUMI_BUSY, 1'b0, "no luminosity swap since reset");
    if (lumi_swaps_raised > 0 && q >= last_lumi_raised + 1 && q <= last_lumi_raised + 3) begin
      status_bit(data, ST_LUMI_BUSY, 1'b1, $sformatf("luminosity swap raised at %0d", last_lumi_raised));
    end
    if (lumi_swaps_raised > 0 && q >= last_lumi_raised + LUMI_BUSY_XINGS &&
        !(lumi_pending && lumi_raise <= q + 1)) begin
      status_bit(data, ST_LUMI_BUSY, 1'b0, $sformatf("scrub of the luminosity swap at %0d", last_lumi_raised));
    end
    if (q >= last_lumi_raised + 3 && !(lumi_pending && lumi_raise <= q + 1)) begin
      status_bit(data, ST_LUMI_TABLE, 1'(lumi_swaps_raised % 2),
                 $sformatf("%0d luminosity swaps since reset", lumi_swaps_raised));
    end
  endfunction

  function automatic void spec_read(logic [15:0] addr, logic [31:0] data);
    int unsigned a;
    a = 32'(addr);
    if (a == REG_STATUS) spec_status(data);
    if (a == REG_IRQ_STATUS) begin
      irq_line_checks++;
      if ((data & spec_irq_enable) != 0 && cycle_count > spec_irq_enable_cycle + 2) begin
        spec_irq_due = cycle_count + 2;
      end
    end
    if (!snapshot_settled()) return;
    if (a >= REG_GLITCHES && a < REG_GLITCHES + 4 * N_PARTITIONS) begin
      int p;
      p = int'((a - REG_GLITCHES) / 4);
      if (data != 32'(spec_glitches_snap[p])) begin
        fail($sformatf("GLITCHES[%0d] reads %0d, the busy_i history gives %0d", p, data,
                       spec_glitches_snap[p]));
      end
    end
    if (a == REG_MB_RAW && data != 32'(spec_mb_raw_snap)) begin
      fail($sformatf("MB_RAW reads %0d, the minimum-bias counter gives %0d", data, spec_mb_raw_snap));
    end
  endfunction

  function automatic void spec_write(logic [15:0] addr, logic [31:0] data);
    int unsigned a;
    int          group;
    a = 32'(addr);
    group = shadow_group(a);
    if (group >= 0) shadow_dirty[group] = 1'b1;
    case (a)
      REG_BUSY_HOLD: spec_hold_shadow = data[15:0];
      REG_MINBIAS_FACTOR: spec_mb_factor_shadow = 32'(data[23:0]);
      REG_MIN_GAP: spec_gap_shadow = 32'(data[11:0]);
      REG_IRQ_ENABLE: begin
        spec_irq_enable = data & IRQ_ALL;
        spec_irq_enable_cycle = cycle_count;
      end
      default: ;
    endcase
  endfunction

  function automatic void print_spec_figures();
    $display("FIGURE busy filter: %0d Initiates checked against the filtered busy_i history, %0d of them with a partition held busy while its line was low, %0d glitches counted from busy_i",
             busy_initiates_checked, busy_initiates_held, busy_glitches_total);
    if (mb_slot_check || mb_slots_checked > 0) begin
      $display("FIGURE minimum bias: %0d slots predicted from the minimum-bias counter, %0d minimum-bias records",
               mb_slots_checked, mb_records_checked);
    end
    $display("FIGURE STATUS bits checked set/clear: locked %0d/%0d, running %0d/%0d, swap pending %0d/%0d, snapshot pending %0d/%0d, luminosity swap pending %0d/%0d, pointer reset pending %0d/%0d, ID load pending %0d/%0d, luminosity table %0d/%0d; IRQ_STATUS reads %0d",
             status_set_checks[ST_LOCKED], status_clear_checks[ST_LOCKED],
             status_set_checks[ST_RUNNING], status_clear_checks[ST_RUNNING],
             status_set_checks[ST_SWAP_PENDING], status_clear_checks[ST_SWAP_PENDING],
             status_set_checks[ST_SNAP_PENDING], status_clear_checks[ST_SNAP_PENDING],
             status_set_checks[ST_LUMI_PENDING], status_clear_checks[ST_LUMI_PENDING],
             status_set_checks[ST_PTR_PENDING], status_clear_checks[ST_PTR_PENDING],
             status_set_checks[ST_XID_PENDING], status_clear_checks[ST_XID_PENDING],
             status_set_checks[ST_LUMI_TABLE], status_clear_checks[ST_LUMI_TABLE], irq_line_checks);
    print_shadow_figure();
  endfunction
