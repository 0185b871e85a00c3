// Random rows against a model of the slot match and exact rules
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

  localparam SLOTS = NUM_BANKS * WAYS;
  localparam WATCHDOG = EPOCHS * (VECTORS + 20) + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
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
  wire [NUM_BANKS-1:0] s7_bank_hit;
  wire [NUM_BANKS*LEN_BITS-1:0] s7_bank_len;
  wire [NUM_BANKS*NH_BITS-1:0] s7_bank_nh;
  wire s7_error;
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
      .s7_bank_hit  (s7_bank_hit),
      .s7_bank_len  (s7_bank_len),
      .s7_bank_nh   (s7_bank_nh),
      .s7_error     (s7_error),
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

  // Class configuration in the model
  int cls_enabled[NUM_CLASSES];
  int cls_min[NUM_CLASSES];
  int cls_max[NUM_CLASSES];
  int cls_p[NUM_CLASSES];
  int bank_owned[NUM_BANKS];
  int bank_class[NUM_BANKS];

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
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_owned[b] = ($urandom % 8) != 0;
      bank_class[b] = $urandom % NUM_CLASSES;
      bank_owner[b*BO_BITS+:BO_BITS] = {bank_owned[b] != 0, 1'b0, 3'(bank_class[b])};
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
    s5_op = exp.search ? 4'($urandom) : ((($urandom % 4) != 0) ? MOP_READ_KEY : MOP_READ_SETS);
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
          exp.error = 1'b1;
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

    $display(
        "checks %0d, bank hits %0d, exact flags %0d, hidden matches %0d, syndromes %0d, errors %0d",
        checks, bank_hits, exact_hits, hidden_hits, syndrome_checks, errors);
    if (errors == 0 && bank_hits > 100 && exact_hits > 10 && syndrome_checks > 100)
      $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
