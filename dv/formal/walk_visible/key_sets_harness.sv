// wtn_key gives the candidate rows of the specification for key and move reads
module key_sets_harness #(
    parameter NUM_BANKS    = 2,
    parameter SET_BITS     = 3,
    parameter WAYS         = 2,
    parameter V4_BITS      = 8,
    parameter V6_BITS      = 8,
    parameter VRF_BITS     = 2,
    parameter NH_BITS      = 4,
    parameter OVF_DEPTH    = 4,
    parameter REPAIR_DEPTH = 2,
    parameter ACL_ID_BITS = 2,
    parameter RANGE_CHECKERS = 2,
    parameter ACL_OVF_DEPTH = 4
) (
    clk,
    choice,
    s1_valid,
    s1_move,
    s1_family,
    s1_vrf,
    s1_addr,
    s1_mask,
    s1_sets,
    s1_acl_key,
    acl_class_cfg,
    range_cfg
);

  `include "wtn_defs.vh"

  localparam SETS_BITS = NUM_BANKS * SET_BITS;
  localparam [LEN_BITS-1:0] SET_LEN = SET_BITS;
  localparam [LEN_BITS-1:0] V4_LEN = V4_BITS;
  localparam [LEN_BITS-1:0] V6_HALF_LEN = V6_HALF;
  localparam [CLASS_BITS-1:0] V6_CLASS = FAMILY_CLASSES;
  localparam [TAG_BITS-1:0] V4_TAG_MASK = {V4_TAG_BITS{1'b1}} << (TAG_BITS - V4_TAG_BITS);
  localparam [TAG_BITS-1:0] V6S_TAG_MASK = {V6S_TAG_BITS{1'b1}} << (TAG_BITS - V6S_TAG_BITS);
  localparam CHOICE_BITS = 1 + 3 * LEN_BITS;

  input clk;
  input [CHOICE_BITS-1:0] choice;
  input s1_valid;
  input s1_move;
  input s1_family;
  input [VRF_BITS-1:0] s1_vrf;
  input [ADDR_BITS-1:0] s1_addr;
  input [NUM_BANKS-1:0] s1_mask;
  input [SETS_BITS-1:0] s1_sets;
  // The ACL side is left free: no bank is owned by an ACL class and no slot
  // is a search or an ACL_KEY, so none of it may reach the route sets
  input [ACL_KEY_BITS-1:0] s1_acl_key;
  input [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  input [2*RANGE_CHECKERS*RANGE_REG_BITS-1:0] range_cfg;

  reg init = 1'b1;
  reg [1:0] started = 2'd0;
  wire rst_n = !init;

  always @(posedge clk) begin
    init <= 1'b0;
    if (!init && started != 2'd3) started <= started + 2'd1;
  end

  // Free class: the first cycle's choice, then held
  reg  [CHOICE_BITS-1:0] choice_reg;
  wire [CHOICE_BITS-1:0] chosen = init ? choice : choice_reg;

  always @(posedge clk) begin
    choice_reg <= chosen;
  end

  wire family;
  wire [LEN_BITS-1:0] min_len;
  wire [LEN_BITS-1:0] max_len;
  wire [LEN_BITS-1:0] index_end;
  assign {family, min_len, max_len, index_end} = chosen;

  wire [CLASS_BITS-1:0] class_id = family ? V6_CLASS : {CLASS_BITS{1'b0}};
  wire [LEN_BITS-1:0] base_len = (min_len > index_end) ? min_len : index_end;
  wire [LEN_BITS-1:0] fixed_bits = base_len - SET_LEN;
  wire [LEN_BITS-1:0] width_len = family ? V6_HALF_LEN : V4_LEN;
  wire wide = family;

  always @* begin
    assume (min_len != {LEN_BITS{1'b0}});
    assume (min_len <= max_len);
    assume (max_len <= width_len);
    assume (index_end >= SET_LEN);
    assume (index_end <= width_len);
  end

  wire [CC_BITS-1:0] class_word = {1'b1, index_end, max_len, min_len};
  wire [NUM_CLASSES*CC_BITS-1:0] class_cfg = {{((NUM_CLASSES - 1) * CC_BITS) {1'b0}}, class_word}
      << (class_id * CC_BITS);
  wire [NUM_BANKS*BO_BITS-1:0] bank_owner = {NUM_BANKS{1'b1, 1'b0, class_id}};

  `include "walk_visible_skew.vh"

  // Requests of the class's family; a move names one bank and the stored tag
  always @* begin
    assume (s1_family == family);
    if (s1_move) assume ((s1_mask != {NUM_BANKS{1'b0}}) && ((s1_mask & (s1_mask - 1'b1)) == 0));
  end

  wire [MOP_BITS-1:0] s1_op = s1_move ? MOP_READ_MOVE : MOP_READ_KEY;
  wire [NUM_BANKS-1:0] s3_en;
  wire [NUM_BANKS-1:0] s3_we;
  wire [SETS_BITS-1:0] s3_set;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FAMILY_CLASSES*TAG_BITS-1:0] s3_class_tag;
  wire [RANGE_CHECKERS-1:0] s3_sport_hit;
  wire [RANGE_CHECKERS-1:0] s3_dport_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  wtn_key #(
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
  ) u_key (
      .clk         (clk),
      .rst_n       (rst_n),
      .s1_valid    (s1_valid && rst_n),
      .s1_search   (1'b0),
      .s1_op       (s1_op),
      .s1_family   (s1_family),
      .s1_vrf      (s1_vrf),
      .s1_addr     (s1_addr),
      .s1_mask     (s1_mask),
      .s1_sets     (s1_sets),
      .s1_enabled  (1'b1),
      .s1_acl_key  (s1_acl_key),
      .class_cfg   (class_cfg),
      .bank_owner  (bank_owner),
      .acl_class_cfg(acl_class_cfg),
      .range_cfg   (range_cfg),
      .s3_en       (s3_en),
      .s3_we       (s3_we),
      .s3_set      (s3_set),
      .s3_class_tag(s3_class_tag),
      .s3_sport_hit(s3_sport_hit),
      .s3_dport_hit(s3_dport_hit)
  );

  // Expected rows, worked out in cycle 1 and carried to cycle 3: the prefix's
  // index for a key read, or the victim's index recovered from its bank and
  // set for a move read, then each bank's skew
  wire [TAG_BITS-1:0] tag = s1_move ? (s1_addr[ADDR_BITS-1-:TAG_BITS] &
      (wide ? V6S_TAG_MASK : V4_TAG_MASK)) : prefix_tag(
      s1_addr, index_end, wide
  );
  wire [SET_BITS-1:0] fold = fold_key(s1_vrf, tag, fixed_bits, wide);
  wire [ADDR_BITS-1:0] index_window = s1_addr >> (ADDR_BITS - index_end);
  wire [NUM_BANKS*SET_BITS-1:0] hash;
  reg [SET_BITS-1:0] index;
  reg [SETS_BITS-1:0] expected;
  integer bank;

  genvar hash_bank;
  genvar hash_row;
  generate
    for (hash_bank = 0; hash_bank < NUM_BANKS; hash_bank = hash_bank + 1) begin : g_hash
      localparam [SET_BITS*SET_BITS-1:0] MATRIX = bank_matrix(hash_bank);
      for (hash_row = 0; hash_row < SET_BITS; hash_row = hash_row + 1) begin : g_row
        assign hash[hash_bank*SET_BITS+hash_row] = ^(fold & MATRIX[hash_row*SET_BITS+:SET_BITS]);
      end
    end
  endgenerate

  always @* begin
    index = index_window[SET_BITS-1:0];
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (s1_move && s1_mask[bank]) begin
        index = s1_sets[bank*SET_BITS+:SET_BITS] ^ hash[bank*SET_BITS+:SET_BITS];
      end
    end
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      expected[bank*SET_BITS+:SET_BITS] = index ^ hash[bank*SET_BITS+:SET_BITS];
    end
  end

  reg [1:0] valid_pipe;
  reg [SETS_BITS-1:0] expected_2;
  reg [SETS_BITS-1:0] expected_3;

  always @(posedge clk) begin
    valid_pipe <= {valid_pipe[0], s1_valid && rst_n};
    expected_2 <= expected;
    expected_3 <= expected_2;
  end

  always @* begin
    if (started == 2'd3) begin
      if (valid_pipe[1]) begin
        assert (s3_en == {NUM_BANKS{1'b1}});
        assert (s3_we == {NUM_BANKS{1'b0}});
        assert (s3_set == expected_3);
      end else begin
        assert (s3_en == {NUM_BANKS{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    cover (started == 2'd3 && valid_pipe[1] && wide);
    cover (started == 2'd3 && valid_pipe[1] && !wide && fixed_bits > 3);
  end

endmodule
