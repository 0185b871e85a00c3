// Stuck bits read by nearly every search, while commands run in other rows
module top_stuck;
  import wtn_tb_pkg::*;

  // Command bounds, from the beat with tlast to the completion
`ifdef WTN_REDUCED
  localparam int INSERT_SINGLE = 1342;
  localparam int INSERT_PER_COPY = 1326;
  localparam int INSERT_PER_CHECK = 495;
  localparam int UPDATE_PER_COPY = 760;
`else
  localparam int INSERT_SINGLE = 10174;
  localparam int INSERT_PER_COPY = 10158;
  localparam int INSERT_PER_CHECK = 4911;
  localparam int UPDATE_PER_COPY = 4728;
`endif
  localparam int INSERT_FIXED = 32;
  localparam int UPDATE_FIXED = 48;

  // Copies read in one transaction of an INSERT's check phase
  localparam int CHECK_GROUP = 8;

  // What the stuck bit may add to one command at saturating search load:
  // its repair (a read and a write), one more read for the report that
  // finds the repeat, and one maintenance period of misalignment
  localparam int REPAIR_CYCLES = 4 * MAINT_PERIOD;

  // Layout. The hot class holds the table that searches read, the command
  // classes own other banks, so no command, walk included, writes a hot row.
`ifdef WTN_REDUCED
  localparam int HOT_MIN = 4;
  localparam int HOT_MAX = 5;
  localparam int HOT_LEN = 5;
  localparam int CMD_MIN = 6;
  localparam int CMD_MAX = 8;
  localparam int V6_PCT = 0;
  localparam int TABLE_ROUTES = 6;
  localparam int LIVE_MAX = 5;
`else
  localparam int HOT_MIN = 22;
  localparam int HOT_MAX = 24;
  localparam int HOT_LEN = 24;
  localparam int CMD_MIN = 25;
  localparam int CMD_MAX = 32;
  localparam int V6_PCT = 40;
  localparam int TABLE_ROUTES = 60;
  localparam int LIVE_MAX = 120;
`endif
  localparam int VRF_MAX = VRFS > 4 ? 3 : VRFS - 1;
  localparam int DEF_VRF = 2;
  localparam int SEQUENCE_OPS = 300;

  // Fault of a phase, and what its searches read
  localparam int NO_FAULT = 0;
  localparam int ROW_FAULT = 1;
  localparam int DEFAULT_FAULT = 2;

  bit active = $test$plusargs("top_stuck");
  string phase_names[4];

  // Command sequence, drawn once and sent in every phase

  typedef struct {
    int op;
    key_t key;
    int nh;
  } step_t;

  step_t steps[$];
  key_t table_keys[$];
  int table_nh[$];
  key_t hot_key;

  function automatic key_t command_key(bit family);
    int len;
    len = family ? $urandom_range(30, 64) : $urandom_range(CMD_MIN, CMD_MAX);
    return make_key(family, $urandom_range(VRF_MAX), len, random_addr(family));
  endfunction

  function automatic void draw_sequence();
    key_t live[$];
    int used[key_t];
    for (int i = 0; i < SEQUENCE_OPS; i++) begin
      int draw, pick;
      step_t step;
      draw = $urandom_range(99);
      if (live.size() == 0 || (draw < 45 && live.size() < LIVE_MAX)) begin
        do step.key = command_key($urandom_range(99) < V6_PCT); while (used.exists(step.key));
        used[step.key] = 1;
        step.op = OP_INSERT;
        live.push_back(step.key);
      end else begin
        pick = $urandom_range(live.size() - 1);
        step.key = live[pick];
        step.op = draw < 75 ? OP_DELETE : OP_MODIFY;
        if (step.op == OP_DELETE) live.delete(pick);
      end
      step.nh = $urandom;
      steps.push_back(step);
    end
    foreach (live[i]) steps.push_back('{OP_DELETE, live[i], 0});
  endfunction

  function automatic void draw_table();
    hot_key = make_key(0, 0, HOT_LEN, random_addr(0));
    table_keys.push_back(hot_key);
    table_nh.push_back($urandom);
    while (table_keys.size() < TABLE_ROUTES + 1) begin
      key_t key;
      bit known;
      key = make_key(0, $urandom_range(VRF_MAX), $urandom_range(HOT_MIN, HOT_MAX), random_addr(0));
      known = 0;
      foreach (table_keys[i]) if (table_keys[i] == key) known = 1;
      if (known) continue;
      table_keys.push_back(key);
      table_nh.push_back($urandom);
    end
  endfunction

  task automatic layout();
    tb_top_tests.h.model.set_class(0, HOT_MIN, HOT_MAX, HOT_LEN, NUM_BANKS > 2 ? 2 : 1);
    tb_top_tests.h.model.set_class(1, CMD_MIN, CMD_MAX, CMD_MIN, NUM_BANKS > 2 ? 2 : 1);
`ifdef WTN_REDUCED
    tb_top_tests.h.own(0, 1, 0);
    tb_top_tests.h.own(1, 1, 1);
`else
    tb_top_tests.h.model.set_class(4, 30, 64, 32, 3);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 1);
    tb_top_tests.h.own(4, 3, 4);
`endif
  endtask

  task automatic load_table();
    for (int vrf = 0; vrf <= VRF_MAX; vrf++) begin
      tb_top_tests.h.insert(0, vrf, 0, '0, 100 + vrf);
      tb_top_tests.h.insert(1, vrf, 0, '0, 200 + vrf);
    end
    foreach (table_keys[i]) begin
      tb_top_tests.h.insert(0, key_vrf(table_keys[i]), key_len(table_keys[i]),
                            key_addr(table_keys[i]), table_nh[i]);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_cmds();
  endtask

  // Search stream: fifteen of every sixteen searches read the faulty row or
  // default entry, the rest go to random routes

  bit feeding = 0;
  int stream = ROW_FAULT;
  int hot_searches = 0;

  always @(posedge tb_top_tests.h.clk) begin
    if (active && feeding && tb_top_tests.h.search_queue.size() < 8) begin
      if ($urandom_range(15) != 0) begin
        hot_searches++;
        if (stream == ROW_FAULT) tb_top_tests.h.search_now(0, 0, addr_in(key_addr(hot_key), HOT_LEN, 0));
        else tb_top_tests.h.search_now(0, DEF_VRF, random_addr(0));
      end else begin
        key_t key;
        key = tb_top_tests.h.model.random_route();
        tb_top_tests.h.search_now(key_family(key), key_vrf(key),
                                  addr_in(key_addr(key), key_len(key), key_family(key)));
      end
    end
  end

  task automatic stop_feeding();
    feeding = 0;
    tb_top_tests.h.wait_results();
  endtask

  // Command timing, from the last beat accepted to the first completion beat

  typedef struct {
    int op;
    int copies;
    int accept;
  } timed_t;

  timed_t timed[$];
  bit cpl_open = 0;
  bit timing = 0;
  int worst[4][8];
  int count[4][8];
  int taken_log[4][$];
  int phase = 0;

  function automatic int cmd_bound(int op, int copies);
    int n;
    n = copies > 0 ? copies : 1;
    if (op == OP_INSERT && n == 1) return INSERT_SINGLE;
    if (op == OP_INSERT)
      return INSERT_PER_COPY * n + INSERT_PER_CHECK * ((n + CHECK_GROUP - 1) / CHECK_GROUP) +
          INSERT_FIXED;
    return UPDATE_PER_COPY * n + UPDATE_FIXED;
  endfunction

  always @(posedge tb_top_tests.h.clk) begin
    if (active && timing && tb_top_tests.h.rst_n) begin
      if (tb_top_tests.h.s_cmd_tvalid && tb_top_tests.h.s_cmd_tready && tb_top_tests.h.s_cmd_tlast)
      begin
        timed_t entry;
        entry.op = tb_top_tests.h.cmd_current.op;
        entry.copies = tb_top_tests.h.model.copies(tb_top_tests.h.cmd_current.family,
                                                   tb_top_tests.h.cmd_current.len);
        entry.accept = tb_top_tests.h.cycle;
        timed.push_back(entry);
      end
      if (tb_top_tests.h.m_cpl_tvalid && tb_top_tests.h.m_cpl_tready) begin
        if (!cpl_open && timed.size() > 0) begin
          timed_t entry;
          int taken;
          entry = timed.pop_front();
          taken = tb_top_tests.h.cycle - entry.accept;
          taken_log[phase].push_back(taken);
          count[phase][entry.op&7]++;
          if (taken > worst[phase][entry.op&7]) worst[phase][entry.op&7] = taken;
          if (taken > cmd_bound(entry.op, entry.copies))
            tb_top_tests.h.fail($sformatf("command op %0d (%0d copies) completed %0d cycles after its last beat, bound %0d",
                                          entry.op, entry.copies, taken,
                                          cmd_bound(entry.op, entry.copies)));
        end
        cpl_open = !tb_top_tests.h.m_cpl_tlast;
      end
    end
  end

  task automatic send_step(step_t step);
    case (step.op)
      OP_INSERT:
      tb_top_tests.h.insert(key_family(step.key), key_vrf(step.key), key_len(step.key),
                            key_addr(step.key), step.nh);
      OP_DELETE:
      tb_top_tests.h.delete_route(key_family(step.key), key_vrf(step.key), key_len(step.key),
                                  key_addr(step.key));
      default:
      tb_top_tests.h.modify(key_family(step.key), key_vrf(step.key), key_len(step.key),
                            key_addr(step.key), step.nh);
    endcase
  endtask

  // Fault checks

  // Where the fault sits: its row in the harness's naming, and the fault
  // queue entry it must make
  int fault_id = -1;
  fault_entry_t fault_entry;

  // After repairs_wanted repairs the slot has been listed stuck_wanted
  // times, each listing made one fault queue entry, and every write of the
  // slot since the stuck bit was set is one of the writes_wanted
  task automatic check_fault(string label, int repairs_wanted, int stuck_wanted, int entries_wanted,
                             int writes_wanted);
    fault_entry_t entries[$];
    int repairs, listed, writes, matching;
    tb_top_tests.h.drain_fault_queue(entries);
    tb_top_tests.h.read_counter(CNT_REPAIRS, repairs);
    tb_top_tests.h.read_counter(CNT_STUCK, listed);
    writes = fault_id >= 0 ? tb_top_tests.h.stuck_writes[fault_id] : 0;
    matching = 0;
    foreach (entries[i]) begin
      if (fault_id >= 0 && entries[i] == fault_entry) matching++;
      else tb_top_tests.h.fail($sformatf("%s: fault queue entry %s", label, fault_str(entries[i])));
    end
    $display("[%0d] %s: %0d fault queue entries (%0d for the stuck slot), COUNTER STUCK %0d, REPAIRS %0d, %0d writes of the stuck slot",
             tb_top_tests.h.cycle, label, entries.size(), matching, listed, repairs, writes);
    if (matching != entries_wanted)
      tb_top_tests.h.fail($sformatf("%s: %0d fault queue entries %s, expected %0d", label, matching,
                                    fault_str(fault_entry), entries_wanted));
    if (listed != stuck_wanted)
      tb_top_tests.h.fail($sformatf("%s: COUNTER STUCK %0d, expected %0d", label, listed,
                                    stuck_wanted));
    if (repairs != repairs_wanted)
      tb_top_tests.h.fail($sformatf("%s: COUNTER REPAIRS %0d, expected %0d", label, repairs,
                                    repairs_wanted));
    if (writes != writes_wanted)
      tb_top_tests.h.fail($sformatf("%s: stuck slot written %0d times, expected %0d", label, writes,
                                    writes_wanted));
  endtask

  // A whole scrub pass at the fastest rate, with searches paused so that
  // the scrubber has every cycle, then the reset rate and the searches again
  task automatic scrub_pass();
    int passes, value, start;
    stop_feeding();
    tb_top_tests.h.read_counter(CNT_SCRUB_PASS, passes);
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 1);
    start = tb_top_tests.h.cycle;
    do begin
      repeat (64) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.read_counter(CNT_SCRUB_PASS, value);
    end while (value < passes + 2 && tb_top_tests.h.cycle - start < 8 * SETS + 10_000);
    tb_top_tests.h.write_ok(REG_SCRUB_RATE, 256);
    if (value < passes + 2) tb_top_tests.h.fail("no whole scrub pass at SCRUB_RATE 1");
    feeding = 1;
  endtask

  // The stuck bit, set between two commands of the sequence. A search
  // accepted a few cycles before the bit sticks reads the row after it, so
  // the flag is allowed on the row's searches from a few cycles earlier.
  // A phase with no fault makes the same waits at the same point.
  task automatic inject(int index, int fault);
    if (fault == ROW_FAULT) begin
      place_t places[$];
      tb_top_tests.h.find_route(hot_key, places);
      if (places.size() != 1) $fatal(1, "TEST FAILED: hot route %s has %0d copies in the banks",
                                     key_str(hot_key), places.size());
      fault_id = places[0].bank * SETS + places[0].set;
      fault_entry = '{FAULT_STUCK, places[0].bank, places[0].way, places[0].set};
    end else if (fault == DEFAULT_FAULT) begin
      fault_id = tb_top_tests.h.model.default_row(0, DEF_VRF);
      fault_entry = '{FAULT_STUCK, NUM_BANKS, 0, DEF_VRF};
    end
    if (fault_id >= 0) tb_top_tests.h.model.stuck_level[fault_id] = 1;
    repeat (RESULT_LATENCY) @(posedge tb_top_tests.h.clk);
    @(negedge tb_top_tests.h.clk);
    if (fault == ROW_FAULT) begin
      bit [ROW_BITS-1:0] row;
      int position;
      tb_top_tests.h.bd_read_row(fault_entry.bank, fault_entry.set, row);
      position = $urandom_range(SLOT_BITS - 1);
      tb_top_tests.h.stick(fault_id, fault_entry.way, position,
                           !row[fault_entry.way*SLOT_BITS+position]);
      $display("[%0d] %s: bit %0d of bank %0d set %0d way %0d stuck", tb_top_tests.h.cycle,
               phase_names[index], position, fault_entry.bank, fault_entry.set, fault_entry.way);
    end else if (fault == DEFAULT_FAULT) begin
      bit [DEF_BITS-1:0] entry;
      int position;
      tb_top_tests.h.bd_read_def(0, DEF_VRF, entry);
      position = $urandom_range(DEF_BITS - 1);
      tb_top_tests.h.stick(fault_id, 0, position, !entry[position]);
      $display("[%0d] %s: bit %0d of the IPv4 default entry of VRF %0d stuck", tb_top_tests.h.cycle,
               phase_names[index], position, DEF_VRF);
    end
  endtask

  // One phase: reset, the same table, the stream of searches, the fault if
  // any, and the command sequence timed command by command

  task automatic run_phase(int index, int fault, int hot);
    int cycles, errors_before, searches_before;
    string target;
    target = hot == ROW_FAULT ? "hot row" : "default entry";
    phase = index;
    fault_id = -1;
    if (index > 0) begin
      tb_top_tests.h.reset_dut(10);
      tb_top_tests.h.wait_init();
    end
    tb_top_tests.h.configure();
    load_table();
    stream = hot;
    hot_searches = 0;
    errors_before = tb_top_tests.h.errors_seen;
    searches_before = tb_top_tests.h.searches_accepted;
    feeding = 1;
    tb_top_tests.h.measure_accept = 1;
    repeat (300) @(posedge tb_top_tests.h.clk);

    // The commands, one at a time, since the bounds hold for a command with
    // none queued ahead of it, with the fault set a third of the way in
    cycles = tb_top_tests.h.cycle;
    timing = 1;
    foreach (steps[i]) begin
      if (i == steps.size() / 3) inject(index, fault);
      send_step(steps[i]);
      tb_top_tests.h.wait_cmds();
    end
    timing = 0;
    cycles = tb_top_tests.h.cycle - cycles;
    $display("[%0d] %s: %0d commands in %0d cycles, %0d of %0d searches to the %s",
             tb_top_tests.h.cycle, phase_names[index], steps.size(), cycles, hot_searches,
             tb_top_tests.h.searches_accepted - searches_before, target);

    // One repair and one STUCK entry, then nothing from later reads, the
    // scrubber's included
    if (fault == NO_FAULT) begin
      check_fault(phase_names[index], 0, 0, 0, 0);
      scrub_pass();
      check_fault({phase_names[index], ", scrub pass"}, 0, 0, 0, 0);
    end else begin
      check_fault(phase_names[index], 1, 1, 1, 1);
      scrub_pass();
      check_fault({phase_names[index], ", scrub pass"}, 1, 1, 0, 1);

      // An update gives the slot fresh check bits and takes it off the
      // stuck list, so the next read costs one more repair and one more entry
      if (fault == ROW_FAULT) begin
        beat_t data[3];
        data = '{tb_top_tests.h.stuck_written[fault_id][fault_entry.way*SLOT_BITS+:SLOT_DATA_BITS],
                 0, 0};
        tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, fault_entry.bank, fault_entry.set,
                                     fault_entry.way, data, tb_top_tests.h.next_tag()));
      end else begin
        tb_top_tests.h.modify(0, DEF_VRF, 0, '0,
                              tb_top_tests.h.model.routes[make_key(0, DEF_VRF, 0, '0)]);
      end
      tb_top_tests.h.wait_cmds();
      repeat (3000) @(posedge tb_top_tests.h.clk);
      check_fault({phase_names[index], ", after an update"}, 2, 2, 1, 3);
    end

    stop_feeding();
    tb_top_tests.h.measure_accept = 0;
    $display("[%0d] %s: %0d results flagged", tb_top_tests.h.cycle, phase_names[index],
             tb_top_tests.h.errors_seen - errors_before);
    if (fault != NO_FAULT && tb_top_tests.h.errors_seen == errors_before)
      tb_top_tests.h.fail($sformatf("%s: no result flagged", phase_names[index]));
    if (fault_id >= 0) begin
      @(negedge tb_top_tests.h.clk);
      tb_top_tests.h.release_stuck(fault_id);
    end
  endtask

  // Every opcode's worst with the fault against the same sequence without
  // it. The fault may cost one repair while a command waits.
  function automatic void compare(int clean, int faulty);
    string names[8];
    int slowest;
    names = '{"", "INSERT", "DELETE", "MODIFY", "READ_SLOT", "WRITE_SLOT", "FLUSH_VRF", ""};
    for (int op = OP_INSERT; op <= OP_MODIFY; op++) begin
      $display("%s: %0d commands, worst %0d cycles from last beat to completion with no fault, %0d with %s",
               names[op], count[faulty][op], worst[clean][op], worst[faulty][op],
               phase_names[faulty]);
      if (count[faulty][op] != count[clean][op])
        tb_top_tests.h.fail($sformatf("%s: %0d commands timed with the fault, %0d without", names[op],
                                      count[faulty][op], count[clean][op]));
      if (worst[faulty][op] > worst[clean][op] + REPAIR_CYCLES)
        tb_top_tests.h.fail($sformatf("%s: worst %0d cycles with %s, %0d with no fault", names[op],
                                      worst[faulty][op], phase_names[faulty], worst[clean][op]));
    end
    slowest = 0;
    foreach (taken_log[faulty][i])
      if (i < taken_log[clean].size() && taken_log[faulty][i] - taken_log[clean][i] > slowest)
        slowest = taken_log[faulty][i] - taken_log[clean][i];
    $display("largest slowdown of one command against its twin with no fault: %0d cycles", slowest);
  endfunction

  initial if (active) begin
    tb_top_tests.h.max_cycles = 20_000_000;
    tb_top_tests.h.result_ready_pct = 100;
    tb_top_tests.h.cpl_ready_pct = 100;
    phase_names = '{"no fault, hot row", "stuck bit in the hot row", "no fault, hot default entry",
                    "stuck bit in a default entry"};
    tb_top_tests.h.start();
    layout();
    draw_table();
    draw_sequence();
    $display("hot route %s, %0d commands in the sequence", key_str(hot_key), steps.size());
    run_phase(0, NO_FAULT, ROW_FAULT);
    run_phase(1, ROW_FAULT, ROW_FAULT);
    run_phase(2, NO_FAULT, DEFAULT_FAULT);
    run_phase(3, DEFAULT_FAULT, DEFAULT_FAULT);
    compare(0, 1);
    compare(2, 3);
    $display("acceptance: at least %0d of 16 cycles in %0d windows of saturating load",
             tb_top_tests.h.accept_window_min, tb_top_tests.h.accept_windows);
    if (tb_top_tests.h.accept_window_min < 15)
      tb_top_tests.h.fail("fewer than 15 accepts in a 16-cycle window");
    tb_top_tests.h.finish();
  end
endmodule
