// Corner cases: expansion overlap, VRFs, overflow store, defaults, status codes, slot access, flush
module top_corner;
  import wtn_tb_pkg::*;

  // Each case names its full-size figures and their reduced counterparts
`ifdef WTN_REDUCED
`define WTN_SIZE(full, reduced) reduced
`else
`define WTN_SIZE(full, reduced) full
`endif

  localparam int V4_CLASS = 0;
  localparam int NH_MASK = (1 << NH_BITS) - 1;

  // VRFs of the cases; the reduced table has four
  localparam int VRF_OVERLAP = 1;
  localparam int VRF_WRITES = 2;
  localparam int VRF_EDGE = 3;
  localparam int VRF_EMPTY = `WTN_SIZE(4, 0);
  localparam int VRF_STATUS = `WTN_SIZE(6, 2);
  localparam int VRF_OTHER = `WTN_SIZE(7, 3);
  localparam int VRF_OVF = `WTN_SIZE(5, 0);
  localparam int VRF_FLUSH = `WTN_SIZE(9, 1);
  localparam int VRF_KEPT = `WTN_SIZE(10, 2);
  localparam int MANY_VRFS = `WTN_SIZE(64, 4);
  localparam int VRF_STEP = `WTN_SIZE(16, 1);

`ifdef WTN_REDUCED
  function automatic addr_t r8(int value);
    return addr_t'(value) << (ADDR_BITS - 8);
  endfunction
`else
  function automatic addr_t v4(int a, int b, int c, int d);
    addr_t addr;
    addr = '0;
    addr[ADDR_BITS-1-:32] = {8'(a), 8'(b), 8'(c), 8'(d)};
    return addr;
  endfunction

  function automatic addr_t v6(bit [127:0] value);
    return addr_t'(value);
  endfunction
`endif

  // Search and compare at once, with nothing else in flight
  task automatic probe(bit family, int vrf, addr_t addr, bit hit, int len, int nh);
    answer_t answer;
    tb_top_tests.h.wait_cmds();
    answer = tb_top_tests.h.model.lookup(family, vrf, addr);
    if (answer.hit != hit || answer.len != len || answer.nh != (nh & NH_MASK))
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
    localparam int LEAF = `WTN_SIZE(24, 6);
    localparam int MID = `WTN_SIZE(23, 4);
    localparam int SHORT = `WTN_SIZE(22, 3);
    localparam int WIDE = `WTN_SIZE(16, 2);
    addr_t in_leaf, in_mid, in_short, outside, in_wide;
    in_leaf = `WTN_SIZE(v4(10, 1, 2, 5), r8('h49));
    in_mid = `WTN_SIZE(v4(10, 1, 3, 5), r8('h4c));
    in_short = `WTN_SIZE(v4(10, 1, 1, 5), r8('h50));
    outside = `WTN_SIZE(v4(10, 1, 4, 5), r8('h60));
    in_wide = `WTN_SIZE(v4(10, 1, 200, 1), r8('h70));
    tb_top_tests.h.insert(0, VRF_OVERLAP, LEAF, `WTN_SIZE(v4(10, 1, 2, 0), r8('h48)), 101);
    tb_top_tests.h.insert(0, VRF_OVERLAP, MID, `WTN_SIZE(v4(10, 1, 2, 0), r8('h40)), 102);
    tb_top_tests.h.insert(0, VRF_OVERLAP, SHORT, `WTN_SIZE(v4(10, 1, 0, 0), r8('h40)), 103);
    probe(0, VRF_OVERLAP, in_leaf, 1, LEAF, 101);
    probe(0, VRF_OVERLAP, in_mid, 1, MID, 102);
    probe(0, VRF_OVERLAP, in_short, 1, SHORT, 103);
    probe(0, VRF_OVERLAP, outside, 0, 0, 0);
    tb_top_tests.h.delete_route(0, VRF_OVERLAP, SHORT, `WTN_SIZE(v4(10, 1, 0, 0), r8('h40)));
    probe(0, VRF_OVERLAP, in_short, 0, 0, 0);
    probe(0, VRF_OVERLAP, in_leaf, 1, LEAF, 101);
    probe(0, VRF_OVERLAP, in_mid, 1, MID, 102);
    tb_top_tests.h.delete_route(0, VRF_OVERLAP, MID, `WTN_SIZE(v4(10, 1, 2, 0), r8('h40)));
    probe(0, VRF_OVERLAP, in_mid, 0, 0, 0);
    probe(0, VRF_OVERLAP, in_leaf, 1, LEAF, 101);
    tb_top_tests.h.insert(0, VRF_OVERLAP, WIDE, `WTN_SIZE(v4(10, 1, 0, 0), r8('h40)), 104);
    probe(0, VRF_OVERLAP, in_wide, 1, WIDE, 104);
    probe(0, VRF_OVERLAP, in_leaf, 1, LEAF, 101);
    tb_top_tests.h.delete_route(0, VRF_OVERLAP, WIDE, `WTN_SIZE(v4(10, 1, 0, 0), r8('h40)));
    probe(0, VRF_OVERLAP, in_wide, 0, 0, 0);
  endtask

  // One prefix in many VRFs
  task automatic many_vrfs();
    for (int vrf = 0; vrf < MANY_VRFS; vrf++)
      tb_top_tests.h.insert(0, vrf * VRF_STEP, `WTN_SIZE(24, 6), `WTN_SIZE(v4(172, 16, 5, 0), r8('h9c)),
                            500 + vrf);
    for (int vrf = 0; vrf < MANY_VRFS; vrf++)
      tb_top_tests.h.insert(1, vrf * VRF_STEP, `WTN_SIZE(48, 4),
                            `WTN_SIZE(v6(128'h2001_0db8_0005 << 80), r8('ha0)), 600 + vrf);
    tb_top_tests.h.wait_cmds();
    for (int vrf = 0; vrf < MANY_VRFS; vrf++) begin
      tb_top_tests.h.search_now(0, vrf * VRF_STEP, `WTN_SIZE(v4(172, 16, 5, vrf), r8('h9c + vrf % 4)));
      tb_top_tests.h.search_now(1, vrf * VRF_STEP,
                                `WTN_SIZE(v6(128'h2001_0db8_0005_0000_0000_0000_0000_0001 + vrf),
                                          r8('ha1 + vrf)));
      tb_top_tests.h.search_now(0, (vrf * VRF_STEP + 1) % VRFS,
                                `WTN_SIZE(v4(172, 16, 5, vrf), r8('h9c + vrf % 4)));
    end
    tb_top_tests.h.wait_results();
  endtask

  // Searches in the cycles a route's slot is rewritten
  task automatic search_during_writes();
    localparam int LEAF = `WTN_SIZE(24, 6);
    localparam int SHORT = `WTN_SIZE(22, 4);
    addr_t addr;
    addr = `WTN_SIZE(v4(10, 77, 7, 0), r8('h34));
    for (int i = 0; i < 40; i++) begin
      case (i % 4)
        0: tb_top_tests.h.insert(0, VRF_WRITES, LEAF, addr, 700 + i);
        1: tb_top_tests.h.modify(0, VRF_WRITES, LEAF, addr, 800 + i);
        2: tb_top_tests.h.insert(0, VRF_WRITES, SHORT, addr, 900 + i);
        default: begin
          tb_top_tests.h.delete_route(0, VRF_WRITES, LEAF, addr);
          tb_top_tests.h.delete_route(0, VRF_WRITES, SHORT, addr);
        end
      endcase
      repeat (60)
        tb_top_tests.h.search_now(0, VRF_WRITES, addr | `WTN_SIZE(
                                  addr_t'($urandom_range(255)) << (ADDR_BITS - 32),
                                  r8($urandom_range(15))));
      tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.wait_results();
  endtask

  // /0, /32 and /128 routes, and both defaults in one VRF
  task automatic edge_lengths();
    addr_t host4, other4, host6, net6, other6, far6;
    host4 = `WTN_SIZE(v4(192, 0, 2, 1), r8('hc1));
    other4 = `WTN_SIZE(v4(192, 0, 2, 2), r8('hc2));
    host6 = `WTN_SIZE(v6(128'h2001_0db8_0000_0000_0000_0000_0000_0001), r8('h21));
    net6 = `WTN_SIZE(v6(128'h2001_0db8_0000_0000_0000_0000_0000_0000), r8('h20));
    other6 = `WTN_SIZE(v6(128'h2001_0db8_0000_0000_0000_0000_0000_0002), r8('h22));
    far6 = `WTN_SIZE(v6(128'h3000 << 112), r8('h30));
    tb_top_tests.h.insert(0, VRF_EDGE, V4_BITS, host4, 321);
    tb_top_tests.h.insert(1, VRF_EDGE, V6_BITS, host6, 1281);
    tb_top_tests.h.insert(1, VRF_EDGE, V6_BITS - 1, net6, 1271);
    probe(0, VRF_EDGE, host4, 1, V4_BITS, 321);
    probe(0, VRF_EDGE, other4, 0, 0, 0);
    probe(1, VRF_EDGE, host6, 1, V6_BITS, 1281);
    probe(1, VRF_EDGE, net6, 1, V6_BITS - 1, 1271);
    probe(1, VRF_EDGE, other6, 0, 0, 0);
    tb_top_tests.h.insert(0, VRF_EDGE, 0, '0, 30);
    probe(1, VRF_EDGE, other6, 0, 0, 0);
    tb_top_tests.h.insert(1, VRF_EDGE, 0, '0, 31);
    probe(0, VRF_EDGE, other4, 1, 0, 30);
    probe(1, VRF_EDGE, other6, 1, 0, 31);
    probe(1, VRF_EDGE, host6, 1, V6_BITS, 1281);
    tb_top_tests.h.insert(0, VRF_EDGE, 0, '0, 32);
    expect_status(ST_EXISTS);
    tb_top_tests.h.modify(1, VRF_EDGE, 0, '0, 33);
    probe(1, VRF_EDGE, far6, 1, 0, 33);
    tb_top_tests.h.delete_route(0, VRF_EDGE, 0, '0);
    probe(0, VRF_EDGE, other4, 0, 0, 0);
    probe(1, VRF_EDGE, far6, 1, 0, 33);
    tb_top_tests.h.delete_route(0, VRF_EDGE, 0, '0);
    expect_status(ST_NOT_FOUND);
    probe(0, VRF_EMPTY, host4, 0, 0, 0);
  endtask

  // Overflow store filled by lengths no class covers. A class route of the
  // reduced table may have spilled there too, so statuses that depend on
  // where it went are left to the scoreboard.
  task automatic overflow_full();
    localparam bit FAMILY = `WTN_SIZE(0, 1);
    localparam int LEN = `WTN_SIZE(12, 8);
    logic [31:0] count;
    int first_free;
    key_t key;
    first_free = tb_top_tests.h.model.ovf_routes;
    for (int i = first_free; i < OVF_DEPTH; i++)
      tb_top_tests.h.insert(FAMILY, VRF_OVF, LEN, `WTN_SIZE(v4(i, 16, 0, 0), r8(i)), 1200 + i);
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.read_ok(REG_OVF_COUNT, count);
    if (count != OVF_DEPTH) tb_top_tests.h.fail($sformatf("OVF_COUNT %0d with the store full", count));
    tb_top_tests.h.insert(FAMILY, VRF_OVF, LEN, `WTN_SIZE(v4(250, 16, 0, 0), r8(250)), 1);
    expect_status(ST_FULL);
    tb_top_tests.h.insert(0, VRF_OVF, `WTN_SIZE(20, 4), `WTN_SIZE(v4(9, 9, 0, 0), r8('h90)), 2);
    tb_top_tests.h.wait_cmds();
    key = make_key(0, VRF_OVF, `WTN_SIZE(24, 6), `WTN_SIZE(v4(9, 9, 9, 0), r8('h94)));
    tb_top_tests.h.insert(0, VRF_OVF, key_len(key), key_addr(key), 3);
    if (tb_top_tests.h.model.room_certain(key)) expect_status(ST_OK);
    for (int i = first_free; i < OVF_DEPTH; i++)
      tb_top_tests.h.search_now(FAMILY, VRF_OVF, `WTN_SIZE(v4(i, 16 + i % 16, 1, 1), r8(i)));
    tb_top_tests.h.search_now(FAMILY, VRF_OVF, `WTN_SIZE(v4(250, 16, 0, 1), r8(250)));
    tb_top_tests.h.wait_results();
    key = make_key(FAMILY, VRF_OVF, LEN, `WTN_SIZE(v4(first_free, 16, 0, 0), r8(first_free)));
    if (!tb_top_tests.h.model.present(key)) return;
    tb_top_tests.h.delete_route(FAMILY, VRF_OVF, LEN, key_addr(key));
    expect_status(ST_OK);
    tb_top_tests.h.insert(FAMILY, VRF_OVF, LEN, `WTN_SIZE(v4(250, 16, 0, 0), r8(250)), 4);
    expect_status(ST_OK);
    probe(FAMILY, VRF_OVF, `WTN_SIZE(v4(250, 16, 3, 3), r8(250)), 1, LEN, 4);
  endtask

  // Status codes
  task automatic status_codes();
    localparam int LEAF = `WTN_SIZE(24, 6);
    localparam int V6_LEAF = `WTN_SIZE(48, 4);
    cmd_t cmd;
    addr_t route, same, within_route, other, other_in, spare, wide6;
    route = `WTN_SIZE(v4(10, 6, 6, 0), r8('h18));
    same = `WTN_SIZE(v4(10, 6, 6, 9), r8('h19));
    within_route = `WTN_SIZE(v4(10, 6, 6, 1), r8('h19));
    other = `WTN_SIZE(v4(10, 6, 7, 0), r8('h1c));
    other_in = `WTN_SIZE(v4(10, 6, 7, 1), r8('h1d));
    spare = `WTN_SIZE(v4(10, 6, 8, 0), r8('h20));
    wide6 = `WTN_SIZE(v6(128'h2001 << 112), r8('h20));
    tb_top_tests.h.insert(0, VRF_STATUS, LEAF, route, 66);
    expect_status(ST_OK);
    tb_top_tests.h.insert(0, VRF_STATUS, LEAF, same, 67);
    expect_status(ST_EXISTS);
    tb_top_tests.h.delete_route(0, VRF_STATUS, LEAF + 1, route);
    expect_status(ST_NOT_FOUND);
    tb_top_tests.h.modify(0, VRF_OTHER, LEAF, route, 5);
    expect_status(ST_NOT_FOUND);
    tb_top_tests.h.modify(0, VRF_STATUS, LEAF, route, 68);
    expect_status(ST_OK);
    probe(0, VRF_STATUS, within_route, 1, LEAF, 68);

    // Unknown opcodes
    for (int op = 7; op < 16; op++) begin
      cmd = route_cmd(OP_INSERT, 0, VRF_STATUS, LEAF, other, 1, tb_top_tests.h.next_tag());
      cmd.beats[0][63:60] = 4'(op);
      send_bad(cmd);
    end
    cmd = route_cmd(OP_DELETE, 0, VRF_STATUS, LEAF, route, 1, tb_top_tests.h.next_tag());
    cmd.beats[0][63:60] = 0;
    send_bad(cmd);

    // Early and late tlast
    cmd = route_cmd(OP_INSERT, 0, VRF_STATUS, LEAF, other, 1, tb_top_tests.h.next_tag());
    void'(cmd.beats.pop_back());
    send_bad(cmd);
    cmd = route_cmd(OP_INSERT, 1, VRF_STATUS, V6_LEAF, wide6, 1, tb_top_tests.h.next_tag());
    void'(cmd.beats.pop_back());
    void'(cmd.beats.pop_back());
    send_bad(cmd);
    cmd = route_cmd(OP_DELETE, 0, VRF_STATUS, LEAF, route, 1, tb_top_tests.h.next_tag());
    cmd.beats.push_back('1);
    send_bad(cmd);
    cmd = route_cmd(OP_INSERT, 0, VRF_STATUS, LEAF, other, 1, tb_top_tests.h.next_tag());
    cmd.beats.push_back(0);
    cmd.beats.push_back(0);
    send_bad(cmd);
    cmd = flush_cmd(VRF_STATUS, tb_top_tests.h.next_tag());
    cmd.beats.push_back(0);
    send_bad(cmd);

    // Lengths, VRF and locations out of range
    send_bad(route_cmd(OP_INSERT, 0, VRF_STATUS, 33, other, 1, tb_top_tests.h.next_tag()));
    send_bad(route_cmd(OP_DELETE, 0, VRF_STATUS, 40, route, 1, tb_top_tests.h.next_tag()));
    send_bad(route_cmd(OP_INSERT, 1, VRF_STATUS, 129, wide6, 1, tb_top_tests.h.next_tag()));
    send_bad(route_cmd(OP_INSERT, 0, VRFS, LEAF, other, 1, tb_top_tests.h.next_tag()));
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
    probe(0, VRF_STATUS, within_route, 1, LEAF, 68);
    probe(0, VRF_STATUS, other_in, 0, 0, 0);

    // Disabled: well-formed commands complete DISABLED, malformed ones BAD_COMMAND
    tb_top_tests.h.disable_engine();
    tb_top_tests.h.insert(0, VRF_STATUS, LEAF, spare, 1);
    expect_status(ST_DISABLED);
    tb_top_tests.h.delete_route(0, VRF_STATUS, LEAF, route);
    expect_status(ST_DISABLED);
    send_bad(route_cmd(OP_INSERT, 0, VRF_STATUS, 33, other, 1, tb_top_tests.h.next_tag()));
    probe(0, VRF_STATUS, within_route, 0, 0, 0);
    tb_top_tests.h.enable(0);
    probe(0, VRF_STATUS, within_route, 1, LEAF, 68);
  endtask

  // Read-slot and write-slot against the backdoor
  task automatic slot_access();
    key_t key;
    cpl_t cpl;
    beat_t data[3];
    bit [ROW_BITS-1:0] row;
    bit [SLOT_BITS-1:0] slot;
    place_t places[$];
    addr_t within_route;
    key = make_key(0, VRF_STATUS, `WTN_SIZE(24, 6), `WTN_SIZE(v4(10, 6, 6, 0), r8('h18)));
    tb_top_tests.h.find_route(key, places);

    // That route may have gone to the reduced overflow store; any placed
    // one-copy IPv4 route will do there
`ifdef WTN_REDUCED
    foreach (tb_top_tests.h.model.route_list[i]) begin
      if (places.size() == 1) break;
      key = tb_top_tests.h.model.route_list[i];
      if (key_family(key) || tb_top_tests.h.model.copies(0, key_len(key)) != 1) continue;
      tb_top_tests.h.find_route(key, places);
    end
`endif
    do within_route = addr_in(key_addr(key), key_len(key), 0);
    while (tb_top_tests.h.model.lookup(0, key_vrf(key), within_route).len != key_len(key));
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
    tb_top_tests.h.model.routes[key] = 4242 & NH_MASK;
    probe(0, key_vrf(key), within_route, 1, key_len(key), 4242);
    tb_top_tests.h.bd_read_row(places[0].bank, places[0].set, row);
    if (row[places[0].way*SLOT_BITS+:64] != data[0])
      tb_top_tests.h.fail("WRITE_SLOT data not in the RAM");
    data[0] = 0;
    tb_top_tests.h.send(slot_cmd(OP_WRITE_SLOT, 0, places[0].bank, places[0].set, places[0].way, data,
                    tb_top_tests.h.next_tag()));
    expect_status(ST_OK);
    tb_top_tests.h.model.remove(key);
    tb_top_tests.h.search_now(0, key_vrf(key), within_route);
    tb_top_tests.h.wait_results();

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
    localparam int LEAF = `WTN_SIZE(24, 6);
    key_t kept;
    for (int i = 0; i < `WTN_SIZE(40, 10); i++)
      tb_top_tests.h.insert(0, VRF_FLUSH, LEAF, `WTN_SIZE(v4(20, i, 1, 0), r8(i << 2)), 900 + i);
    for (int i = 0; i < `WTN_SIZE(10, 3); i++)
      tb_top_tests.h.insert(1, VRF_FLUSH, `WTN_SIZE(56, 4),
                            `WTN_SIZE(v6((128'h2001_0db8 << 96) | (128'(i) << 100)), r8(i << 4)),
                            950 + i);
    tb_top_tests.h.insert(0, VRF_FLUSH, `WTN_SIZE(10, 2), `WTN_SIZE(v4(44, 0, 0, 0), r8('hc0)), 960);
    tb_top_tests.h.insert(0, VRF_FLUSH, 0, '0, 961);
    tb_top_tests.h.insert(1, VRF_FLUSH, 0, '0, 962);
    kept = make_key(0, VRF_KEPT, LEAF, `WTN_SIZE(v4(20, 1, 1, 0), r8('h04)));
    tb_top_tests.h.insert(0, VRF_KEPT, LEAF, key_addr(kept), 970);
    tb_top_tests.h.wait_cmds();
    tb_top_tests.h.search_vrf_max = VRF_KEPT;
    tb_top_tests.h.search_rate = 60;
    tb_top_tests.h.send(flush_cmd(VRF_FLUSH, tb_top_tests.h.next_tag()));
    expect_status(ST_OK);
    tb_top_tests.h.search_rate = 0;
    probe(0, VRF_FLUSH, `WTN_SIZE(v4(20, 1, 1, 1), r8('h05)), 0, 0, 0);
    probe(1, VRF_FLUSH, `WTN_SIZE(v6(128'h2001_0db8 << 96), r8('h00)), 0, 0, 0);
    probe(0, VRF_FLUSH, `WTN_SIZE(v4(44, 0, 0, 1), r8('hc1)), 0, 0, 0);
    if (tb_top_tests.h.model.present(kept))
      probe(0, VRF_KEPT, `WTN_SIZE(v4(20, 1, 1, 1), r8('h05)), 1, LEAF, 970);
  endtask

`ifdef WTN_REDUCED
  // Late-failure case: results, those that hit at its length, and searches
  // accepted while a command was open
  bit late_watch = 0;
  int late_results = 0;
  int late_hits = 0;
  int late_inflight = 0;
  bit late_polling = 0;
  bit late_copy_seen = 0;

  always @(posedge tb_top_tests.h.clk)
    if (late_watch) begin
      if (tb_top_tests.h.m_result_valid && tb_top_tests.h.m_result_ready) begin
        late_results++;
        if (tb_top_tests.h.m_result_hit && tb_top_tests.h.m_result_len == 4) late_hits++;
      end
      if (tb_top_tests.h.s_search_valid && tb_top_tests.h.s_search_ready &&
          tb_top_tests.h.model.pending.size() > 0)
        late_inflight++;
    end

  function automatic int free_ways(bit [ROW_BITS-1:0] row);
    int count;
    count = 0;
    for (int w = 0; w < WAYS; w++) if (!row[w*SLOT_BITS+63]) count++;
    return count;
  endfunction

  function automatic bit same_data(bit [ROW_BITS-1:0] a, bit [ROW_BITS-1:0] b);
    for (int w = 0; w < WAYS; w++) if (a[w*SLOT_BITS+:64] != b[w*SLOT_BITS+:64]) return 0;
    return 1;
  endfunction

  // A /4 of two copies whose second copy finds its one row full, with the
  // overflow store full, completes FULL. The scoreboard accepts the route from
  // a command in flight whatever its status, so the results of searches in
  // the first copy's block are counted here, and none may hit at /4.
  task automatic late_copy_full();
    localparam int LEN = 4;
    int vrf, base, bank0, set0, bank1, set1;
    int rows[$];
    addr_t probes[$];
    logic [31:0] count;
    bit [ROW_BITS-1:0] row, start_row;
    key_t key;
    bit found;

    // An absent /4 whose first copy has room, and addresses of that copy's
    // block that no route of /4 or longer covers
    found = 0;
    for (int v = 0; v < VRFS && !found; v++)
      for (int b = 0; b < 16 && !found; b++) begin
        key = make_key(0, v, LEN, r8(b << 4));
        if (tb_top_tests.h.model.present(key)) continue;
        tb_top_tests.h.model.candidate_rows(key, V4_CLASS, 2, rows);
        if (rows.size() != 2 || rows[0] == rows[1]) continue;
        tb_top_tests.h.bd_read_row(rows[0] / SETS, rows[0] % SETS, row);
        if (free_ways(row) == 0) continue;
        probes.delete();
        for (int k = 0; k < 8; k++)
          if (tb_top_tests.h.model.lookup(0, v, r8((b << 4) | k)).len < LEN)
            probes.push_back(r8((b << 4) | k));
        if (probes.size() < 2) continue;
        vrf = v;
        base = b;
        found = 1;
      end
    if (!found) begin
      tb_top_tests.h.fail("no /4 with room for its first copy for the late-failure case");
      return;
    end
    bank0 = rows[0] / SETS;
    set0 = rows[0] % SETS;
    bank1 = rows[1] / SETS;
    set1 = rows[1] % SETS;

    // The second copy's row filled with /8 routes of its block
    for (int i = 0; i < 8; i++) begin
      tb_top_tests.h.bd_read_row(bank1, set1, row);
      if (free_ways(row) == 0) break;
      if (tb_top_tests.h.model.present(make_key(0, vrf, 8, r8((base << 4) | 8 | i)))) continue;
      tb_top_tests.h.insert(0, vrf, 8, r8((base << 4) | 8 | i), 10 + i);
      tb_top_tests.h.wait_cmds();
    end
    tb_top_tests.h.bd_read_row(bank1, set1, row);
    if (free_ways(row) != 0) tb_top_tests.h.fail("row of the second copy not filled");

    // Overflow store filled with IPv6 routes that no class covers
    tb_top_tests.h.read_ok(REG_OVF_COUNT, count);
    for (int i = 0; i < 256 && count < OVF_DEPTH; i++) begin
      if (tb_top_tests.h.model.present(make_key(1, vrf, 8, r8(i)))) continue;
      tb_top_tests.h.insert(1, vrf, 8, r8(i), 1300 + i);
      tb_top_tests.h.wait_cmds();
      tb_top_tests.h.read_ok(REG_OVF_COUNT, count);
    end
    if (count != OVF_DEPTH) tb_top_tests.h.fail($sformatf("OVF_COUNT %0d, store not full", count));

    // The insert under back-to-back searches of the first copy's block, with
    // the first copy's row watched through the backdoor
    tb_top_tests.h.bd_read_row(bank0, set0, start_row);
    late_results = 0;
    late_hits = 0;
    late_inflight = 0;
    late_copy_seen = 0;
    late_polling = 1;
    late_watch = 1;
    fork
      while (late_polling) begin
        bit [ROW_BITS-1:0] seen_row;
        @(negedge tb_top_tests.h.clk);
        tb_top_tests.h.bd_read_row(bank0, set0, seen_row);
        if (!same_data(seen_row, start_row)) late_copy_seen = 1;
      end
    join_none
    tb_top_tests.h.insert(0, vrf, LEN, r8(base << 4), 9);
    for (int i = 0; i < 300; i++) tb_top_tests.h.search_now(0, vrf, probes[i%probes.size()]);
    expect_status(ST_FULL);
    tb_top_tests.h.wait_results();
    late_watch = 0;
    late_polling = 0;
    @(posedge tb_top_tests.h.clk);
    $display("[%0d] late copy: vrf %0d %s/4 FULL, first copy %s, %0d of %0d results at /4, %s",
             tb_top_tests.h.cycle, vrf, addr_str(0, r8(base << 4)),
             late_copy_seen ? "written and taken out" : "never written", late_hits, late_results,
             $sformatf("%0d searches while it ran", late_inflight));
    if (late_inflight == 0) tb_top_tests.h.fail("no search accepted while the insert ran");
    if (late_hits != 0)
      tb_top_tests.h.fail($sformatf("%0d searches saw a /4 whose insert completed FULL", late_hits));
    tb_top_tests.h.bd_read_row(bank0, set0, row);
    if (!same_data(row, start_row))
      tb_top_tests.h.fail("row of the first copy changed by an insert that completed FULL");
  endtask
`endif

  initial if ($test$plusargs("top_corner")) begin
    tb_top_tests.h.max_cycles = 2_000_000;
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
    tb_top_tests.h.model.set_class(5, 65, 128, 65, 4);
    tb_top_tests.h.own(0, 2, 0);
    tb_top_tests.h.own(2, 2, 1);
    tb_top_tests.h.own(4, 3, 4);
    tb_top_tests.h.own(7, 4, 5);
`endif
    tb_top_tests.h.configure();
    tb_top_tests.h.search_v6_pct = 30;
    tb_top_tests.h.search_vrf_max = `WTN_SIZE(8, VRFS - 1);

    expansion_overlap();
    many_vrfs();
    search_during_writes();
    edge_lengths();
    status_codes();
    overflow_full();
    slot_access();
    flush_vrf();
`ifdef WTN_REDUCED
    late_copy_full();
`endif

    tb_top_tests.h.search_rate = 50;
    repeat (3000) @(posedge tb_top_tests.h.clk);
    tb_top_tests.h.finish();
  end
endmodule

`undef WTN_SIZE
