// Per-bank set address, per-class search tag and range checker hits
//
// Route banks work in four lanes, one per class of the slot's family. Cycle 1
// cuts each lane's index and compacted tag out of the address, and cycle 2
// folds the fixed tag with the VRF and skews it for every bank. A bank of an
// ACL class takes instead the set that cycle 1 hashes from the ACL material
// masked by its owner, and cycle 1 also checks both ports against every range
// checker. Slots that name their sets use them as given, and a move read
// recomputes a resident entry's rows in the other banks of its class from its
// bank, set and stored tag.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_key #(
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
    parameter ACL_OVF_DEPTH  = 32
) (
    clk,
    rst_n,
    s1_valid,
    s1_search,
    s1_op,
    s1_family,
    s1_vrf,
    s1_addr,
    s1_mask,
    s1_sets,
    s1_enabled,
    s1_acl_key,
    class_cfg,
    bank_owner,
    acl_class_cfg,
    range_cfg,
    s3_en,
    s3_we,
    s3_set,
    s3_class_tag,
    s3_sport_hit,
    s3_dport_hit
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = FAMILY_CLASSES;
  localparam LANE_BITS = 2;
  localparam SHIFT_BITS = LEN_BITS + 1;
  localparam [SHIFT_BITS-1:0] ADDR_WIDTH = ADDR_BITS[SHIFT_BITS-1:0];
  localparam [LEN_BITS-1:0] INDEX_WIDTH = SET_BITS[LEN_BITS-1:0];
  localparam [LEN_BITS-1:0] HALF_LEN = V6_HALF[LEN_BITS-1:0];
  localparam [ADDR_BITS-1:0] V4_ADDR_MASK = {{V4_BITS{1'b1}}, {(ADDR_BITS - V4_BITS) {1'b0}}};
  localparam POOL_BITS = RANGE_CHECKERS * RANGE_REG_BITS;

  // Owner fields that shape the ACL material, with the enabled bit standing
  // for "owned by an enabled ACL class"
  localparam [ACC_BITS-1:0] ACC_COPY_MASK =
      ({{(ACC_BITS - LEN_BITS) {1'b0}}, {LEN_BITS{1'b1}}} << ACC_DMIN_LSB) |
      ({{(ACC_BITS - LEN_BITS) {1'b0}}, {LEN_BITS{1'b1}}} << ACC_SMIN_LSB) |
      ({{(ACC_BITS - 1) {1'b0}}, 1'b1} << ACC_SPORT_BIT) |
      ({{(ACC_BITS - 1) {1'b0}}, 1'b1} << ACC_DPORT_BIT) |
      ({{(ACC_BITS - 1) {1'b0}}, 1'b1} << ACC_PROTO_BIT) |
      ({{(ACC_BITS - 1) {1'b0}}, 1'b1} << ACC_FAMILY_BIT);

  input clk;
  input rst_n;
  input s1_valid;
  input s1_search;
  input [MOP_BITS-1:0] s1_op;
  input s1_family;
  input [VRF_BITS-1:0] s1_vrf;
  input [ADDR_BITS-1:0] s1_addr;
  input [NUM_BANKS-1:0] s1_mask;
  input [NUM_BANKS*SET_BITS-1:0] s1_sets;
  input s1_enabled;
  input [ACL_KEY_BITS-1:0] s1_acl_key;
  input [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  input [2*POOL_BITS-1:0] range_cfg;
  output reg [NUM_BANKS-1:0] s3_en;
  output reg [NUM_BANKS-1:0] s3_we;
  output reg [NUM_BANKS*SET_BITS-1:0] s3_set;
  output reg [LANES*TAG_BITS-1:0] s3_class_tag;
  output reg [RANGE_CHECKERS-1:0] s3_sport_hit;
  output reg [RANGE_CHECKERS-1:0] s3_dport_hit;

  // Slot kind
  wire key_slot = s1_valid && ((s1_search && s1_enabled) || (!s1_search && s1_op == MOP_READ_KEY));
  wire op_slot = s1_valid && !s1_search;
  wire move_slot = op_slot && (s1_op == MOP_READ_MOVE);
  wire read_sets = op_slot && (s1_op == MOP_READ_SETS);
  wire write_row = op_slot && (s1_op == MOP_WRITE_ROW);
  wire init_row = op_slot && (s1_op == MOP_INIT_ROW);
  wire acl_search = s1_valid && s1_search && s1_enabled;
  wire acl_key_slot = op_slot && (s1_op == MOP_ACL_KEY);

  // IPv4 addresses only use their top V4_BITS bits
  wire [ADDR_BITS-1:0] address = s1_family ? s1_addr : (s1_addr & V4_ADDR_MASK);
  wire [ADDR_BITS-1:0] source_field = s1_acl_key[ACLK_SRC_LSB+:V6_BITS];
  wire [ADDR_BITS-1:0] source = s1_family ? source_field : (source_field & V4_ADDR_MASK);

  // ACL material
  wire [ACL_MAT_BITS-1:0] material;

  assign material[ACLM_TABLE_LSB+:ACL_ID_BITS] = s1_acl_key[ACLK_TABLE_LSB+:ACL_ID_BITS];
  assign material[ACLM_DST_LSB+:V6_BITS] = address;
  assign material[ACLM_SRC_LSB+:V6_BITS] = source;
  assign material[ACLM_PROTO_LSB+:ACL_PROTO_BITS] = s1_acl_key[ACLK_PROTO_LSB+:ACL_PROTO_BITS];
  assign material[ACLM_DPORT_LSB+:ACL_PORT_BITS] = s1_acl_key[ACLK_DPORT_LSB+:ACL_PORT_BITS];
  assign material[ACLM_SPORT_LSB+:ACL_PORT_BITS] = s1_acl_key[ACLK_SPORT_LSB+:ACL_PORT_BITS];

  /* verilator lint_off UNUSEDSIGNAL */
  // Lengths, kinds and l4_valid only matter to the compares
  wire unused_acl_key = ^{
    s1_acl_key[ACLK_L4_BIT],
    s1_acl_key[ACLK_SKIND_LSB+:3*ACL_KIND_BITS],
    s1_acl_key[ACLK_SLEN_LSB+:LEN_BITS]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Range checkers, source pool first
  wire [RANGE_CHECKERS-1:0] sport_hit;
  wire [RANGE_CHECKERS-1:0] dport_hit;
  reg [RANGE_CHECKERS-1:0] s2_sport_hit;
  reg [RANGE_CHECKERS-1:0] s2_dport_hit;

  wtn_acl_range #(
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
  ) u_sport_range (
      .port     (s1_acl_key[ACLK_SPORT_LSB+:ACL_PORT_BITS]),
      .range_cfg(range_cfg[0+:POOL_BITS]),
      .hit      (sport_hit)
  );

  wtn_acl_range #(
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
  ) u_dport_range (
      .port     (s1_acl_key[ACLK_DPORT_LSB+:ACL_PORT_BITS]),
      .range_cfg(range_cfg[POOL_BITS+:POOL_BITS]),
      .hit      (dport_hit)
  );

  always @(posedge clk) begin
    s2_sport_hit <= sport_hit;
    s2_dport_hit <= dport_hit;
    s3_sport_hit <= s2_sport_hit;
    s3_dport_hit <= s2_dport_hit;
  end

  // Cycle 1, per lane
  reg [LANES*SET_BITS-1:0] s2_index;
  reg [LANES*TAG_BITS-1:0] s2_tag;
  reg [LANES*LEN_BITS-1:0] s2_fixed_bits;
  reg [LANES*2-1:0] s2_kind;
  reg [VRF_BITS-1:0] s2_vrf;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_cut
      wire [    CC_BITS-1:0] cfg =
          s1_family ? class_cfg[(LANES+lane)*CC_BITS+:CC_BITS] : class_cfg[lane*CC_BITS+:CC_BITS];
      wire [LEN_BITS-1:0] min_len = cfg[CC_MIN_LSB+:LEN_BITS];
      wire [LEN_BITS-1:0] max_len = cfg[CC_MAX_LSB+:LEN_BITS];
      wire [LEN_BITS-1:0] index_end = cfg[CC_P_LSB+:LEN_BITS];
      wire [LEN_BITS-1:0] base_len = (min_len > index_end) ? min_len : index_end;

      // Bits below the index field, counted from the address LSB. A P beyond
      // the address wraps to a shift past ADDR_BITS and selects nothing.
      wire [SHIFT_BITS-1:0] low_bits = ADDR_WIDTH - {1'b0, index_end};
      wire [ADDR_BITS-1:0] low_mask = ~({ADDR_BITS{1'b1}} << low_bits);
      wire [ADDR_BITS-1:0] index_window = address >> low_bits;
      wire [ADDR_BITS-1:0] joined = ((address >> SET_BITS) & ~low_mask) | (address & low_mask);

      // A move read brings the victim's stored tag instead of an address
      always @(posedge clk) begin
        s2_index[lane*SET_BITS+:SET_BITS] <= index_window[SET_BITS-1:0];
        s2_tag[lane*TAG_BITS+:TAG_BITS] <=
            move_slot ? s1_addr[ADDR_BITS-1-:TAG_BITS] : joined[TAG_BITS-1:0];
        s2_fixed_bits[lane*LEN_BITS+:LEN_BITS] <=
            (base_len > INDEX_WIDTH) ? base_len - INDEX_WIDTH : {LEN_BITS{1'b0}};
        if (!s1_family) begin
          s2_kind[lane*2+:2] <= KIND_V4;
        end else if (max_len <= HALF_LEN) begin
          s2_kind[lane*2+:2] <= KIND_V6S;
        end else begin
          s2_kind[lane*2+:2] <= KIND_V6L;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // Only the index and tag parts of the shifted words are kept, and the
      // class valid bit is applied per bank
      wire unused_cut = ^{
        index_window[ADDR_BITS-1:SET_BITS], joined[ADDR_BITS-1:TAG_BITS], cfg[CC_VALID_BIT]
      };
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  always @(posedge clk) begin
    s2_vrf <= s1_vrf;
  end

  // Class of the victim bank named by a move read
  reg [CLASS_BITS-1:0] move_class;
  integer owner_bank;

  always @* begin
    move_class = {CLASS_BITS{1'b0}};
    for (owner_bank = 0; owner_bank < NUM_BANKS; owner_bank = owner_bank + 1) begin
      if (s1_mask[owner_bank]) begin
        move_class = move_class | bank_owner[owner_bank*BO_BITS+:CLASS_BITS];
      end
    end
  end

  // Cycle 1, per bank
  reg [NUM_BANKS-1:0] s2_en;
  reg [NUM_BANKS-1:0] s2_we;
  reg [NUM_BANKS-1:0] s2_key;
  reg [NUM_BANKS-1:0] s2_move;
  reg [NUM_BANKS-1:0] s2_victim;
  reg [NUM_BANKS*LANE_BITS-1:0] s2_lane;
  reg [NUM_BANKS*SET_BITS-1:0] s2_given_set;
  reg [NUM_BANKS-1:0] s2_acl;
  reg [NUM_BANKS*SET_BITS-1:0] s2_acl_set;

  // ACL class registers only change while the engine is disabled and idle, so
  // the copy's extra cycle is never seen by a slot
  reg [NUM_BANKS*ACC_BITS-1:0] acl_owner_reg;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank_select
      wire [BO_BITS-1:0] owner = bank_owner[bank*BO_BITS+:BO_BITS];
      wire [CC_BITS-1:0] cfg = class_cfg[owner[CLASS_BITS-1:0]*CC_BITS+:CC_BITS];
      wire owned = owner[BO_BITS-1] && !owner[BO_ACL_BIT] && cfg[CC_VALID_BIT] &&
          (owner[CLASS_BITS-1] == s1_family);
      wire key_bank = key_slot && owned;
      wire move_bank = move_slot && owned && (owner[CLASS_BITS-1:0] == move_class);
      wire given_bank = (read_sets || write_row) && s1_mask[bank];

      // Owner copy
      wire [ACC_BITS-1:0] owner_acl = acl_class_cfg[owner[1:0]*ACC_BITS+:ACC_BITS];
      wire owner_enabled = owner[BO_BITS-1] && owner[BO_ACL_BIT] && !owner[BO_ACL_BIT-1] &&
          owner_acl[ACC_ENABLED_BIT];

      always @(posedge clk) begin
        acl_owner_reg[bank*ACC_BITS+:ACC_BITS] <= (owner_acl & ACC_COPY_MASK) |
            ({{(ACC_BITS - 1) {1'b0}}, owner_enabled} << ACC_ENABLED_BIT);
      end

      // ACL set
      wire [ACC_BITS-1:0] acl_class = acl_owner_reg[bank*ACC_BITS+:ACC_BITS];
      wire acl_bank = (acl_search && acl_class[ACC_ENABLED_BIT] &&
          (acl_class[ACC_FAMILY_BIT] == s1_family)) || (acl_key_slot && s1_mask[bank]);
      wire [ACL_MAT_BITS-1:0] acl_material;
      wire [SET_BITS-1:0] acl_hash;

      wtn_acl_mask #(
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
      ) u_acl_mask (
          .material (material),
          .acl_class(acl_class),
          .masked   (acl_material)
      );

      wtn_acl_hash #(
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
          .BANK          (bank)
      ) u_acl_hash (
          .material(acl_material),
          .hash    (acl_hash)
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          s2_en[bank] <= 1'b0;
          s2_we[bank] <= 1'b0;
        end else begin
          s2_en[bank] <= key_bank || move_bank || given_bank || init_row || acl_bank;
          s2_we[bank] <= (write_row && s1_mask[bank]) || init_row;
        end
      end

      always @(posedge clk) begin
        s2_key[bank] <= key_bank;
        s2_move[bank] <= move_bank;
        s2_victim[bank] <= move_slot && s1_mask[bank];
        s2_acl[bank] <= acl_bank;
        s2_acl_set[bank*SET_BITS+:SET_BITS] <= acl_hash;
        s2_lane[bank*LANE_BITS+:LANE_BITS] <= owner[LANE_BITS-1:0];
        s2_given_set[bank*SET_BITS+:SET_BITS] <=
            init_row ? s1_sets[0+:SET_BITS] : s1_sets[bank*SET_BITS+:SET_BITS];
      end
    end
  endgenerate

  // Cycle 2, fold per lane, at every entry's tag width
  wire [LANES*SET_BITS-1:0] fold;

  genvar width_index;
  genvar column;
  genvar chunk;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_fold
      wire [  LEN_BITS-1:0] fixed_bits = s2_fixed_bits[lane*LEN_BITS+:LEN_BITS];
      wire [  TAG_BITS-1:0] fixed_mask = ~({TAG_BITS{1'b1}} >> fixed_bits);
      wire [  TAG_BITS-1:0] fixed_tag = s2_tag[lane*TAG_BITS+:TAG_BITS] & fixed_mask;
      wire [3*SET_BITS-1:0] width_folds;

      for (width_index = 0; width_index < 3; width_index = width_index + 1) begin : g_width
        localparam KEY_TAG_BITS = (width_index == 0) ? V4_TAG_BITS :
                                  (width_index == 1) ? V6S_TAG_BITS : V6L_TAG_BITS;
        localparam KEY_BITS = VRF_BITS + KEY_TAG_BITS;
        localparam CHUNKS = (KEY_BITS + SET_BITS - 1) / SET_BITS;

        wire [KEY_BITS-1:0] key = {s2_vrf, fixed_tag[TAG_BITS-1-:KEY_TAG_BITS]};

        for (column = 0; column < SET_BITS; column = column + 1) begin : g_column
          wire [CHUNKS-1:0] bits;
          for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin : g_chunk
            if (chunk * SET_BITS + column < KEY_BITS) begin : g_key
              assign bits[chunk] = key[chunk*SET_BITS+column];
            end else begin : g_pad
              assign bits[chunk] = 1'b0;
            end
          end
          assign width_folds[width_index*SET_BITS+column] = ^bits;
        end
      end

      reg [SET_BITS-1:0] kind_fold;
      always @(*) begin
        case (s2_kind[lane*2+:2])
          KIND_V4:  kind_fold = width_folds[0+:SET_BITS];
          KIND_V6S: kind_fold = width_folds[SET_BITS+:SET_BITS];
          default:  kind_fold = width_folds[2*SET_BITS+:SET_BITS];
        endcase
      end
      assign fold[lane*SET_BITS+:SET_BITS] = kind_fold;
    end
  endgenerate

  // Cycle 2, per bank. A move read recovers the victim's index from its own
  // bank's hash and set, then skews it for every other bank.
  wire [NUM_BANKS*SET_BITS-1:0] bank_hash;
  reg [SET_BITS-1:0] move_index;
  integer victim_bank;

  always @* begin
    move_index = {SET_BITS{1'b0}};
    for (victim_bank = 0; victim_bank < NUM_BANKS; victim_bank = victim_bank + 1) begin
      if (s2_victim[victim_bank]) begin
        move_index = move_index | (bank_hash[victim_bank*SET_BITS+:SET_BITS] ^
            s2_given_set[victim_bank*SET_BITS+:SET_BITS]);
      end
    end
  end

  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank_set
      wire [LANE_BITS-1:0] lane_select = s2_lane[bank*LANE_BITS+:LANE_BITS];
      wire [ SET_BITS-1:0] lane_fold = fold[lane_select*SET_BITS+:SET_BITS];
      wire [ SET_BITS-1:0] lane_index = s2_index[lane_select*SET_BITS+:SET_BITS];
      wire [ SET_BITS-1:0] hash;

      wtn_skew #(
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
          .BANK          (bank)
      ) u_skew (
          .fold(lane_fold),
          .hash(hash)
      );
      assign bank_hash[bank*SET_BITS+:SET_BITS] = hash;

      always @(posedge clk) begin
        if (!rst_n) begin
          s3_en[bank] <= 1'b0;
          s3_we[bank] <= 1'b0;
        end else begin
          s3_en[bank] <= s2_en[bank];
          s3_we[bank] <= s2_we[bank];
        end
      end

      always @(posedge clk) begin
        if (s2_key[bank]) begin
          s3_set[bank*SET_BITS+:SET_BITS] <= lane_index ^ hash;
        end else if (s2_move[bank]) begin
          s3_set[bank*SET_BITS+:SET_BITS] <= move_index ^ hash;
        end else if (s2_acl[bank]) begin
          s3_set[bank*SET_BITS+:SET_BITS] <= s2_acl_set[bank*SET_BITS+:SET_BITS];
        end else begin
          s3_set[bank*SET_BITS+:SET_BITS] <= s2_given_set[bank*SET_BITS+:SET_BITS];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    s3_class_tag <= s2_tag;
  end

endmodule
