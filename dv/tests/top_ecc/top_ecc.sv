// Memory errors injected through the RAM backdoor
module top_ecc;
  import wtn_tb_pkg::*;

  localparam int REPAIR_BOUND = 4096;

  // Route lengths: leaves, longer IPv4 routes and IPv6 routes
`ifdef WTN_REDUCED
  localparam int LEAF = 6;
  localparam int LONG = 7;
  localparam int V6_LEN = 4;
`else
  localparam int LEAF = 24;
  localparam int LONG = 28;
  localparam int V6_LEN = 48;
`endif

  typedef struct {
    bit is_default;
    bit family;
    int bank;
    int set;
    int way;
    bit [ROW_BITS-1:0] clean_row;
    bit [DEF_BITS-1:0] clean_def;
    bit [ROW_BITS-1:0] faulty_row;
    bit [DEF_BITS-1:0] faulty_def;
    int position;
    int injected;
    int fixed;
    int flag_index;
  } fault_t;

  fault_t faults[$];
  int worst_repair = 0;

  // Bits that repair has corrected, each with the word it wrote back. A
  // second flip of such a bit before the slot takes other contents would be
  // taken for a stuck bit, so single-bit flips leave those bits alone.
  typedef struct {
    int bank;
    int set;
    int way;
    int position;
    bit [SLOT_BITS-1:0] word;
  } mended_t;

  mended_t mended[$];

  function automatic bit mended_bit(int bank, int set, int way, int position,
                                    bit [SLOT_BITS-1:0] now);
    foreach (mended[i])
      if (mended[i].bank == bank && mended[i].set == set && mended[i].way == way &&
          mended[i].position == position && mended[i].word == now)
        return 1;
    return 0;
  endfunction

  // Flip bits of the slot holding one copy of a route
  task automatic flip_route(key_t key, int bits);
    place_t places[$];
    fault_t fault;
    bit [ROW_BITS-1:0] row;
    int first;
    int queued;
    queued = 0;
    tb_top_tests.h.find_route(key, places);
    if (places.size() == 0) begin
      tb_top_tests.h.fail($sformatf("backdoor found no copy of %s", key_str(key)));
      return;
    end
    foreach (faults[i]) if (faults[i].fixed < 0 && !faults[i].is_default) begin
      if (faults[i].bank == places[0].bank && faults[i].set == places[0].set) return;
      if (faults[i].bank == places[0].bank) queued++;
    end
    if (queued >= REPAIR_DEPTH) return;
    fault.is_default = 0;
    fault.bank = places[0].bank;
    fault.set = places[0].set;
    fault.way = places[0].way;
    tb_top_tests.h.bd_read_row(fault.bank, fault.set, row);
    fault.clean_row = row;
    do first = $urandom_range(SLOT_BITS - 1);
    while (bits == 1 && mended_bit(fault.bank, fault.set, fault.way, first,
                                   row[fault.way*SLOT_BITS+:SLOT_BITS]));
    fault.position = bits == 1 ? first : -1;
    row[fault.way*SLOT_BITS+first] ^= 1'b1;
    if (bits > 1) row[fault.way*SLOT_BITS+(first+1+$urandom_range(SLOT_BITS-2))%SLOT_BITS] ^= 1'b1;
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_write_row(fault.bank, fault.set, row);
    fault.faulty_row = row;
    fault.injected = tb_top_tests.h.cycle;
    fault.fixed = -1;
    fault.flag_index = tb_top_tests.h.flag_blocks.size();
    tb_top_tests.h.flag_blocks.push_back(places[0].block);
    tb_top_tests.h.flag_fixed.push_back(-1);
    faults.push_back(fault);
    repeat (4) tb_top_tests.h.search_now(key_family(key), key_vrf(key),
                            addr_in(key_addr(places[0].block), key_len(places[0].block),
                                    key_family(key)));
  endtask

  task automatic flip_default(bit family, int vrf, int bits);
    fault_t fault;
    bit [DEF_BITS-1:0] entry;
    int first;
    fault.is_default = 1;
    fault.family = family;
    fault.bank = NUM_BANKS + family;
    fault.set = vrf;
    fault.way = 0;
    tb_top_tests.h.bd_read_def(family, vrf, entry);
    fault.clean_def = entry;
    do first = $urandom_range(DEF_BITS - 1);
    while (bits == 1 && mended_bit(fault.bank, fault.set, 0, first, SLOT_BITS'(entry)));
    fault.position = bits == 1 ? first : -1;
    entry[first] ^= 1'b1;
    if (bits > 1) entry[(first + 1 + $urandom_range(DEF_BITS - 2)) % DEF_BITS] ^= 1'b1;
    @(negedge tb_top_tests.h.clk);
    tb_top_tests.h.bd_write_def(family, vrf, entry);
    fault.faulty_def = entry;
    fault.injected = tb_top_tests.h.cycle;
    fault.fixed = -1;
    fault.flag_index = tb_top_tests.h.flag_blocks.size();
    tb_top_tests.h.flag_blocks.push_back(make_key(family, vrf, 0, '0));
    tb_top_tests.h.flag_fixed.push_back(-1);
    faults.push_back(fault);
    repeat (4) tb_top_tests.h.search_now(family, vrf, random_addr(family));
  endtask

  // Watch every single-bit fault until its row reads back clean
  task automatic wait_repairs();
    bit open;
    do begin
      @(negedge tb_top_tests.h.clk);
      open = 0;
      foreach (faults[i]) begin
        bit clean;
        if (faults[i].fixed >= 0) continue;
        if (faults[i].is_default) begin
          bit [DEF_BITS-1:0] entry;
          tb_top_tests.h.bd_read_def(faults[i].family, faults[i].set, entry);
          clean = entry == faults[i].clean_def;
        end else begin
          bit [ROW_BITS-1:0] row;
          tb_top_tests.h.bd_read_row(faults[i].bank, faults[i].set, row);
          clean = row == faults[i].clean_row;
        end
        if (clean) begin
          if (faults[i].position >= 0)
            mended.push_back('{faults[i].bank, faults[i].set, faults[i].way, faults[i].position,
                               faults[i].is_default ? SLOT_BITS'(faults[i].clean_def) :
                               faults[i].clean_row[faults[i].way*SLOT_BITS+:SLOT_BITS]});
          faults[i].fixed = tb_top_tests.h.cycle;
          tb_top_tests.h.flag_fixed[faults[i].flag_index] = tb_top_tests.h.cycle;
          if (tb_top_tests.h.cycle - faults[i].injected > worst_repair)
            worst_repair = tb_top_tests.h.cycle - faults[i].injected;
        end else if (tb_top_tests.h.cycle - faults[i].injected > REPAIR_BOUND + 64) begin
          tb_top_tests.h.fail($sformatf("bank %0d set %0d not repaired %0d cycles after the flip",
                           faults[i].bank, faults[i].set, tb_top_tests.h.cycle - faults[i].injected));
          faults[i].fixed = tb_top_tests.h.cycle;
        end else open = 1;
      end
    end while (open);
  endtask

  // The flag is needed until the command that rewrites a poisoned slot or
  // entry writes it, which comes before its completion, so the backdoor
  // watches for that write
  task automatic wait_rewrite(int index);
    bit changed;
    int start;
    start = tb_top_tests.h.cycle;
    do begin
      @(negedge tb_top_tests.h.clk);
      if (faults[index].is_default) begin
        bit [DEF_BITS-1:0] entry;
        tb_top_tests.h.bd_read_def(faults[index].family, faults[index].set, entry);
        changed = entry != faults[index].faulty_def;
      end else begin
        bit [ROW_BITS-1:0] row;
        tb_top_tests.h.bd_read_row(faults[index].bank, faults[index].set, row);
        changed = row[faults[index].way*SLOT_BITS+:SLOT_BITS] !=
            faults[index].faulty_row[faults[index].way*SLOT_BITS+:SLOT_BITS];
      end
    end while (!changed && tb_top_tests.h.cycle - start < 20_000);
    if (!changed) tb_top_tests.h.fail("poisoned slot or entry never rewritten");
    tb_top_tests.h.flag_fixed[faults[index].flag_index] = tb_top_tests.h.cycle;
  endtask

  // Allow the flag before the first flip. A search accepted a few cycles
  // before a flip still reads the row after it, so wait out the pipeline.
  task automatic arm(int mode);
    tb_top_tests.h.ecc_mode = mode;
    repeat (RESULT_LATENCY + 4) @(posedge tb_top_tests.h.clk);
  endtask

  // Drain with the background searches paused, because wait_results cannot
  // end while they keep s_search_valid high
  task automatic clear_faults();
    tb_top_tests.h.quiesce();
    faults.delete();
    tb_top_tests.h.flag_blocks.delete();
    tb_top_tests.h.flag_fixed.delete();
  endtask

  // Random committed route of one family and length range that has a copy
  // in the banks, since a route may also sit in the overflow store
  task automatic pick(bit family, int min_len, int max_len, output key_t key);
    place_t places[$];
    for (int tries = 0; tries < 10000; tries++) begin
      key = tb_top_tests.h.model.random_route();
      if (key_family(key) != family || key_len(key) < min_len || key_len(key) > max_len) continue;
      tb_top_tests.h.find_route(key, places);
      if (places.size() > 0) return;
    end
    $fatal(1, "TEST FAILED: no placed route of family %0d, /%0d to /%0d", family, min_len, max_len);
  endtask

  task automatic expect_fault(int bank, int set, int way, int kind);
    logic [31:0] stat, head;
    int tries;
    tries = 0;
    do begin
      repeat (32) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.read_ok(REG_FAULT_STAT, stat);
    end while (stat[4:0] == 0 && ++tries < 400);
    tb_top_tests.h.read_ok(REG_FAULT_HEAD, head);
    if (stat[4:0] != 1 || !head[31] || head[30:29] != kind || head[28:24] != bank ||
        head[23:16] != way || head[15:0] != set)
      tb_top_tests.h.fail($sformatf("FAULT_STAT %08h FAULT_HEAD %08h, expected one entry %s bank %0d set %0d way %0d",
                       stat, head, kind_name(kind), bank, set, way));
  endtask

  initial if ($test$plusargs("top_ecc")) begin
    key_t key;
    int corrected;
    logic [31:0] value;
    tb_top_tests.h.max_cycles = 200_000;
    tb_top_tests.h.start();

`ifdef WTN_REDUCED
    tb_top_tests.h.model.set_class(0, 2, 8, 5, 1);
    tb_top_tests.h.model.set_class(4, 2, 4, 4, 1);
    tb_top_tests.h.own(0, 1, 0);
    tb_top_tests.h.own(1, 1, 4);
`else
    tb_top_tests.h.model.set_class(0, 16, 24, 24, 2);
    tb_top_tests.h.model.set_class(1, 25, 32, 25, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 3);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 1);
    tb_top_tests.h.own(4, 3, 4);
`endif
    tb_top_tests.h.configure();
    tb_top_tests.h.insert(0, 0, 0, '0, 100);
    tb_top_tests.h.insert(1, 0, 0, '0, 101);
    for (int i = 0; i < 400; i++) begin
      tb_top_tests.h.insert(0, $urandom_range(1), LEAF, random_addr(0), $urandom);
      if (i % 4 == 0) tb_top_tests.h.insert(0, $urandom_range(1), LONG, random_addr(0), $urandom);
      if (i % 4 == 1) tb_top_tests.h.insert(1, $urandom_range(1), V6_LEN, random_addr(1), $urandom);
      if (tb_top_tests.h.cmd_queue.size() > 8) tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.search_rate = 100;
    tb_top_tests.h.search_hit_pct = 90;
    tb_top_tests.h.search_v6_pct = 20;
    tb_top_tests.h.search_vrf_max = 1;
    repeat (500) @(posedge tb_top_tests.h.clk);

    // Single-bit flips, one at a time, then several in one bank and across banks
    arm(1);
    for (int i = 0; i < 6; i++) begin
      case (i % 3)
        0: pick(0, LEAF, LEAF, key);
        1: pick(0, LEAF + 1, V4_BITS, key);
        default: pick(1, 1, V6_BITS, key);
      endcase
      flip_route(key, 1);
      wait_repairs();
    end
    for (int i = 0; i < 12; i++) begin
      pick(0, LEAF, LONG, key);
      flip_route(key, 1);
    end
    flip_default(0, 0, 1);
    flip_default(1, 1, 1);
    wait_repairs();
    $display("[%0d] single-bit flips repaired, worst %0d cycles after the flip", tb_top_tests.h.cycle,
             worst_repair);
    tb_top_tests.h.read_counter(CNT_CORRECTED, corrected);
    if (corrected == 0) tb_top_tests.h.fail("COUNTER CORRECTED did not move");
    clear_faults();
    tb_top_tests.h.ecc_mode = 0;
    repeat (200) @(posedge tb_top_tests.h.clk);

    // Double-bit flip in a hot slot, with commands still completing
    begin
      place_t places[$];
      bit [ROW_BITS-1:0] row;
      beat_t data[3];
      pick(0, LEAF, LEAF, key);
      tb_top_tests.h.find_route(key, places);

      // A poisoned slot takes no new entry, so the model's row bounds no longer hold
      arm(2);
      tb_top_tests.h.model.rows_known = 0;
      tb_top_tests.h.bd_read_row(places[0].bank, places[0].set, row);
      data = '{row[places[0].way*SLOT_BITS+:64], 0, 0};
      flip_route(key, 2);
      for (int i = 0; i < 50; i++) begin
        tb_top_tests.h.insert(0, 1, LEAF, random_addr(0), $urandom);
        repeat (4) tb_top_tests.h.search_now(0, key_vrf(key), addr_in(key_addr(key), LEAF, 0));
      end
      tb_top_tests.h.wait_cmds();
      expect_fault(places[0].bank, places[0].set, places[0].way, FAULT_UNCORR);
      tb_top_tests.h.write_ok(REG_FAULT_POP, 1);
      tb_top_tests.h.read_ok(REG_FAULT_STAT, value);
      if (value[4:0] != 0) tb_top_tests.h.fail($sformatf("FAULT_STAT %08h after the pop", value));
      tb_top_tests.h.bd_read_row(places[0].bank, places[0].set, row);
      if (row[places[0].way*SLOT_BITS+:SLOT_BITS] ==
          faults[0].clean_row[places[0].way*SLOT_BITS+:SLOT_BITS])
        tb_top_tests.h.fail("poisoned slot was rewritten by repair");
      tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, places[0].bank, places[0].set, places[0].way, data,
                      tb_top_tests.h.next_tag()));
      wait_rewrite(0);
      tb_top_tests.h.wait_cmds();
      repeat (100) @(posedge tb_top_tests.h.clk);
      clear_faults();
      tb_top_tests.h.ecc_mode = 0;
      repeat (4) tb_top_tests.h.search_now(0, key_vrf(key), addr_in(key_addr(key), LEAF, 0));
      tb_top_tests.h.quiesce();
    end

    // Double-bit flip in a default entry; an uncorrectable default counts as absent
    arm(2);
    flip_default(1, 0, 2);
    repeat (200) @(posedge tb_top_tests.h.clk);
    expect_fault(NUM_BANKS + 1, 0, 0, FAULT_UNCORR);
    tb_top_tests.h.write_ok(REG_FAULT_POP, 1);

    // A write of the IPv4 default of the same VRF leaves the bad IPv6 entry as
    // it was, still flagged and still on the known-poison list
    begin
      bit [DEF_BITS-1:0] entry;
      tb_top_tests.h.modify(0, 0, 0, '0, 103);
      tb_top_tests.h.wait_cmds();
      repeat (4) tb_top_tests.h.search_now(1, 0, random_addr(1));
      repeat (200) @(posedge tb_top_tests.h.clk);
      tb_top_tests.h.bd_read_def(1, 0, entry);
      if (entry != faults[0].faulty_def)
        tb_top_tests.h.fail("IPv6 default entry changed by a write of the IPv4 default");
      tb_top_tests.h.read_ok(REG_FAULT_STAT, value);
      if (value[4:0] != 0)
        tb_top_tests.h.fail($sformatf("FAULT_STAT %08h after a write of the other family's default",
                                      value));
    end
    tb_top_tests.h.model.remove(make_key(1, 0, 0, '0));
    tb_top_tests.h.insert(1, 0, 0, '0, 102);
    wait_rewrite(0);
    tb_top_tests.h.wait_cmds();
    repeat (100) @(posedge tb_top_tests.h.clk);
    clear_faults();
    tb_top_tests.h.ecc_mode = 0;
    repeat (2000) @(posedge tb_top_tests.h.clk);

    tb_top_tests.h.read_counter(CNT_UNCORR, value);
    $display("corrected %0d, uncorrectable %0d, worst repair %0d cycles", corrected, value,
             worst_repair);
    if (value == 0) tb_top_tests.h.fail("COUNTER UNCORRECTABLE did not move");
    tb_top_tests.h.finish();
  end
endmodule
