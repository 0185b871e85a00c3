// Witney-LPM testbench package: configuration, command packets and reference model
package wtn_tb_pkg;

`ifdef WTN_REDUCED
  localparam int NUM_BANKS = 2;
  localparam int SET_BITS = 3;
  localparam int WAYS = 2;
  localparam int V4_BITS = 8;
  localparam int V6_BITS = 8;
  localparam int VRF_BITS = 2;
  localparam int NH_BITS = 4;
  localparam int OVF_DEPTH = 4;
  localparam int REPAIR_DEPTH = 2;
  localparam int ACL_ID_BITS = 2;
  localparam int RANGE_CHECKERS = 2;
  localparam int ACL_OVF_DEPTH = 4;
`else
  localparam int NUM_BANKS = 16;
  localparam int SET_BITS = 12;
  localparam int WAYS = 4;
  localparam int V4_BITS = 32;
  localparam int V6_BITS = 128;
  localparam int VRF_BITS = 10;
  localparam int NH_BITS = 20;
  localparam int OVF_DEPTH = 128;
  localparam int REPAIR_DEPTH = 4;
  localparam int ACL_ID_BITS = 8;
  localparam int RANGE_CHECKERS = 16;
  localparam int ACL_OVF_DEPTH = 32;
`endif

`include "wtn_defs.vh"

  typedef bit [ADDR_BITS-1:0] addr_t;
  typedef bit [ADDR_BITS+24:0] key_t;
  typedef bit [63:0] beat_t;

  // Density figure of the fill guarantee
  localparam real FULL_FILL = 0.85;

  function automatic int family_bits(bit family);
    return family ? V6_BITS : V4_BITS;
  endfunction

  function automatic addr_t prefix_mask(int len);
    addr_t ones;
    ones = '1;
    if (len >= ADDR_BITS) return ones;
    return ~(ones >> len);
  endfunction

  function automatic key_t make_key(bit family, int vrf, int len, addr_t addr);
    return {family, 16'(vrf), 8'(len), addr & prefix_mask(len)};
  endfunction

  function automatic addr_t key_addr(key_t key);
    return key[ADDR_BITS-1:0];
  endfunction

  function automatic int key_len(key_t key);
    return int'(key[ADDR_BITS+7:ADDR_BITS]);
  endfunction

  function automatic int key_vrf(key_t key);
    return int'(key[ADDR_BITS+23:ADDR_BITS+8]);
  endfunction

  function automatic bit key_family(key_t key);
    return key[ADDR_BITS+24];
  endfunction

  // Random address whose first len bits are the route's
  function automatic addr_t addr_in(addr_t prefix, int len, bit family);
    addr_t value;
    bit [ADDR_BITS+31:0] draw;
    draw = '0;
    for (int i = 0; i < ADDR_BITS; i += 32) draw = {draw[ADDR_BITS-1:0], 32'($urandom)};
    value = draw[ADDR_BITS-1:0];
    value = (prefix & prefix_mask(len)) | (value & ~prefix_mask(len));
    if (!family) value &= prefix_mask(V4_BITS);
    return value;
  endfunction

  function automatic addr_t random_addr(bit family);
    return addr_in('0, 0, family);
  endfunction

  function automatic string addr_str(bit family, addr_t addr);
    bit [31:0] top;
    top = 32'(addr >> (ADDR_BITS - V4_BITS));
    if (!family && V4_BITS == 32)
      return $sformatf("%0d.%0d.%0d.%0d", top[31:24], top[23:16], top[15:8], top[7:0]);
    if (!family) return $sformatf("0x%0h", top);
    if (ADDR_BITS == 128) return $sformatf("0x%032h", addr);
    return $sformatf("v6 0x%0h", addr);
  endfunction

  function automatic string key_str(key_t key);
    return $sformatf("vrf %0d %s/%0d", key_vrf(key), addr_str(key_family(key), key_addr(key)),
                     key_len(key));
  endfunction

  // Length mix tables: one "length weight" pair a line, # starts a comment
  class length_mix;
    int lengths[$];
    int weights[$];
    int total;

    function new(string path);
      int fd;
      string line;
      int len, weight;
      total = 0;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
      while ($fgets(line, fd) > 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%d %d", len, weight) != 2) continue;
        lengths.push_back(len);
        weights.push_back(weight);
        total += weight;
      end
      $fclose(fd);
      if (total == 0) $fatal(1, "TEST FAILED: empty length table %s", path);
    endfunction

    function int pick();
      int draw;
      draw = $urandom_range(total - 1);
      foreach (lengths[i]) begin
        if (draw < weights[i]) return lengths[i];
        draw -= weights[i];
      end
      return lengths[$];
    endfunction
  endclass

  // Command packets

  typedef struct {
    int op;
    bit family;
    int vrf;
    int len;
    addr_t addr;
    int nh;
    int tag;
    bit space;
    int bank;
    int index;
    int way;
    beat_t data[3];
    beat_t beats[$];
    bit lasts[$];
    bit malformed;
    int sent_cycle;
    bit acl;
  } cmd_t;

  typedef struct {
    beat_t beats[$];
    int cycle;
  } cpl_t;

  function automatic beat_t header_beat(int op, bit family, int vrf, int len, int tag);
    beat_t beat;
    beat = '0;
    beat[63:60] = 4'(op);
    beat[59] = family;
    beat[55:48] = 8'(len);
    beat[47:32] = 16'(vrf);
    beat[15:0] = 16'(tag);
    return beat;
  endfunction

  function automatic void address_beats(bit family, addr_t addr, ref beat_t beats[$]);
    bit [127:0] wide;
    wide = 128'(addr) << (128 - ADDR_BITS);
    beats.push_back(wide[127:64]);
    if (family) beats.push_back(wide[63:0]);
  endfunction

  function automatic void close_packet(ref cmd_t cmd);
    cmd.lasts.delete();
    foreach (cmd.beats[i]) cmd.lasts.push_back(i == cmd.beats.size() - 1);
  endfunction

  function automatic cmd_t route_cmd(int op, bit family, int vrf, int len, addr_t addr, int nh,
                                     int tag);
    cmd_t cmd;
    cmd.op = op;
    cmd.family = family;
    cmd.vrf = vrf;
    cmd.len = len;
    cmd.addr = addr & prefix_mask(len);
    cmd.nh = nh & ((1 << NH_BITS) - 1);
    cmd.tag = tag & 16'hffff;
    cmd.beats.push_back(header_beat(op, family, vrf, len, cmd.tag));
    address_beats(family, addr, cmd.beats);
    if (op == OP_INSERT || op == OP_MODIFY) cmd.beats.push_back(beat_t'(nh));
    close_packet(cmd);
    return cmd;
  endfunction

  function automatic cmd_t flush_cmd(int vrf, int tag);
    cmd_t cmd;
    cmd.op = OP_FLUSH_VRF;
    cmd.vrf = vrf;
    cmd.tag = tag & 16'hffff;
    cmd.beats.push_back(header_beat(OP_FLUSH_VRF, 1'b0, vrf, 0, cmd.tag));
    close_packet(cmd);
    return cmd;
  endfunction

  function automatic beat_t location_beat(bit space, int bank, int index, int way);
    beat_t beat;
    beat = '0;
    beat[63] = space;
    beat[55:48] = 8'(bank);
    beat[47:16] = 32'(index);
    beat[7:0] = 8'(way);
    return beat;
  endfunction

  function automatic cmd_t slot_cmd(int op, bit space, int bank, int index, int way, beat_t data[3],
                                    int tag);
    cmd_t cmd;
    cmd.op = op;
    cmd.space = space;
    cmd.bank = bank;
    cmd.index = index;
    cmd.way = way;
    cmd.data = data;
    cmd.tag = tag & 16'hffff;
    cmd.beats.push_back(header_beat(op, 1'b0, 0, 0, cmd.tag));
    cmd.beats.push_back(location_beat(space, bank, index, way));
    if (op == OP_WRITE_SLOT) begin
      cmd.beats.push_back(data[0]);
      if (space) begin
        cmd.beats.push_back(data[1]);
        cmd.beats.push_back(data[2]);
      end
    end
    close_packet(cmd);
    return cmd;
  endfunction

  // Fault queue entries as FAULT_HEAD shows them

  typedef struct {
    int kind;
    int bank;
    int way;
    int set;
  } fault_entry_t;

  function automatic fault_entry_t fault_of(bit [31:0] head);
    fault_entry_t fault;
    fault.kind = int'(head[30:29]);
    fault.bank = int'(head[28:24]);
    fault.way = int'(head[23:16]);
    fault.set = int'(head[15:0]);
    return fault;
  endfunction

  function automatic string kind_name(int kind);
    case (kind)
      FAULT_UNCORR: return "UNCORR";
      FAULT_STUCK: return "STUCK";
      FAULT_FLUSH: return "FLUSH";
      default: return $sformatf("kind %0d", kind);
    endcase
  endfunction

  function automatic string fault_str(fault_entry_t fault);
    return $sformatf("%s bank %0d set %0d way %0d", kind_name(fault.kind), fault.bank, fault.set,
                     fault.way);
  endfunction

  // One search as the harness drives it, route and ACL fields together
  typedef struct {
    bit family;
    int vrf;
    addr_t addr;
    addr_t src;
    int proto;
    int sport;
    int dport;
    bit l4_valid;
    int acl_id;
  } tb_search_t;

  // Search expectation

  typedef struct {
    bit hit;
    int len;
    int nh;
  } answer_t;

  typedef struct {
    int tag;
    bit family;
    int vrf;
    addr_t addr;
    answer_t answers[$];
    int accept_cycle;
    bit must_error;
    bit error_allowed;
    bit degrade_allowed;
    bit drained;
    int flag_hits[$];
    int stuck_bad[$];
    bit unchecked;
  } expect_t;

  typedef struct {
    bit enabled;
    int min_len;
    int max_len;
    int p;
    int banks;
  } class_t;

  // Where the model keeps a committed route: its class (-1 for the overflow
  // store), its slots, whether it may have spilled to the overflow store, and
  // every candidate row of every copy (bank * SETS + set)
  typedef struct {
    int class_index;
    int slots;
    bit unsure;
    int rows[$];
  } held_t;

  class wtn_model;

    // Committed routes: key to next hop
    int routes[key_t];
    key_t route_list[$];
    int route_pos[key_t];
    int len_count[bit [24:0]];

    class_t classes[NUM_CLASSES];
    int class_slots[NUM_CLASSES];

    // Routes no class can hold are certainly in the overflow store. A class
    // route is there only when its insert found no room, which depends on
    // placement. Every entry sits in one of its candidate rows, so the number
    // of committed copies whose candidate rows include a row bounds that row's
    // occupancy. When that bound leaves a free position for every copy, the
    // insert found room and the route is in the class; otherwise it is unsure.
    int ovf_routes;
    int unsure_routes;
    held_t held[key_t];
    int class_banks[NUM_CLASSES][$];
    int row_count[NUM_BANKS*SETS];

    // Cleared by a test that leaves poisoned slots, which hold no route
    bit rows_known = 1;

    // Inserts for which FULL was refused by the overflow bound, the row
    // bounds and the density figure
    int full_refused[3];

    // Enable as software sees it: 0 off, 1 on, 2 in transition
    int en_state;
    bit clearing;

    // Set by a test whose routes crowd a few rows of the class on purpose,
    // which the density figure (random prefixes) does not cover
    bit crowded[NUM_CLASSES];

    // Commands accepted on s_cmd and not yet completed, oldest first
    cmd_t pending[$];

    // Stuck bits by row (bank * SETS + set) and by default entry (see
    // default_row): 1 while the worst slot has one stuck bit, 2 once a slot
    // has two, which then acts as a double-bit error for as long as it lasts,
    // and 3 for a slot stuck in three bits or more, which SECDED cannot
    // cover: it may keep an entry that was cleared, so nothing read through
    // it is checked
    int stuck_level[int];

    int errors;

    // Skew matrices, kept for the per-search row lookups of the stuck rules
    bit [SET_BITS-1:0] matrix[NUM_BANKS][SET_BITS];

    function new();
      reset();
      foreach (classes[c]) classes[c] = '{0, 0, 0, 0, 0};
      foreach (matrix[b, j]) matrix[b][j] = matrix_row(b, j);
    endfunction

    // Reset empties the table and the defaults, keeps the class plan
    function void reset();
      routes.delete();
      route_list.delete();
      route_pos.delete();
      len_count.delete();
      foreach (class_slots[c]) class_slots[c] = 0;
      ovf_routes = 0;
      unsure_routes = 0;
      held.delete();
      foreach (row_count[r]) row_count[r] = 0;
      pending.delete();
      en_state = 0;
    endfunction

    // Layout clear on enable keeps the defaults only
    function void clear_banks();
      key_t keys[$];
      foreach (routes[k]) if (key_len(k) != 0) keys.push_back(k);
      foreach (keys[i]) remove(keys[i]);
    endfunction

    function void set_class(int c, int min_len, int max_len, int p, int banks);
      classes[c] = '{1, min_len, max_len, p, banks};
      crowded[c] = 0;
    endfunction

    function int class_of(bit family, int len);
      for (int c = family * FAMILY_CLASSES; c < family * FAMILY_CLASSES + FAMILY_CLASSES; c++)
        if (classes[c].enabled && len >= classes[c].min_len && len <= classes[c].max_len) return c;
      return -1;
    endfunction

    function int class_width(int c);
      if (c < FAMILY_CLASSES) return 1;
      return (classes[c].max_len <= V6_HALF) ? 2 : WAYS;
    endfunction

    function int class_capacity(int c);
      return classes[c].banks * SETS * WAYS;
    endfunction

    // Copies in the class, or 0 when the route belongs in the overflow store
    function int copies(bit family, int len);
      int c;
      c = class_of(family, len);
      if (len == 0 || c < 0) return 0;
      if (len >= classes[c].p) return 1;
      if (classes[c].p - len > MAX_EXPAND_LOG) return 0;
      return 1 << (classes[c].p - len);
    endfunction

    function bit present(key_t key);
      return routes.exists(key);
    endfunction

    function int class_kind(int c);
      if (c < FAMILY_CLASSES) return KIND_V4;
      return class_width(c) == 2 ? KIND_V6S : KIND_V6L;
    endfunction

    // Set of one copy in bank b: its index XOR the skew of its fixed tag
    function bit [SET_BITS-1:0] copy_set(int c, int vrf, addr_t prefix, int b);
      bit [SET_BITS-1:0] index;
      bit [TAG_BITS-1:0] fixed_tag;
      int p, class_b, pos;
      p = classes[c].p;
      class_b = classes[c].min_len > p ? classes[c].min_len : p;
      index = prefix[ADDR_BITS-p+:SET_BITS];
      fixed_tag = '0;
      pos = 0;
      for (int i = 0; i < class_b; i++) begin
        if (i >= p - SET_BITS && i < p) continue;
        fixed_tag[TAG_BITS-1-pos] = prefix[ADDR_BITS-1-i];
        pos++;
      end
      return index ^ skew(b, class_kind(c), vrf, fixed_tag);
    endfunction

    // The same sets in every bank of the class at once, from the kept matrices
    function void class_sets(int c, int vrf, addr_t prefix, ref int rows[$]);
      bit [SET_BITS-1:0] index, f, h;
      bit [TAG_BITS-1:0] fixed_tag;
      int p, class_b, pos;
      p = classes[c].p;
      class_b = classes[c].min_len > p ? classes[c].min_len : p;
      index = prefix[ADDR_BITS-p+:SET_BITS];
      fixed_tag = '0;
      pos = 0;
      for (int i = 0; i < class_b; i++) begin
        if (i >= p - SET_BITS && i < p) continue;
        fixed_tag[TAG_BITS-1-pos] = prefix[ADDR_BITS-1-i];
        pos++;
      end
      f = fold(class_kind(c), vrf, fixed_tag);
      foreach (class_banks[c][k]) begin
        for (int j = 0; j < SET_BITS; j++) h[j] = ^(matrix[class_banks[c][k]][j] & f);
        rows.push_back(class_banks[c][k] * SETS + int'(index ^ h));
      end
    endfunction

    // Candidate rows of every copy, copy by copy, bank by bank
    function void candidate_rows(key_t key, int c, int n, ref int rows[$]);
      addr_t prefix;
      rows.delete();
      for (int j = 0; j < n; j++) begin
        prefix = key_addr(key) & prefix_mask(key_len(key));
        if (key_len(key) < classes[c].p) prefix |= addr_t'(j) << (ADDR_BITS - classes[c].p);
        foreach (class_banks[c][k])
          rows.push_back(class_banks[c][k] * SETS +
                         int'(copy_set(c, key_vrf(key), prefix, class_banks[c][k])));
      end
    endfunction

    // Every copy of the route certainly has a free position in some candidate row
    function bit room_certain(key_t key);
      int c, n, banks, cap;
      int rows[$];
      int own[int];
      bit found;
      n = copies(key_family(key), key_len(key));
      if (n == 0 || !rows_known) return 0;
      c = class_of(key_family(key), key_len(key));
      banks = class_banks[c].size();
      if (banks == 0) return 0;
      cap = WAYS / class_width(c);
      candidate_rows(key, c, n, rows);
      foreach (rows[i]) own[rows[i]] = own.exists(rows[i]) ? own[rows[i]] + 1 : 1;
      for (int j = 0; j < n; j++) begin
        found = 0;
        for (int k = 0; k < banks; k++)
          if (row_count[rows[j*banks+k]] + own[rows[j*banks+k]] - 1 < cap) found = 1;
        if (!found) return 0;
      end
      return 1;
    endfunction

    function void add(key_t key, int nh);
      bit [24:0] lkey;
      held_t place;
      int n;
      if (routes.exists(key)) begin
        routes[key] = nh;
        return;
      end
      routes[key] = nh;
      route_pos[key] = route_list.size();
      route_list.push_back(key);
      lkey = key[ADDR_BITS+24:ADDR_BITS];
      if (len_count.exists(lkey)) len_count[lkey]++;
      else len_count[lkey] = 1;
      if (key_len(key) == 0) return;
      n = copies(key_family(key), key_len(key));
      place.class_index = n == 0 ? -1 : class_of(key_family(key), key_len(key));
      place.slots = 0;
      place.unsure = 0;
      place.rows.delete();
      if (n == 0) ovf_routes++;
      else begin
        place.slots = n * class_width(place.class_index);
        place.unsure = !room_certain(key);
        candidate_rows(key, place.class_index, n, place.rows);
        class_slots[place.class_index] += place.slots;
        unsure_routes += place.unsure;
        foreach (place.rows[i]) row_count[place.rows[i]]++;
      end
      held[key] = place;
    endfunction

    function void remove(key_t key);
      bit [24:0] lkey;
      held_t place;
      int pos;
      if (!routes.exists(key)) return;
      routes.delete(key);
      pos = route_pos[key];
      route_pos.delete(key);
      if (pos != route_list.size() - 1) begin
        route_list[pos] = route_list[route_list.size()-1];
        route_pos[route_list[pos]] = pos;
      end
      void'(route_list.pop_back());
      lkey = key[ADDR_BITS+24:ADDR_BITS];
      if (--len_count[lkey] == 0) len_count.delete(lkey);
      if (!held.exists(key)) return;
      place = held[key];
      held.delete(key);
      if (place.class_index < 0) ovf_routes--;
      else begin
        class_slots[place.class_index] -= place.slots;
        unsure_routes -= place.unsure;
        foreach (place.rows[i]) row_count[place.rows[i]]--;
      end
    endfunction

    function void flush(int vrf);
      key_t keys[$];
      foreach (routes[k]) if (key_vrf(k) == vrf) keys.push_back(k);
      foreach (keys[i]) remove(keys[i]);
    endfunction

    function int default_row(bit family, int vrf);
      return NUM_BANKS * SETS + family * VRFS + vrf;
    endfunction

    // Rows a search reads: its set in every bank of each enabled class of its family
    function void search_rows(bit family, int vrf, addr_t addr, ref int rows[$]);
      rows.delete();
      for (int c = family * FAMILY_CLASSES; c < (family + 1) * FAMILY_CLASSES; c++)
        if (classes[c].enabled) class_sets(c, vrf, addr, rows);
      rows.push_back(default_row(family, vrf));
    endfunction

    // Worst stuck level among the rows and the default entry a search reads.
    // Level 1 allows the error flag with an exact result, level 2 also lets
    // a flagged result lose the routes of the stuck slot.
    function int stuck_read(bit family, int vrf, addr_t addr);
      int rows[$];
      int level;
      level = 0;
      if (stuck_level.num() == 0) return 0;
      search_rows(family, vrf, addr, rows);
      foreach (rows[i])
        if (stuck_level.exists(rows[i]) && stuck_level[rows[i]] > level) level = stuck_level[rows[i]];
      return level;
    endfunction

    // A route with a candidate row holding a double stuck slot may have lost
    // a copy to it, so its engine may not find it
    function bit may_lose(key_t key);
      return stuck_near(key) > 1;
    endfunction

    // Worst stuck level among the candidate rows of a route
    function int stuck_near(key_t key);
      int rows[$];
      int n, c, level;
      if (stuck_level.num() == 0) return 0;
      if (key_len(key) == 0) begin
        n = default_row(key_family(key), key_vrf(key));
        return stuck_level.exists(n) ? stuck_level[n] : 0;
      end
      if (held.exists(key)) rows = held[key].rows;
      else begin
        n = copies(key_family(key), key_len(key));
        if (n == 0) return 0;
        c = class_of(key_family(key), key_len(key));
        candidate_rows(key, c, n, rows);
      end
      level = 0;
      foreach (rows[i])
        if (stuck_level.exists(rows[i]) && stuck_level[rows[i]] > level) level = stuck_level[rows[i]];
      return level;
    endfunction

    function bit command_is_route(int op);
      return op == OP_INSERT || op == OP_DELETE || op == OP_MODIFY;
    endfunction

    // Statuses the engine may return for cmd, given the committed state
    function bit [NUM_STATUS-1:0] allowed_status(cmd_t cmd);
      if (cmd.malformed) return 1 << ST_BAD_COMMAND;
      if (en_state == 0) return 1 << ST_DISABLED;
      if (en_state == 2) return (1 << ST_DISABLED) | route_status(cmd);
      return route_status(cmd);
    endfunction

    // The density figure holds for a class that meets the minimums of the
    // interface specification (banks per entry width, fixed-tag bits)
    function bit dense(int c);
      int fixed_bits;
      int min_banks;
      fixed_bits = (classes[c].min_len > classes[c].p ? classes[c].min_len : classes[c].p) - SET_BITS;
      min_banks = class_width(c) == 1 ? 2 : class_width(c) == 2 ? 3 : 4;
      if (crowded[c] || classes[c].banks < min_banks) return 0;
      return fixed_bits >= (classes[c].banks >= 3 ? 3 : 7);
    endfunction

    // FULL needs a full overflow store, so it is refused while the certain
    // and the unsure entries together are fewer than OVF_DEPTH. A route with
    // no class is FULL exactly when the certain entries fill the store. A
    // class route may be FULL only when the row bounds leave it no certain
    // room, and in a dense class only from 85% occupancy. In every other case
    // the model cannot tell whether room was found, so it accepts OK as well.
    function bit [NUM_STATUS-1:0] route_status(cmd_t cmd);
      key_t key;
      int n, c;
      if (!command_is_route(cmd.op)) return 1 << ST_OK;
      key = make_key(cmd.family, cmd.vrf, cmd.len, cmd.addr);

      // A route whose copy sits in a double stuck slot is unreadable, so
      // the engine may miss it: DELETE and MODIFY may find nothing, and
      // INSERT may place it again or find no room
      if (present(key) && may_lose(key) || stuck_near(key) > 2)
        return cmd.op != OP_INSERT ? (1 << ST_OK) | (1 << ST_NOT_FOUND) :
            (1 << ST_EXISTS) | (1 << ST_OK) | (1 << ST_FULL);
      if (cmd.op != OP_INSERT) return present(key) ? (1 << ST_OK) : (1 << ST_NOT_FOUND);
      if (present(key)) return 1 << ST_EXISTS;
      if (cmd.len == 0) return 1 << ST_OK;
      n = copies(cmd.family, cmd.len);
      c = class_of(cmd.family, cmd.len);
      if (n == 0 && ovf_routes >= OVF_DEPTH) return 1 << ST_FULL;
      if (ovf_routes + unsure_routes < OVF_DEPTH) begin
        full_refused[0]++;
        return 1 << ST_OK;
      end
      if (n == 0) return (1 << ST_OK) | (1 << ST_FULL);
      if (room_certain(key)) begin
        full_refused[1]++;
        return 1 << ST_OK;
      end
      if (dense(c) && class_slots[c] + n * class_width(c) <= FULL_FILL * class_capacity(c)) begin
        full_refused[2]++;
        return 1 << ST_OK;
      end
      return (1 << ST_OK) | (1 << ST_FULL);
    endfunction

    // Commit a completed command
    function void apply(cmd_t cmd, int status);
      key_t key;
      if (status == ST_NOT_FOUND && (cmd.op == OP_DELETE || cmd.op == OP_MODIFY))
        remove(make_key(cmd.family, cmd.vrf, cmd.len, cmd.addr));
      if (status != ST_OK) return;
      if (cmd.op == OP_FLUSH_VRF) begin
        flush(cmd.vrf);
        return;
      end
      if (!command_is_route(cmd.op)) return;
      key = make_key(cmd.family, cmd.vrf, cmd.len, cmd.addr);
      case (cmd.op)
        OP_INSERT: add(key, cmd.nh);
        OP_DELETE: remove(key);
        OP_MODIFY: if (present(key)) routes[key] = cmd.nh;
        default: ;
      endcase
    endfunction

    // Longest match with the first upto pending commands applied. Inserts that
    // may complete FULL are applied unless skip_unsure is set.
    function answer_t lookup_after(bit family, int vrf, addr_t addr, int upto, bit skip_unsure);
      answer_t answer;
      key_t key;
      bit found;
      int nh;
      answer = '{0, 0, 0};
      for (int len = family_bits(family); len >= 0; len--) begin
        bit maybe;
        maybe = len_count.exists({family, 16'(vrf), 8'(len)});
        for (int i = 0; i < upto && !maybe; i++)
          if (pending[i].op == OP_INSERT && pending[i].family == family &&
              pending[i].vrf == vrf && pending[i].len == len)
            maybe = 1;
        if (!maybe) continue;
        key = make_key(family, vrf, len, addr);
        found = routes.exists(key);
        nh = found ? routes[key] : 0;
        for (int i = 0; i < upto; i++) begin
          cmd_t cmd;
          cmd = pending[i];
          if (cmd.malformed) continue;
          if (cmd.op == OP_FLUSH_VRF && cmd.vrf == vrf) found = 0;
          if (!command_is_route(cmd.op)) continue;
          if (make_key(cmd.family, cmd.vrf, cmd.len, cmd.addr) != key) continue;
          case (cmd.op)
            OP_INSERT:
            if (!found && !(skip_unsure && cmd.len != 0)) begin
              found = 1;
              nh = cmd.nh;
            end
            OP_DELETE: found = 0;
            OP_MODIFY: if (found) nh = cmd.nh;
            default: ;
          endcase
        end
        if (found) begin
          answer = '{1, len, nh};
          return answer;
        end
      end
      return answer;
    endfunction

    // Every answer a search may see, given the commands still in flight
    function void answers(bit family, int vrf, addr_t addr, ref answer_t list[$]);
      answer_t answer;
      list.delete();
      if (en_state != 1) list.push_back('{0, 0, 0});
      if (en_state == 0) return;

      // The enable after a layout change clears the banks before the model
      // sees it, so the defaults alone are an answer meanwhile
      if (clearing) begin
        key_t key;
        key = make_key(family, vrf, 0, addr);
        if (routes.exists(key)) begin
          answer = '{1, 0, routes[key]};
          list.push_back(answer);
        end
      end
      for (int upto = 0; upto <= pending.size(); upto++)
        for (int skip = 0; skip < 2; skip++) begin
          bit known;
          answer = lookup_after(family, vrf, addr, upto, skip[0]);
          known = 0;
          foreach (list[i]) if (list[i] == answer) known = 1;
          if (!known) list.push_back(answer);
        end
    endfunction

    function answer_t lookup(bit family, int vrf, addr_t addr);
      if (en_state == 0) return '{0, 0, 0};
      return lookup_after(family, vrf, addr, 0, 0);
    endfunction

    // A result seen with the error flag may have lost any uncorrectable
    // route, so it is the longest match of some subset of the routes
    function bit degraded_ok(bit family, int vrf, addr_t addr, answer_t seen);
      key_t key;
      if (!seen.hit) return 1;
      key = make_key(family, vrf, seen.len, addr);
      return routes.exists(key) && routes[key] == seen.nh;
    endfunction

    function key_t random_route();
      return route_list[$urandom_range(route_list.size() - 1)];
    endfunction

  endclass

  // Slot decoding, for backdoor scans

  typedef struct {
    int bank;
    int set;
    int way;
    key_t block;
  } place_t;

  typedef struct {
    bit valid;
    int kind;
    int vrf;
    int len;
    bit [TAG_BITS-1:0] tag;
    int nh;
  } entry_t;

  function automatic int kind_len_bits(int kind);
    case (kind)
      KIND_V4: return V4_LEN_BITS;
      KIND_V6S: return V6S_LEN_BITS;
      default: return V6L_LEN_BITS;
    endcase
  endfunction

  function automatic int kind_tag_bits(int kind);
    case (kind)
      KIND_V4: return V4_TAG_BITS;
      KIND_V6S: return V6S_TAG_BITS;
      default: return V6L_TAG_BITS;
    endcase
  endfunction

  function automatic int kind_ways(int kind);
    case (kind)
      KIND_V4: return 1;
      KIND_V6S: return 2;
      default: return 4;
    endcase
  endfunction

  // Parse an entry from the payload of its ways, lowest way first
  function automatic entry_t parse_entry(int kind, bit [4*SLOT_PAYLOAD_BITS-1:0] payload);
    entry_t entry;
    int pos;
    int total;
    total = kind_ways(kind) * SLOT_PAYLOAD_BITS;
    pos = total;
    entry.valid = 1;
    entry.kind = kind;
    entry.vrf = 0;
    for (int i = 0; i < VRF_BITS; i++) entry.vrf = (entry.vrf << 1) | payload[--pos];
    entry.len = 0;
    for (int i = 0; i < kind_len_bits(kind); i++) entry.len = (entry.len << 1) | payload[--pos];
    entry.tag = '0;
    for (int i = 0; i < kind_tag_bits(kind); i++) entry.tag[TAG_BITS-1-i] = payload[--pos];
    entry.nh = 0;
    for (int i = 0; i < NH_BITS; i++) entry.nh = (entry.nh << 1) | payload[--pos];
    return entry;
  endfunction

  // Rebuild the stored route from an entry, its class and its row
  function automatic addr_t entry_prefix(entry_t entry, int p, int class_b, int b, int set);
    addr_t addr;
    int tag_pos;
    int fixed_end;
    int stored;
    bit [SET_BITS-1:0] index;
    addr = '0;
    index = set_of(entry, class_b, b, set);
    tag_pos = 0;
    for (int i = 0; i < ADDR_BITS; i++) begin
      if (i >= p - SET_BITS && i < p) addr[ADDR_BITS-1-i] = index[SET_BITS-1-(i-(p-SET_BITS))];
      else if (tag_pos < kind_tag_bits(entry.kind)) begin
        addr[ADDR_BITS-1-i] = entry.tag[TAG_BITS-1-tag_pos];
        tag_pos++;
      end
    end
    stored = (entry.len > p) ? entry.len : p;
    return addr & prefix_mask(stored);
  endfunction

  // Skew of bank b for a stored entry, then the index it was placed with
  function automatic bit [SET_BITS-1:0] skew(int b, int kind, int vrf,
                                             bit [TAG_BITS-1:0] fixed_tag);
    bit [SET_BITS-1:0] f;
    bit [SET_BITS-1:0] h;
    f = fold(kind, vrf, fixed_tag);
    h = '0;
    for (int j = 0; j < SET_BITS; j++) h[j] = ^(matrix_row(b, j) & f);
    return h;
  endfunction

  // The VRF and fixed tag folded into SET_BITS-bit chunks
  function automatic bit [SET_BITS-1:0] fold(int kind, int vrf, bit [TAG_BITS-1:0] fixed_tag);
    bit [VRF_BITS+TAG_BITS-1:0] k;
    int kbits;
    bit [SET_BITS-1:0] f;
    kbits = VRF_BITS + kind_tag_bits(kind);
    k = '0;
    for (int i = 0; i < VRF_BITS; i++) k[kbits-1-i] = vrf[VRF_BITS-1-i];
    for (int i = 0; i < kind_tag_bits(kind); i++)
      k[kbits-1-VRF_BITS-i] = fixed_tag[TAG_BITS-1-i];
    f = '0;
    for (int i = 0; i < kbits; i += SET_BITS)
      for (int j = 0; j < SET_BITS; j++) if (i + j < kbits) f[j] ^= k[i+j];
    return f;
  endfunction

  // Row j of bank b's matrix: F[c] enters H[j] when mix32(65536 b + 256 j + c) is odd
  function automatic bit [SET_BITS-1:0] matrix_row(int b, int j);
    bit [SET_BITS-1:0] row;
    row = '0;
    for (int c = 0; c < SET_BITS; c++) begin
      bit [31:0] x;
      x = 32'(b * 65536 + j * 256 + c);
      x = x ^ (x >> 16);
      x = x * 32'h85EB_CA6B;
      x = x ^ (x >> 13);
      x = x * 32'hC2B2_AE35;
      x = x ^ (x >> 16);
      row[c] = x[0];
    end
    return row;
  endfunction

  function automatic bit [SET_BITS-1:0] set_of(entry_t entry, int class_b, int b, int set);
    bit [TAG_BITS-1:0] fixed_tag;
    fixed_tag = entry.tag;
    for (int i = 0; i < TAG_BITS; i++) if (i >= class_b - SET_BITS) fixed_tag[TAG_BITS-1-i] = 0;
    return SET_BITS'(set) ^ skew(b, entry.kind, entry.vrf, fixed_tag);
  endfunction

endpackage
