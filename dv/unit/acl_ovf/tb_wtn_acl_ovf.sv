// ACL overflow store against the ACL reference model
module tb_wtn_acl_ovf #(
    parameter NUM_BANKS      = 16,
    parameter SET_BITS       = 12,
    parameter WAYS           = 4,
    parameter V4_BITS        = 32,
    parameter V6_BITS        = 128,
    parameter VRF_BITS       = 10,
    parameter NH_BITS        = 20,
    parameter OVF_DEPTH      = 128,
    parameter REPAIR_DEPTH   = 4,
    parameter ACL_ID_BITS    = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH  = 32,
    parameter SLOTS          = 16000
);
  import wtn_tb_pkg::*;
  import wtn_acl_pkg::*;

  // Shared constants come from the packages, which hold the sizes of
  // WTN_REDUCED; the parameters above must agree with them

  localparam int DEPTH = ACL_OVF_DEPTH;
  localparam int LATENCY = 4;
  localparam int ADDRESSES = 6;
  localparam int PORTS = 6;
  localparam int NEAR_TABLE = (ACL_TABLES < 4) ? ACL_TABLES : 4;
  localparam logic [MOP_BITS-1:0] MOP_CLEAR = 5'(MOP_OVF_CLEAR);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic s3_valid;
  logic s3_search;
  logic [MOP_BITS-1:0] s3_op;
  logic s3_family;
  logic [LEN_BITS-1:0] s3_len;
  logic [ADDR_BITS-1:0] s3_addr;
  logic [NH_BITS-1:0] s3_nh;
  logic s3_evalid;
  logic [ACL_KEY_BITS-1:0] s3_acl_key;
  logic [PRIORITY_BITS-1:0] s3_prio;
  logic [ACL_OVF_IDX_BITS-1:0] s3_acl_idx;
  logic [RANGE_CHECKERS-1:0] s3_sport_hit;
  logic [RANGE_CHECKERS-1:0] s3_dport_hit;
  wire s7_hit;
  wire [PRIORITY_BITS-1:0] s7_prio;
  wire [NH_BITS-1:0] s7_result;
  wire s7_exact_hit;
  wire s7_free_hit;
  wire [ACL_OVF_IDX_BITS-1:0] s7_free_idx;
  wire [ACL_OVF_CNT_BITS-1:0] s7_count;
  wire s7_rd_valid;
  wire s7_rd_family;
  wire [LEN_BITS-1:0] s7_rd_len;
  wire [ADDR_BITS-1:0] s7_rd_addr;
  wire [ACL_KEY_BITS-1:0] s7_rd_key;
  wire [PRIORITY_BITS-1:0] s7_rd_prio;
  wire [NH_BITS-1:0] s7_rd_result;
  wire [ACL_OVF_CNT_BITS-1:0] count;

  wtn_acl_ovf #(
      .NUM_BANKS     (NUM_BANKS),
      .SET_BITS      (SET_BITS),
      .WAYS          (WAYS),
      .V4_BITS       (V4_BITS),
      .V6_BITS       (V6_BITS),
      .VRF_BITS      (VRF_BITS),
      .NH_BITS       (NH_BITS),
      .OVF_DEPTH     (OVF_DEPTH),
      .REPAIR_DEPTH  (REPAIR_DEPTH),
      .ACL_ID_BITS   (ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH (ACL_OVF_DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s3_valid    (s3_valid),
      .s3_search   (s3_search),
      .s3_op       (s3_op),
      .s3_family   (s3_family),
      .s3_len      (s3_len),
      .s3_addr     (s3_addr),
      .s3_nh       (s3_nh),
      .s3_evalid   (s3_evalid),
      .s3_acl_key  (s3_acl_key),
      .s3_prio     (s3_prio),
      .s3_acl_idx  (s3_acl_idx),
      .s3_sport_hit(s3_sport_hit),
      .s3_dport_hit(s3_dport_hit),
      .s7_hit      (s7_hit),
      .s7_prio     (s7_prio),
      .s7_result   (s7_result),
      .s7_exact_hit(s7_exact_hit),
      .s7_free_hit (s7_free_hit),
      .s7_free_idx (s7_free_idx),
      .s7_count    (s7_count),
      .s7_rd_valid (s7_rd_valid),
      .s7_rd_family(s7_rd_family),
      .s7_rd_len   (s7_rd_len),
      .s7_rd_addr  (s7_rd_addr),
      .s7_rd_key   (s7_rd_key),
      .s7_rd_prio  (s7_rd_prio),
      .s7_rd_result(s7_rd_result),
      .count       (count)
  );

  // One slot at cycle 3: a search, or a maintenance operation on a rule.
  // model_rule, when set, is what the model is told a write stored.
  typedef struct {
    bit valid;
    bit search;
    bit [MOP_BITS-1:0] op;
    bit evalid;
    int idx;
    acl_rule_t rule;
    acl_search_t packet;
    bit model_own;
    acl_rule_t model_rule;
  } slot_t;

  // Cycle-3 inputs of a slot
  typedef struct {
    logic valid;
    logic search;
    logic [MOP_BITS-1:0] op;
    logic family;
    logic [LEN_BITS-1:0] len;
    logic [ADDR_BITS-1:0] addr;
    logic [NH_BITS-1:0] nh;
    logic evalid;
    logic [ACL_KEY_BITS-1:0] acl_key;
    logic [PRIORITY_BITS-1:0] prio;
    logic [ACL_OVF_IDX_BITS-1:0] idx;
    logic [RANGE_CHECKERS-1:0] sport_hit;
    logic [RANGE_CHECKERS-1:0] dport_hit;
  } drive_t;

  // Cycle-7 outputs
  typedef struct {
    logic hit;
    logic [PRIORITY_BITS-1:0] prio;
    logic [NH_BITS-1:0] result;
    logic exact_hit;
    logic free_hit;
    logic [ACL_OVF_IDX_BITS-1:0] free_idx;
    logic [ACL_OVF_CNT_BITS-1:0] count;
    logic rd_valid;
    logic rd_family;
    logic [LEN_BITS-1:0] rd_len;
    logic [ADDR_BITS-1:0] rd_addr;
    logic [ACL_KEY_BITS-1:0] rd_key;
    logic [PRIORITY_BITS-1:0] rd_prio;
    logic [NH_BITS-1:0] rd_result;
  } seen_t;

  // What the slot must return four cycles later, from the model
  class expect_c;
    slot_t slot;
    acl_answer_t answers[$];
    acl_answer_t lowest;
    bit exact_hit;
    bit free_hit;
    int free_idx;
    int valid_entries;
    bit rd_valid;
    acl_rule_t rd_rule;
  endclass

  // Stimulus, model and checks. They sit in a class so that the simulator
  // builds each method once instead of inlining it at every call.
  class bench_c;
    wtn_acl_model model;
    addr_t addresses[ADDRESSES];
    int ports[PORTS];
    int last_removed;
    bit last_search;
    int errors;

    // Tallies that the pass condition asks for
    int searches;
    int hits;
    int ties;
    int range_hits;
    int exact_port_hits;
    int l4_invalid;
    int identity_hits;
    int full_seen;
    int duplicate_updates;
    int flushes_removing;
    int clears;
    int reads_valid;
    int ops_after_search[5];

    function new();
      model = new();
      model.en_state = 1;
      ports = '{22, 53, 80, 443, 6000, 65535};
      foreach (addresses[i]) addresses[i] = random_addr(1'b1);
      draw_pools();
    endfunction

    function void fail(string message);
      errors++;
      $display("%0t FAIL: %s", $time, message);
    endfunction

    // Model state

    function int model_count();
      return model.ovf_slots.num();
    endfunction

    function int first_free();
      for (int e = 0; e < DEPTH; e++) if (!model.ovf_slots.exists(e)) return e;
      return -1;
    endfunction

    function int random_resident();
      int held[$];
      foreach (model.ovf_slots[e]) held.push_back(e);
      if (held.size() == 0) return -1;
      return held[$urandom%held.size()];
    endfunction

    // Key bus as the slot carries it: the destination, its length and the
    // family ride beside it
    function logic [ACL_KEY_BITS-1:0] rule_key_bits(acl_key_t key);
      logic [ACL_KEY_BITS-1:0] bits;
      bits = '0;
      bits[ACLK_TABLE_LSB+:ACL_ID_BITS] = key.table_id;
      bits[ACLK_SRC_LSB+:ADDR_BITS] = key.src;
      bits[ACLK_SLEN_LSB+:LEN_BITS] = key.src_len;
      bits[ACLK_PROTO_LSB+:ACL_PROTO_BITS] = key.proto;
      bits[ACLK_PKIND_LSB+:ACL_KIND_BITS] = key.proto_exact ? SPEC_EXACT : SPEC_ANY;
      bits[ACLK_DKIND_LSB+:ACL_KIND_BITS] = key.dport_kind;
      bits[ACLK_SKIND_LSB+:ACL_KIND_BITS] = key.sport_kind;
      bits[ACLK_DPORT_LSB+:ACL_PORT_BITS] = key.dport;
      bits[ACLK_SPORT_LSB+:ACL_PORT_BITS] = key.sport;
      return bits;
    endfunction

    function logic [ACL_KEY_BITS-1:0] search_key_bits(acl_search_t packet);
      logic [ACL_KEY_BITS-1:0] bits;
      bits = '0;
      bits[ACLK_TABLE_LSB+:ACL_ID_BITS] = packet.table_id;
      bits[ACLK_SRC_LSB+:ADDR_BITS] = packet.src;
      bits[ACLK_PROTO_LSB+:ACL_PROTO_BITS] = packet.proto;
      bits[ACLK_DPORT_LSB+:ACL_PORT_BITS] = packet.dport;
      bits[ACLK_SPORT_LSB+:ACL_PORT_BITS] = packet.sport;
      bits[ACLK_L4_BIT] = packet.l4_valid;
      return bits;
    endfunction

    function logic [RANGE_CHECKERS-1:0] checker_hits(int pool, bit [15:0] port);
      logic [RANGE_CHECKERS-1:0] bits;
      for (int n = 0; n < RANGE_CHECKERS; n++) bits[n] = checker_hit(model.checkers[pool][n], port);
      return bits;
    endfunction

    // Random draws

    function int draw_port();
      if ($urandom % 3 == 0) return int'($urandom % 65536);
      return ports[$urandom%PORTS];
    endfunction

    function int draw_table();
      if ($urandom % 5 == 0) return int'($urandom % ACL_TABLES);
      return int'($urandom % NEAR_TABLE);
    endfunction

    // An address near the pool, with random bits past V4_BITS for IPv4 at
    // times, which the compare must ignore
    function addr_t draw_addr(bit family);
      addr_t value;
      value = addr_in(addresses[$urandom%ADDRESSES], int'($urandom % (family_bits(family) + 1)),
                      family);
      if (!family && $urandom % 2 != 0) value |= random_addr(1'b1) & ~prefix_mask(V4_BITS);
      return value;
    endfunction

    function int draw_len(bit family);
      if ($urandom % 4 == 0) return 0;
      if ($urandom % 4 == 0) return family_bits(family);
      return int'($urandom % (family_bits(family) + 1));
    endfunction

    // A port spec: any, exact, a checker, and now and then a checker past
    // the pool or kind 3, which match nothing
    function void draw_spec(output bit [1:0] kind, output bit [15:0] value);
      int pick;
      pick = int'($urandom % 100);
      if (pick < 45) begin
        kind  = SPEC_ANY;
        value = 16'($urandom);
      end else if (pick < 70) begin
        kind  = SPEC_EXACT;
        value = 16'(draw_port());
      end else if (pick < 97) begin
        kind  = SPEC_RANGE;
        value = 16'($urandom % RANGE_CHECKERS);
      end else if (pick < 99) begin
        kind  = SPEC_RANGE;
        value = 16'(RANGE_CHECKERS + $urandom % 4);
      end else begin
        kind  = 2'd3;
        value = 16'(draw_port());
      end
    endfunction

    function acl_rule_t random_rule();
      acl_key_t key;
      int prio;
      key = '0;
      key.family = 1'($urandom);
      key.table_id = ACL_ID_BITS'(draw_table());
      key.dst = draw_addr(key.family) & prefix_mask(family_bits(key.family));
      key.dst_len = 8'(draw_len(key.family));
      key.src = draw_addr(key.family) & prefix_mask(family_bits(key.family));
      key.src_len = 8'(draw_len(key.family));
      key.proto_exact = 1'($urandom);
      key.proto = 8'(($urandom % 2 != 0) ? 6 : 17);
      draw_spec(key.sport_kind, key.sport);
      draw_spec(key.dport_kind, key.dport);
      prio = ($urandom % 5 < 2) ? 100 * int'(1 + $urandom % 3) : int'($urandom % 65536);
      return acl_rule(key, prio, int'($urandom));
    endfunction

    // A rule close to key: one identity field changed
    function acl_key_t near_key(acl_key_t key);
      int width;
      width = family_bits(key.family);
      case ($urandom % 7)
        0: key.dst_len = 8'((int'(key.dst_len) + 1) % (width + 1));
        1: key.src_len = 8'((int'(key.src_len) + width) % (width + 1));
        2: key.table_id = key.table_id ^ ACL_ID_BITS'(1);
        3: key.proto_exact = !key.proto_exact;
        4: key.sport_kind = key.sport_kind == SPEC_ANY ? SPEC_EXACT : SPEC_ANY;
        5: key.dport = key.dport_kind == SPEC_ANY ? key.dport : key.dport ^ 16'd1;
        default: begin
          key.family = !key.family;
          width = family_bits(key.family);
          if (int'(key.dst_len) > width) key.dst_len = 8'(width);
          if (int'(key.src_len) > width) key.src_len = 8'(width);
        end
      endcase
      return acl_norm(key);
    endfunction

    function bit [15:0] port_for(bit [1:0] kind, bit [15:0] value, int pool);
      bit [31:0] bounds;
      if (kind == SPEC_EXACT) return value;
      if (kind == SPEC_RANGE && int'(value) < RANGE_CHECKERS) begin
        bounds = model.checkers[pool][int'(value)];
        if (bounds[15:0] <= bounds[31:16])
          return 16'(int'(bounds[15:0]) +
                     int'($urandom % (int'(bounds[31:16]) - int'(bounds[15:0]) + 1)));
      end
      return 16'(draw_port());
    endfunction

    // A packet inside a rule: its prefixes, protocol and ports where the
    // spec allows one, and now and then no ports at all
    function acl_search_t packet_in(acl_key_t key);
      acl_search_t packet;
      packet.family = key.family;
      packet.table_id = key.table_id;
      packet.dst = addr_in(key.dst, int'(key.dst_len), key.family);
      packet.src = addr_in(key.src, int'(key.src_len), key.family);
      if (!key.family && $urandom % 2 != 0) begin
        packet.dst |= random_addr(1'b1) & ~prefix_mask(V4_BITS);
        packet.src |= random_addr(1'b1) & ~prefix_mask(V4_BITS);
      end
      packet.proto = key.proto_exact ? key.proto : 8'($urandom);
      packet.sport = port_for(key.sport_kind, key.sport, POOL_SPORT);
      packet.dport = port_for(key.dport_kind, key.dport, POOL_DPORT);
      packet.l4_valid = $urandom % 10 != 0;
      return packet;
    endfunction

    function acl_search_t random_packet();
      acl_search_t packet;
      packet.family = 1'($urandom);
      packet.table_id = ACL_ID_BITS'(draw_table());
      packet.dst = draw_addr(packet.family);
      packet.src = draw_addr(packet.family);
      packet.proto = 8'(($urandom % 3 == 0) ? $urandom : (($urandom % 2 != 0) ? 6 : 17));
      packet.sport = 16'(draw_port());
      packet.dport = 16'(draw_port());
      packet.l4_valid = $urandom % 5 != 0;
      return packet;
    endfunction

    // New checker pools: ranges around the common ports, some empty, some
    // at the reset value
    function void draw_pools();
      for (int pool = 0; pool < 2; pool++)
      for (int n = 0; n < RANGE_CHECKERS; n++) begin
        bit [15:0] lo, hi;
        case ($urandom % 8)
          0: model.write_checker(pool, n, RANGE_RESET);
          1: begin
            lo = 16'(1000 + $urandom % 60000);
            hi = lo - 16'(1 + $urandom % 500);
            model.write_checker(pool, n, {hi, lo});
          end
          default: begin
            lo = 16'(draw_port()) - 16'($urandom % 8);
            hi = (int'(lo) + 64 > 65535) ? 16'hffff : lo + 16'($urandom % 64);
            model.write_checker(pool, n, {hi, lo});
          end
        endcase
      end
    endfunction

    // Slots

    function slot_t idle_slot();
      slot_t slot;
      slot = '{default: 0};
      slot.op = MOP_BITS'($urandom);
      return slot;
    endfunction

    function slot_t search_slot(acl_search_t packet);
      slot_t slot;
      slot = idle_slot();
      slot.valid = 1;
      slot.search = 1;
      slot.packet = packet;
      return slot;
    endfunction

    function slot_t rule_slot(bit [MOP_BITS-1:0] op, acl_rule_t rule, bit evalid, int idx);
      slot_t slot;
      slot = idle_slot();
      slot.valid = 1;
      slot.op = op;
      slot.rule = rule;
      slot.evalid = evalid;
      slot.idx = idx;
      return slot;
    endfunction

    // Fields a slot leaves unused are driven at random
    function drive_t drive_of(slot_t slot);
      drive_t bus;
      bus.valid = slot.valid;
      bus.search = slot.search;
      bus.op = slot.op;
      bus.evalid = slot.evalid;
      bus.idx = ACL_OVF_IDX_BITS'(slot.idx);
      if (slot.search) begin
        bus.family = slot.packet.family;
        bus.len = LEN_BITS'($urandom);
        bus.addr = slot.packet.dst;
        bus.acl_key = search_key_bits(slot.packet);
        bus.prio = PRIORITY_BITS'($urandom);
        bus.nh = NH_BITS'($urandom);
        bus.sport_hit = checker_hits(POOL_SPORT, slot.packet.sport);
        bus.dport_hit = checker_hits(POOL_DPORT, slot.packet.dport);
      end else begin
        bus.family = slot.rule.key.family;
        bus.len = slot.rule.key.dst_len;
        bus.addr = slot.rule.key.dst;
        bus.acl_key = rule_key_bits(slot.rule.key);
        bus.prio = slot.rule.acl_priority;
        bus.nh = slot.rule.acl_result;
        bus.sport_hit = RANGE_CHECKERS'($urandom);
        bus.dport_hit = RANGE_CHECKERS'($urandom);
      end
      return bus;
    endfunction

    // Expected response from the state the slot sees in cycle 3
    function expect_c expect_of(slot_t slot);
      expect_c exp;
      exp = new();
      exp.slot = slot;
      exp.valid_entries = model_count();
      exp.free_idx = first_free();
      exp.free_hit = exp.free_idx >= 0;
      if (!slot.valid) return exp;
      if (slot.search) begin
        model.lookup(slot.packet, exp.answers);
        searches++;
        hits += int'(exp.answers[0].acl_hit);
        ties += int'(exp.answers.size() > 1);
        l4_invalid += int'(!slot.packet.l4_valid);

        // The unit's own tie rule (design, wtn_acl_ovf ports): the lowest
        // entry of the highest priority, by a scan in entry order
        exp.lowest = ACL_MISS;
        foreach (model.ovf_slots[e])
        if (acl_match(
                model.ovf_slots[e].key,
                slot.packet,
                model.checkers[POOL_SPORT],
                model.checkers[POOL_DPORT]
            ) && (!exp.lowest.acl_hit ||
                  model.ovf_slots[e].acl_priority > exp.lowest.acl_priority))
          exp.lowest = '{1'b1, model.ovf_slots[e].acl_result, model.ovf_slots[e].acl_priority};
        foreach (model.ovf_slots[e])
        if (acl_match(
                model.ovf_slots[e].key,
                slot.packet,
                model.checkers[POOL_SPORT],
                model.checkers[POOL_DPORT]
            )) begin
          range_hits += int'(model.ovf_slots[e].key.sport_kind == SPEC_RANGE ||
                               model.ovf_slots[e].key.dport_kind == SPEC_RANGE);
          exact_port_hits += int'(model.ovf_slots[e].key.sport_kind == SPEC_EXACT ||
                                    model.ovf_slots[e].key.dport_kind == SPEC_EXACT);
        end
      end else if (slot.op == MOP_ACL_KEY) begin
        exp.exact_hit = model.present(slot.rule.key);
        identity_hits += int'(exp.exact_hit);
        full_seen += int'(!exp.free_hit);
      end else if (slot.op == MOP_ACL_OVF_READ) begin
        exp.rd_valid = model.ovf_slots.exists(slot.idx);
        if (exp.rd_valid) exp.rd_rule = model.ovf_slots[slot.idx];
        reads_valid += int'(exp.rd_valid);
      end
      return exp;
    endfunction

    // The slot's writes, at the end of cycle 3
    function void apply(slot_t slot);
      int count_before;
      int rows[$];
      int entries[$];
      count_before = model_count();
      last_removed = 0;
      if (!slot.valid || slot.search) return;
      case (slot.op)
        MOP_ACL_OVF_WRITE:
        model.write_ovf_entry(slot.idx, slot.evalid, slot.model_own ? slot.model_rule : slot.rule);
        MOP_ACL_OVF_UPDATE: begin
          model.find_copies(slot.rule.key, rows, entries);
          duplicate_updates += int'(entries.size() > 1);
          if (slot.evalid)
            void'(model.modify(
                slot.rule.key, int'(slot.rule.acl_priority), int'(slot.rule.acl_result)
            ));
          else void'(model.remove(slot.rule.key));
          last_removed = count_before - model_count();
        end
        MOP_ACL_OVF_FLUSH: begin
          model.flush(int'(slot.rule.key.table_id));
          last_removed = count_before - model_count();
          flushes_removing += int'(last_removed > 0);
        end
        MOP_CLEAR: begin
          model.clear_rules();
          clears++;
        end
        default: ;
      endcase
    endfunction

    function string packet_str(acl_search_t packet);
      return $sformatf(
          "family %0b table %0d dst %h src %h proto %0d sport %0d dport %0d l4 %0b",
          packet.family,
          packet.table_id,
          packet.dst,
          packet.src,
          packet.proto,
          packet.sport,
          packet.dport,
          packet.l4_valid
      );
    endfunction

    function void check(expect_c exp, seen_t seen);
      acl_answer_t answer;
      slot_t slot;
      slot = exp.slot;
      if ((!slot.valid || !slot.search) && seen.hit !== 1'b0) fail("s7_hit without a search");
      if ((!slot.valid || slot.search || slot.op != MOP_ACL_KEY) && seen.exact_hit !== 1'b0)
        fail("s7_exact_hit without ACL_KEY");
      if (!slot.valid) return;
      if (slot.search) begin
        answer = '{seen.hit, seen.result, seen.prio};
        if (!model.acceptable(answer, exp.answers))
          fail($sformatf(
               "search %s: got %s, expected %s%s",
               packet_str(
                   slot.packet
               ),
               acl_answer_str(
                   answer
               ),
               acl_answer_str(
                   exp.answers[0]
               ),
               exp.answers.size() > 1 ? " or a tie" : ""
               ));
        else if (answer != exp.lowest)
          fail($sformatf(
               "search %s: got %s, the lowest entry of the top priority gives %s",
               packet_str(
                   slot.packet
               ),
               acl_answer_str(
                   answer
               ),
               acl_answer_str(
                   exp.lowest
               )
               ));
      end else if (slot.op == MOP_ACL_KEY) begin
        if (seen.exact_hit !== exp.exact_hit)
          fail($sformatf(
               "ACL_KEY %s: identity hit %0b, expected %0b",
               acl_key_str(
                   slot.rule.key
               ),
               seen.exact_hit,
               exp.exact_hit
               ));
        if (seen.free_hit !== exp.free_hit)
          fail($sformatf("ACL_KEY free hit %0b, expected %0b", seen.free_hit, exp.free_hit));
        else if (exp.free_hit && int'(seen.free_idx) != exp.free_idx)
          fail($sformatf("ACL_KEY free entry %0d, expected %0d", seen.free_idx, exp.free_idx));
        if (int'(seen.count) != exp.valid_entries)
          fail($sformatf("ACL_KEY count %0d, expected %0d", seen.count, exp.valid_entries));
      end else if (slot.op == MOP_ACL_OVF_READ) begin
        if (int'(seen.count) != exp.valid_entries)
          fail($sformatf("ACL_OVF_READ count %0d, expected %0d", seen.count, exp.valid_entries));
        if (seen.rd_valid !== exp.rd_valid)
          fail($sformatf(
               "ACL_OVF_READ %0d valid %0b, expected %0b", slot.idx, seen.rd_valid, exp.rd_valid));
        else if (exp.rd_valid && {seen.rd_family, seen.rd_len, seen.rd_addr, seen.rd_key,
                                  seen.rd_prio, seen.rd_result} !== {
          exp.rd_rule.key.family,
          exp.rd_rule.key.dst_len,
          exp.rd_rule.key.dst,
          rule_key_bits(
                exp.rd_rule.key
            ), exp.rd_rule.acl_priority, exp.rd_rule.acl_result})
          fail($sformatf(
               {
                 "ACL_OVF_READ %0d: got family %0b len %0d key %h prio %0d result %0d, ",
                 "expected %s prio %0d result %0d"
               },
               slot.idx,
               seen.rd_family,
               seen.rd_len,
               seen.rd_key,
               seen.rd_prio,
               seen.rd_result,
               acl_key_str(
                   exp.rd_rule.key
               ),
               exp.rd_rule.acl_priority,
               exp.rd_rule.acl_result
               ));
      end
    endfunction

    // The live count drops one cycle late after an update or flush
    function void check_count(int seen);
      if (seen != model_count() + last_removed)
        fail($sformatf("live count %0d, expected %0d", seen, model_count() + last_removed));
    endfunction

    function void note_after_search(slot_t slot);
      if (last_search && slot.valid && !slot.search) begin
        case (slot.op)
          MOP_ACL_OVF_WRITE: ops_after_search[0]++;
          MOP_ACL_OVF_UPDATE: ops_after_search[1]++;
          MOP_ACL_OVF_FLUSH: ops_after_search[2]++;
          MOP_CLEAR: ops_after_search[3]++;
          MOP_ACL_OVF_READ: ops_after_search[4]++;
          default: ;
        endcase
      end
      last_search = slot.valid && slot.search;
    endfunction

    // Random slots; while filling, writes and keys take more of the mix and
    // every write is valid
    function slot_t random_slot(bit filling);
      int pick;
      int entry;
      acl_rule_t rule;
      slot_t slot;
      pick  = int'($urandom % 1000);
      entry = random_resident();
      if (pick < 480) begin
        if (entry >= 0 && $urandom % 3 != 0)
          return search_slot(packet_in(model.ovf_slots[entry].key));
        return search_slot(random_packet());
      end
      if (pick < 600 || (filling && pick < 780)) begin
        rule = random_rule();
        if (entry >= 0 && $urandom % 5 == 0) begin
          rule.key = model.ovf_slots[entry].key;
          if ($urandom % 2 != 0) rule.acl_priority = model.ovf_slots[entry].acl_priority;
        end
        return rule_slot(
            MOP_ACL_OVF_WRITE,
            rule,
            filling || $urandom % 10 != 0,
            (first_free() >= 0 && $urandom % 10 < 7) ? first_free() : int'($urandom % DEPTH)
        );
      end
      if (pick < 730 || (filling && pick < 900)) begin
        rule = random_rule();
        if (entry >= 0 && $urandom % 4 != 0) begin
          rule.key = model.ovf_slots[entry].key;
          if ($urandom % 4 == 0) rule.key = near_key(rule.key);
        end
        return rule_slot(MOP_ACL_KEY, rule, 1'b0, int'($urandom % DEPTH));
      end
      if (pick < 820)
        return rule_slot(MOP_ACL_OVF_READ, random_rule(), 1'b0, int'($urandom % DEPTH));
      if (pick < 900) begin
        rule = random_rule();
        if (entry >= 0 && $urandom % 5 != 0) rule.key = model.ovf_slots[entry].key;
        return rule_slot(MOP_ACL_OVF_UPDATE, rule, $urandom % 3 != 0, 0);
      end
      if (pick < 920) return rule_slot(MOP_ACL_OVF_FLUSH, random_rule(), 1'b0, 0);
      if (pick < 923) return rule_slot(MOP_CLEAR, random_rule(), 1'b0, 0);
      if (pick < 960) begin
        // Operations of other units, and a write with s3_valid low
        rule = random_rule();
        case ($urandom % 4)
          0: return rule_slot(MOP_ACL_FLUSH, rule, 1'b1, 0);
          1: return rule_slot(MOP_BITS'(MOP_OVF_WRITE), rule, 1'b1, 0);
          2: return rule_slot(MOP_BITS'(MOP_OVF_FLUSH), rule, 1'b1, 0);
          default: begin
            slot = rule_slot(MOP_ACL_OVF_WRITE, rule, 1'b1, int'($urandom % DEPTH));
            slot.valid = 0;
            return slot;
          end
        endcase
      end
      return idle_slot();
    endfunction

    // Directed cases

    function acl_rule_t rule_of(bit family, int table_id, int prio, int result);
      acl_rule_t rule;
      rule = random_rule();
      rule.key.family = family;
      rule.key.table_id = ACL_ID_BITS'(table_id);
      if (int'(rule.key.dst_len) > family_bits(family)) rule.key.dst_len = 8'(family_bits(family));
      if (int'(rule.key.src_len) > family_bits(family)) rule.key.src_len = 8'(family_bits(family));
      return acl_rule(rule.key, prio, result);
    endfunction

    function acl_rule_t with_data(acl_rule_t rule, int prio, int result);
      return acl_rule(rule.key, prio, result);
    endfunction

    function void add_idle(ref slot_t plan[$], input int cycles);
      repeat (cycles) plan.push_back(idle_slot());
    endfunction

    function void add_reads(ref slot_t plan[$]);
      for (int e = 0; e < DEPTH; e++)
      plan.push_back(rule_slot(MOP_ACL_OVF_READ, random_rule(), 1'b0, e));
    endfunction

    function void directed(ref slot_t plan[$]);
      acl_rule_t a, b, c, d;
      acl_search_t packet;
      int last;
      last = DEPTH - 1;

      // Empty store after reset
      plan.push_back(rule_slot(MOP_ACL_KEY, random_rule(), 1'b0, 0));
      plan.push_back(search_slot(random_packet()));
      plan.push_back(rule_slot(MOP_ACL_OVF_READ, random_rule(), 1'b0, last));

      // Write, read back, identity, search
      a = rule_of(1'b0, 1, 500, 3);
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, a, 1'b1, 1));
      plan.push_back(rule_slot(MOP_ACL_OVF_READ, random_rule(), 1'b0, 1));
      plan.push_back(rule_slot(MOP_ACL_OVF_READ, random_rule(), 1'b0, 0));
      plan.push_back(rule_slot(MOP_ACL_KEY, a, 1'b0, 0));
      plan.push_back(rule_slot(MOP_ACL_KEY, acl_rule(near_key(a.key), 0, 0), 1'b0, 0));
      plan.push_back(search_slot(packet_in(a.key)));

      // Copies of one identity in three entries, rewritten and then emptied
      // by one update each
      b = rule_of(1'b1, 2, 700, 5);
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, b, 1'b1, 0));
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, with_data(b, 700, 6), 1'b1, 2));
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, with_data(b, 650, 7), 1'b1, last));
      plan.push_back(search_slot(packet_in(b.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_UPDATE, with_data(b, 900, 9), 1'b1, 0));
      add_reads(plan);
      plan.push_back(search_slot(packet_in(b.key)));
      plan.push_back(rule_slot(MOP_ACL_KEY, b, 1'b0, 0));
      plan.push_back(rule_slot(MOP_ACL_OVF_UPDATE, b, 1'b0, 0));
      plan.push_back(rule_slot(MOP_ACL_KEY, b, 1'b0, 0));
      add_reads(plan);

      // Flush of one table in both families, the other table kept
      plan.push_back(rule_slot(MOP_CLEAR, random_rule(), 1'b0, 0));
      for (int e = 0; e < DEPTH; e++)
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, rule_of(e[0], e % 4 < 2 ? 1 : 0, e, e), 1'b1, e));
      plan.push_back(rule_slot(MOP_ACL_OVF_FLUSH, rule_of(1'b0, 1, 0, 0), 1'b0, 0));
      add_reads(plan);
      plan.push_back(rule_slot(MOP_ACL_KEY, random_rule(), 1'b0, 0));

      // Clear
      plan.push_back(rule_slot(MOP_CLEAR, random_rule(), 1'b0, 0));
      plan.push_back(rule_slot(MOP_ACL_KEY, random_rule(), 1'b0, 0));
      plan.push_back(rule_slot(MOP_ACL_OVF_READ, random_rule(), 1'b0, 1));

      // Every operation in the cycle after a search of the entry it changes.
      // The search takes its priority and result in cycle 4, while the next
      // slot's write lands.
      c = rule_of(1'b0, 0, 300, 1);
      d = with_data(c, 301, 2);
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, c, 1'b1, 0));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, d, 1'b1, 0));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_UPDATE, c, 1'b1, 0));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_UPDATE, c, 1'b0, 0));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, c, 1'b1, last));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_FLUSH, c, 1'b0, 0));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, c, 1'b1, 1));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_CLEAR, c, 1'b0, 0));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, c, 1'b1, 0));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, c, 1'b0, 0));
      plan.push_back(search_slot(packet_in(c.key)));
      plan.push_back(rule_slot(MOP_ACL_KEY, c, 1'b0, 0));

      // Equal priorities: either result is allowed
      a = rule_of(1'b1, 3, 400, 1);
      a.key.dst_len = 0;
      a.key.src_len = 0;
      a.key.proto_exact = 0;
      a.key.sport_kind = SPEC_ANY;
      a.key.dport_kind = SPEC_ANY;
      a = acl_rule(a.key, 400, 1);
      b = a;
      b.key.proto_exact = 1;
      b.key.proto = 8'd6;
      b = acl_rule(b.key, 400, 2);
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, b, 1'b1, last));
      plan.push_back(rule_slot(MOP_ACL_OVF_WRITE, a, 1'b1, 0));
      for (int i = 0; i < 4; i++) begin
        packet = packet_in(a.key);
        packet.proto = 8'd6;
        plan.push_back(search_slot(packet));
      end
      plan.push_back(rule_slot(MOP_CLEAR, c, 1'b0, 0));
      add_idle(plan, LATENCY);
    endfunction

    // Lengths past V4_BITS come from no command. An IPv4 entry still
    // compares at most V4_BITS of each prefix, so the model is told of the
    // rule cut there.
    function void long_v4(ref slot_t plan[$]);
      acl_rule_t held, cut;
      acl_search_t packet;
      slot_t slot;
      if (ADDR_BITS <= V4_BITS) return;
      held = rule_of(1'b0, 1, 1000, 4);
      held.key.dst = addresses[0];
      held.key.dst_len = 8'(V4_BITS + 8);
      held.key.src_len = 8'(V4_BITS + 4);
      held = acl_rule(held.key, 1000, 4);
      cut = held;
      cut.key.dst_len = 8'(V4_BITS);
      cut.key.src_len = 8'(V4_BITS);
      cut = acl_rule(cut.key, 1000, 4);
      slot = rule_slot(MOP_ACL_OVF_WRITE, held, 1'b1, 0);
      slot.model_own = 1;
      slot.model_rule = cut;
      plan.push_back(slot);
      for (int i = 0; i < 8; i++) begin
        packet = packet_in(cut.key);
        packet.dst ^= ~prefix_mask(V4_BITS) & random_addr(1'b1);
        packet.src ^= ~prefix_mask(V4_BITS) & random_addr(1'b1);
        plan.push_back(search_slot(packet));
      end
      plan.push_back(rule_slot(MOP_CLEAR, cut, 1'b0, 0));
      add_idle(plan, LATENCY);
    endfunction

    function bit report();
      $display(
          "searches %0d, hits %0d, ties %0d, range hits %0d, exact port hits %0d, l4_valid 0 %0d",
          searches, hits, ties, range_hits, exact_port_hits, l4_invalid);
      $display(
          "identity hits %0d, full %0d, duplicate updates %0d, flushes %0d, clears %0d, valid reads %0d",
          identity_hits, full_seen, duplicate_updates, flushes_removing, clears, reads_valid);
      $display("after a search: writes %0d, updates %0d, flushes %0d, clears %0d, reads %0d",
               ops_after_search[0], ops_after_search[1], ops_after_search[2], ops_after_search[3],
               ops_after_search[4]);
      if (hits < SLOTS / 10 || ties < 20 || range_hits < 100 || exact_port_hits < 100 ||
          identity_hits < SLOTS / 40 || full_seen < 20 || duplicate_updates < 10 ||
          flushes_removing < 20 || reads_valid < SLOTS / 40 || ops_after_search[0] < 50 ||
          ops_after_search[1] < 10 || ops_after_search[2] < 5 || ops_after_search[3] < 2)
        fail("a tally is below its minimum, so the run did not reach its cases");
      return errors == 0;
    endfunction
  endclass

  bench_c  bench;
  expect_c pending[$];

  // One cycle: check the slot leaving cycle 7 and the live count, then
  // drive the next slot into cycle 3
  task automatic step(slot_t slot);
    drive_t bus;
    seen_t  seen;
    @(negedge clk);
    seen = '{
        s7_hit,
        s7_prio,
        s7_result,
        s7_exact_hit,
        s7_free_hit,
        s7_free_idx,
        s7_count,
        s7_rd_valid,
        s7_rd_family,
        s7_rd_len,
        s7_rd_addr,
        s7_rd_key,
        s7_rd_prio,
        s7_rd_result
    };
    if (pending.size() == LATENCY) bench.check(pending.pop_front(), seen);
    else if (seen.hit !== 1'b0 || seen.exact_hit !== 1'b0)
      bench.fail("result with no slot in flight");
    bench.check_count(int'(count));
    bench.note_after_search(slot);

    bus = bench.drive_of(slot);
    s3_valid = bus.valid;
    s3_search = bus.search;
    s3_op = bus.op;
    s3_family = bus.family;
    s3_len = bus.len;
    s3_addr = bus.addr;
    s3_nh = bus.nh;
    s3_evalid = bus.evalid;
    s3_acl_key = bus.acl_key;
    s3_prio = bus.prio;
    s3_acl_idx = bus.idx;
    s3_sport_hit = bus.sport_hit;
    s3_dport_hit = bus.dport_hit;
    pending.push_back(bench.expect_of(slot));
    bench.apply(slot);
  endtask

  task automatic play(slot_t plan[$]);
    foreach (plan[i]) step(plan[i]);
  endtask

  // Reset ends at a rising edge, so the next step's slot is taken in the
  // first cycle out of reset
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    s3_valid = 1'b0;
    pending.delete();
    bench.model.clear_rules();
    bench.last_removed = 0;
    bench.last_search  = 0;
    repeat (cycles) @(negedge clk);
    if (count !== '0) bench.fail("count after reset");
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || V4_BITS != wtn_tb_pkg::V4_BITS ||
        V6_BITS != wtn_tb_pkg::V6_BITS || NH_BITS != wtn_tb_pkg::NH_BITS ||
        ACL_ID_BITS != wtn_tb_pkg::ACL_ID_BITS ||
        RANGE_CHECKERS != wtn_tb_pkg::RANGE_CHECKERS ||
        ACL_OVF_DEPTH != wtn_tb_pkg::ACL_OVF_DEPTH)
      $fatal(1, "TEST FAILED: testbench parameters differ from the model's (WTN_REDUCED)");

    fork
      begin
        repeat (SLOTS + 2000) @(posedge clk);
        $fatal(1, "TEST FAILED: watchdog");
      end
    join_none

    bench = new();
    s3_valid = 1'b0;
    s3_search = 1'b0;
    do_reset(3);

    begin
      automatic slot_t plan[$];
      bench.directed(plan);
      bench.long_v4(plan);
      play(plan);
    end

    for (int slot = 0; slot < SLOTS; slot++) begin
      automatic slot_t plan[$];
      // Reset in mid-traffic, with a write in the first cycle after it
      if (slot == SLOTS / 2) begin
        do_reset(2);
        plan.push_back(bench.rule_slot(MOP_ACL_OVF_WRITE, bench.random_rule(), 1'b1, DEPTH / 2));
        plan.push_back(bench.rule_slot(MOP_ACL_KEY, bench.random_rule(), 1'b0, 0));
      end
      if ($urandom % 64 == 0) bench.draw_pools();
      plan.push_back(bench.random_slot((slot % (SLOTS / 4)) < SLOTS / 16));
      if (slot == SLOTS - 1) bench.add_idle(plan, LATENCY + 1);
      play(plan);
    end

    if (bench.report()) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", bench.errors);
    $finish;
  end

endmodule

bind wtn_acl_ovf wtn_acl_ovf_chk #(
    .NUM_BANKS     (NUM_BANKS),
    .SET_BITS      (SET_BITS),
    .WAYS          (WAYS),
    .V4_BITS       (V4_BITS),
    .V6_BITS       (V6_BITS),
    .VRF_BITS      (VRF_BITS),
    .NH_BITS       (NH_BITS),
    .OVF_DEPTH     (OVF_DEPTH),
    .REPAIR_DEPTH  (REPAIR_DEPTH),
    .ACL_ID_BITS   (ACL_ID_BITS),
    .RANGE_CHECKERS(RANGE_CHECKERS),
    .ACL_OVF_DEPTH (ACL_OVF_DEPTH),
    .ENTRY_BITS    (ENTRY_BITS)
) u_acl_ovf_chk (.*);
