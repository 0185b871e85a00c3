// Corner cases: expansion overlap, VRFs, overflow store, defaults, status codes, slot access, flush
module top_corner;
  import wtn_tb_pkg::*;


  localparam int V4_CLASS = 0;

  function automatic addr_t v4(int a, int b, int c, int d);
    addr_t addr;
    addr = '0;
    addr[ADDR_BITS-1-:32] = {8'(a), 8'(b), 8'(c), 8'(d)};
    return addr;
  endfunction

  function automatic addr_t v6(bit [127:0] value);
    return addr_t'(value);
  endfunction

  // Search and compare at once, with nothing else in flight
  task automatic probe(bit family, int vrf, addr_t addr, bit hit, int len, int nh);
    answer_t answer;
    tb_top_tests.h.wait_cmds();
    answer = tb_top_tests.h.model.lookup(family, vrf, addr);
    if (answer.hit != hit || answer.len != len || answer.nh != nh)
      tb_top_tests.h.fail($sformatf("model disagrees with the hand-worked answer for vrf %0d %s: %p", vrf,
                       addr_str(family, addr), answer));
    tb_top_tests.h.search_now(family, vrf, addr);
    tb_top_tests.h.wait_results();
  endtask

  task automatic expect_status(int status);
    cpl_t cpl;
    tb_top_tests.h.last_cpl(cpl);
    if (cpl.beats[0][59:56] != status)
      tb_top_tests.h.fail($sformatf("completion status %0d, expected %0d", cpl.beats[0][59:56], status));
  endtask

  task automatic send_bad(cmd_t cmd);
    cmd.malformed = 1;
    close_packet(cmd);
    tb_top_tests.h.send(cmd);
    expect_status(ST_BAD_COMMAND);
  endtask

  // Expansion onto more-specific routes, then its deletion
  task automatic expansion_overlap();
    tb_top_tests.h.insert(0, 1, 24, v4(10, 1, 2, 0), 101);
    tb_top_tests.h.insert(0, 1, 23, v4(10, 1, 2, 0), 102);
    tb_top_tests.h.insert(0, 1, 22, v4(10, 1, 0, 0), 103);
    probe(0, 1, v4(10, 1, 2, 5), 1, 24, 101);
    probe(0, 1, v4(10, 1, 3, 5), 1, 23, 102);
    probe(0, 1, v4(10, 1, 1, 5), 1, 22, 103);
    probe(0, 1, v4(10, 1, 4, 5), 0, 0, 0);
    tb_top_tests.h.delete_route(0, 1, 22, v4(10, 1, 0, 0));
    probe(0, 1, v4(10, 1, 1, 5), 0, 0, 0);
    probe(0, 1, v4(10, 1, 2, 5), 1, 24, 101);
    probe(0, 1, v4(10, 1, 3, 5), 1, 23, 102);
    tb_top_tests.h.delete_route(0, 1, 23, v4(10, 1, 2, 0));
    probe(0, 1, v4(10, 1, 3, 5), 0, 0, 0);
    probe(0, 1, v4(10, 1, 2, 5), 1, 24, 101);
    tb_top_tests.h.insert(0, 1, 16, v4(10, 1, 0, 0), 104);
    probe(0, 1, v4(10, 1, 200, 1), 1, 16, 104);
    probe(0, 1, v4(10, 1, 2, 1), 1, 24, 101);
    tb_top_tests.h.delete_route(0, 1, 16, v4(10, 1, 0, 0));
    probe(0, 1, v4(10, 1, 200, 1), 0, 0, 0);
  endtask

  // One prefix in many VRFs
  task automatic many_vrfs();
    for (int vrf = 0; vrf < 64; vrf++) tb_top_tests.h.insert(0, vrf * 16, 24, v4(172, 16, 5, 0), 500 + vrf);
    for (int vrf = 0; vrf < 64; vrf++) tb_top_tests.h.insert(1, vrf * 16, 48, v6(128'h2001_0db8_0005 << 80), 600 + vrf);
    tb_top_tests.h.wait_cmds();
    for (int vrf = 0; vrf < 64; vrf++) begin
      tb_top_tests.h.search_now(0, vrf * 16, v4(172, 16, 5, vrf));
      tb_top_tests.h.search_now(1, vrf * 16, v6(128'h2001_0db8_0005_0000_0000_0000_0000_0001 + vrf));
      tb_top_tests.h.search_now(0, vrf * 16 + 1, v4(172, 16, 5, vrf));
    end
    tb_top_tests.h.wait_results();
  endtask

  // Searches in the cycles a route's slot is rewritten
  task automatic search_during_writes();
    addr_t addr;
    addr = v4(10, 77, 7, 0);
    for (int i = 0; i < 40; i++) begin
      case (i % 4)
        0: tb_top_tests.h.insert(0, 2, 24, addr, 700 + i);
        1: tb_top_tests.h.modify(0, 2, 24, addr, 800 + i);
        2: tb_top_tests.h.insert(0, 2, 22, addr, 900 + i);
        default: begin
          tb_top_tests.h.delete_route(0, 2, 24, addr);
          tb_top_tests.h.delete_route(0, 2, 22, addr);
        end
      endcase
      repeat (60) tb_top_tests.h.search_now(0, 2, addr | addr_t'($urandom_range(255)) << (ADDR_BITS - 32));
      tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_results();
  endtask

  // /0, /32 and /128 routes, and both defaults in one VRF
  task automatic edge_lengths();
    tb_top_tests.h.insert(0, 3, 32, v4(192, 0, 2, 1), 321);
    tb_top_tests.h.insert(1, 3, 128, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0001), 1281);
    tb_top_tests.h.insert(1, 3, 127, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0000), 1271);
    probe(0, 3, v4(192, 0, 2, 1), 1, 32, 321);
    probe(0, 3, v4(192, 0, 2, 2), 0, 0, 0);
    probe(1, 3, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0001), 1, 128, 1281);
    probe(1, 3, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0000), 1, 127, 1271);
    probe(1, 3, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0002), 0, 0, 0);
    tb_top_tests.h.insert(0, 3, 0, '0, 30);
    probe(1, 3, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0002), 0, 0, 0);
    tb_top_tests.h.insert(1, 3, 0, '0, 31);
    probe(0, 3, v4(192, 0, 2, 2), 1, 0, 30);
    probe(1, 3, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0002), 1, 0, 31);
    probe(1, 3, v6(128'h2001_0db8_0000_0000_0000_0000_0000_0001), 1, 128, 1281);
    tb_top_tests.h.insert(0, 3, 0, '0, 32);
    expect_status(ST_EXISTS);
    tb_top_tests.h.modify(1, 3, 0, '0, 33);
    probe(1, 3, v6(128'h3000 << 112), 1, 0, 33);
    tb_top_tests.h.delete_route(0, 3, 0, '0);
    probe(0, 3, v4(192, 0, 2, 2), 0, 0, 0);
    probe(1, 3, v6(128'h3000 << 112), 1, 0, 33);
    tb_top_tests.h.delete_route(0, 3, 0, '0);
    expect_status(ST_NOT_FOUND);
    probe(0, 4, v4(192, 0, 2, 1), 0, 0, 0);
  endtask

  // Overflow store filled by lengths no class covers
  task automatic overflow_full();
    logic [31:0] count;
    int first_free;
    first_free = tb_top_tests.h.model.ovf_routes;
    for (int i = first_free; i < OVF_DEPTH; i++) tb_top_tests.h.insert(0, 5, 12, v4(i, 16, 0, 0), 1200 + i);
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.read_ok(REG_OVF_COUNT, count);
    if (count != OVF_DEPTH) tb_top_tests.h.fail($sformatf("OVF_COUNT %0d with the store full", count));
    tb_top_tests.h.insert(0, 5, 12, v4(250, 16, 0, 0), 1);
    expect_status(ST_FULL);
    tb_top_tests.h.insert(0, 5, 20, v4(9, 9, 0, 0), 2);
    tb_top_tests.h.insert(0, 5, 24, v4(9, 9, 9, 0), 3);
    expect_status(ST_OK);
    for (int i = first_free; i < OVF_DEPTH; i++) tb_top_tests.h.search_now(0, 5, v4(i, 16 + i % 16, 1, 1));
    tb_top_tests.h.search_now(0, 5, v4(250, 16, 0, 1));
    tb_top_tests.h.wait_results();
    tb_top_tests.h.delete_route(0, 5, 12, v4(first_free, 16, 0, 0));
    expect_status(ST_OK);
    tb_top_tests.h.insert(0, 5, 12, v4(250, 16, 0, 0), 4);
    expect_status(ST_OK);
    probe(0, 5, v4(250, 16, 3, 3), 1, 12, 4);
  endtask

  // Status codes
  task automatic status_codes();
    cmd_t cmd;
    tb_top_tests.h.insert(0, 6, 24, v4(10, 6, 6, 0), 66);
    expect_status(ST_OK);
    tb_top_tests.h.insert(0, 6, 24, v4(10, 6, 6, 9), 67);
    expect_status(ST_EXISTS);
    tb_top_tests.h.delete_route(0, 6, 25, v4(10, 6, 6, 0));
    expect_status(ST_NOT_FOUND);
    tb_top_tests.h.modify(0, 7, 24, v4(10, 6, 6, 0), 5);
    expect_status(ST_NOT_FOUND);
    tb_top_tests.h.modify(0, 6, 24, v4(10, 6, 6, 0), 68);
    expect_status(ST_OK);
    probe(0, 6, v4(10, 6, 6, 1), 1, 24, 68);

    // Unknown opcodes
    for (int op = 7; op < 16; op++) begin
      cmd = route_cmd(OP_INSERT, 0, 6, 24, v4(10, 6, 7, 0), 1, tb_top_tests.h.next_tag());
      cmd.beats[0][63:60] = 4'(op);
      send_bad(cmd);
    end
    cmd = route_cmd(OP_DELETE, 0, 6, 24, v4(10, 6, 6, 0), 1, tb_top_tests.h.next_tag());
    cmd.beats[0][63:60] = 0;
    send_bad(cmd);

    // Early and late tlast
    cmd = route_cmd(OP_INSERT, 0, 6, 24, v4(10, 6, 7, 0), 1, tb_top_tests.h.next_tag());
    void'(cmd.beats.pop_back());
    send_bad(cmd);
    cmd = route_cmd(OP_INSERT, 1, 6, 48, v6(128'h2001 << 112), 1, tb_top_tests.h.next_tag());
    void'(cmd.beats.pop_back());
    void'(cmd.beats.pop_back());
    send_bad(cmd);
    cmd = route_cmd(OP_DELETE, 0, 6, 24, v4(10, 6, 6, 0), 1, tb_top_tests.h.next_tag());
    cmd.beats.push_back('1);
    send_bad(cmd);
    cmd = route_cmd(OP_INSERT, 0, 6, 24, v4(10, 6, 7, 0), 1, tb_top_tests.h.next_tag());
    cmd.beats.push_back(0);
    cmd.beats.push_back(0);
    send_bad(cmd);
    cmd = flush_cmd(6, tb_top_tests.h.next_tag());
    cmd.beats.push_back(0);
    send_bad(cmd);

    // Lengths, VRF and locations out of range
    send_bad(route_cmd(OP_INSERT, 0, 6, 33, v4(10, 6, 7, 0), 1, tb_top_tests.h.next_tag()));
    send_bad(route_cmd(OP_DELETE, 0, 6, 40, v4(10, 6, 6, 0), 1, tb_top_tests.h.next_tag()));
    send_bad(route_cmd(OP_INSERT, 1, 6, 129, v6(128'h2001 << 112), 1, tb_top_tests.h.next_tag()));
    send_bad(route_cmd(OP_INSERT, 0, VRFS, 24, v4(10, 6, 7, 0), 1, tb_top_tests.h.next_tag()));
    send_bad(flush_cmd(VRFS + 3, tb_top_tests.h.next_tag()));
    begin
      beat_t data[3];
      data = '{0, 0, 0};
      send_bad(slot_cmd(OP_READ_SLOT, 0, NUM_BANKS, 0, 0, data, tb_top_tests.h.next_tag()));
      send_bad(slot_cmd(OP_READ_SLOT, 0, 0, SETS, 0, data, tb_top_tests.h.next_tag()));
      send_bad(slot_cmd(OP_READ_SLOT, 0, 0, 0, WAYS, data, tb_top_tests.h.next_tag()));
      send_bad(slot_cmd(OP_READ_SLOT, 1, 0, OVF_DEPTH, 0, data, tb_top_tests.h.next_tag()));
      send_bad(slot_cmd(OP_WRITE_SLOT, 0, NUM_BANKS + 1, 0, 0, data, tb_top_tests.h.next_tag()));
      send_bad(slot_cmd(OP_WRITE_SLOT, 1, 0, OVF_DEPTH + 5, 0, data, tb_top_tests.h.next_tag()));
    end
    probe(0, 6, v4(10, 6, 6, 1), 1, 24, 68);
    probe(0, 6, v4(10, 6, 7, 1), 0, 0, 0);

    // Disabled: well-formed commands complete DISABLED, malformed ones BAD_COMMAND
    tb_top_tests.h.disable_engine();
    tb_top_tests.h.insert(0, 6, 24, v4(10, 6, 8, 0), 1);
    expect_status(ST_DISABLED);
    tb_top_tests.h.delete_route(0, 6, 24, v4(10, 6, 6, 0));
    expect_status(ST_DISABLED);
    send_bad(route_cmd(OP_INSERT, 0, 6, 33, v4(10, 6, 7, 0), 1, tb_top_tests.h.next_tag()));
    probe(0, 6, v4(10, 6, 6, 1), 0, 0, 0);
    tb_top_tests.h.enable(0);
    probe(0, 6, v4(10, 6, 6, 1), 1, 24, 68);
  endtask

  // Read-slot and write-slot against the backdoor
  task automatic slot_access();
    key_t key;
    cpl_t cpl;
    beat_t data[3];
    bit [ROW_BITS-1:0] row;
    bit [SLOT_BITS-1:0] slot;
    place_t places[$];
    key = make_key(0, 6, 24, v4(10, 6, 6, 0));
    tb_top_tests.h.find_route(key, places);
    if (places.size() != 1) begin
      tb_top_tests.h.fail($sformatf("backdoor found %0d copies of %s", places.size(), key_str(key)));
      return;
    end
    tb_top_tests.h.bd_read_row(places[0].bank, places[0].set, row);
    slot = row[places[0].way*SLOT_BITS+:SLOT_BITS];
    data = '{0, 0, 0};
    tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 0, places[0].bank, places[0].set, places[0].way, data,
                    tb_top_tests.h.next_tag()));
    tb_top_tests.h.last_cpl(cpl);
    if (cpl.beats.size() != 2 || cpl.beats[1] != slot[63:0] || cpl.beats[0][39:32] != slot[71:64]
        || cpl.beats[0][41:40] != ERR_NONE)
      tb_top_tests.h.fail($sformatf("READ_SLOT gave %p, backdoor slot %018h", cpl.beats, slot));

    // Rewrite the next hop in place, then empty the slot
    data[0] = slot[63:0];
    data[0][NH_BITS-1+SLOT_PAYLOAD_BITS-V4_USED_BITS:SLOT_PAYLOAD_BITS-V4_USED_BITS] = NH_BITS'(4242);
    tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, places[0].bank, places[0].set, places[0].way, data,
                    tb_top_tests.h.next_tag()));
    expect_status(ST_OK);
    tb_top_tests.h.model.routes[key] = 4242;
    probe(0, 6, v4(10, 6, 6, 1), 1, 24, 4242);
    tb_top_tests.h.bd_read_row(places[0].bank, places[0].set, row);
    if (row[places[0].way*SLOT_BITS+:64] != data[0])
      tb_top_tests.h.fail("WRITE_SLOT data not in the RAM");
    data[0] = 0;
    tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, places[0].bank, places[0].set, places[0].way, data,
                    tb_top_tests.h.next_tag()));
    expect_status(ST_OK);
    tb_top_tests.h.model.remove(key);
    probe(0, 6, v4(10, 6, 6, 1), 0, 0, 0);

    // Overflow entries: every valid one is a model route
    for (int i = 0; i < OVF_DEPTH; i++) begin
      key_t entry_key;
      bit [127:0] prefix;
      tb_top_tests.h.send(slot_cmd(OP_READ_SLOT, 1, 0, i, 0, data, tb_top_tests.h.next_tag()));
      tb_top_tests.h.last_cpl(cpl);
      if (cpl.beats.size() != 4) begin
        tb_top_tests.h.fail($sformatf("overflow READ_SLOT %0d returned %0d beats", i, cpl.beats.size()));
        continue;
      end
      if (!cpl.beats[1][63]) continue;
      prefix = {cpl.beats[2], cpl.beats[3]};
      entry_key = make_key(cpl.beats[1][62], int'(cpl.beats[1][47:32]), int'(cpl.beats[1][55:48]),
                           addr_t'(prefix >> (128 - ADDR_BITS)));
      if (!tb_top_tests.h.model.present(entry_key) ||
          tb_top_tests.h.model.routes[entry_key] != int'(cpl.beats[1][NH_BITS-1:0]))
        tb_top_tests.h.fail($sformatf("overflow entry %0d holds %s nh %0d, not in the model", i,
                         key_str(entry_key), cpl.beats[1][NH_BITS-1:0]));
    end
  endtask

  // Flush one VRF with searches running
  task automatic flush_vrf();
    for (int i = 0; i < 40; i++) tb_top_tests.h.insert(0, 9, 24, v4(20, i, 1, 0), 900 + i);
    for (int i = 0; i < 10; i++) tb_top_tests.h.insert(1, 9, 56, v6((128'h2001_0db8 << 96) | (128'(i) << 100)), 950 + i);
    tb_top_tests.h.insert(0, 9, 10, v4(44, 0, 0, 0), 960);
    tb_top_tests.h.insert(0, 9, 0, '0, 961);
    tb_top_tests.h.insert(1, 9, 0, '0, 962);
    tb_top_tests.h.insert(0, 10, 24, v4(20, 1, 1, 0), 970);
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.search_vrf_max = 10;
    tb_top_tests.h.search_rate = 60;
    tb_top_tests.h.send(flush_cmd(9, tb_top_tests.h.next_tag()));
    expect_status(ST_OK);
    tb_top_tests.h.search_rate = 0;
    probe(0, 9, v4(20, 1, 1, 1), 0, 0, 0);
    probe(1, 9, v6(128'h2001_0db8 << 96), 0, 0, 0);
    probe(0, 9, v4(44, 0, 0, 1), 0, 0, 0);
    probe(0, 10, v4(20, 1, 1, 1), 1, 24, 970);
  endtask

  initial if ($test$plusargs("top_corner")) begin
    tb_top_tests.h.max_cycles = 2_000_000;
    tb_top_tests.h.start();

    tb_top_tests.h.model.set_class(0, 16, 24, 24, 2);
    tb_top_tests.h.model.set_class(1, 25, 32, 25, 2);
    tb_top_tests.h.model.set_class(4, 24, 64, 32, 3);
    tb_top_tests.h.model.set_class(5, 65, 128, 65, 4);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 1);
    tb_top_tests.h.own(4, 3, 4);
    tb_top_tests.h.own(7, 4, 5);
    tb_top_tests.h.configure();
    tb_top_tests.h.search_v6_pct = 30;
    tb_top_tests.h.search_vrf_max = 8;

    expansion_overlap();
    many_vrfs();
    search_during_writes();
    edge_lengths();
    status_codes();
    overflow_full();
    slot_access();
    flush_vrf();

    tb_top_tests.h.search_rate = 50;
    repeat (3000) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.finish();
  end
endmodule
