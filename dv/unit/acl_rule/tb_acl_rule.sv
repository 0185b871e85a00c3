// ACL rule pack, unpack, rule compare and identity against the ACL reference model
module tb_acl_rule #(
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
    parameter RULES          = 400,
    parameter SEARCHES       = 12
);
  `include "wtn_defs.vh"

  import wtn_tb_pkg::addr_t;
  import wtn_tb_pkg::prefix_mask;
  import wtn_tb_pkg::family_bits;
  import wtn_acl_pkg::*;

  localparam ROW_DATA = WAYS * SLOT_DATA_BITS;
  localparam SEARCH_KINDS = 3;
  localparam NEAR_KEYS = 14;

  // One check: the inputs of every unit, what the model expects, and which
  // units the check looks at
  typedef struct packed {
    bit model_disagrees;
    bit do_pack;
    bit do_unpack;
    bit do_search;
    bit do_identity;
    bit do_match;
    bit unpack_from_pack;

    bit pack_family;
    bit [ADDR_BITS-1:0] pack_dst;
    bit [LEN_BITS-1:0] pack_dst_len;
    bit [ACL_KEY_BITS-1:0] pack_key;
    bit [PRIORITY_BITS-1:0] pack_prio;
    bit [NH_BITS-1:0] pack_result;
    bit [2:0] want_pack_type;
    bit [ROW_DATA-1:0] want_pack_data;

    bit [ROW_DATA-1:0] unpack_data;
    bit [WAYS*2-1:0] unpack_err;
    bit want_rule;
    bit [2:0] want_type;
    bit want_family;
    bit [ADDR_BITS-1:0] want_dst;
    bit [ADDR_BITS-1:0] want_dst_mask;
    bit [ADDR_BITS-1:0] want_src_mask;
    bit [LEN_BITS-1:0] want_dst_len;
    bit [ACL_TABLE_FIELD-1:0] want_table;
    bit [ACL_KEY_BITS-1:0] want_key;

    bit bank_read;
    bit bank_acl;
    bit family;
    bit [ADDR_BITS-1:0] addr;
    bit [LEN_BITS-1:0] len;
    bit [ACL_KEY_BITS-1:0] key;
    bit [RANGE_CHECKERS-1:0] sport_hit;
    bit [RANGE_CHECKERS-1:0] dport_hit;
    bit exact_enable;
    bit [2:0] exact_type;
    bit [ROW_DATA-1:0] data;
    bit [WAYS*2-1:0] err;
    bit want_hit;
    bit want_exact;

    bit [PRIORITY_BITS-1:0] want_prio;
    bit [NH_BITS-1:0] want_result;

    bit rule_family;
    bit [ACL_TABLE_FIELD-1:0] rule_table;
    bit [ADDR_BITS-1:0] rule_dst;
    bit [ADDR_BITS-1:0] rule_dst_care;
    bit [ADDR_BITS-1:0] rule_src;
    bit [ADDR_BITS-1:0] rule_src_care;
    bit [ACL_PROTO_BITS-1:0] rule_proto;
    bit [ACL_KIND_BITS-1:0] rule_proto_kind;
    bit [ACL_PORT_BITS-1:0] rule_dport;
    bit [ACL_KIND_BITS-1:0] rule_dport_kind;
    bit [ACL_PORT_BITS-1:0] rule_sport;
    bit [ACL_KIND_BITS-1:0] rule_sport_kind;
    bit want_match;
  } check_t;

  // What the units give for one check
  typedef struct packed {
    logic [2:0] pack_type;
    logic [ROW_DATA-1:0] pack_data;
    logic unpack_rule;
    logic [2:0] unpack_type;
    logic unpack_family;
    logic [ADDR_BITS-1:0] unpack_dst;
    logic [ADDR_BITS-1:0] unpack_dst_mask;
    logic [ADDR_BITS-1:0] unpack_src_mask;
    logic [LEN_BITS-1:0] unpack_dst_len;
    logic [ACL_TABLE_FIELD-1:0] unpack_table;
    logic [ACL_KEY_BITS-1:0] unpack_key;
    logic [PRIORITY_BITS-1:0] unpack_prio;
    logic [NH_BITS-1:0] unpack_result;
    logic cmp_hit;
    logic [PRIORITY_BITS-1:0] cmp_prio;
    logic [NH_BITS-1:0] cmp_result;
    logic cmp_exact;
    logic match_hit;
  } seen_t;

  // Checks are built first and applied after, so the model and the draws
  // run in class methods, which Verilator keeps as functions. Inlined into
  // the test process they made a build four times larger.
  class rule_checks;
    check_t list[$];
    string names[$];
    int failures;
    int compares;
    int hits;
    int misses;
    int identities;

    // Model functions behind one call each, to keep the build small

    function acl_rule_t make_rule(acl_key_t key, int acl_priority, int acl_result);
      return acl_rule(key, acl_priority, acl_result);
    endfunction

    function acl_key_t normalized(acl_key_t key);
      return acl_norm(key);
    endfunction

    function acl_row_t rule_row(acl_rule_t rule);
      return acl_row(rule);
    endfunction

    function acl_stored_t rule_stored(acl_rule_t rule);
      return acl_stored(rule);
    endfunction

    function acl_row_t stored_row(acl_stored_t stored);
      return acl_stored_row(stored);
    endfunction

    function acl_rule_t stored_rule(acl_stored_t stored);
      return acl_stored_rule(stored);
    endfunction

    // Random draws

    function addr_t random_addr();
      bit [127:0] wide;
      wide = {$urandom, $urandom, $urandom, $urandom};
      return addr_t'(wide);
    endfunction

    function int random_len(int low, int high);
      case ($urandom_range(
          5
      ))
        0: return low;
        1: return high;
        default: return int'($urandom_range(high, low));
      endcase
    endfunction

    function int random_kind();
      return int'($urandom_range(SPEC_RANGE));
    endfunction

    function int random_port_value(int kind);
      if (kind == SPEC_RANGE) return int'($urandom_range(RANGE_CHECKERS - 1));
      return int'($urandom_range(16'hffff));
    endfunction

    function int random_shape();
      return int'($urandom_range(TYPE_ACL_V6_SRC, TYPE_ACL_V4));
    endfunction

    // A normalized rule of the given shape; shape 0 is an IPv6 rule that no
    // shape stores
    function acl_rule_t random_rule(int shape);
      acl_key_t key;
      key = '0;
      key.family = shape != TYPE_ACL_V4;
      key.table_id = ACL_ID_BITS'($urandom);
      key.dst = random_addr();
      key.src = random_addr();
      case (shape)
        TYPE_ACL_V4: begin
          key.dst_len = 8'(random_len(0, V4_BITS));
          key.src_len = 8'(random_len(0, V4_BITS));
        end
        TYPE_ACL_V6_SHORT: begin
          key.dst_len = 8'(random_len(0, V6_HALF));
          key.src_len = 8'(random_len(0, V6_HALF));
        end
        TYPE_ACL_V6_DST: key.dst_len = 8'(random_len(V6_HALF + 1, V6_BITS));
        TYPE_ACL_V6_SRC: key.src_len = 8'(random_len(V6_HALF + 1, V6_BITS));
        default: begin
          if ($urandom_range(1) == 1) begin
            key.dst_len = 8'(random_len(V6_HALF + 1, V6_BITS));
            key.src_len = 8'(random_len(1, V6_BITS));
          end else begin
            key.dst_len = 8'(random_len(1, V6_BITS));
            key.src_len = 8'(random_len(V6_HALF + 1, V6_BITS));
          end
        end
      endcase
      key.proto_exact = 1'($urandom);
      key.proto = 8'($urandom);
      key.sport_kind = 2'(random_kind());
      key.sport = 16'(random_port_value(int'(key.sport_kind)));
      key.dport_kind = 2'(random_kind());
      key.dport = 16'(random_port_value(int'(key.dport_kind)));
      return make_rule(key, int'($urandom_range(16'hffff)), int'($urandom));
    endfunction

    // Checkers: reset value, empty, full, one port, narrow and arbitrary
    function bit [31:0] random_checker();
      bit [15:0] low, high;
      low  = 16'($urandom);
      high = 16'($urandom);
      case ($urandom_range(
          5
      ))
        0: return RANGE_RESET;
        1: return 32'hffff_0000;
        2: return {low, low};
        3: return {(low > high) ? low : high, (low > high) ? high : low};
        4: return {16'(low + 16'($urandom_range(64))), low};
        default: return {high, low};
      endcase
    endfunction

    function void random_pools(output checker_pool_t sport_pool, output checker_pool_t dport_pool);
      for (int n = 0; n < RANGE_CHECKERS; n++) begin
        sport_pool[n] = random_checker();
        dport_pool[n] = random_checker();
      end
    endfunction

    function void full_pools(output checker_pool_t sport_pool, output checker_pool_t dport_pool);
      for (int n = 0; n < RANGE_CHECKERS; n++) begin
        sport_pool[n] = 32'hffff_0000;
        dport_pool[n] = 32'hffff_0000;
      end
    endfunction

    // A port that the spec accepts where it can, else any port
    function bit [15:0] port_inside(int kind, int value, bit [31:0] bounds);
      if (kind == SPEC_EXACT) return 16'(value);
      if (kind == SPEC_RANGE && bounds[15:0] <= bounds[31:16])
        return 16'($urandom_range(bounds[31:16], bounds[15:0]));
      return 16'($urandom);
    endfunction

    // A search drawn inside the rule: the prefixes kept on their lengths and
    // the other bits random, the specs met where the pools allow
    function acl_search_t search_inside(acl_key_t key, checker_pool_t sport_pool,
                                        checker_pool_t dport_pool);
      acl_search_t search;
      addr_t care;
      search.family = key.family;
      search.table_id = key.table_id;
      care = prefix_mask(int'(key.dst_len));
      search.dst = (key.dst & care) | (random_addr() & ~care);
      care = prefix_mask(int'(key.src_len));
      search.src = (key.src & care) | (random_addr() & ~care);
      search.proto = key.proto_exact ? key.proto : 8'($urandom);
      search.sport = port_inside(int'(key.sport_kind), int'(key.sport),
                                 sport_pool[int'(key.sport)%RANGE_CHECKERS]);
      search.dport = port_inside(int'(key.dport_kind), int'(key.dport),
                                 dport_pool[int'(key.dport)%RANGE_CHECKERS]);
      search.l4_valid = $urandom_range(7) != 0;
      return search;
    endfunction

    // A search inside the rule with one field changed, to land near its edges
    function acl_search_t search_near(acl_key_t key, checker_pool_t sport_pool,
                                      checker_pool_t dport_pool);
      acl_search_t search;
      int position;
      search = search_inside(key, sport_pool, dport_pool);
      case ($urandom_range(
          8
      ))
        0: search.family = ~search.family;
        1: search.table_id = search.table_id ^ ACL_ID_BITS'(1 << $urandom_range(ACL_ID_BITS - 1));
        2: begin
          position = int'($urandom_range(key.dst_len > 0 ? int'(key.dst_len) - 1 : 0));
          if (position < ADDR_BITS)
            search.dst[ADDR_BITS-1-position] = ~search.dst[ADDR_BITS-1-position];
        end
        3: begin
          position = int'($urandom_range(key.src_len > 0 ? int'(key.src_len) - 1 : 0));
          if (position < ADDR_BITS)
            search.src[ADDR_BITS-1-position] = ~search.src[ADDR_BITS-1-position];
        end
        4: search.proto = search.proto ^ 8'(1 << $urandom_range(7));
        5: search.sport = search.sport ^ 16'(1 << $urandom_range(15));
        6: search.dport = search.dport ^ 16'(1 << $urandom_range(15));
        7: search.l4_valid = 1'b0;
        default: search.dport = search.dport + 16'($urandom_range(2)) - 16'd1;
      endcase
      return search;
    endfunction

    function acl_search_t search_random(acl_key_t key);
      acl_search_t search;
      search.family = $urandom_range(3) != 0 ? key.family : 1'($urandom);
      search.table_id = $urandom_range(3) != 0 ? key.table_id : ACL_ID_BITS'($urandom);
      search.dst = random_addr();
      search.src = random_addr();
      search.proto = 8'($urandom);
      search.sport = 16'($urandom);
      search.dport = 16'($urandom);
      search.l4_valid = 1'($urandom);
      return search;
    endfunction

    // Random contents of a set: a rule's row with ways, types or bits changed
    function acl_row_t random_row(output bit [WAYS*2-1:0] err);
      acl_row_t row;
      int way;
      int position;
      row = rule_row(random_rule(random_shape()));
      err = '0;
      way = int'($urandom_range(WAYS - 1));
      case ($urandom_range(
          7
      ))
        0: for (int w = 0; w < WAYS; w++) row[w] = {$urandom, $urandom};
        1: row[way][SLOT_VALID_BIT] = 1'b0;
        2: row[way][SLOT_TYPE_MSB:SLOT_TYPE_LSB] = 3'($urandom);
        3: for (int w = 0; w < WAYS; w++) row[w][SLOT_TYPE_MSB:SLOT_TYPE_LSB] = 3'($urandom);
        4: err[way*2+:2] = 2'($urandom_range(ERR_UNC));
        5: for (int w = 0; w < WAYS; w++) row[w][SLOT_VALID_BIT] = 1'b0;
        default: begin
          position = int'($urandom_range(SLOT_PAYLOAD_BITS - 1));
          row[way][position] = ~row[way][position];
        end
      endcase
      return row;
    endfunction

    // Unit words

    function bit [ACL_KEY_BITS-1:0] key_word(acl_key_t key, bit l4_valid);
      bit [ACL_KEY_BITS-1:0] word;
      word = '0;
      word[ACLK_TABLE_LSB+:ACL_ID_BITS] = key.table_id;
      word[ACLK_SRC_LSB+:ADDR_BITS] = key.src;
      word[ACLK_SLEN_LSB+:LEN_BITS] = key.src_len;
      word[ACLK_PROTO_LSB+:ACL_PROTO_BITS] = key.proto;
      word[ACLK_PKIND_LSB+:ACL_KIND_BITS] = key.proto_exact ? SPEC_EXACT : SPEC_ANY;
      word[ACLK_DKIND_LSB+:ACL_KIND_BITS] = key.dport_kind;
      word[ACLK_SKIND_LSB+:ACL_KIND_BITS] = key.sport_kind;
      word[ACLK_DPORT_LSB+:ACL_PORT_BITS] = key.dport;
      word[ACLK_SPORT_LSB+:ACL_PORT_BITS] = key.sport;
      word[ACLK_L4_BIT] = l4_valid;
      return word;
    endfunction

    function bit [ACL_KEY_BITS-1:0] search_word(acl_search_t search);
      bit [ACL_KEY_BITS-1:0] word;
      word = '0;
      word[ACLK_TABLE_LSB+:ACL_ID_BITS] = search.table_id;
      word[ACLK_SRC_LSB+:ADDR_BITS] = search.src;
      word[ACLK_PROTO_LSB+:ACL_PROTO_BITS] = search.proto;
      word[ACLK_DPORT_LSB+:ACL_PORT_BITS] = search.dport;
      word[ACLK_SPORT_LSB+:ACL_PORT_BITS] = search.sport;
      word[ACLK_L4_BIT] = search.l4_valid;
      return word;
    endfunction

    function bit [ROW_DATA-1:0] row_word(acl_row_t row);
      bit [ROW_DATA-1:0] word;
      for (int w = 0; w < WAYS; w++) word[w*SLOT_DATA_BITS+:SLOT_DATA_BITS] = row[w];
      return word;
    endfunction

    function bit [RANGE_CHECKERS-1:0] hit_vector(checker_pool_t pool, bit [15:0] port);
      bit [RANGE_CHECKERS-1:0] hits;
      for (int n = 0; n < RANGE_CHECKERS; n++) hits[n] = checker_hit(pool[n], port);
      return hits;
    endfunction

    // Bits that a shape stores of each prefix, left aligned (Rule layout)
    function addr_t stored_width_mask(int shape, bit source);
      case (shape)
        TYPE_ACL_V4: return prefix_mask(V4_BITS);
        TYPE_ACL_V6_SHORT: return prefix_mask(V6_HALF);
        TYPE_ACL_V6_DST: return source ? '0 : prefix_mask(V6_BITS);
        TYPE_ACL_V6_SRC: return source ? prefix_mask(V6_BITS) : '0;
        default: return '0;
      endcase
    endfunction

    // Model view of a set: a rule only when acl_row_state says so and no
    // way is uncorrectable
    function bit model_rule(acl_row_t row, bit [WAYS*2-1:0] err, output acl_stored_t stored);
      bit rule;
      rule = acl_row_state(row, stored) == ROW_RULE;
      for (int w = 0; w < WAYS; w++) if (err[w*2+:2] == ERR_UNC) rule = 0;
      return rule;
    endfunction

    // Model identity: a rule that ACL commands find for the key, as
    // find_copies decides it in a candidate set
    function bit model_identity(bit rule, acl_stored_t stored, acl_key_t key);
      acl_rule_t held;
      if (!rule || acl_shape(key) == 0) return 0;
      held = stored_rule(stored);
      return rule_stored(held) == stored && normalized(held.key) == normalized(key);
    endfunction

    function void add(string name, check_t check);
      list.push_back(check);
      names.push_back(name);
    endfunction

    // A set against a search, and the same search through the standalone
    // match when a rule is given. want, when 0 or 1, is what the case is
    // built to give, and a model that gives otherwise fails the case.
    function void add_search(string name, acl_row_t row, bit [WAYS*2-1:0] err, acl_search_t search,
                             checker_pool_t sport_pool, checker_pool_t dport_pool, bit read,
                             bit acl, int want = -1, bit with_rule = 0, acl_key_t rule_key = '0);
      check_t check;
      acl_stored_t stored;
      bit rule;
      check = '0;
      rule = model_rule(row, err, stored);
      check.do_search = 1;
      check.bank_read = read;
      check.bank_acl = acl;
      check.family = search.family;
      check.addr = search.dst;
      check.len = 8'($urandom);
      check.key = search_word(search);
      check.sport_hit = hit_vector(sport_pool, search.sport);
      check.dport_hit = hit_vector(dport_pool, search.dport);
      check.exact_type = 3'($urandom);
      check.data = row_word(row);
      check.err = err;
      check.want_hit = read && acl && rule &&
          acl_stored_match(stored, search, sport_pool, dport_pool);
      check.want_prio = check.want_hit ? stored.acl_priority : '0;
      check.want_result = check.want_hit ? stored.acl_result : '0;
      check.model_disagrees = want >= 0 && check.want_hit != want[0];

      if (with_rule) begin
        rule_key = normalized(rule_key);
        check.do_match = 1;
        check.rule_family = rule_key.family;
        check.rule_table = ACL_TABLE_FIELD'(rule_key.table_id);
        check.rule_dst = rule_key.dst;
        check.rule_dst_care = prefix_mask(int'(rule_key.dst_len));
        check.rule_src = rule_key.src;
        check.rule_src_care = prefix_mask(int'(rule_key.src_len));
        check.rule_proto = rule_key.proto;
        check.rule_proto_kind = rule_key.proto_exact ? SPEC_EXACT : SPEC_ANY;
        check.rule_dport = rule_key.dport;
        check.rule_dport_kind = rule_key.dport_kind;
        check.rule_sport = rule_key.sport;
        check.rule_sport_kind = rule_key.sport_kind;
        check.want_match = acl_match(rule_key, search, sport_pool, dport_pool);
        if (check.want_match != acl_stored_match(
                rule_stored(make_rule(rule_key, 0, 0)), search, sport_pool, dport_pool
            ))
          check.model_disagrees = 1;
      end
      add(name, check);
    endfunction

    // A set against an ACL_KEY
    function void add_identity(string name, acl_row_t row, bit [WAYS*2-1:0] err, acl_key_t key,
                               bit read, bit acl, int want = -1);
      check_t check;
      acl_stored_t stored;
      bit rule;
      check = '0;
      key = normalized(key);
      rule = model_rule(row, err, stored);
      check.do_identity = 1;
      check.bank_read = read;
      check.bank_acl = acl;
      check.family = key.family;
      check.addr = key.dst;
      check.len = key.dst_len;
      check.key = key_word(key, 1'b0);
      check.sport_hit = RANGE_CHECKERS'($urandom);
      check.dport_hit = RANGE_CHECKERS'($urandom);
      check.exact_enable = 1;
      check.exact_type = 3'(acl_shape(key));
      check.data = row_word(row);
      check.err = err;
      check.want_exact = read && acl && model_identity(rule, stored, key);
      check.model_disagrees = want >= 0 && check.want_exact != want[0];
      add(name, check);
    endfunction

    // Pack against acl_row, then unpack of what pack gives against the rule
    function void add_pack(string name, acl_rule_t rule);
      check_t check;
      acl_stored_t stored;
      acl_key_t key;
      int shape;
      check = '0;
      key = rule.key;
      shape = acl_shape(key);
      stored = rule_stored(rule);
      check.do_pack = 1;
      check.pack_family = key.family;
      check.pack_dst = key.dst;
      check.pack_dst_len = key.dst_len;
      check.pack_key = key_word(key, 1'($urandom));
      check.pack_prio = rule.acl_priority;
      check.pack_result = rule.acl_result;
      check.want_pack_type = 3'(shape);
      check.want_pack_data = row_word(rule_row(rule));
      if (shape != 0) begin
        check.do_unpack = 1;
        check.unpack_from_pack = 1;
        check.want_rule = 1;
        check.want_type = 3'(shape);
        check.want_family = key.family;
        check.want_dst = key.dst;
        check.want_dst_mask = stored_width_mask(shape, 0);
        check.want_src_mask = stored_width_mask(shape, 1);
        check.want_dst_len = key.dst_len;
        check.want_table = ACL_TABLE_FIELD'(key.table_id);
        check.want_key = key_word(key, 1'b0);
        check.want_prio = rule.acl_priority;
        check.want_result = rule.acl_result;
        check.model_disagrees = stored.dst != key.dst || stored.src != key.src;
      end
      add(name, check);
    endfunction

    // Unpack of any set against acl_row_state and acl_unpack
    function void add_unpack(string name, acl_row_t row, bit [WAYS*2-1:0] err);
      check_t check;
      acl_stored_t stored;
      acl_payload_t payload;
      acl_key_t key;
      int shape;
      check = '0;
      check.do_unpack = 1;
      check.unpack_data = row_word(row);
      check.unpack_err = err;
      check.want_rule = model_rule(row, err, stored);
      shape = int'(row[0][SLOT_TYPE_MSB:SLOT_TYPE_LSB]);
      for (int w = 0; w < WAYS; w++)
      payload[ACL_RULE_BITS-1-w*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
            row[w][SLOT_PAYLOAD_BITS-1:0];
      stored = acl_unpack(shape, payload);
      key = '0;
      key.table_id = ACL_ID_BITS'(stored.table_field);
      key.src = stored.src;
      key.src_len = stored.src_len;
      key.proto = stored.proto;
      key.dport = stored.dport;
      key.sport = stored.sport;
      key.dport_kind = stored.dport_kind;
      key.sport_kind = stored.sport_kind;
      check.want_key = key_word(key, 1'b0);
      check.want_key[ACLK_PKIND_LSB+:ACL_KIND_BITS] = stored.proto_kind;
      check.want_type = 3'(shape);
      check.want_family = shape != TYPE_ACL_V4;
      check.want_dst = stored.dst;
      check.want_dst_mask = stored_width_mask(shape, 0);
      check.want_src_mask = stored_width_mask(shape, 1);
      check.want_dst_len = stored.dst_len;
      check.want_table = stored.table_field;
      check.want_prio = stored.acl_priority;
      check.want_result = stored.acl_result;
      add(name, check);
    endfunction

    // Pack and unpack of every shape and of rules that no shape stores
    function void pack_rules();
      bit [WAYS*2-1:0] err;
      acl_row_t row;
      for (int r = 0; r < RULES; r++) begin
        for (int shape = 0; shape <= TYPE_ACL_V6_SRC; shape++)
        add_pack($sformatf("pack %0d shape %0d", r, shape), random_rule(shape));
        row = random_row(err);
        add_unpack($sformatf("unpack %0d", r), row, err);
      end
    endfunction

    // Identity against the rule itself and near keys
    function void identity_rules();
      acl_rule_t rule;
      acl_key_t key;
      acl_row_t row;
      int position;
      for (int r = 0; r < RULES; r++) begin
        rule = random_rule(random_shape());
        row  = rule_row(rule);
        add_identity($sformatf("identity %0d equal", r), row, '0, rule.key, 1, 1, 1);
        for (int v = 0; v < NEAR_KEYS; v++) begin
          key = rule.key;
          position = int'($urandom_range(ADDR_BITS - 1));
          case (v)
            0: key.family = ~key.family;
            1: key.table_id = key.table_id ^ ACL_ID_BITS'(1 << $urandom_range(ACL_ID_BITS - 1));
            2: key.dst_len = key.dst_len + 8'd1;
            3: key.dst_len = key.dst_len - 8'd1;
            4: key.src_len = key.src_len + 8'd1;
            5: key.src_len = key.src_len - 8'd1;
            6: begin
              if (key.dst_len > 0) position = int'($urandom_range(int'(key.dst_len) - 1));
              key.dst[ADDR_BITS-1-position] = ~key.dst[ADDR_BITS-1-position];
            end
            7: begin
              if (key.src_len > 0) position = int'($urandom_range(int'(key.src_len) - 1));
              key.src[ADDR_BITS-1-position] = ~key.src[ADDR_BITS-1-position];
            end
            8: key.proto_exact = ~key.proto_exact;
            9: key.proto = key.proto ^ 8'(1 << $urandom_range(7));
            10: key.sport_kind = 2'(random_kind());
            11: key.dport_kind = 2'(random_kind());
            12: key.sport = key.sport ^ 16'(1 << $urandom_range(CHECKER_BITS));
            default: key.dport = key.dport ^ 16'(1 << $urandom_range(CHECKER_BITS));
          endcase
          if (key.dst_len > family_bits(key.family)) key.dst_len = 8'(family_bits(key.family));
          if (key.src_len > family_bits(key.family)) key.src_len = 8'(family_bits(key.family));
          add_identity($sformatf("identity %0d near %0d", r, v), row, '0, key, 1, 1);
        end
      end
    endfunction

    // Random rules against inside, near and random searches
    function void search_rules();
      checker_pool_t sport_pool, dport_pool;
      acl_search_t search;
      acl_rule_t rule;
      acl_row_t row;
      for (int r = 0; r < RULES; r++) begin
        rule = random_rule(random_shape());
        row  = rule_row(rule);
        random_pools(sport_pool, dport_pool);
        for (int s = 0; s < SEARCHES; s++) begin
          case (s % SEARCH_KINDS)
            0: search = search_inside(rule.key, sport_pool, dport_pool);
            1: search = search_near(rule.key, sport_pool, dport_pool);
            default: search = search_random(rule.key);
          endcase
          add_search($sformatf("rule %0d search %0d", r, s), row, '0, search, sport_pool,
                     dport_pool, 1, 1, -1, 1, rule.key);
        end
      end
    endfunction

    // WRITE_SLOT contents of a set, one directed case each, starting from a
    // rule and a search that hits it
    function void written_sets();
      checker_pool_t sport_pool, dport_pool;
      acl_search_t search;
      acl_stored_t stored;
      acl_rule_t rule;
      acl_key_t key;
      acl_row_t row;
      bit [WAYS*2-1:0] err;
      bit [31:0] saved_checker;

      full_pools(sport_pool, dport_pool);

      // IPv4 rule with every spec other than any
      key = '0;
      key.family = FAMILY_V4;
      key.table_id = ACL_ID_BITS'(1);
      key.dst = random_addr();
      key.dst_len = 8'(V4_BITS - 2);
      key.src = random_addr();
      key.src_len = 8'(V4_BITS / 2);
      key.proto_exact = 1;
      key.proto = 8'd6;
      key.dport_kind = SPEC_RANGE;
      key.dport = 16'(RANGE_CHECKERS - 1);
      key.sport_kind = SPEC_EXACT;
      key.sport = 16'd1234;
      rule = make_rule(key, 100, 7);
      search = search_inside(rule.key, sport_pool, dport_pool);
      search.l4_valid = 1;
      add_search("plain rule", rule_row(rule), '0, search, sport_pool, dport_pool, 1, 1, 1);
      add_identity("plain rule", rule_row(rule), '0, rule.key, 1, 1, 1);

      // Types out of range on every way
      for (int shape = 0; shape < 8; shape++) begin
        if (shape >= TYPE_ACL_V4 && shape <= TYPE_ACL_V6_SRC) continue;
        row = rule_row(rule);
        for (int w = 0; w < WAYS; w++) row[w][SLOT_TYPE_MSB:SLOT_TYPE_LSB] = 3'(shape);
        add_search($sformatf("type %0d", shape), row, '0, search, sport_pool, dport_pool, 1, 1, 0);
        add_identity($sformatf("type %0d", shape), row, '0, rule.key, 1, 1, 0);
      end

      // Mixed types across ways
      row = rule_row(rule);
      row[WAYS-1][SLOT_TYPE_MSB:SLOT_TYPE_LSB] = TYPE_ACL_V6_SHORT;
      add_search("mixed types", row, '0, search, sport_pool, dport_pool, 1, 1, 0);
      add_identity("mixed types", row, '0, rule.key, 1, 1, 0);

      // An invalid way
      row = rule_row(rule);
      row[WAYS-1][SLOT_VALID_BIT] = 1'b0;
      add_search("invalid way", row, '0, search, sport_pool, dport_pool, 1, 1, 0);
      add_identity("invalid way", row, '0, rule.key, 1, 1, 0);

      // An uncorrectable way hides the rule, a corrected one does not
      err = '0;
      err[1:0] = ERR_UNC;
      add_search("uncorrectable way", rule_row(rule), err, search, sport_pool, dport_pool, 1, 1, 0);
      add_identity("uncorrectable way", rule_row(rule), err, rule.key, 1, 1, 0);
      err = '0;
      err[(WAYS-1)*2+:2] = ERR_CORR;
      add_search("corrected way", rule_row(rule), err, search, sport_pool, dport_pool, 1, 1, 1);
      add_identity("corrected way", rule_row(rule), err, rule.key, 1, 1, 1);

      // Bank not read, or not owned by an enabled ACL class
      add_search("bank not read", rule_row(rule), '0, search, sport_pool, dport_pool, 0, 1, 0);
      add_identity("bank not read", rule_row(rule), '0, rule.key, 0, 1, 0);
      add_search("not an ACL bank", rule_row(rule), '0, search, sport_pool, dport_pool, 1, 0, 0);
      add_identity("not an ACL bank", rule_row(rule), '0, rule.key, 1, 0, 0);

      // IPv4 lengths past the stored width compare V4_BITS bits
      stored = rule_stored(rule);
      stored.dst_len = 8'(V4_BITS + 1);
      stored.src_len = 8'hff;
      search.dst = (stored.dst & prefix_mask(V4_BITS)) | (random_addr() & ~prefix_mask(V4_BITS));
      search.src = (stored.src & prefix_mask(V4_BITS)) | (random_addr() & ~prefix_mask(V4_BITS));
      add_search("IPv4 lengths past the width", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 1);
      search.dst[ADDR_BITS-V4_BITS] = ~search.dst[ADDR_BITS-V4_BITS];
      add_search("IPv4 lengths past the width, last bit", stored_row(stored), '0, search,
                 sport_pool, dport_pool, 1, 1, 0);

      // IPv6 short shape with lengths past V6_BITS/2
      key = rule.key;
      key.family = FAMILY_V6;
      key.dst = random_addr() & prefix_mask(V6_HALF);
      key.dst_len = 8'(V6_HALF);
      key.src = random_addr() & prefix_mask(V6_HALF);
      key.src_len = 8'(V6_HALF);
      stored = rule_stored(make_rule(key, 5, 3));
      stored.dst_len = 8'(V6_BITS);
      stored.src_len = 8'(V6_HALF + 1);
      search = search_inside(key, sport_pool, dport_pool);
      search.l4_valid = 1;
      add_search("short lengths past the width", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 1);

      // Destination shape with a source length: the source matches any address
      key.dst = random_addr();
      key.dst_len = 8'(V6_BITS);
      key.src = '0;
      key.src_len = 0;
      stored = rule_stored(make_rule(key, 5, 3));
      stored.src_len = 8'(V6_BITS);
      search = search_inside(key, sport_pool, dport_pool);
      search.src = random_addr();
      search.l4_valid = 1;
      add_search("destination shape with a source length", stored_row(stored), '0, search,
                 sport_pool, dport_pool, 1, 1, 1);
      add_identity("destination shape with a source length", stored_row(stored), '0, stored_rule(
                   stored).key, 1, 1, 0);

      // Source shape with a destination length
      key.src = random_addr();
      key.src_len = 8'(V6_BITS - 1);
      key.dst = '0;
      key.dst_len = 0;
      stored = rule_stored(make_rule(key, 5, 3));
      stored.dst_len = 8'hff;
      search = search_inside(key, sport_pool, dport_pool);
      search.dst = random_addr();
      search.l4_valid = 1;
      add_search("source shape with a destination length", stored_row(stored), '0, search,
                 sport_pool, dport_pool, 1, 1, 1);

      // Unlisted kind codes
      search = search_inside(rule.key, sport_pool, dport_pool);
      search.l4_valid = 1;
      for (int kind = SPEC_EXACT + 1; kind < 4; kind++) begin
        stored = rule_stored(rule);
        stored.proto_kind = 2'(kind);
        add_search($sformatf("protocol kind %0d", kind), stored_row(stored), '0, search, sport_pool,
                   dport_pool, 1, 1, 0);
        add_identity($sformatf("protocol kind %0d", kind), stored_row(stored), '0, rule.key, 1, 1,
                     0);
      end
      stored = rule_stored(rule);
      stored.dport_kind = 2'd3;
      add_search("destination port kind 3", stored_row(stored), '0, search, sport_pool, dport_pool,
                 1, 1, 0);
      stored = rule_stored(rule);
      stored.sport_kind = 2'd3;
      add_search("source port kind 3", stored_row(stored), '0, search, sport_pool, dport_pool, 1, 1,
                 0);

      // Checker numbers of RANGE_CHECKERS or more, whose low bits name a
      // checker that holds the port
      stored = rule_stored(rule);
      stored.dport_kind = SPEC_RANGE;
      stored.dport = 16'(RANGE_CHECKERS);
      add_search("destination checker RANGE_CHECKERS", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 0);
      stored.dport = 16'hffff;
      add_search("destination checker 0xffff", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 0);
      stored = rule_stored(rule);
      stored.sport_kind = SPEC_RANGE;
      stored.sport = 16'(2 * RANGE_CHECKERS + 1);
      add_search("source checker past the pool", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 0);
      stored.sport = 16'd1;
      add_search("source checker 1", stored_row(stored), '0, search, sport_pool, dport_pool, 1, 1,
                 1);

      // Checker number RANGE_CHECKERS, whose low bits name checker 0, with
      // checker 0 holding the port for this case only
      saved_checker = sport_pool[0];
      sport_pool[0] = sport_pool[1];
      stored.sport = 16'(RANGE_CHECKERS);
      add_search("source checker RANGE_CHECKERS", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 0);
      sport_pool[0] = saved_checker;

      // A checker holding no port, and no ports against specs other than any
      dport_pool[RANGE_CHECKERS-1] = RANGE_RESET;
      add_search("checker at its reset value", rule_row(rule), '0, search, sport_pool, dport_pool,
                 1, 1, 0);
      dport_pool[RANGE_CHECKERS-1] = 32'hffff_0000;
      search.l4_valid = 0;
      add_search("no ports", rule_row(rule), '0, search, sport_pool, dport_pool, 1, 1, 0);
      key = rule.key;
      key.dport_kind = SPEC_ANY;
      key.sport_kind = SPEC_ANY;
      add_search("no ports, any port", rule_row(make_rule(key, 1, 1)), '0, search, sport_pool,
                 dport_pool, 1, 1, 1);

      // A table field with bits above ACL_ID_BITS, and fields that ACL_INSERT
      // would have cleared
      search.l4_valid = 1;
      stored = rule_stored(rule);
      stored.table_field[ACL_TABLE_FIELD-1] = 1'b1;
      add_search("table field top bit", stored_row(stored), '0, search, sport_pool, dport_pool, 1,
                 1, 0);
      add_identity("table field top bit", stored_row(stored), '0, rule.key, 1, 1, 0);
      stored = rule_stored(rule);
      stored.dst[ADDR_BITS-V4_BITS] = 1'b1;
      add_search("prefix bit past the length", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 1);
      add_identity("prefix bit past the length", stored_row(stored), '0, rule.key, 1, 1, 0);
      stored = rule_stored(rule);
      stored.src[ADDR_BITS-V4_BITS] = 1'b1;
      add_search("source bit past the length", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 1);
      add_identity("source bit past the length", stored_row(stored), '0, rule.key, 1, 1, 0);
      key = rule.key;
      key.proto_exact = 0;
      stored = rule_stored(make_rule(key, 1, 1));
      stored.proto = 8'd17;
      add_search("protocol value of kind any", stored_row(stored), '0, search, sport_pool,
                 dport_pool, 1, 1, 1);
      add_identity("protocol value of kind any", stored_row(stored), '0, key, 1, 1, 0);
      stored = rule_stored(rule);
      stored.acl_priority = ~stored.acl_priority;
      add_identity("another priority", stored_row(stored), '0, rule.key, 1, 1, 1);
    endfunction

    // Results of one check against the model

    function void compare(int index, string what, logic [ROW_DATA-1:0] seen,
                          logic [ROW_DATA-1:0] wanted);
      compares++;
      if (seen !== wanted) begin
        failures++;
        if (failures <= 40)
          $display(
              "FAIL: %s: %s is 0x%0h, the model gives 0x%0h", names[index], what, seen, wanted
          );
      end
    endfunction

    function void judge(int index, seen_t seen);
      check_t check;
      check = list[index];
      if (check.model_disagrees) begin
        failures++;
        $display("FAIL: %s: the model does not give the result the case is built for",
                 names[index]);
      end

      if (check.do_pack) begin
        compare(index, "pack type", ROW_DATA'(seen.pack_type), ROW_DATA'(check.want_pack_type));
        compare(index, "pack data", seen.pack_data, check.want_pack_data);
      end

      if (check.do_unpack) begin
        compare(index, "unpack rule", ROW_DATA'(seen.unpack_rule), ROW_DATA'(check.want_rule));
        compare(index, "unpack type", ROW_DATA'(seen.unpack_type), ROW_DATA'(check.want_type));
        compare(index, "unpack family", ROW_DATA'(seen.unpack_family),
                ROW_DATA'(check.want_family));
        compare(index, "unpack dst", ROW_DATA'(seen.unpack_dst), ROW_DATA'(check.want_dst));
        compare(index, "unpack dst mask", ROW_DATA'(seen.unpack_dst_mask),
                ROW_DATA'(check.want_dst_mask));
        compare(index, "unpack src mask", ROW_DATA'(seen.unpack_src_mask),
                ROW_DATA'(check.want_src_mask));
        compare(index, "unpack dst_len", ROW_DATA'(seen.unpack_dst_len),
                ROW_DATA'(check.want_dst_len));
        compare(index, "unpack table", ROW_DATA'(seen.unpack_table), ROW_DATA'(check.want_table));
        compare(index, "unpack key", ROW_DATA'(seen.unpack_key), ROW_DATA'(check.want_key));
        compare(index, "unpack priority", ROW_DATA'(seen.unpack_prio), ROW_DATA'(check.want_prio));
        compare(index, "unpack result", ROW_DATA'(seen.unpack_result),
                ROW_DATA'(check.want_result));
      end

      if (check.do_search) begin
        compare(index, "hit", ROW_DATA'(seen.cmp_hit), ROW_DATA'(check.want_hit));
        compare(index, "priority", ROW_DATA'(seen.cmp_prio), ROW_DATA'(check.want_prio));
        compare(index, "result", ROW_DATA'(seen.cmp_result), ROW_DATA'(check.want_result));
        compare(index, "identity of a search", ROW_DATA'(seen.cmp_exact), '0);
        if (check.want_hit) hits++;
        else misses++;
      end

      if (check.do_identity) begin
        compare(index, "identity", ROW_DATA'(seen.cmp_exact), ROW_DATA'(check.want_exact));
        if (check.want_exact) identities++;
      end

      if (check.do_match)
        compare(index, "standalone match", ROW_DATA'(seen.match_hit), ROW_DATA'(check.want_match));
    endfunction
  endclass

  // Unit inputs from the check being applied, and their outputs
  check_t current;
  wire seen_t seen;

  wire [ROW_DATA-1:0] unpack_data = current.unpack_from_pack ? seen.pack_data : current.unpack_data;

  wtn_acl_pack #(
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
  ) u_pack (
      .family   (current.pack_family),
      .dst      (current.pack_dst),
      .dst_len  (current.pack_dst_len),
      .acl_key  (current.pack_key),
      .prio     (current.pack_prio),
      .result   (current.pack_result),
      .rule_type(seen.pack_type),
      .data     (seen.pack_data)
  );

  wtn_acl_unpack #(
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
  ) u_unpack (
      .data          (unpack_data),
      .err           (current.unpack_err),
      .rule          (seen.unpack_rule),
      .rule_type     (seen.unpack_type),
      .family        (seen.unpack_family),
      .dst           (seen.unpack_dst),
      .dst_store_mask(seen.unpack_dst_mask),
      .src_store_mask(seen.unpack_src_mask),
      .dst_len       (seen.unpack_dst_len),
      .table_field   (seen.unpack_table),
      .acl_key       (seen.unpack_key),
      .prio          (seen.unpack_prio),
      .result        (seen.unpack_result)
  );

  wtn_cmp_acl #(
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
  ) u_cmp (
      .bank_read   (current.bank_read),
      .bank_acl    (current.bank_acl),
      .family      (current.family),
      .addr        (current.addr),
      .len         (current.len),
      .acl_key     (current.key),
      .sport_hit   (current.sport_hit),
      .dport_hit   (current.dport_hit),
      .exact_enable(current.exact_enable),
      .exact_type  (current.exact_type),
      .data        (current.data),
      .err         (current.err),
      .hit         (seen.cmp_hit),
      .prio        (seen.cmp_prio),
      .result      (seen.cmp_result),
      .exact       (seen.cmp_exact)
  );

  wtn_acl_match #(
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
  ) u_match (
      .search_family  (current.family),
      .search_key     (current.key),
      .search_dst     (current.addr),
      .sport_hit      (current.sport_hit),
      .dport_hit      (current.dport_hit),
      .rule_family    (current.rule_family),
      .rule_table     (current.rule_table),
      .rule_dst       (current.rule_dst),
      .rule_dst_care  (current.rule_dst_care),
      .rule_src       (current.rule_src),
      .rule_src_care  (current.rule_src_care),
      .rule_proto     (current.rule_proto),
      .rule_proto_kind(current.rule_proto_kind),
      .rule_dport     (current.rule_dport),
      .rule_dport_kind(current.rule_dport_kind),
      .rule_sport     (current.rule_sport),
      .rule_sport_kind(current.rule_sport_kind),
      .hit            (seen.match_hit)
  );

  rule_checks build;

  initial begin
    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || WAYS != wtn_tb_pkg::WAYS ||
        V4_BITS != wtn_tb_pkg::V4_BITS || V6_BITS != wtn_tb_pkg::V6_BITS ||
        NH_BITS != wtn_tb_pkg::NH_BITS || ACL_ID_BITS != wtn_tb_pkg::ACL_ID_BITS ||
        RANGE_CHECKERS != wtn_tb_pkg::RANGE_CHECKERS) begin
      $display("TEST FAILED: the parameters are not the model's size");
      $fatal(1);
    end

    build = new();
    build.written_sets();
    build.pack_rules();
    build.identity_rules();
    build.search_rules();
    foreach (build.list[i]) begin
      current = build.list[i];
      #1;
      build.judge(i, seen);
    end

    $display(
        "ACL rule checks %0d: %0d compares, %0d hits, %0d misses, %0d identities, %0d failures",
        build.list.size(), build.compares, build.hits, build.misses, build.identities,
        build.failures);
    if (build.failures == 0 && build.hits >= RULES && build.misses >= RULES &&
        build.identities >= RULES)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
