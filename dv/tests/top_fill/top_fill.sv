// Dense fill of one class until the first FULL, with every search checked
module top_fill;
  import wtn_tb_pkg::*;

  localparam int STATUS_WARN_LSB = 8;

  // Fill plan, chosen by +FILL
  string fill = "v4";
  int fill_class;
  bit fill_family;
  int fill_banks;
  int class_min;
  int class_max;
  int class_p;
  int vrf_max;
  int table_vrfs;
  bit expect_warn;
  bit check_density;

  // Knobs
  int search_rate = 50;
  int extra_inserts = 0;
  int max_inserts;
  int sweep_pct = 100;
  int batch_size = 1;

  // Route of the table being loaded into every VRF
  int table_len;
  addr_t table_addr;
  int table_vrf = 0;

  length_mix mix;
  int capacity;

  // Figures for the summary
  int inserts = 0;
  int full_count = 0;
  real spill_pct = -1.0;
  real ovf_full_pct = -1.0;
  real first_full_pct = -1.0;
  int first_full_insert = -1;
  int start_cycle;
  int first_full_cycle = -1;

  // Class occupancy and overflow count, read after every batch
  int occupancy_reg = 0;
  int overflow_reg = 0;

  bit [ROW_BITS-1:0] snapshot[$];
  bit snapshot_valid = 0;

  function automatic int draw_length();
    int len;
    do len = mix.pick(); while (len < class_min || len > class_max);
    return len;
  endfunction

  function automatic real percent(int slots);
    return 100.0 * slots / capacity;
  endfunction

  task automatic choose_plan();
    bit reduced;
    reduced = V4_BITS < 32;
    fill_family = 0;
    fill_class = 0;
    vrf_max = 0;
    table_vrfs = 1;
    case (fill)
      "v4": begin
        fill_banks = 2;
        {class_min, class_max, class_p} = reduced ? {32'd4, 32'd8, 32'd5} : {32'd16, 32'd32, 32'd19};
      end
      "v6s": begin
        fill_family = 1;
        fill_class = FAMILY_CLASSES;
        fill_banks = reduced ? 2 : 3;
        {class_min, class_max, class_p} = reduced ? {32'd1, 32'd4, 32'd3} : {32'd15, 32'd64, 32'd15};
        if (reduced) vrf_max = VRFS - 1;
      end
      "v6l": begin
        fill_family = 1;
        fill_class = FAMILY_CLASSES;
        fill_banks = 4;
        {class_min, class_max, class_p} = {32'd65, 32'd128, 32'd65};
        if (WAYS < 4) $fatal(1, "TEST FAILED: no four-way entries with %0d ways", WAYS);
      end
      "vrf": begin
        fill_banks = 2;
        {class_min, class_max, class_p} = reduced ? {32'd4, 32'd8, 32'd5} : {32'd16, 32'd32, 32'd19};
        table_vrfs = (VRFS < 64) ? VRFS : 64;
        vrf_max = table_vrfs - 1;
      end
      default: $fatal(1, "TEST FAILED: unknown fill %s", fill);
    endcase

    // The reduced address widths cannot reach the fixed-tag minimum
    check_density = !reduced;
    expect_warn   = reduced;
    if (reduced && extra_inserts == 0) extra_inserts = 200;
  endtask

  task automatic read_counts();
    logic [31:0] value;
    tb_top_tests.h.read_ok(REG_CLASS_BASE + 12'(REG_CLASS_STRIDE * fill_class + 4), value);
    occupancy_reg = int'(value);
    tb_top_tests.h.read_ok(REG_OVF_COUNT, value);
    overflow_reg = int'(value);
  endtask

  task automatic take_snapshot();
    snapshot.delete();
    for (int b = 0; b < fill_banks; b++) begin
      tb_top_tests.h.bd_read_bank(b);
      for (int set = 0; set < SETS; set++) snapshot.push_back(tb_top_tests.h.bd_copy[set]);
    end
    snapshot_valid = 1;
  endtask

  // Rows of the class that differ from the snapshot, and valid slot words
  // gained or lost wherever they sit
  task automatic compare_snapshot(output int rows, output int words);
    int balance[bit [SLOT_DATA_BITS-1:0]];
    bit [ROW_BITS-1:0] old_row;
    bit [ROW_BITS-1:0] new_row;
    rows = 0;
    for (int b = 0; b < fill_banks; b++) begin
      tb_top_tests.h.bd_read_bank(b);
      for (int set = 0; set < SETS; set++) begin
        old_row = snapshot[b*SETS+set];
        new_row = tb_top_tests.h.bd_copy[set];
        if (new_row == old_row) continue;
        if (rows < 4) $display("  bank %0d set %0d rewritten", b, set);
        rows++;
        for (int w = 0; w < WAYS; w++) begin
          if (old_row[w*SLOT_BITS+SLOT_VALID_BIT]) balance[old_row[w*SLOT_BITS+:SLOT_DATA_BITS]]--;
          if (new_row[w*SLOT_BITS+SLOT_VALID_BIT]) balance[new_row[w*SLOT_BITS+:SLOT_DATA_BITS]]++;
        end
      end
    end
    words = 0;
    foreach (balance[word]) if (balance[word] != 0) words++;
  endtask

  task automatic show_occupancy(string event_name, string route, output int counted);
    tb_top_tests.h.count_class_slots(fill_class, counted);
    $display(
        "[%0d] %s%s: class %0d holds %0d of %0d slots (%0.2f%%), CLASS_OCC %0d, OVF_COUNT %0d, insert %0d",
        tb_top_tests.h.cycle, event_name, route, fill_class, counted, capacity, percent(counted),
        occupancy_reg, overflow_reg, inserts);
    if (counted != occupancy_reg)
      tb_top_tests.h.fail($sformatf("CLASS_OCC %0d, backdoor count %0d", occupancy_reg, counted));
  endtask

  task automatic configure();
    logic [31:0] status;
    tb_top_tests.h.model.set_class(fill_class, class_min, class_max, class_p, fill_banks);
    tb_top_tests.h.own(0, fill_banks, fill_class);
    tb_top_tests.h.configure();
    tb_top_tests.h.read_ok(REG_STATUS, status);
    $display(
        "class %0d: /%0d to /%0d, P %0d, %0d banks, %0d fixed-tag bits, %0d slots, STATUS %08h",
        fill_class, class_min, class_max, class_p, fill_banks,
        ((class_min > class_p) ? class_min : class_p) - SET_BITS, capacity, status);
    if (status[STATUS_WARN_LSB+fill_class] != expect_warn)
      tb_top_tests.h.fail($sformatf(
                          "density_warn[%0d] is %0d, expected %0d",
                          fill_class,
                          status[STATUS_WARN_LSB+fill_class],
                          expect_warn
                          ));
  endtask

  task automatic show_progress(int count);
    real share;
    share = percent(occupancy_reg);
    $display("[%0d] %0d inserts, CLASS_OCC %0d (%0.2f%%), OVF_COUNT %0d", tb_top_tests.h.cycle,
             count, occupancy_reg, share, overflow_reg);
  endtask

  // Whether some pick of the OK inserts, of spilled slots between them, can
  // have gone to the overflow store
  function automatic bit spill_fits(int slots[$], int pick, int spilled);
    bit reach[int];
    reach[0] = 1;
    foreach (slots[i]) begin
      int keys[$];
      foreach (reach[k]) keys.push_back(k);
      foreach (keys[j]) if (keys[j] / 65536 < pick) reach[keys[j]+65536+slots[i]] = 1;
    end
    return reach.exists(pick * 65536 + spilled);
  endfunction

  // Next route of the fill: random prefixes, or one table in every VRF
  function automatic cmd_t next_insert();
    int vrf;
    if (table_vrfs == 1 || table_vrf == table_vrfs) begin
      table_len  = draw_length();
      table_addr = random_addr(fill_family);
      table_vrf  = 0;
    end
    if (table_vrfs > 1) begin
      vrf = table_vrf;
      table_vrf++;
    end else begin
      vrf = $urandom_range(vrf_max);
    end
    return route_cmd(
        OP_INSERT, fill_family, vrf, table_len, table_addr, $urandom, tb_top_tests.h.next_tag()
    );
  endfunction

  function automatic string route_str(cmd_t cmd);
    return key_str(make_key(cmd.family, cmd.vrf, cmd.len, cmd.addr));
  endfunction

  // Inserts sent back to back, then the occupancy accounting: every OK adds
  // all its copies to the class or one entry to the overflow store, and
  // EXISTS and FULL change neither
  task automatic run_batch(cmd_t cmds[$]);
    int occupancy_before, overflow_before, first_cpl, first_insert;
    int slots[$];
    int placed, counted, rows, words;
    string where;
    occupancy_before = occupancy_reg;
    overflow_before = overflow_reg;
    first_insert = inserts + 1;
    if (cmds.size() == 1 && (!check_density || overflow_reg == OVF_DEPTH)) take_snapshot();
    else snapshot_valid = 0;

    first_cpl = tb_top_tests.h.cpl_log.size();
    foreach (cmds[i]) tb_top_tests.h.send(cmds[i]);
    tb_top_tests.h.wait_cmds();
    read_counts();
    if ((inserts + cmds.size()) / 2048 != inserts / 2048) show_progress(inserts + cmds.size());
    inserts += cmds.size();
    where = (cmds.size() == 1) ? $sformatf(" %s", route_str(cmds[0])) :
        $sformatf(" in inserts %0d to %0d", first_insert, inserts);

    placed = 0;
    foreach (cmds[i]) begin
      int status;
      status = int'(tb_top_tests.h.cpl_log[first_cpl+i].beats[0][59:56]);
      if (status == ST_OK) begin
        int copies;
        copies = tb_top_tests.h.model.copies(cmds[i].family, cmds[i].len);
        slots.push_back(copies * tb_top_tests.h.model.class_width(fill_class));
        placed += slots[$];
      end else if (status != ST_EXISTS && status != ST_FULL) begin
        tb_top_tests.h.fail($sformatf("insert %s: status %0d", route_str(cmds[i]), status));
      end
    end
    if (overflow_reg < overflow_before || overflow_reg - overflow_before > slots.size() ||
        !spill_fits(
            slots, overflow_reg - overflow_before, placed - (occupancy_reg - occupancy_before)
        ))
      tb_top_tests.h.fail($sformatf(
                          "inserts%s placed %0d of %0d slots: CLASS_OCC %0d to %0d, OVF_COUNT %0d to %0d",
                          where,
                          slots.size(),
                          placed,
                          occupancy_before,
                          occupancy_reg,
                          overflow_before,
                          overflow_reg
                          ));

    if (overflow_before == 0 && overflow_reg > 0) begin
      show_occupancy("first spill to the overflow store,", where, counted);
      spill_pct = percent(counted);
    end
    if (overflow_before < OVF_DEPTH && overflow_reg == OVF_DEPTH) begin
      show_occupancy("overflow store full,", where, counted);
      ovf_full_pct = percent(counted);
    end

    // Every FULL is printed with its prefix and the occupancy of the moment
    foreach (cmds[i]) begin
      if (tb_top_tests.h.cpl_log[first_cpl+i].beats[0][59:56] != ST_FULL) continue;
      full_count++;
      show_occupancy("FULL", $sformatf(" %s", route_str(cmds[i])), counted);

      // A batch never starts close enough to a full store to fill it
      if (overflow_before != OVF_DEPTH)
        tb_top_tests.h.fail(
            $sformatf(
            "FULL with OVF_COUNT below %0d (%0d before the insert)", OVF_DEPTH, overflow_before));
      // The walks of copies placed before the failing one may have moved
      // other entries, so a multi-copy route is held to the same contents only
      if (snapshot_valid) begin
        compare_snapshot(rows, words);
        if (words != 0)
          tb_top_tests.h.fail($sformatf(
                              "FULL changed the class: %0d slot words gained or lost", words));
        else if (rows != 0 && tb_top_tests.h.model.copies(cmds[i].family, cmds[i].len) == 1)
          tb_top_tests.h.fail($sformatf("FULL of a single-copy route rewrote %0d rows", rows));
        else if (rows != 0) $display("  %0d rows rewritten, same slot words", rows);
      end
      if (full_count == 1) begin
        first_full_pct = percent(counted);
        first_full_insert = first_insert + i;
        first_full_cycle = tb_top_tests.h.cycle;
        if (check_density && counted < FULL_FILL * capacity)
          tb_top_tests.h.fail(
              $sformatf("first FULL at %0.2f%% of the class's slots, below 85%%", first_full_pct));
      end
    end
  endtask

  // Batches until the first spill, then one insert at a time so that every
  // figure is exact. A reduced fill goes on past a full class and the first
  // FULL, to see more of them.
  task automatic fill_class_slots();
    while (inserts < max_inserts) begin
      cmd_t cmds [$];
      int   size;
      size = (check_density && overflow_reg == 0 && batch_size < OVF_DEPTH) ? batch_size : 1;
      for (int i = 0; i < size; i++) cmds.push_back(next_insert());
      run_batch(cmds);
      if (full_count > 0 && inserts - first_full_insert >= extra_inserts) return;
      if (check_density && occupancy_reg == capacity) return;
    end
  endtask

  // A search for every committed route, or a share of them
  task automatic sweep();
    int count;
    count = 0;
    tb_top_tests.h.search_rate = 0;
    tb_top_tests.h.wait_results();
    foreach (tb_top_tests.h.model.route_list[i]) begin
      key_t key;
      if ($urandom_range(99) >= sweep_pct) continue;
      key = tb_top_tests.h.model.route_list[i];
      tb_top_tests.h.search_now(key_family(key), key_vrf(key), addr_in(
                                key_addr(key), key_len(key), key_family(key)));
      count++;
      if (tb_top_tests.h.search_queue.size() > 64) @(posedge tb_top_tests.h.clk);
    end
    tb_top_tests.h.wait_results();
    $display("[%0d] sweep: %0d committed routes searched", tb_top_tests.h.cycle, count);
  endtask

  initial
    if ($test$plusargs("top_fill")) begin
      int counted;
      int max_cycles;
      string table_name;
      string table_suffix;
      void'($value$plusargs("FILL=%s", fill));
      void'($value$plusargs("SEARCH_RATE=%d", search_rate));
      void'($value$plusargs("EXTRA=%d", extra_inserts));
      void'($value$plusargs("SWEEP_PCT=%d", sweep_pct));
      void'($value$plusargs("BATCH=%d", batch_size));
      choose_plan();
      capacity = fill_banks * SETS * WAYS;
      max_inserts = 4 * capacity + extra_inserts;
      void'($value$plusargs("MAX_INSERTS=%d", max_inserts));
      max_cycles = 40_000_000;
      void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
      tb_top_tests.h.max_cycles = max_cycles;
      // Literals of two widths in one conditional would pad the short one
      if (V4_BITS < 32) table_suffix = "_reduced";
      else table_suffix = "";
      table_name = $sformatf(
          "dv/tests/cases/%s_length_mix%s.txt", fill_family ? "v6" : "v4", table_suffix
      );
      void'($value$plusargs("MIX=%s", table_name));
      mix = new(table_name);

      tb_top_tests.h.start();
      configure();

      tb_top_tests.h.search_rate = search_rate;
      tb_top_tests.h.search_hit_pct = 80;
      tb_top_tests.h.search_v6_pct = fill_family ? 100 : 0;
      tb_top_tests.h.search_vrf_max = vrf_max;
      start_cycle = tb_top_tests.h.cycle;
      read_counts();
      if (occupancy_reg != 0 || overflow_reg != 0)
        tb_top_tests.h.fail(
            $sformatf("CLASS_OCC %0d, OVF_COUNT %0d after the enable", occupancy_reg, overflow_reg
            ));

      fill_class_slots();

      // Final figures
      tb_top_tests.h.quiesce();
      read_counts();
      show_occupancy("end of fill", "", counted);
      if (full_count == 0 && counted != capacity)
        tb_top_tests.h.fail($sformatf("no FULL and no full class after %0d inserts", inserts));
      $display(
          "fill %s: %0d inserts, %0d routes, %0d FULL, first spill at %0.2f%%, overflow full at %0.2f%%, first FULL at %0.2f%% (insert %0d, %0d cycles), final %0.2f%%",
          fill, inserts, tb_top_tests.h.model.routes.num(), full_count, spill_pct, ovf_full_pct,
          first_full_pct, first_full_insert,
          (first_full_cycle < 0) ? -1 : first_full_cycle - start_cycle, percent(counted));
      $display("fill %s: %0d cycles from the enable", fill, tb_top_tests.h.cycle - start_cycle);

      // Every committed route once more, after the fill
      sweep();
      tb_top_tests.h.finish();
    end
endmodule
