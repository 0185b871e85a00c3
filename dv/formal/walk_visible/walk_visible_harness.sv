// Resident route R stays in a candidate row throughout an insert's walk
module walk_visible_harness #(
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
    parameter ACL_OVF_DEPTH = 4,
    parameter CLASS_FAMILY = 0,
    parameter CLASS_MIN    = 5,
    parameter CLASS_MAX    = 8,
    parameter CLASS_P      = 5,
    parameter R_BANK       = 0,
    parameter R_SET        = 0,
    parameter R_WAY        = 0
) (
    clk,
    choice,
    ovf_exact,
    ovf_free,
    ovf_free_idx,
    def_valid,
    def_nh,
    def_err
);

  `include "wtn_defs.vh"

  localparam SLOTS = NUM_BANKS * SETS * WAYS;
  localparam SETS_BITS = NUM_BANKS * SET_BITS;
  localparam [LEN_BITS-1:0] SET_LEN = SET_BITS;
  localparam [LEN_BITS-1:0] V4_LEN = V4_BITS;
  localparam [LEN_BITS-1:0] V6_LEN = V6_BITS;
  localparam [LEN_BITS-1:0] V6_HALF_LEN = V6_HALF;
  localparam [CLASS_BITS-1:0] V6_CLASS = FAMILY_CLASSES;
  localparam [TAG_BITS-1:0] V4_TAG_MASK = {V4_TAG_BITS{1'b1}} << (TAG_BITS - V4_TAG_BITS);
  localparam [TAG_BITS-1:0] V6S_TAG_MASK = {V6S_TAG_BITS{1'b1}} << (TAG_BITS - V6S_TAG_BITS);
  localparam CHOICE_BITS = 2 * VRF_BITS + 2 * LEN_BITS + TAG_BITS + 2 * NH_BITS + 1 + ADDR_BITS;

  // Free inputs, chosen by the solver in every cycle
  input clk;
  input [CHOICE_BITS-1:0] choice;
  input ovf_exact;
  input ovf_free;
  input [OVF_IDX_BITS-1:0] ovf_free_idx;
  input def_valid;
  input [NH_BITS-1:0] def_nh;
  input [1:0] def_err;

  // Reset in the first cycle
  reg init = 1'b1;
  reg rst_n = 1'b0;

  always @(posedge clk) begin
    init  <= 1'b0;
    rst_n <= 1'b1;
  end

  // Free constants: the first cycle's choice, then held
  reg  [CHOICE_BITS-1:0] choice_reg;
  wire [CHOICE_BITS-1:0] chosen = init ? choice : choice_reg;

  always @(posedge clk) begin
    choice_reg <= chosen;
  end

  // Class under test, owning both banks. IPv4 holds one-way entries, IPv6
  // up to /(V6_BITS/2) two-way entries.
  wire family = CLASS_FAMILY;
  wire [LEN_BITS-1:0] min_len = CLASS_MIN;
  wire [LEN_BITS-1:0] max_len = CLASS_MAX;
  wire [LEN_BITS-1:0] index_end = CLASS_P;

  wire [CLASS_BITS-1:0] class_id = family ? V6_CLASS : {CLASS_BITS{1'b0}};
  wire [LEN_BITS-1:0] base_len = (min_len > index_end) ? min_len : index_end;
  wire [LEN_BITS-1:0] fixed_bits = base_len - SET_LEN;
  wire [LEN_BITS-1:0] width_len = family ? V6_HALF_LEN : V4_LEN;
  wire wide = family;
  wire [TAG_BITS-1:0] stored_tag_mask = family ? V6S_TAG_MASK : V4_TAG_MASK;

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

  // Entry fields by the slot format of the specification
  function [VRF_BITS-1:0] slot_vrf;
    input [SLOT_DATA_BITS-1:0] data;
    slot_vrf = data[SLOT_PAYLOAD_BITS-1-:VRF_BITS];
  endfunction

  function [LEN_BITS-1:0] slot_len;
    input [SLOT_DATA_BITS-1:0] data;
    input wide_kind;
    begin
      slot_len = {LEN_BITS{1'b0}};
      if (wide_kind) begin
        slot_len[V6S_LEN_BITS-1:0] = data[SLOT_PAYLOAD_BITS-1-VRF_BITS-:V6S_LEN_BITS];
      end else begin
        slot_len[V4_LEN_BITS-1:0] = data[SLOT_PAYLOAD_BITS-1-VRF_BITS-:V4_LEN_BITS];
      end
    end
  endfunction

  function [TAG_BITS-1:0] slot_tag;
    input [SLOT_DATA_BITS-1:0] data;
    input wide_kind;
    begin
      slot_tag = {TAG_BITS{1'b0}};
      if (wide_kind) begin
        slot_tag[TAG_BITS-1-:V6S_TAG_BITS] =
            data[SLOT_PAYLOAD_BITS-1-VRF_BITS-V6S_LEN_BITS-:V6S_TAG_BITS];
      end else begin
        slot_tag[TAG_BITS-1-:V4_TAG_BITS] =
            data[SLOT_PAYLOAD_BITS-1-VRF_BITS-V4_LEN_BITS-:V4_TAG_BITS];
      end
    end
  endfunction


  // Bank model: data and an uncorrectable flag per slot, free but consistent
  // at the start. The property below is that R sits in one of its candidate
  // rows, with its own next hop, in every cycle.
  wire [SLOTS*SLOT_DATA_BITS-1:0] slot_data;
  wire [SLOTS-1:0] slot_poison;

  // Resident route R: one entry, clean and well formed. Its place is a
  // parameter, because a free place makes the proof several times slower.
  // The other slots are free, so every choice of a walk can still land on it.
  generate
    if (CLASS_FAMILY != 0 && R_WAY % 2 != 0) begin : g_bad_place
      $error("walk_visible_harness: a two-way entry starts at an even way");
    end
  endgenerate

  wire [BANK_BITS-1:0] r_bank = R_BANK;
  wire [SET_BITS-1:0] r_set = R_SET;
  wire [WAY_BITS-1:0] r_way = R_WAY;
  wire [VRF_BITS-1:0] r_vrf;
  wire [LEN_BITS-1:0] r_len;
  wire [TAG_BITS-1:0] r_tag;
  wire [NH_BITS-1:0] r_nh;
  wire cmd_family;
  wire [VRF_BITS-1:0] cmd_vrf;
  wire [LEN_BITS-1:0] cmd_len;
  wire [ADDR_BITS-1:0] cmd_addr;
  wire [NH_BITS-1:0] cmd_nh;

  reg [SLOT_DATA_BITS-1:0] r_head;
  reg [SLOT_DATA_BITS-1:0] r_pair;

  always @* begin
    r_head = {SLOT_DATA_BITS{1'b0}};
    r_pair = {1'b1, TYPE_V6S_1, {SLOT_PAYLOAD_BITS{1'b0}}};
    if (wide) begin
      r_head[SLOT_DATA_BITS-1-:4+VRF_BITS+V6S_LEN_BITS+V6S_TAG_BITS+NH_BITS] = {
        1'b1, TYPE_V6S_0, r_vrf, r_len[V6S_LEN_BITS-1:0], r_tag[TAG_BITS-1-:V6S_TAG_BITS], r_nh
      };
    end else begin
      r_head[SLOT_DATA_BITS-1-:4+VRF_BITS+V4_LEN_BITS+V4_TAG_BITS+NH_BITS] = {
        1'b1, TYPE_V4, r_vrf, r_len[V4_LEN_BITS-1:0], r_tag[TAG_BITS-1-:V4_TAG_BITS], r_nh
      };
    end
  end

  wire [LEN_BITS-1:0] r_span = (r_len > index_end) ? r_len : index_end;

  always @* begin
    assume (r_len >= min_len);
    assume (r_len <= max_len);
    assume ((r_tag & ~stored_tag_mask) == {TAG_BITS{1'b0}});
    assume ((r_tag & ({TAG_BITS{1'b1}} >> (r_span - SET_LEN))) == {TAG_BITS{1'b0}});
  end

  assign {r_vrf, r_len, r_tag, r_nh, cmd_family, cmd_vrf, cmd_len, cmd_addr, cmd_nh} = chosen;

  // R's candidate row in each bank, from its index
  wire [SET_BITS-1:0] r_fold = fold_key(r_vrf, r_tag, fixed_bits, wide);
  wire [NUM_BANKS*SET_BITS-1:0] r_hash;
  reg [SET_BITS-1:0] r_index;
  reg [NUM_BANKS*SET_BITS-1:0] r_rows;
  integer row_bank;

  genvar hash_bank;
  genvar hash_row;
  generate
    for (hash_bank = 0; hash_bank < NUM_BANKS; hash_bank = hash_bank + 1) begin : g_hash
      localparam [SET_BITS*SET_BITS-1:0] MATRIX = bank_matrix(hash_bank);
      for (hash_row = 0; hash_row < SET_BITS; hash_row = hash_row + 1) begin : g_row
        assign r_hash[hash_bank*SET_BITS+hash_row] =
            ^(r_fold & MATRIX[hash_row*SET_BITS+:SET_BITS]);
      end
    end
  endgenerate

  always @* begin
    r_index = {SET_BITS{1'b0}};
    for (row_bank = 0; row_bank < NUM_BANKS; row_bank = row_bank + 1) begin
      if (r_bank == row_bank[BANK_BITS-1:0]) r_index = r_set ^ r_hash[row_bank*SET_BITS+:SET_BITS];
    end
    for (row_bank = 0; row_bank < NUM_BANKS; row_bank = row_bank + 1) begin
      r_rows[row_bank*SET_BITS+:SET_BITS] = r_index ^ r_hash[row_bank*SET_BITS+:SET_BITS];
    end
  end

  // R in a candidate row. Each slot is compared once, then the flags of
  // R's own rows are selected.
  wire [SLOTS-1:0] slot_r;
  wire [NUM_BANKS*SETS-1:0] row_r;
  reg r_present;
  integer present_bank;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_r
      localparam PAIR = slot ^ 1;
      wire head = (slot_data[slot*SLOT_DATA_BITS+:SLOT_DATA_BITS] == r_head) && !slot_poison[slot];
      wire pair = (slot_data[PAIR*SLOT_DATA_BITS+:SLOT_DATA_BITS] == r_pair) && !slot_poison[PAIR];
      assign slot_r[slot] = wide ? ((slot % 2 == 0) && head && pair) : head;
    end

    for (slot = 0; slot < NUM_BANKS * SETS; slot = slot + 1) begin : g_row_r
      assign row_r[slot] = |slot_r[slot*WAYS+:WAYS];
    end
  endgenerate

  reg r_home;
  integer present_set;
  integer present_way;

  always @* begin
    r_present = 1'b0;
    r_home = 1'b0;
    for (present_bank = 0; present_bank < NUM_BANKS; present_bank = present_bank + 1) begin
      for (present_set = 0; present_set < SETS; present_set = present_set + 1) begin
        if ((r_rows[present_bank*SET_BITS+:SET_BITS] == present_set[SET_BITS-1:0]) &&
            row_r[present_bank*SETS+present_set]) begin
          r_present = 1'b1;
        end
        for (present_way = 0; present_way < WAYS; present_way = present_way + 1) begin
          if ((r_bank == present_bank[BANK_BITS-1:0]) && (r_set == present_set[SET_BITS-1:0]) &&
              (r_way == present_way[WAY_BITS-1:0]) &&
              slot_r[(present_bank*SETS+present_set)*WAYS+present_way]) begin
            r_home = 1'b1;
          end
        end
      end
    end
  end

  always @* begin
    if (init) assume (r_home);
  end

  // Consistent table at the start: every slot is empty (all zero) or a way
  // of a well-formed entry of the class, whose unused payload bits are zero.
  // Poisoned slots follow the same rule, which only narrows what they hold.
  wire [SLOTS-1:0] slot_good;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot_good
      wire [SLOT_DATA_BITS-1:0] data = slot_data[slot*SLOT_DATA_BITS+:SLOT_DATA_BITS];
      wire [SLOT_DATA_BITS-1:0] head =
          wide ? slot_data[(slot&~1)*SLOT_DATA_BITS+:SLOT_DATA_BITS] : data;
      wire [SLOT_DATA_BITS-1:0] pair = slot_data[(slot|1)*SLOT_DATA_BITS+:SLOT_DATA_BITS];
      wire [LEN_BITS-1:0] len = slot_len(head, wide);
      wire [LEN_BITS-1:0] span = (len > index_end) ? len : index_end;
      wire [TAG_BITS-1:0] tag = slot_tag(head, wide);
      wire fields_good = (len >= min_len) && (len <= max_len) &&
          ((tag & ({TAG_BITS{1'b1}} >> (span - SET_LEN))) == {TAG_BITS{1'b0}});
      wire v4_good = (data[SLOT_TYPE_MSB:SLOT_TYPE_LSB] == TYPE_V4) &&
          (data[SLOT_PAYLOAD_BITS-1-VRF_BITS-V4_LEN_BITS-V4_TAG_BITS-NH_BITS:0] == 0);
      wire v6s_good = head[SLOT_VALID_BIT] && (head[SLOT_TYPE_MSB:SLOT_TYPE_LSB] == TYPE_V6S_0) &&
          (head[SLOT_PAYLOAD_BITS-1-VRF_BITS-V6S_LEN_BITS-V6S_TAG_BITS-NH_BITS:0] == 0) &&
          (pair == {1'b1, TYPE_V6S_1, {SLOT_PAYLOAD_BITS{1'b0}}});
      assign slot_good[slot] = (data == {SLOT_DATA_BITS{1'b0}}) ||
          (data[SLOT_VALID_BIT] && fields_good && (wide ? v6s_good : v4_good));
    end
  endgenerate

  always @* begin
    if (init) assume (&slot_good);
  end

  // Insert engine. The command is a free constant offered from the first
  // cycle after reset, so every insert of the trace is the same route.
  wire start_valid = 1'b1;

  always @* begin
    assume (cmd_len <= (cmd_family ? V6_LEN : V4_LEN));
  end

  wire start_ready;
  wire done_valid;
  wire [3:0] done_status;
  wire mq_valid;
  wire mq_last;
  wire [MQ_BITS-1:0] mq_data;
  reg mrsp_valid;
  reg [MOP_BITS-1:0] mrsp_op;
  reg [MR_BITS-1:0] mrsp_data;

  // Every slot the engine asks for is given at once
  wire issue = rst_n && mq_valid;

  wtn_ins #(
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
  ) u_ins (
      .clk            (clk),
      .rst_n          (rst_n),
      .class_cfg      (class_cfg),
      .bank_owner     (bank_owner),
      .acl_class_cfg  ('0),
      .ins_start_valid(start_valid),
      .ins_start_ready(start_ready),
      .cmd_op         (OP_INSERT),
      .cmd_family     (cmd_family),
      .cmd_vrf        (cmd_vrf),
      .cmd_len        (cmd_len),
      .cmd_addr       (cmd_addr),
      .cmd_nh         (cmd_nh),
      .cmd_acl_key    ('0),
      .cmd_prio       ('0),
      .ins_done_valid (done_valid),
      .ins_done_status(done_status),
      .ins_mq_valid   (mq_valid),
      .ins_mq_ready   (issue),
      .ins_mq_last    (mq_last),
      .ins_mq_data    (mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (AGENT_INS),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  // Operation fields. Each operation reaches the banks in the cycle it is
  // issued, at the sets the skew of the specification gives, and a read
  // answers in the next cycle. Only the insert engine has slots here, so
  // taking cycles 1 to 3 and the response latency out moves every access by
  // the same amount and keeps their order. wtn_key's own sets are proved
  // against the same skew by key_sets.sby.
  wire [MOP_BITS-1:0] s3_op = mq_data[MQ_OP_LSB+:MOP_BITS];
  wire s3_family = mq_data[MQ_FAMILY_LSB];
  wire [VRF_BITS-1:0] s3_vrf = mq_data[MQ_VRF_LSB+:VRF_BITS];
  wire [LEN_BITS-1:0] s3_len = mq_data[MQ_LEN_LSB+:LEN_BITS];
  wire [ADDR_BITS-1:0] s3_addr = mq_data[MQ_ADDR_LSB+:ADDR_BITS];
  wire [NUM_BANKS-1:0] s3_mask = mq_data[MQ_MASK_LSB+:NUM_BANKS];
  wire [SET_BITS-1:0] s3_given_set = mq_data[MQ_SETS_LSB+:SET_BITS];
  wire [ROW_BITS-1:0] s3_row = mq_data[MQ_ROW_LSB+:ROW_BITS];
  wire [WAYS-1:0] s3_raw = mq_data[MQ_RAW_LSB+:WAYS];
  wire s3_valid = issue;

  // Index and fold of the request: a key read brings a prefix, a move read
  // the victim's bank, set and stored tag
  wire move = (s3_op == MOP_READ_MOVE);
  wire [TAG_BITS-1:0] request_tag = move ? s3_addr[ADDR_BITS-1-:TAG_BITS] : prefix_tag(
      s3_addr, index_end, s3_family
  );
  wire [SET_BITS-1:0] request_fold = fold_key(s3_vrf, request_tag, fixed_bits, wide);
  wire [ADDR_BITS-1:0] index_window = s3_addr >> (ADDR_BITS - index_end);
  wire [NUM_BANKS*SET_BITS-1:0] request_hash;
  reg [SET_BITS-1:0] request_index;
  reg [NUM_BANKS-1:0] s3_en;
  reg [NUM_BANKS-1:0] s3_we;
  reg [NUM_BANKS*SET_BITS-1:0] s3_set;
  integer request_bank;

  generate
    for (hash_bank = 0; hash_bank < NUM_BANKS; hash_bank = hash_bank + 1) begin : g_request_hash
      localparam [SET_BITS*SET_BITS-1:0] MATRIX = bank_matrix(hash_bank);
      for (hash_row = 0; hash_row < SET_BITS; hash_row = hash_row + 1) begin : g_row
        assign request_hash[hash_bank*SET_BITS+hash_row] =
            ^(request_fold & MATRIX[hash_row*SET_BITS+:SET_BITS]);
      end
    end
  endgenerate

  always @* begin
    request_index = index_window[SET_BITS-1:0];
    if (move) begin
      for (request_bank = 0; request_bank < NUM_BANKS; request_bank = request_bank + 1) begin
        if (s3_mask[request_bank]) begin
          request_index = s3_given_set ^ request_hash[request_bank*SET_BITS+:SET_BITS];
        end
      end
    end
    for (request_bank = 0; request_bank < NUM_BANKS; request_bank = request_bank + 1) begin
      case (s3_op)
        MOP_READ_KEY: begin
          s3_en[request_bank] = (s3_family == family);
          s3_we[request_bank] = 1'b0;
          s3_set[request_bank*SET_BITS+:SET_BITS] =
              request_index ^ request_hash[request_bank*SET_BITS+:SET_BITS];
        end
        MOP_READ_MOVE: begin
          s3_en[request_bank] = 1'b1;
          s3_we[request_bank] = 1'b0;
          s3_set[request_bank*SET_BITS+:SET_BITS] =
              request_index ^ request_hash[request_bank*SET_BITS+:SET_BITS];
        end
        MOP_WRITE_ROW: begin
          s3_en[request_bank] = s3_mask[request_bank];
          s3_we[request_bank] = s3_mask[request_bank];
          s3_set[request_bank*SET_BITS+:SET_BITS] = s3_given_set;
        end
        default: begin
          s3_en[request_bank] = 1'b0;
          s3_we[request_bank] = 1'b0;
          s3_set[request_bank*SET_BITS+:SET_BITS] = s3_given_set;
        end
      endcase
    end
  end

  // Bank access. A poisoned slot reads as uncorrectable, any other as clean
  // (a corrected slot reads the same data, and the engine treats it alike).

  reg [MR_BITS-1:0] read_data;
  reg [ROW_DATA_BITS-1:0] read_row;
  reg [WAYS-1:0] read_poison;
  reg [SLOT_DATA_BITS-1:0] way_data;
  reg [SLOT_DATA_BITS-1:0] pair_data;
  reg [1:0] way_err;
  reg way_exact;
  integer read_bank;
  integer read_set;
  integer read_way;

  always @* begin
    read_data = {MR_BITS{1'b0}};
    for (read_bank = 0; read_bank < NUM_BANKS; read_bank = read_bank + 1) begin
      read_row = {ROW_DATA_BITS{1'b0}};
      read_poison = {WAYS{1'b0}};
      for (read_set = 0; read_set < SETS; read_set = read_set + 1) begin
        if (s3_set[read_bank*SET_BITS+:SET_BITS] == read_set[SET_BITS-1:0]) begin
          read_row = slot_data[(read_bank*SETS+read_set)*ROW_DATA_BITS+:ROW_DATA_BITS];
          read_poison = slot_poison[(read_bank*SETS+read_set)*WAYS+:WAYS];
        end
      end
      for (read_way = 0; read_way < WAYS; read_way = read_way + 1) begin
        way_data = read_row[read_way*SLOT_DATA_BITS+:SLOT_DATA_BITS];
        pair_data = read_row[(read_way^1)*SLOT_DATA_BITS+:SLOT_DATA_BITS];
        way_err = read_poison[read_way] ? ERR_UNC : ERR_NONE;
        way_exact = way_data[SLOT_VALID_BIT] && !read_poison[read_way] &&
            (s3_family == family) && (slot_vrf(way_data) == s3_vrf) &&
            (slot_len(way_data, wide) == s3_len) && (slot_tag(way_data, wide) == request_tag);
        if (wide) begin
          way_exact = way_exact && (read_way % 2 == 0) &&
              (way_data[SLOT_TYPE_MSB:SLOT_TYPE_LSB] == TYPE_V6S_0) &&
              pair_data[SLOT_VALID_BIT] && !read_poison[read_way^1] &&
              (pair_data[SLOT_TYPE_MSB:SLOT_TYPE_LSB] == TYPE_V6S_1);
        end else begin
          way_exact = way_exact && (way_data[SLOT_TYPE_MSB:SLOT_TYPE_LSB] == TYPE_V4);
        end
        read_data[(read_bank*WAYS+read_way)*MR_WAY_BITS+:MR_WAY_BITS] = {
          way_exact, way_err, {SLOT_CHECK_BITS{1'b0}}, way_data
        };
      end
      read_data[MR_READ_LSB+read_bank] = s3_en[read_bank] && !s3_we[read_bank];
    end
    read_data[MR_OVF_HIT_LSB] = ovf_exact;
    read_data[MR_OVF_FREE_LSB] = ovf_free;
    read_data[MR_OVF_FIDX_LSB+:OVF_IDX_BITS] = ovf_free_idx;
    read_data[MR_DEF_VALID] = def_valid;
    read_data[MR_DEF_NH_LSB+:NH_BITS] = def_nh;
    read_data[MR_DEF_ERR_LSB+:2] = def_err;
    read_data[MR_SETS_LSB+:SETS_BITS] = s3_set;
  end

  // Row writes; a raw way keeps its poison, a re-encoded one is clean
  wire access = !init && s3_valid;
  genvar bank;
  genvar set;
  genvar way;

  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      for (set = 0; set < SETS; set = set + 1) begin : g_set
        wire write = access && s3_en[bank] && s3_we[bank] &&
            (s3_set[bank*SET_BITS+:SET_BITS] == set);
        for (way = 0; way < WAYS; way = way + 1) begin : g_way
          localparam SLOT = (bank * SETS + set) * WAYS + way;
          reg [SLOT_DATA_BITS-1:0] data_reg;
          reg poison_reg;

          always @(posedge clk) begin
            if (write) begin
              data_reg   <= s3_row[way*SLOT_BITS+:SLOT_DATA_BITS];
              poison_reg <= poison_reg && s3_raw[way];
            end
          end

          assign slot_data[SLOT*SLOT_DATA_BITS+:SLOT_DATA_BITS] = data_reg;
          assign slot_poison[SLOT] = poison_reg;
        end
      end
    end
  endgenerate

  // Responses
  reg rsp_valid_reg;
  reg [MOP_BITS-1:0] rsp_op_reg;
  reg [MR_BITS-1:0] rsp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= access;
    end
    rsp_op_reg   <= s3_op;
    rsp_data_reg <= read_data;
  end

  always @* begin
    mrsp_valid = rsp_valid_reg;
    mrsp_op = rsp_op_reg;
    mrsp_data = rsp_data_reg;
  end

  // The property
  always @* begin
    if (!init) assert (r_present);
  end

  // Walks that move R, for the cover task and the depth argument
  reg [3:0] moves;
  reg [3:0] walk_writes;
  reg r_moved;

  always @(posedge clk) begin
    if (!rst_n) begin
      moves <= 4'd0;
      walk_writes <= 4'd0;
      r_moved <= 1'b0;
    end else begin
      if (issue && mq_data[MQ_OP_LSB+:MOP_BITS] == MOP_READ_MOVE) moves <= moves + 1'b1;
      if (issue && mq_data[MQ_OP_LSB+:MOP_BITS] == MOP_WRITE_ROW && moves != 4'd0) begin
        walk_writes <= walk_writes + 1'b1;
      end
      if (!r_home) r_moved <= 1'b1;
    end
  end

  wire walk_done = (moves != 4'd0) && (walk_writes == moves + 1'b1);

  always @(posedge clk) begin
    if (rst_n) begin
      cover (walk_done && moves == 4'd1 && r_moved);
      cover (walk_done && moves == 4'd2 && r_moved);
    end
  end

endmodule
