// Random rows against models of the route slot match, the rule compare and
// the exact and identity rules
module tb_wtn_cmp #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter ACL_ID_BITS = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH = 32,
    parameter EPOCHS       = 24,
    parameter VECTORS      = 250
);
  `include "wtn_defs.vh"

  import wtn_tb_pkg::addr_t;
  import wtn_tb_pkg::prefix_mask;
  import wtn_acl_pkg::*;

  localparam SLOTS = NUM_BANKS * WAYS;
  localparam RESET_TRIALS = 40;
  localparam WATCHDOG = EPOCHS * (VECTORS + 20) + RESET_TRIALS * 8 + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  logic [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  logic [NUM_BANKS*BO_BITS-1:0] bank_owner;
  logic s5_valid;
  logic s5_search;
  logic [MOP_BITS-1:0] s5_op;
  logic s5_family;
  logic [VRF_BITS-1:0] s5_vrf;
  logic [LEN_BITS-1:0] s5_len;
  logic [FAMILY_CLASSES*TAG_BITS-1:0] s5_class_tag;
  logic s5_hide_valid;
  logic [LEN_BITS-1:0] s5_hide_len;
  logic [NUM_BANKS*ROW_BITS-1:0] s5_rows;
  logic [NUM_BANKS-1:0] s5_read;
  logic [NUM_BANKS*SET_BITS-1:0] s5_sets;
  logic [ADDR_BITS-1:0] s5_addr;
  logic [ACL_KEY_BITS-1:0] s5_acl_key;
  logic [RANGE_CHECKERS-1:0] s5_sport_hit;
  logic [RANGE_CHECKERS-1:0] s5_dport_hit;
  wire [NUM_BANKS-1:0] s7_bank_hit;
  wire [NUM_BANKS*LEN_BITS-1:0] s7_bank_len;
  wire [NUM_BANKS*NH_BITS-1:0] s7_bank_nh;
  wire s7_error;
  wire [NUM_BANKS-1:0] s7_acl_bank_hit;
  wire [NUM_BANKS*PRIORITY_BITS-1:0] s7_acl_bank_prio;
  wire [NUM_BANKS*NH_BITS-1:0] s7_acl_bank_result;
  wire s7_acl_error;
  wire [NUM_BANKS-1:0] s7_rpt_valid;
  wire [SLOTS-1:0] s7_rpt_corr;
  wire [SLOTS-1:0] s7_rpt_unc;
  wire [NUM_BANKS*SET_BITS-1:0] s7_rpt_sets;
  wire [SLOTS*SYN_BITS-1:0] s7_rpt_syn;
  wire [7:0] s7_corr_count;
  wire [7:0] s7_unc_count;
  wire [MR_ROWS_BITS-1:0] s7_mrsp_rows;
  wire [NUM_BANKS-1:0] s7_mrsp_read;

  wtn_cmp #(
      .NUM_BANKS   (NUM_BANKS),
      .SET_BITS    (SET_BITS),
      .WAYS        (WAYS),
      .V4_BITS     (V4_BITS),
      .V6_BITS     (V6_BITS),
      .VRF_BITS    (VRF_BITS),
      .NH_BITS     (NH_BITS),
      .OVF_DEPTH   (OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH),
      .ACL_ID_BITS(ACL_ID_BITS),
      .RANGE_CHECKERS(RANGE_CHECKERS),
      .ACL_OVF_DEPTH(ACL_OVF_DEPTH)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .class_cfg    (class_cfg),
      .acl_class_cfg(acl_class_cfg),
      .bank_owner   (bank_owner),
      .s5_valid     (s5_valid),
      .s5_search    (s5_search),
      .s5_op        (s5_op),
      .s5_family    (s5_family),
      .s5_vrf       (s5_vrf),
      .s5_len       (s5_len),
      .s5_class_tag (s5_class_tag),
      .s5_hide_valid(s5_hide_valid),
      .s5_hide_len  (s5_hide_len),
      .s5_rows      (s5_rows),
      .s5_read      (s5_read),
      .s5_sets      (s5_sets),
      .s5_addr      (s5_addr),
      .s5_acl_key   (s5_acl_key),
      .s5_sport_hit (s5_sport_hit),
      .s5_dport_hit (s5_dport_hit),
      .s7_bank_hit  (s7_bank_hit),
      .s7_bank_len  (s7_bank_len),
      .s7_bank_nh   (s7_bank_nh),
      .s7_error     (s7_error),
      .s7_acl_bank_hit(s7_acl_bank_hit),
      .s7_acl_bank_prio(s7_acl_bank_prio),
      .s7_acl_bank_result(s7_acl_bank_result),
      .s7_acl_error (s7_acl_error),
      .s7_rpt_valid (s7_rpt_valid),
      .s7_rpt_corr  (s7_rpt_corr),
      .s7_rpt_unc   (s7_rpt_unc),
      .s7_rpt_sets  (s7_rpt_sets),
      .s7_rpt_syn   (s7_rpt_syn),
      .s7_corr_count(s7_corr_count),
      .s7_unc_count (s7_unc_count),
      .s7_mrsp_rows (s7_mrsp_rows),
      .s7_mrsp_read (s7_mrsp_read)
  );

  // Check bits for the stimulus come from the project encoder
  logic [ SLOT_DATA_BITS-1:0] enc_data [SLOTS];
  wire  [SLOT_CHECK_BITS-1:0] enc_check[SLOTS];

  genvar gslot;
  generate
    for (gslot = 0; gslot < SLOTS; gslot = gslot + 1) begin : g_enc
      wtn_secded_enc #(
          .NUM_BANKS   (NUM_BANKS),
          .SET_BITS    (SET_BITS),
          .WAYS        (WAYS),
          .V4_BITS     (V4_BITS),
          .V6_BITS     (V6_BITS),
          .VRF_BITS    (VRF_BITS),
          .NH_BITS     (NH_BITS),
          .OVF_DEPTH   (OVF_DEPTH),
          .REPAIR_DEPTH(REPAIR_DEPTH),
          .ACL_ID_BITS(ACL_ID_BITS),
          .RANGE_CHECKERS(RANGE_CHECKERS),
          .ACL_OVF_DEPTH(ACL_OVF_DEPTH),
          .DATA_BITS   (SLOT_DATA_BITS),
          .CHECK_BITS  (SLOT_CHECK_BITS)
      ) u_enc (
          .data (enc_data[gslot]),
          .check(enc_check[gslot])
      );
    end
  endgenerate

  // Expected outputs of one slot
  typedef struct {
    logic valid;
    logic search;
    logic [NUM_BANKS-1:0] hit;
    logic [LEN_BITS-1:0] len[NUM_BANKS];
    logic [NH_BITS-1:0] nh[NUM_BANKS];
    logic error;
    logic acl_error;
    logic [NUM_BANKS-1:0] acl_hit;
    logic [PRIORITY_BITS-1:0] acl_prio[NUM_BANKS];
    logic [NH_BITS-1:0] acl_result[NUM_BANKS];
    logic [NUM_BANKS-1:0] rpt_valid;
    logic [SLOTS-1:0] corr;
    logic [SLOTS-1:0] unc;
    logic [NUM_BANKS*SET_BITS-1:0] sets;
    int corr_count;
    int unc_count;
    logic [NUM_BANKS-1:0] read;
    logic [SLOT_DATA_BITS-1:0] data[SLOTS];
    logic [SLOT_CHECK_BITS-1:0] check[SLOTS];
    logic [1:0] err[SLOTS];
    logic [SYN_BITS-1:0] syn[SLOTS];
    logic exact[SLOTS];
  } expect_t;

  expect_t pending[$];
  int errors = 0;
  int checks = 0;
  int bank_hits = 0;
  int exact_hits = 0;
  int hidden_hits = 0;
  int syndrome_checks = 0;
  int cycles = 0;
  int route_off_matches = 0;
  int identity_flags = 0;
  int acl_hits = 0;
  int route_error_only = 0;
  int acl_error_only = 0;
  int reset_trials = 0;

  // Class configuration in the model
  int cls_enabled[NUM_CLASSES];
  int cls_min[NUM_CLASSES];
  int cls_max[NUM_CLASSES];
  int cls_p[NUM_CLASSES];
  int bank_owned[NUM_BANKS];
  int bank_class[NUM_BANKS];

  // ACL side of the configuration
  int acl_enabled[NUM_ACL_CLASSES];
  int acl_family[NUM_ACL_CLASSES];
  int bank_acl_flag[NUM_BANKS];
  int bank_acl[NUM_BANKS];
  int bank_acl_family[NUM_BANKS];
  int bank_variant[NUM_BANKS];

  // Row variants of an ACL bank, one per row and slot
  localparam int ROW_PLAIN = 0;
  localparam int ROW_LEN_PAST = 1;
  localparam int ROW_SIDE_OUT = 2;
  localparam int ROW_BEYOND = 3;
  localparam int ROW_ANY_VALUE = 4;
  localparam int ROW_PREFIX_MISS = 5;
  localparam int ROW_TABLE = 6;
  localparam int ROW_FAMILY = 7;
  localparam int ROW_PORT_MISS = 8;
  localparam int ROW_UNLISTED = 9;
  localparam int ROW_CHECKER_PAST = 10;
  localparam int ROW_MIXED_TYPES = 11;
  localparam int ROW_INVALID_WAY = 12;
  localparam int ROW_BAD_TYPE = 13;
  localparam int ROW_FREE = 14;
  localparam int ROW_JUNK = 15;
  localparam int ROW_ROUTE = 16;
  localparam int KEY_EQUAL = 17;
  localparam int KEY_TAIL = 18;
  localparam int KEY_NEAR = 19;
  localparam int KEY_NO_SHAPE = 20;
  localparam int VARIANTS = 21;

  // Stimulus and expected values of the rule compare. The model calls sit
  // in class methods, which Verilator keeps as functions instead of
  // inlining them into the test process.
  class acl_bench;
    acl_search_t search;
    acl_key_t key;
    checker_pool_t pools[2];
    bit [RANGE_CHECKERS-1:0] sport_hit;
    bit [RANGE_CHECKERS-1:0] dport_hit;

    int hits[VARIANTS];
    int misses[VARIANTS];
    int corr_hits[WAYS];
    int unc_ignored[WAYS];
    int family_gated;
    string names[VARIANTS] = '{
        "plain",
        "length past stored width",
        "side left out",
        "bits beyond length",
        "value of kind any",
        "prefix bit differs",
        "table differs",
        "other family",
        "port or protocol differs",
        "unlisted kind",
        "checker past the pool",
        "mixed types",
        "way invalid",
        "no rule type",
        "free",
        "random",
        "route entries",
        "identity equal",
        "identity equal, tail bits set",
        "identity nearly equal",
        "key with no shape"
    };

    function int pick(int n);
      if (n <= 1) return 0;
      return int'($urandom % n);
    endfunction

    function addr_t any_addr();
      return addr_t'({$urandom, $urandom, $urandom, $urandom});
    endfunction

    function addr_t addr_bit(int position);
      return addr_t'(1) << (ADDR_BITS - 1 - position);
    endfunction

    // Prefix bits each side of a shape stores
    function int stored_width(int shape, bit source);
      case (shape)
        TYPE_ACL_V4: return V4_BITS;
        TYPE_ACL_V6_SHORT: return V6_HALF;
        TYPE_ACL_V6_DST: return source ? 0 : V6_BITS;
        TYPE_ACL_V6_SRC: return source ? V6_BITS : 0;
        default: return 0;
      endcase
    endfunction

    function bit [15:0] search_port(int pool);
      return (pool == POOL_SPORT) ? search.sport : search.dport;
    endfunction

    // A checker of a pool that holds the search's port (want 1) or not
    function bit find_checker(int pool, bit want, output int number);
      int start = pick(RANGE_CHECKERS);
      for (int n = 0; n < RANGE_CHECKERS; n++) begin
        number = (start + n) % RANGE_CHECKERS;
        if (checker_hit(pools[pool][number], search_port(pool)) == want) return 1;
      end
      return 0;
    endfunction

    function void draw_search(bit family);
      search.family = family;
      search.table_id = ACL_ID_BITS'($urandom);
      search.dst = any_addr();
      search.src = any_addr();
      search.proto = 8'($urandom);
      search.sport = (pick(4) == 0) ? 16'(pick(4)) : 16'($urandom);
      search.dport = (pick(4) == 0) ? 16'hFFFF - 16'(pick(4)) : 16'($urandom);
      search.l4_valid = pick(8) != 0;
      for (int pool = 0; pool < 2; pool++) begin
        for (int n = 0; n < RANGE_CHECKERS; n++) begin
          int port = int'(search_port(pool));
          int low = port - pick(3);
          int high = port + pick(3);
          bit [15:0] lo = 16'($urandom);
          bit [15:0] hi = 16'($urandom);
          case (pick(6))
            0, 1, 2: begin
              lo = 16'((low < 0) ? 0 : low);
              hi = 16'((high > 65535) ? 65535 : high);
            end
            3: begin
              lo = 16'hFFFF;
              hi = 16'h0000;
            end
            4: begin
              lo = 16'((port + 1) & 16'hFFFF);
              hi = 16'(port);
            end
            default: ;
          endcase
          pools[pool][n] = {hi, lo};
        end
      end
      for (int n = 0; n < RANGE_CHECKERS; n++) begin
        sport_hit[n] = checker_hit(pools[POOL_SPORT][n], search.sport);
        dport_hit[n] = checker_hit(pools[POOL_DPORT][n], search.dport);
      end
    endfunction

    // A port spec that the search's port meets
    function void matching_port(int pool, output bit [1:0] kind, output bit [15:0] value);
      int number;
      kind = SPEC_ANY;
      value = '0;
      case (pick(3))
        1: begin
          kind  = SPEC_EXACT;
          value = search_port(pool);
        end
        2: begin
          if (find_checker(pool, 1, number)) begin
            kind  = SPEC_RANGE;
            value = 16'(number);
          end
        end
        default: ;
      endcase
    endfunction

    // A normalized rule that the search meets, apart from l4_valid
    function acl_stored_t base_rule(bit family);
      acl_stored_t stored = '0;
      int dst_width;
      int src_width;
      stored.shape = (family == FAMILY_V4) ? TYPE_ACL_V4 : 3'(TYPE_ACL_V6_SHORT + pick(3));
      dst_width = stored_width(stored.shape, 0);
      src_width = stored_width(stored.shape, 1);
      stored.table_field = ACL_TABLE_FIELD'(search.table_id);
      stored.dst_len = 8'(pick(dst_width + 1));
      stored.src_len = 8'(pick(src_width + 1));
      stored.dst = search.dst & prefix_mask(int'(stored.dst_len));
      stored.src = search.src & prefix_mask(int'(stored.src_len));
      if (pick(2) != 0) begin
        stored.proto_kind = SPEC_EXACT;
        stored.proto = search.proto;
      end
      matching_port(POOL_SPORT, stored.sport_kind, stored.sport);
      matching_port(POOL_DPORT, stored.dport_kind, stored.dport);
      stored.acl_priority = PRIORITY_BITS'($urandom);
      stored.acl_result = NH_BITS'($urandom);
      return stored;
    endfunction

    function acl_row_t search_row(output int variant);
      acl_stored_t stored;
      acl_row_t row;
      int roll = pick(24);
      bit source = pick(2);
      int width;
      int number;
      int way = pick(WAYS);
      variant = (roll >= 1 && roll <= 15) ? roll : (roll == 16) ? ROW_MIXED_TYPES + pick(5) :
          ROW_PLAIN;
      stored = base_rule((variant == ROW_FAMILY) ? !search.family : search.family);

      // Shapes with one side left out have only one side to work on
      if (stored.shape == TYPE_ACL_V6_DST) source = 0;
      if (stored.shape == TYPE_ACL_V6_SRC) source = 1;
      width = stored_width(stored.shape, source);

      case (variant)
        ROW_LEN_PAST: begin
          if (source) stored.src_len = 8'(width + 1 + pick(255 - width));
          else stored.dst_len = 8'(width + 1 + pick(255 - width));
          if (source) stored.src = search.src & prefix_mask(width);
          else stored.dst = search.dst & prefix_mask(width);
        end
        ROW_SIDE_OUT: begin
          if (search.family == FAMILY_V4) variant = ROW_PLAIN;
          else begin
            stored.shape = TYPE_ACL_V6_DST + 3'(pick(2));
            if (stored.shape == TYPE_ACL_V6_DST) begin
              stored.dst_len = 8'(pick(V6_BITS + 1));
              stored.dst = search.dst & prefix_mask(int'(stored.dst_len));
              stored.src_len = 8'(1 + pick(255));
              stored.src = ~search.src;
            end else begin
              stored.src_len = 8'(pick(V6_BITS + 1));
              stored.src = search.src & prefix_mask(int'(stored.src_len));
              stored.dst_len = 8'(1 + pick(255));
              stored.dst = ~search.dst;
            end
          end
        end
        ROW_BEYOND: begin
          int length = pick(width);
          addr_t beyond = any_addr() & ~prefix_mask(length) & prefix_mask(width);
          if (source) begin
            stored.src_len = 8'(length);
            stored.src = (search.src & prefix_mask(length)) | beyond;
          end else begin
            stored.dst_len = 8'(length);
            stored.dst = (search.dst & prefix_mask(length)) | beyond;
          end
        end
        ROW_ANY_VALUE: begin
          case (pick(3))
            0: begin
              stored.proto_kind = SPEC_ANY;
              stored.proto = 8'(1 + pick(255));
            end
            1: begin
              stored.sport_kind = SPEC_ANY;
              stored.sport = 16'(1 + pick(65535));
            end
            default: begin
              stored.dport_kind = SPEC_ANY;
              stored.dport = 16'(1 + pick(65535));
            end
          endcase
        end
        ROW_PREFIX_MISS: begin
          int length = 1 + pick(width);
          if (source) begin
            stored.src_len = 8'(length);
            stored.src = (search.src & prefix_mask(length)) ^ addr_bit(pick(length));
          end else begin
            stored.dst_len = 8'(length);
            stored.dst = (search.dst & prefix_mask(length)) ^ addr_bit(pick(length));
          end
        end
        ROW_TABLE: stored.table_field ^= ACL_TABLE_FIELD'(1) << pick(ACL_TABLE_FIELD);
        ROW_PORT_MISS: begin
          case (pick(3))
            0: begin
              stored.proto_kind = SPEC_EXACT;
              stored.proto = search.proto ^ (8'd1 << pick(8));
            end
            default: begin
              int pool = pick(2);
              bit [1:0] kind = SPEC_EXACT;
              bit [15:0] value = search_port(pool) ^ (16'd1 << pick(16));
              if (pick(2) != 0 && find_checker(pool, 0, number)) begin
                kind  = SPEC_RANGE;
                value = 16'(number);
              end
              if (pool == POOL_SPORT) begin
                stored.sport_kind = kind;
                stored.sport = value;
              end else begin
                stored.dport_kind = kind;
                stored.dport = value;
              end
            end
          endcase
        end
        ROW_UNLISTED: begin
          case (pick(3))
            0: begin
              stored.proto_kind = 2'd2 + 2'(pick(2));
              stored.proto = search.proto;
            end
            1: begin
              stored.sport_kind = 2'd3;
              stored.sport = search.sport;
            end
            default: begin
              stored.dport_kind = 2'd3;
              stored.dport = search.dport;
            end
          endcase
        end
        ROW_CHECKER_PAST: begin
          // Past the pool, but its low bits name a checker that holds the port
          int pool = pick(2);
          bit [15:0] value = 16'hFFFF;
          if (pick(4) != 0 && find_checker(pool, 1, number))
            value = 16'(number + RANGE_CHECKERS * (1 + pick(3)));
          if (pool == POOL_SPORT) begin
            stored.sport_kind = SPEC_RANGE;
            stored.sport = value;
          end else begin
            stored.dport_kind = SPEC_RANGE;
            stored.dport = value;
          end
        end
        default: ;
      endcase

      row = acl_stored_row(stored);

      case (variant)
        ROW_MIXED_TYPES: begin
          bit [2:0] other = 3'($urandom);
          if (other == stored.shape) other = other + 3'(1 + pick(7));
          if (WAYS == 1) variant = ROW_INVALID_WAY;
          row[way][SLOT_TYPE_MSB:SLOT_TYPE_LSB] = other;
        end
        ROW_INVALID_WAY: row[way][SLOT_VALID_BIT] = 1'b0;
        ROW_BAD_TYPE: begin
          bit [2:0] none = (pick(2) != 0) ? TYPE_EMPTY : 3'(TYPE_ACL_V6_SRC + 1 + pick(3));
          for (int w = 0; w < WAYS; w++) row[w][SLOT_TYPE_MSB:SLOT_TYPE_LSB] = none;
        end
        ROW_FREE: for (int w = 0; w < WAYS; w++) row[w] = '0;
        ROW_JUNK: for (int w = 0; w < WAYS; w++) row[w] = {$urandom, $urandom};
        default: ;
      endcase
      if (WAYS == 1 && variant == ROW_INVALID_WAY) row[0][SLOT_VALID_BIT] = 1'b0;
      return row;
    endfunction

    // ACL_KEY slots: a normalized rule
    function void draw_key();
      key = '0;
      key.family = pick(2);
      key.table_id = ACL_ID_BITS'($urandom);
      if (key.family == FAMILY_V4) begin
        key.dst_len = 8'(pick(V4_BITS + 1));
        key.src_len = 8'(pick(V4_BITS + 1));
      end else begin
        case (pick(8))
          4, 5: key.dst_len = 8'(pick(V6_BITS + 1));
          6: key.src_len = 8'(pick(V6_BITS + 1));
          7: begin
            key.dst_len = 8'(V6_HALF + 1 + pick(V6_BITS - V6_HALF));
            key.src_len = 8'(1 + pick(V6_BITS));
            if (pick(2) != 0) {key.dst_len, key.src_len} = {key.src_len, key.dst_len};
          end
          default: begin
            key.dst_len = 8'(pick(V6_HALF + 1));
            key.src_len = 8'(pick(V6_HALF + 1));
          end
        endcase
      end
      key.dst = any_addr();
      key.src = any_addr();
      key.proto_exact = pick(2);
      key.proto = 8'($urandom);
      key.sport_kind = 2'(pick(3));
      key.dport_kind = 2'(pick(3));
      key.sport = (key.sport_kind == SPEC_RANGE) ? 16'(pick(RANGE_CHECKERS)) : 16'($urandom);
      key.dport = (key.dport_kind == SPEC_RANGE) ? 16'(pick(RANGE_CHECKERS)) : 16'($urandom);
      key = acl_norm(key);
    endfunction

    function acl_row_t key_row(output int variant);
      acl_rule_t rule = acl_rule(key, int'($urandom), int'($urandom));
      acl_stored_t stored = acl_stored(rule);
      acl_payload_t payload;
      acl_row_t row;
      int roll = pick(12);
      variant = (roll < 4) ? KEY_EQUAL : (roll < 5) ? KEY_TAIL : (roll < 10) ? KEY_NEAR : -1;
      if (acl_shape(key) == 0 && variant != -1) begin
        variant = KEY_NO_SHAPE;
        stored.shape = 3'(TYPE_ACL_V6_SHORT + pick(3));
      end
      if (variant == KEY_NEAR) begin
        bit changed = 0;
        while (!changed) begin
          int dst_width = stored_width(stored.shape, 0);
          int src_width = stored_width(stored.shape, 1);
          changed = 1;
          case (pick(13))
            0: stored.table_field ^= ACL_TABLE_FIELD'(1) << pick(ACL_TABLE_FIELD);
            1: stored.dst_len ^= 8'd1 << pick(8);
            2: stored.src_len ^= 8'd1 << pick(8);
            3: stored.proto ^= 8'd1 << pick(8);
            4: stored.proto_kind ^= 2'(1 + pick(3));
            5: stored.dport_kind ^= 2'(1 + pick(3));
            6: stored.sport_kind ^= 2'(1 + pick(3));
            7: stored.dport ^= 16'd1 << pick(16);
            8: stored.sport ^= 16'd1 << pick(16);
            9: if (dst_width > 0) stored.dst ^= addr_bit(pick(dst_width)); else changed = 0;
            10: if (src_width > 0) stored.src ^= addr_bit(pick(src_width)); else changed = 0;
            11: stored.shape = 3'(TYPE_ACL_V4 + (int'(stored.shape) + pick(3)) % 4);
            default: begin
              // Priority and result are data, so this one stays equal
              stored.acl_priority ^= PRIORITY_BITS'(1) << pick(PRIORITY_BITS);
              stored.acl_result ^= NH_BITS'(1) << pick(NH_BITS);
            end
          endcase
        end
      end
      if (variant == -1) begin
        draw_search(key.family);
        row = search_row(variant);
        variant = -1;
        return row;
      end
      payload = acl_stored_payload(stored);
      if (variant == KEY_TAIL) begin
        int used = (stored.shape == TYPE_ACL_V4) ? ACL_V4_USED_BITS :
            (stored.shape == TYPE_ACL_V6_SHORT) ? ACL_V6S_USED_BITS : ACL_V6L_USED_BITS;
        for (int position = 0; position < ACL_RULE_BITS - used; position++)
          payload[position] = $urandom;
      end
      for (int w = 0; w < WAYS; w++)
        row[w] = {1'b1, stored.shape, payload[ACL_RULE_BITS-1-w*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS]};
      return row;
    endfunction

    // The slot's ACL key as wtn_slot_pipe carries it
    function bit [ACL_KEY_BITS-1:0] search_key();
      return {
        search.table_id,
        search.src,
        8'd0,
        search.proto,
        2'd0,
        2'd0,
        2'd0,
        search.dport,
        search.sport,
        search.l4_valid
      };
    endfunction

    function bit [ACL_KEY_BITS-1:0] rule_key();
      return {
        key.table_id,
        key.src,
        key.src_len,
        key.proto,
        key.proto_exact ? SPEC_EXACT : SPEC_ANY,
        key.dport_kind,
        key.sport_kind,
        key.dport,
        key.sport,
        1'b0
      };
    endfunction

    // A stored rule has the key's identity when it equals what ACL_INSERT
    // stores for the key in everything but priority and result
    function bit identity(acl_stored_t stored);
      acl_stored_t want;
      if (acl_shape(key) == 0) return 0;
      want = acl_stored(acl_rule(key, 0, 0));
      want.acl_priority = stored.acl_priority;
      want.acl_result = stored.acl_result;
      return stored == want;
    endfunction

    // Expected rule compare of one bank
    function void expect_bank(acl_row_t row, bit [WAYS-1:0] corrected, bit [WAYS-1:0] poisoned,
                              bit live, bit class_family, bit is_search, bit is_key,
                              int variant, output bit hit,
                              output bit [PRIORITY_BITS-1:0] acl_priority,
                              output bit [NH_BITS-1:0] acl_result, output bit exact);
      acl_stored_t stored;
      bit rule = acl_row_state(row, stored) == ROW_RULE;
      bit match = rule && acl_stored_match(stored, search, pools[POOL_SPORT], pools[POOL_DPORT]);
      hit = is_search && live && match && class_family == search.family && poisoned == '0;
      acl_priority = hit ? stored.acl_priority : '0;
      acl_result = hit ? stored.acl_result : '0;
      exact = is_key && live && rule && poisoned == '0 && identity(stored);

      if (is_search && live && match && class_family != search.family) family_gated++;
      if (is_search && live && match && class_family == search.family) begin
        for (int w = 0; w < WAYS; w++) begin
          if (poisoned[w]) unc_ignored[w]++;
          else if (corrected[w] && poisoned == '0) corr_hits[w]++;
        end
      end
      if (variant >= 0 && live && poisoned == '0) begin
        if (is_search && class_family == search.family) begin
          if (hit) hits[variant]++;
          else misses[variant]++;
        end
        if (is_key) begin
          if (exact) hits[variant]++;
          else misses[variant]++;
        end
      end
    endfunction

    function void report();
      for (int v = 0; v < VARIANTS; v++)
        $display("  %-32s matched %6d, missed %6d", names[v], hits[v], misses[v]);
      for (int w = 0; w < WAYS; w++)
        $display("  way %0d: hits with a corrected error %0d, rules ignored on poison %0d", w,
                 corr_hits[w], unc_ignored[w]);
      $display("  matching rules in banks of the other family %0d", family_gated);
    endfunction

    // Each variant must have been seen with the outcome that makes it a test
    function int shortfalls(int least);
      int count = 0;
      int must_hit[7] = '{ROW_PLAIN, ROW_LEN_PAST, ROW_SIDE_OUT, ROW_BEYOND, ROW_ANY_VALUE,
                          KEY_EQUAL, KEY_TAIL};
      int must_miss[12] = '{ROW_PREFIX_MISS, ROW_TABLE, ROW_FAMILY, ROW_PORT_MISS, ROW_UNLISTED,
                            ROW_CHECKER_PAST, ROW_MIXED_TYPES, ROW_INVALID_WAY, ROW_BAD_TYPE,
                            ROW_FREE, KEY_NEAR, KEY_NO_SHAPE};
      foreach (must_hit[i]) if (hits[must_hit[i]] < least) count++;
      foreach (must_miss[i]) if (misses[must_miss[i]] < least) count++;
      if (hits[KEY_NEAR] < least) count++;
      for (int w = 0; w < WAYS; w++) if (corr_hits[w] < least || unc_ignored[w] < least) count++;
      if (family_gated < least) count++;
      return count;
    endfunction
  endclass

  acl_bench bench = new();

  function automatic int kind_of_class(int cls);
    if (cls < 4) return KIND_V4;
    if (cls_max[cls] > V6_HALF) return KIND_V6L;
    return KIND_V6S;
  endfunction

  function automatic int kind_ways(int kind);
    if (kind == KIND_V4) return 1;
    if (kind == KIND_V6S) return 2;
    return 4;
  endfunction

  function automatic int kind_len_bits(int kind);
    if (kind == KIND_V4) return V4_LEN_BITS;
    if (kind == KIND_V6S) return V6S_LEN_BITS;
    return V6L_LEN_BITS;
  endfunction

  function automatic int kind_tag_bits(int kind);
    if (kind == KIND_V4) return V4_TAG_BITS;
    if (kind == KIND_V6S) return V6S_TAG_BITS;
    return V6L_TAG_BITS;
  endfunction

  function automatic int kind_max_len(int kind);
    if (kind == KIND_V4) return V4_BITS;
    if (kind == KIND_V6S) return V6_HALF;
    return V6_BITS;
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  task automatic random_config();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int width;
      cls_enabled[c] = ($urandom % 4) != 0;
      if (c < 4) begin
        width = V4_BITS;
        cls_min[c] = rand_range(1, width);
        cls_max[c] = rand_range(cls_min[c], width);
      end else if (WAYS >= 4 && ($urandom % 2)) begin
        cls_min[c] = rand_range(V6_HALF + 1, V6_BITS);
        cls_max[c] = rand_range(cls_min[c], V6_BITS);
        width = V6_BITS;
      end else begin
        cls_min[c] = rand_range(1, V6_HALF);
        cls_max[c] = rand_range(cls_min[c], V6_HALF);
        width = V6_HALF;
      end
      cls_p[c] = rand_range(SET_BITS, width);
      class_cfg[c*CC_BITS+:CC_BITS] = {
        cls_enabled[c] != 0, 8'(cls_p[c]), 8'(cls_max[c]), 8'(cls_min[c])
      };
    end
    for (int c = 0; c < NUM_ACL_CLASSES; c++) begin
      acl_enabled[c] = ($urandom % 4) != 0;
      acl_family[c] = $urandom % 2;
      // Ranges and flags are random, because the compare never looks at them
      acl_class_cfg[c*ACC_BITS+:ACC_BITS] = ACC_BITS'({$urandom, $urandom});
      acl_class_cfg[c*ACC_BITS+ACC_ENABLED_BIT] = acl_enabled[c] != 0;
      acl_class_cfg[c*ACC_BITS+ACC_FAMILY_BIT] = acl_family[c] != 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      int acl_class = $urandom % NUM_ACL_CLASSES;
      bit acl_owner = ($urandom % 3) == 0;
      bank_owned[b] = ($urandom % 8) != 0;
      bank_class[b] = $urandom % NUM_CLASSES;
      // A bank of ACL class c decodes as route class c if the flag is lost
      if (acl_owner) bank_class[b] = acl_class;
      bank_acl_flag[b] = acl_owner && bank_owned[b];
      bank_acl[b] = bank_acl_flag[b] && acl_enabled[acl_class];
      bank_acl_family[b] = acl_family[acl_class];
      bank_owner[b*BO_BITS+:BO_BITS] = {
        bank_owned[b] != 0,
        acl_owner ? 4'(ACL_OWNER_BASE + acl_class) : 4'(bank_class[b])
      };
    end
  endtask

  // Payload with fields packed from its top bit
  function automatic logic [255:0] pack_entry(int kind, int vrf, int len, logic [TAG_BITS-1:0] tag,
                                              int nh);
    logic [255:0] value;
    int payload_bits = kind_ways(kind) * SLOT_PAYLOAD_BITS;
    int used = VRF_BITS + kind_len_bits(kind) + kind_tag_bits(kind) + NH_BITS;
    value = 256'(vrf) & ((256'd1 << VRF_BITS) - 1);
    value = (value << kind_len_bits(kind)) | (256'(len) & ((256'd1 << kind_len_bits(kind)) - 1));
    value = (value << kind_tag_bits(kind)) | 256'(tag >> (TAG_BITS - kind_tag_bits(kind)));
    value = (value << NH_BITS) | (256'(nh) & ((256'd1 << NH_BITS) - 1));
    return value << (payload_bits - used);
  endfunction

  // Stimulus state of one slot
  logic [SLOT_DATA_BITS-1:0] clean[SLOTS];
  int flips[SLOTS];
  int flip_a[SLOTS];
  int flip_b[SLOTS];

  task automatic fill_entry(int bank, int first_way, int kind, int search_vrf,
                            logic [TAG_BITS-1:0] search_tag, int near_len);
    logic [255:0] payload;
    logic [TAG_BITS-1:0] tag = search_tag;
    int vrf = (($urandom % 4) != 0) ? search_vrf : int'($urandom);
    int len;
    int tag_bits = kind_tag_bits(kind);
    int ways = kind_ways(kind);
    int pick = $urandom % 10;
    if (pick < 7) len = rand_range(0, kind_max_len(kind));
    else if (pick < 9) len = near_len;
    else len = int'($urandom % (1 << kind_len_bits(kind)));
    // Mismatch at one random tag position, or a random tag
    if ($urandom % 2) tag[TAG_BITS-1-int'($urandom%tag_bits)] ^= 1'b1;
    if (($urandom % 10) == 0) tag = {TAG_BITS{1'b0}} | {$urandom, $urandom, $urandom, $urandom};
    payload = pack_entry(kind, vrf, len, tag, int'($urandom));
    for (int part = 0; part < ways; part++) begin
      logic [2:0] slot_type;
      if (kind == KIND_V4) slot_type = TYPE_V4;
      else if (kind == KIND_V6S) slot_type = TYPE_V6S_0 + 3'(part);
      else slot_type = TYPE_V6L_0 + 3'(part);
      // Broken entries: a wrong type or a cleared valid bit
      if (($urandom % 40) == 0) slot_type = 3'($urandom);
      clean[bank*WAYS+first_way+part] = {
        ($urandom % 40) != 0, slot_type, payload[(ways-1-part)*SLOT_PAYLOAD_BITS+:SLOT_PAYLOAD_BITS]
      };
    end
  endtask

  task automatic random_slot(output expect_t exp);
    logic [TAG_BITS-1:0] tag_slots[FAMILY_CLASSES];
    int near_len = rand_range(0, 2 * V4_BITS);
    int search_vrf = int'($urandom % VRFS);
    exp.valid = ($urandom % 8) != 0;
    exp.search = $urandom % 2;
    s5_valid = exp.valid;
    s5_search = exp.search;
    case ($urandom % 4)
      0, 1: s5_op = MOP_READ_KEY;
      2: s5_op = MOP_ACL_KEY;
      default: s5_op = MOP_READ_SETS;
    endcase
    if (exp.search) s5_op = MOP_BITS'($urandom);
    s5_family = $urandom % 2;
    s5_vrf = VRF_BITS'(search_vrf);
    s5_len = LEN_BITS'(near_len);
    for (int k = 0; k < FAMILY_CLASSES; k++) begin
      tag_slots[k] = {$urandom, $urandom, $urandom, $urandom};
      s5_class_tag[k*TAG_BITS+:TAG_BITS] = tag_slots[k];
    end
    s5_hide_valid = ($urandom % 4) == 0;
    s5_hide_len   = (($urandom % 2) != 0) ? LEN_BITS'(near_len) : LEN_BITS'($urandom);
    for (int b = 0; b < NUM_BANKS; b++) begin
      int kind = kind_of_class(bank_class[b]);
      s5_read[b] = ($urandom % 6) != 0;
      s5_sets[b*SET_BITS+:SET_BITS] = SET_BITS'($urandom);
      // Mostly the owning class's width, sometimes another
      if (($urandom % 8) == 0) kind = $urandom % ((WAYS >= 4) ? 3 : 2);
      for (int w = 0; w < WAYS; w++)
      clean[b*WAYS+w] = {$urandom, $urandom} & 64'h0FFF_FFFF_FFFF_FFFF;
      for (int w = 0; w + kind_ways(kind) <= WAYS; w += kind_ways(kind)) begin
        if (($urandom % 6) != 0)
          fill_entry(b, w, kind, search_vrf, tag_slots[bank_class[b]%4], near_len);
      end
    end
    // ACL key and rows; some rows of ACL banks keep their route entries
    bench.draw_search(s5_family);
    s5_addr = bench.search.dst;
    s5_acl_key = bench.search_key();
    s5_sport_hit = bench.sport_hit;
    s5_dport_hit = bench.dport_hit;
    if (!exp.search && s5_op == MOP_ACL_KEY) begin
      bench.draw_key();
      s5_family = bench.key.family;
      s5_len = bench.key.dst_len;
      s5_addr = bench.key.dst;
      s5_acl_key = bench.rule_key();
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      acl_row_t row;
      bank_variant[b] = -1;
      if (bank_acl_flag[b] && ($urandom % 5) == 0) bank_variant[b] = ROW_ROUTE;
      else if (bank_acl_flag[b]) begin
        if (!exp.search && s5_op == MOP_ACL_KEY) row = bench.key_row(bank_variant[b]);
        else row = bench.search_row(bank_variant[b]);
        for (int w = 0; w < WAYS; w++) clean[b*WAYS+w] = row[w];
      end
    end

    // Single and double flips
    for (int s = 0; s < SLOTS; s++) begin
      int pick = $urandom % 20;
      flips[s] = (pick == 0) ? 2 : (pick < 3) ? 1 : 0;
      flip_a[s] = $urandom % SLOT_BITS;
      flip_b[s] = (flip_a[s] + 1 + int'($urandom % (SLOT_BITS - 1))) % SLOT_BITS;
      enc_data[s] = clean[s];
    end
  endtask

  // Model of the match and exact rules
  function automatic void model(ref expect_t exp);
    for (int s = 0; s < SLOTS; s++) begin
      exp.exact[s] = 1'b0;
      exp.err[s]   = (flips[s] == 2) ? ERR_UNC : (flips[s] == 1) ? ERR_CORR : ERR_NONE;
    end
    exp.error = 1'b0;
    exp.acl_error = 1'b0;
    exp.corr_count = 0;
    exp.unc_count = 0;
    exp.read = exp.valid ? s5_read : '0;
    exp.sets = s5_sets;
    for (int b = 0; b < NUM_BANKS; b++) begin
      int cls = bank_class[b];
      int kind = kind_of_class(cls);
      int ways = kind_ways(kind);
      int tag_bits = kind_tag_bits(kind);
      int len_bits = kind_len_bits(kind);
      int base = (cls_min[cls] > cls_p[cls]) ? cls_min[cls] : cls_p[cls];
      logic [TAG_BITS-1:0] search_tag = s5_class_tag[(cls%4)*TAG_BITS+:TAG_BITS];
      bit live = exp.valid && s5_read[b] && bank_owned[b] && cls_enabled[cls] &&
          ((cls >= 4) == s5_family);
      bit route_off = bank_acl_flag[b] != 0;
      exp.hit[b] = 1'b0;
      exp.len[b] = '0;
      exp.nh[b] = '0;
      exp.rpt_valid[b] = 1'b0;
      for (int w = 0; w < WAYS; w++) begin
        int s = b * WAYS + w;
        bit was_read = exp.valid && s5_read[b];
        exp.corr[s] = was_read && flips[s] == 1;
        exp.unc[s]  = was_read && flips[s] == 2;
        if (exp.corr[s] || exp.unc[s]) begin
          if (route_off) exp.acl_error = 1'b1;
          else exp.error = 1'b1;
          exp.rpt_valid[b] = 1'b1;
        end
        exp.corr_count += int'(exp.corr[s]);
        exp.unc_count += int'(exp.unc[s]);
      end
      if (kind == KIND_V6L && WAYS < 4) live = 0;
      for (int w = 0; w + ways <= WAYS; w += ways) begin
        logic [255:0] payload = '0;
        bit ok = live;
        int vrf;
        int len;
        logic [255:0] tag;
        int nh;
        bit prefix_equal = 1;
        bit full_equal = 1;
        for (int part = 0; part < ways; part++) begin
          logic [63:0] word = clean[b*WAYS+w+part];
          int expected_type = (kind == KIND_V4) ? TYPE_V4 :
              (kind == KIND_V6S) ? TYPE_V6S_0 + part : TYPE_V6L_0 + part;
          if (!word[SLOT_VALID_BIT] || word[SLOT_TYPE_MSB:SLOT_TYPE_LSB] != expected_type ||
              flips[b*WAYS+w+part] == 2)
            ok = 0;
          payload = (payload << SLOT_PAYLOAD_BITS) | 256'(word[SLOT_PAYLOAD_BITS-1:0]);
        end
        payload = payload << (256 - ways * SLOT_PAYLOAD_BITS);
        vrf = int'(payload[255-:32] >> (32 - VRF_BITS));
        payload = payload << VRF_BITS;
        len = int'(payload[255-:32] >> (32 - len_bits));
        payload = payload << len_bits;
        tag = payload;
        payload = payload << tag_bits;
        nh = int'(payload[255-:32] >> (32 - NH_BITS));
        for (int i = 0; i < tag_bits; i++) begin
          bit same = tag[255-i] == search_tag[TAG_BITS-1-i];
          if (!same) full_equal = 0;
          if (!same && (i + SET_BITS < len || i + SET_BITS < base)) prefix_equal = 0;
        end
        // Entries in an ACL bank would match here; the bank must show none
        if (route_off) begin
          if (ok && vrf == int'(s5_vrf) && prefix_equal && exp.search) route_off_matches++;
          continue;
        end
        if (ok && vrf == int'(s5_vrf) && !exp.search && s5_op == MOP_READ_KEY &&
            len == int'(s5_len) && full_equal) begin
          exp.exact[b*WAYS+w] = 1'b1;
          exact_hits++;
        end
        if (ok && vrf == int'(s5_vrf) && prefix_equal) begin
          if (s5_hide_valid && len == int'(s5_hide_len)) hidden_hits++;
          else if (!exp.hit[b] || len > int'(exp.len[b])) begin
            exp.hit[b] = 1'b1;
            exp.len[b] = LEN_BITS'(len);
            exp.nh[b]  = NH_BITS'(nh);
          end
        end
      end
    end

    // Rule compare
    for (int b = 0; b < NUM_BANKS; b++) begin
      acl_row_t row;
      bit [WAYS-1:0] corrected;
      bit [WAYS-1:0] poisoned;
      bit hit;
      bit exact;
      bit [PRIORITY_BITS-1:0] acl_priority;
      bit [NH_BITS-1:0] acl_result;
      for (int w = 0; w < WAYS; w++) begin
        row[w] = clean[b*WAYS+w];
        corrected[w] = flips[b*WAYS+w] == 1;
        poisoned[w] = flips[b*WAYS+w] == 2;
      end
      bench.expect_bank(row, corrected, poisoned, exp.valid && s5_read[b] && bank_acl[b] != 0,
                        bank_acl_family[b] != 0, exp.search, !exp.search && s5_op == MOP_ACL_KEY,
                        bank_variant[b], hit, acl_priority, acl_result, exact);
      exp.acl_hit[b] = hit;
      exp.acl_prio[b] = acl_priority;
      exp.acl_result[b] = acl_result;
      if (exact) exp.exact[b*WAYS] = 1'b1;
      if (exact) identity_flags++;
    end
    if (exp.error && !exp.acl_error) route_error_only++;
    if (exp.acl_error && !exp.error) acl_error_only++;
  endfunction

  // Hamming code positions: data bit i at the i-th position from 3 that is
  // not a power of two, Hamming bit j at 2^j
  int code_position[SLOT_DATA_BITS+SYN_BITS];

  initial begin
    static int position = 2;
    for (int i = 0; i < SLOT_DATA_BITS; i++) begin
      do position++; while ((position & (position - 1)) == 0);
      code_position[i] = position;
    end
    for (int j = 0; j < SYN_BITS; j++) code_position[SLOT_DATA_BITS+j] = 1 << j;
  end

  // Syndrome of a received word: the XOR of the positions of its set data
  // and Hamming bits, the overall parity bit left out
  function automatic logic [SYN_BITS-1:0] word_syndrome(logic [SLOT_BITS-1:0] word);
    int syndrome = 0;
    for (int i = 0; i < SLOT_DATA_BITS + SYN_BITS; i++) if (word[i]) syndrome ^= code_position[i];
    return SYN_BITS'(syndrome);
  endfunction

  // Row with flips applied
  task automatic drive_rows(ref expect_t exp);
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_BITS-1:0] word = {enc_check[s], clean[s]};
      if (flips[s] >= 1) word[flip_a[s]] ^= 1'b1;
      if (flips[s] == 2) word[flip_b[s]] ^= 1'b1;
      s5_rows[s*SLOT_BITS+:SLOT_BITS] = word;
      exp.data[s] = (flips[s] == 2) ? word[SLOT_DATA_BITS-1:0] : clean[s];
      exp.check[s] = word[SLOT_BITS-1:SLOT_DATA_BITS];
      exp.syn[s] = word_syndrome(word);
    end
  endtask

  task automatic fail(string what, int bank, int got, int want);
    errors++;
    if (errors <= 20) $error("%s bank/slot %0d: got %0h, expected %0h", what, bank, got, want);
  endtask

  // A slot read with an error in every slot of every bank
  task automatic error_slot();
    expect_t unused;
    random_slot(unused);
    s5_valid = 1'b1;
    s5_read  = '1;
    for (int s = 0; s < SLOTS; s++) flips[s] = 1 + int'($urandom % 2);
    #1;
    drive_rows(unused);
  endtask

  // Nothing may leave stage 7 after a reset, whatever stage 6 held at its edge
  task automatic check_reset_quiet(string when);
    if (s7_rpt_valid !== '0) fail({"rpt_valid ", when}, 0, int'(s7_rpt_valid), 0);
    if (s7_corr_count !== 8'd0) fail({"corr count ", when}, 0, int'(s7_corr_count), 0);
    if (s7_unc_count !== 8'd0) fail({"unc count ", when}, 0, int'(s7_unc_count), 0);
    if (s7_error !== 1'b0) fail({"error ", when}, 0, int'(s7_error), 0);
    if (s7_acl_error !== 1'b0) fail({"acl error ", when}, 0, int'(s7_acl_error), 0);
    if (s7_bank_hit !== '0) fail({"bank hit ", when}, 0, int'(s7_bank_hit), 0);
    if (s7_acl_bank_hit !== '0) fail({"acl hit ", when}, 0, int'(s7_acl_bank_hit), 0);
    if (s7_mrsp_read !== '0) fail({"mrsp read ", when}, 0, int'(s7_mrsp_read), 0);
  endtask

  task automatic check_outputs(expect_t exp);
    checks++;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (s7_bank_hit[b] !== (exp.search ? exp.hit[b] : s7_bank_hit[b]))
        fail("bank hit", b, int'(s7_bank_hit[b]), int'(exp.hit[b]));
      if (exp.search && exp.hit[b]) begin
        bank_hits++;
        if (s7_bank_len[b*LEN_BITS+:LEN_BITS] !== exp.len[b])
          fail("bank len", b, int'(s7_bank_len[b*LEN_BITS+:LEN_BITS]), int'(exp.len[b]));
        if (s7_bank_nh[b*NH_BITS+:NH_BITS] !== exp.nh[b])
          fail("bank nh", b, int'(s7_bank_nh[b*NH_BITS+:NH_BITS]), int'(exp.nh[b]));
      end
    end
    if (s7_error !== exp.error) fail("error", 0, int'(s7_error), int'(exp.error));
    if (s7_acl_error !== exp.acl_error)
      fail("acl error", 0, int'(s7_acl_error), int'(exp.acl_error));
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (s7_acl_bank_hit[b] !== exp.acl_hit[b])
        fail("acl hit", b, int'(s7_acl_bank_hit[b]), int'(exp.acl_hit[b]));
      if (s7_acl_bank_prio[b*PRIORITY_BITS+:PRIORITY_BITS] !== exp.acl_prio[b])
        fail("acl priority", b, int'(s7_acl_bank_prio[b*PRIORITY_BITS+:PRIORITY_BITS]),
             int'(exp.acl_prio[b]));
      if (s7_acl_bank_result[b*NH_BITS+:NH_BITS] !== exp.acl_result[b])
        fail("acl result", b, int'(s7_acl_bank_result[b*NH_BITS+:NH_BITS]),
             int'(exp.acl_result[b]));
      if (exp.acl_hit[b]) acl_hits++;
    end
    if (s7_rpt_valid !== exp.rpt_valid)
      fail("rpt_valid", 0, int'(s7_rpt_valid), int'(exp.rpt_valid));
    if (s7_corr_count !== 8'(exp.corr_count))
      fail("corr count", 0, int'(s7_corr_count), exp.corr_count);
    if (s7_unc_count !== 8'(exp.unc_count)) fail("unc count", 0, int'(s7_unc_count), exp.unc_count);
    if (s7_mrsp_read !== exp.read) fail("mrsp read", 0, int'(s7_mrsp_read), int'(exp.read));
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (exp.rpt_valid[b]) begin
        if (s7_rpt_sets[b*SET_BITS+:SET_BITS] !== exp.sets[b*SET_BITS+:SET_BITS])
          fail("rpt set", b, int'(s7_rpt_sets[b*SET_BITS+:SET_BITS]),
               int'(exp.sets[b*SET_BITS+:SET_BITS]));
        for (int w = 0; w < WAYS; w++) begin
          int s = b * WAYS + w;
          if (s7_rpt_corr[s] !== exp.corr[s])
            fail("rpt corr", s, int'(s7_rpt_corr[s]), int'(exp.corr[s]));
          if (s7_rpt_unc[s] !== exp.unc[s])
            fail("rpt unc", s, int'(s7_rpt_unc[s]), int'(exp.unc[s]));
          if (exp.corr[s]) begin
            syndrome_checks++;
            if (s7_rpt_syn[s*SYN_BITS+:SYN_BITS] !== exp.syn[s])
              fail("rpt syndrome", s, int'(s7_rpt_syn[s*SYN_BITS+:SYN_BITS]), int'(exp.syn[s]));
          end
        end
      end
    end
    if (exp.valid && !exp.search) begin
      for (int s = 0; s < SLOTS; s++) begin
        logic [MR_WAY_BITS-1:0] got = s7_mrsp_rows[s*MR_WAY_BITS+:MR_WAY_BITS];
        if (!exp.read[s/WAYS]) continue;
        if (got[MR_WAY_DATA_LSB+:SLOT_DATA_BITS] !== exp.data[s])
          fail("mrsp data", s, int'(got[31:0]), int'(exp.data[s][31:0]));
        if (got[MR_WAY_CHK_LSB+:SLOT_CHECK_BITS] !== exp.check[s])
          fail("mrsp check", s, int'(got[MR_WAY_CHK_LSB+:SLOT_CHECK_BITS]), int'(exp.check[s]));
        if (got[MR_WAY_ERR_LSB+:2] !== exp.err[s])
          fail("mrsp err", s, int'(got[MR_WAY_ERR_LSB+:2]), int'(exp.err[s]));
        if (got[MR_WAY_EXACT] !== exp.exact[s])
          fail("mrsp exact", s, int'(got[MR_WAY_EXACT]), int'(exp.exact[s]));
      end
    end
  endtask

  initial begin
    static int watchdog = 0;
    fork
      begin
        while (watchdog < WATCHDOG) begin
          @(posedge clk);
          watchdog++;
        end
        $fatal(1, "TEST FAILED: watchdog");
      end
    join_none

    if (NUM_BANKS != wtn_tb_pkg::NUM_BANKS || WAYS != wtn_tb_pkg::WAYS ||
        V6_BITS != wtn_tb_pkg::V6_BITS || NH_BITS != wtn_tb_pkg::NH_BITS ||
        ACL_ID_BITS != wtn_tb_pkg::ACL_ID_BITS || RANGE_CHECKERS != wtn_tb_pkg::RANGE_CHECKERS)
      $fatal(1, "TEST FAILED: the ACL model package was built for another size");

    s5_valid = 1'b0;
    random_config();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      // Configuration only changes with the pipeline empty
      @(negedge clk);
      s5_valid = 1'b0;
      random_config();
      repeat (3) @(negedge clk);
      pending.delete();
      for (int v = 0; v < VECTORS + 2; v++) begin
        expect_t exp;
        @(negedge clk);
        if (pending.size() == 2) check_outputs(pending.pop_front());
        random_slot(exp);
        if (v >= VECTORS) begin
          exp.valid = 1'b0;
          s5_valid  = 1'b0;
        end
        #1;
        drive_rows(exp);
        model(exp);
        pending.push_back(exp);
      end
    end

    // Resets of one edge with erroring reads in cycles 5 and 6
    for (int trial = 0; trial < RESET_TRIALS; trial++) begin
      @(negedge clk);
      error_slot();
      @(negedge clk);
      rst_n = 1'b0;
      error_slot();
      @(negedge clk);
      rst_n = 1'b1;
      s5_valid = 1'b0;
      check_reset_quiet("after the reset edge");
      @(negedge clk);
      check_reset_quiet("one cycle after reset");
      reset_trials++;
    end

    $display(
        "checks %0d, bank hits %0d, exact flags %0d, hidden matches %0d, syndromes %0d, errors %0d",
        checks, bank_hits, exact_hits, hidden_hits, syndrome_checks, errors);
    $display("one-edge resets %0d", reset_trials);
    $display("rule hits %0d, identity flags %0d, route matches kept out of ACL banks %0d", acl_hits,
             identity_flags, route_off_matches);
    $display("slots with only a route error %0d, with only an ACL error %0d", route_error_only,
             acl_error_only);
    bench.report();
    if (errors == 0 && bank_hits > 100 && exact_hits > 10 && syndrome_checks > 100 &&
        acl_hits > 200 && identity_flags > 50 && route_off_matches > 20 &&
        route_error_only > 20 && acl_error_only > 20 && reset_trials == RESET_TRIALS &&
        bench.shortfalls(10) == 0)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
