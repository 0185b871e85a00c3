// Unit testbench for wtn_ins and wtn_del against a behavioural slot pipeline

module tb_engines;

`ifdef WTN_REDUCED
  localparam NUM_BANKS = 2;
  localparam SET_BITS = 3;
  localparam WAYS = 2;
  localparam V4_BITS = 8;
  localparam V6_BITS = 8;
  localparam VRF_BITS = 2;
  localparam NH_BITS = 4;
  localparam OVF_DEPTH = 4;
  localparam REPAIR_DEPTH = 2;
  localparam ACL_ID_BITS = 2;
  localparam RANGE_CHECKERS = 2;
  localparam ACL_OVF_DEPTH = 4;
  localparam CHURN_COMMANDS = 400;
`else
  localparam NUM_BANKS = 16;
  localparam SET_BITS = 12;
  localparam WAYS = 4;
  localparam V4_BITS = 32;
  localparam V6_BITS = 128;
  localparam VRF_BITS = 10;
  localparam NH_BITS = 20;
  localparam OVF_DEPTH = 128;
  localparam REPAIR_DEPTH = 4;
  localparam ACL_ID_BITS = 8;
  localparam RANGE_CHECKERS = 16;
  localparam ACL_OVF_DEPTH = 32;
  localparam CHURN_COMMANDS = 150;
`endif

  `include "wtn_defs.vh"

  localparam WATCHDOG_CYCLES = 3_000_000;
  localparam COMMAND_TIMEOUT = 400_000;
  localparam RESPONSE_DELAY = 7;
  localparam SLOTS = NUM_BANKS * SETS * WAYS;
  localparam KEY_BITS = 1 + VRF_BITS + LEN_BITS + ADDR_BITS;
  localparam PAYLOAD_TOP = V6L_PAYLOAD_BITS - 1;

  typedef logic [KEY_BITS-1:0] key_t;
  typedef logic [KEY_BITS+ADDR_BITS-1:0] copy_key_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  // Configuration
  logic cfg_en[NUM_CLASSES];
  int cfg_min[NUM_CLASSES];
  int cfg_max[NUM_CLASSES];
  int cfg_p[NUM_CLASSES];
  logic own_en[NUM_BANKS];
  int own_class[NUM_BANKS];
  logic [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  logic [NUM_BANKS*BO_BITS-1:0] bank_owner;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_cfg[c*CC_BITS+:CC_BITS] = {cfg_en[c], cfg_p[c][7:0], cfg_max[c][7:0], cfg_min[c][7:0]};
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_owner[b*BO_BITS+:BO_BITS] = {own_en[b], 1'b0, own_class[b][2:0]};
    end
  end

  // Engine ports
  logic ins_start_valid = 1'b0;
  logic ins_start_ready;
  logic del_start_valid = 1'b0;
  logic del_start_ready;
  logic [3:0] cmd_op;
  logic cmd_family;
  logic [VRF_BITS-1:0] cmd_vrf;
  logic [LEN_BITS-1:0] cmd_len;
  logic [ADDR_BITS-1:0] cmd_addr;
  logic [NH_BITS-1:0] cmd_nh;
  logic cmd_loc_space;
  logic [BANK_BITS-1:0] cmd_loc_bank;
  logic [LOC_INDEX_BITS-1:0] cmd_loc_index;
  logic [WAY_BITS-1:0] cmd_loc_way;
  logic [63:0] cmd_wdata;
  logic ins_done_valid;
  logic [3:0] ins_done_status;
  logic del_done_valid;
  logic [3:0] del_done_status;
  logic [63:0] del_rd_data;
  logic [7:0] del_rd_check;
  logic [1:0] del_rd_err;
  logic [ADDR_BITS-1:0] del_rd_prefix;
  logic [AOR_BITS-1:0] del_rd_aoe;
  logic del_fault_valid;
  logic [BANK_BITS-1:0] del_fault_bank;
  logic [SET_BITS-1:0] del_fault_set;
  logic [WAYS-1:0] del_fault_ways;
  logic ins_mq_valid;
  logic ins_mq_ready;
  logic ins_mq_last;
  logic [MQ_BITS-1:0] ins_mq_data;
  logic del_mq_valid;
  logic del_mq_ready;
  logic del_mq_last;
  logic [MQ_BITS-1:0] del_mq_data;
  logic mrsp_valid = 1'b0;
  logic [AGENT_BITS-1:0] mrsp_agent;
  logic [MOP_BITS-1:0] mrsp_op;
  logic [MR_BITS-1:0] mrsp_data;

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
      .ins_start_valid(ins_start_valid),
      .ins_start_ready(ins_start_ready),
      .cmd_op         (OP_INSERT),
      .cmd_family     (cmd_family),
      .cmd_vrf        (cmd_vrf),
      .cmd_len        (cmd_len),
      .cmd_addr       (cmd_addr),
      .cmd_nh         (cmd_nh),
      .cmd_acl_key    ('0),
      .cmd_prio       ('0),
      .ins_done_valid (ins_done_valid),
      .ins_done_status(ins_done_status),
      .ins_mq_valid   (ins_mq_valid),
      .ins_mq_ready   (ins_mq_ready),
      .ins_mq_last    (ins_mq_last),
      .ins_mq_data    (ins_mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (mrsp_agent),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  wtn_del #(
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
  ) u_del (
      .clk            (clk),
      .rst_n          (rst_n),
      .class_cfg      (class_cfg),
      .acl_class_cfg  ('0),
      .bank_owner     (bank_owner),
      .del_start_valid(del_start_valid),
      .del_start_ready(del_start_ready),
      .cmd_op         (cmd_op),
      .cmd_family     (cmd_family),
      .cmd_vrf        (cmd_vrf),
      .cmd_len        (cmd_len),
      .cmd_addr       (cmd_addr),
      .cmd_nh         (cmd_nh),
      .cmd_loc_space  ({1'b0, cmd_loc_space}),
      .cmd_loc_bank   (cmd_loc_bank),
      .cmd_loc_index  (cmd_loc_index),
      .cmd_loc_way    (cmd_loc_way),
      .cmd_wdata      (cmd_wdata),
      .cmd_acl_key    ('0),
      .cmd_prio       ('0),
      .cmd_evalid     (1'b0),
      .del_done_valid (del_done_valid),
      .del_done_status(del_done_status),
      .del_rd_data    (del_rd_data),
      .del_rd_check   (del_rd_check),
      .del_rd_err     (del_rd_err),
      .del_rd_prefix  (del_rd_prefix),
      .del_rd_aoe     (del_rd_aoe),
      .del_fault_valid(del_fault_valid),
      .del_fault_bank (del_fault_bank),
      .del_fault_set  (del_fault_set),
      .del_fault_ways (del_fault_ways),
      .del_mq_valid   (del_mq_valid),
      .del_mq_ready   (del_mq_ready),
      .del_mq_last    (del_mq_last),
      .del_mq_data    (del_mq_data),
      .mrsp_valid     (mrsp_valid),
      .mrsp_agent     (mrsp_agent),
      .mrsp_op        (mrsp_op),
      .mrsp_data      (mrsp_data)
  );

  // ---------------------------------------------------------------------------
  // Helpers from the interface rules

  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic int kind_of(int c);
    if (c < FAMILY_CLASSES) return 0;
    if (cfg_max[c] <= V6_HALF) return 1;
    return 2;
  endfunction

  function automatic int width_of(int kind);
    return (kind == 0) ? V4_BITS : (kind == 1) ? V6_HALF : V6_BITS;
  endfunction

  function automatic int tag_width(int kind);
    return width_of(kind) - SET_BITS;
  endfunction

  function automatic int len_width(int kind);
    return (kind == 0) ? V4_LEN_BITS : (kind == 1) ? V6S_LEN_BITS : V6L_LEN_BITS;
  endfunction

  function automatic int entry_ways(int kind);
    return (kind == 0) ? 1 : (kind == 1) ? 2 : 4;
  endfunction

  function automatic bit prefix_bit(logic [ADDR_BITS-1:0] addr, int position);
    return addr[ADDR_BITS-1-position];
  endfunction

  function automatic logic [ADDR_BITS-1:0] mask_to(logic [ADDR_BITS-1:0] addr, int len);
    logic [ADDR_BITS-1:0] result = '0;
    for (int i = 0; i < len && i < ADDR_BITS; i++) result[ADDR_BITS-1-i] = addr[ADDR_BITS-1-i];
    return result;
  endfunction

  // Tag right aligned, tag bit 0 (first prefix bit) most significant
  function automatic logic [TAG_BITS-1:0] tag_of(int c, logic [ADDR_BITS-1:0] addr);
    logic [TAG_BITS-1:0] tag = '0;
    int kind = kind_of(c);
    int width = tag_width(kind);
    for (int t = 0; t < width; t++) begin
      int position = (t < cfg_p[c] - SET_BITS) ? t : t + SET_BITS;
      tag[width-1-t] = prefix_bit(addr, position);
    end
    return tag;
  endfunction

  function automatic logic [SET_BITS-1:0] index_of(int c, logic [ADDR_BITS-1:0] addr);
    logic [SET_BITS-1:0] index;
    for (int j = 0; j < SET_BITS; j++)
    index[SET_BITS-1-j] = prefix_bit(addr, cfg_p[c] - SET_BITS + j);
    return index;
  endfunction

  // Bit 0 of mix32(65536 b + 256 row + column), the 32-bit finalizer
  function automatic bit matrix_bit(int bank, int row, int column);
    logic [31:0] mixed = 32'(bank * 65536 + row * 256 + column);
    mixed ^= mixed >> 16;
    mixed *= 32'h85EB_CA6B;
    mixed ^= mixed >> 13;
    mixed *= 32'hC2B2_AE35;
    mixed ^= mixed >> 16;
    return mixed[0];
  endfunction

  function automatic logic [SET_BITS-1:0] hash_of(int bank, int c, logic [VRF_BITS-1:0] vrf,
                                                  logic [TAG_BITS-1:0] tag);
    int kind = kind_of(c);
    int width = tag_width(kind);
    int base = (cfg_min[c] > cfg_p[c]) ? cfg_min[c] : cfg_p[c];
    logic [VRF_BITS+TAG_BITS-1:0] key = '0;
    logic [SET_BITS-1:0] fold = '0;
    logic [SET_BITS-1:0] result = '0;
    for (int t = 0; t < width; t++) begin
      if (t < base - SET_BITS) key[width-1-t] = tag[width-1-t];
    end
    for (int v = 0; v < VRF_BITS; v++) key[width+v] = vrf[v];
    for (int i = 0; i < width + VRF_BITS; i++) fold[i%SET_BITS] ^= key[i];
    // Bank matrix M_b times the fold
    for (int row = 0; row < SET_BITS; row++) begin
      for (int i = 0; i < SET_BITS; i++) begin
        if (matrix_bit(bank, row, i)) result[row] ^= fold[i];
      end
    end
    return result;
  endfunction

  function automatic logic [SET_BITS-1:0] set_of(int bank, int c, logic [VRF_BITS-1:0] vrf,
                                                 logic [ADDR_BITS-1:0] addr);
    return index_of(c, addr) ^ hash_of(bank, c, vrf, tag_of(c, addr));
  endfunction

  function automatic logic [ADDR_BITS-1:0] address_of(int c, logic [TAG_BITS-1:0] tag,
                                                      logic [SET_BITS-1:0] index);
    logic [ADDR_BITS-1:0] addr = '0;
    int width = tag_width(kind_of(c));
    for (int t = 0; t < width; t++) begin
      int position = (t < cfg_p[c] - SET_BITS) ? t : t + SET_BITS;
      addr[ADDR_BITS-1-position] = tag[width-1-t];
    end
    for (int j = 0; j < SET_BITS; j++)
    addr[ADDR_BITS-1-(cfg_p[c]-SET_BITS+j)] = index[SET_BITS-1-j];
    return addr;
  endfunction

  function automatic int family_of_class(int c);
    return (c >= FAMILY_CLASSES) ? 1 : 0;
  endfunction

  // Route placement rules: class, or -1 for the overflow store
  function automatic int class_for(int family, int len);
    if (len == 0) return -1;
    for (int i = 0; i < FAMILY_CLASSES; i++) begin
      int c = family * FAMILY_CLASSES + i;
      if (cfg_en[c] && len >= cfg_min[c] && len <= cfg_max[c]) return c;
    end
    return -1;
  endfunction

  function automatic bit is_shortest(int c);
    int family = family_of_class(c);
    for (int i = 0; i < FAMILY_CLASSES; i++) begin
      int other = family * FAMILY_CLASSES + i;
      if (cfg_en[other] && cfg_min[other] < cfg_min[c]) return 0;
    end
    return 1;
  endfunction

  // Copies of a route in its class, 0 when it belongs in the overflow store
  function automatic int copies_for(int family, int len);
    int c = class_for(family, len);
    if (c < 0) return 0;
    if (is_shortest(c) && len < cfg_p[c]) begin
      if (cfg_p[c] - len > MAX_EXPAND_LOG) return 0;
      return 1 << (cfg_p[c] - len);
    end
    return 1;
  endfunction

  function automatic logic [ADDR_BITS-1:0] copy_addr(int family, int len,
                                                     logic [ADDR_BITS-1:0] addr, int copy);
    int c = class_for(family, len);
    logic [ADDR_BITS-1:0] result = addr;
    if (c >= 0 && len < cfg_p[c]) begin
      for (int j = 0; j < cfg_p[c] - len; j++) begin
        result[ADDR_BITS-1-(cfg_p[c]-1-j)] = copy[j];
      end
    end
    return result;
  endfunction

  function automatic key_t make_key(int family, logic [VRF_BITS-1:0] vrf, int len,
                                    logic [ADDR_BITS-1:0] addr);
    logic [LEN_BITS-1:0] len_field = len[LEN_BITS-1:0];
    return {family[0], vrf, len_field, addr};
  endfunction

  // ---------------------------------------------------------------------------
  // Behavioural table: banks, overflow store, default table, registers

  logic [63:0] mem_data[SLOTS];
  logic [7:0] mem_check[SLOTS];
  logic [1:0] mem_err[SLOTS];
  bit touched[int];

  logic ovf_valid[OVF_DEPTH];
  logic ovf_family[OVF_DEPTH];
  logic [VRF_BITS-1:0] ovf_vrf[OVF_DEPTH];
  logic [LEN_BITS-1:0] ovf_len[OVF_DEPTH];
  logic [ADDR_BITS-1:0] ovf_addr[OVF_DEPTH];
  logic [NH_BITS-1:0] ovf_nh[OVF_DEPTH];

  logic def_valid[2][VRFS];
  logic [NH_BITS-1:0] def_nh[2][VRFS];
  logic [1:0] def_err[2][VRFS];

  logic pend_active = 1'b0;
  logic pend_family;
  logic [VRF_BITS-1:0] pend_vrf;
  logic [LEN_BITS-1:0] pend_len;
  logic [ADDR_BITS-1:0] pend_addr;
  logic flush_active = 1'b0;
  logic [VRF_BITS-1:0] flush_vrf;

  // Stuck slots: dead ones keep their word whatever is written, sticky ones
  // read correctable after every write. Flush check faults land in fault_seen.
  bit dead[int];
  bit sticky[int];
  bit fault_seen[int];

  // Poisoned slots and the raw word they hold
  logic [71:0] poison_word[int];

  function automatic int slot_index(int bank, int set, int way);
    return (bank * SETS + set) * WAYS + way;
  endfunction

  function automatic logic [7:0] fake_check(logic [63:0] data);
    logic [7:0] check = 8'h5a;
    for (int i = 0; i < 8; i++) check ^= data[i*8+:8];
    return check;
  endfunction

  function automatic void clear_table();
    for (int i = 0; i < SLOTS; i++) begin
      mem_data[i]  = '0;
      mem_check[i] = fake_check('0);
      mem_err[i]   = ERR_NONE;
    end
    touched.delete();
    poison_word.delete();
    for (int i = 0; i < OVF_DEPTH; i++) ovf_valid[i] = 1'b0;
    for (int f = 0; f < 2; f++) begin
      for (int v = 0; v < VRFS; v++) begin
        def_valid[f][v] = 1'b0;
        def_nh[f][v] = '0;
        def_err[f][v] = ERR_NONE;
      end
    end
  endfunction

  function automatic logic [V6L_PAYLOAD_BITS-1:0] payload_at(int bank, int set, int way, int ways);
    logic [V6L_PAYLOAD_BITS-1:0] payload = '0;
    for (int o = 0; o < ways; o++) begin
      payload[PAYLOAD_TOP-o*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
          mem_data[slot_index(bank, set, way+o)][SLOT_PAYLOAD_BITS-1:0];
    end
    return payload;
  endfunction

  function automatic logic [V6L_PAYLOAD_BITS-1:0] field_of(logic [V6L_PAYLOAD_BITS-1:0] payload,
                                                           int offset, int width);
    logic [V6L_PAYLOAD_BITS-1:0] shifted = payload >> (V6L_PAYLOAD_BITS - offset - width);
    logic [V6L_PAYLOAD_BITS-1:0] mask = (width >= V6L_PAYLOAD_BITS) ? '1 : ((1 << width) - 1);
    return shifted & mask;
  endfunction

  // An entry of the bank's width starting at way, whole and readable
  function automatic bit entry_ok(int bank, int set, int way, int kind);
    int ways = entry_ways(kind);
    if (way % ways != 0 || way + ways > WAYS) return 0;
    for (int o = 0; o < ways; o++) begin
      int slot = slot_index(bank, set, way + o);
      int expected_type = (kind == 0) ? TYPE_V4 : (kind == 1) ? TYPE_V6S_0 + o : TYPE_V6L_0 + o;
      if (mem_err[slot] == ERR_UNC) return 0;
      if (!mem_data[slot][SLOT_VALID_BIT]) return 0;
      if (mem_data[slot][SLOT_TYPE_MSB:SLOT_TYPE_LSB] != expected_type[2:0]) return 0;
    end
    return 1;
  endfunction

  function automatic bit exact_at(int bank, int c, int set, int way, logic [VRF_BITS-1:0] vrf,
                                  int len, logic [ADDR_BITS-1:0] addr);
    int kind = kind_of(c);
    logic [V6L_PAYLOAD_BITS-1:0] payload;
    if (!entry_ok(bank, set, way, kind)) return 0;
    payload = payload_at(bank, set, way, entry_ways(kind));
    if (field_of(payload, 0, VRF_BITS) != vrf) return 0;
    if (field_of(payload, VRF_BITS, len_width(kind)) != len) return 0;
    if (field_of(payload, VRF_BITS + len_width(kind), tag_width(kind)) != tag_of(c, addr)) return 0;
    return 1;
  endfunction

  function automatic bit slot_free(int slot);
    return !mem_data[slot][SLOT_VALID_BIT] && mem_err[slot] != ERR_UNC;
  endfunction

  // Free slots of a bank row and whether an entry of the width fits
  function automatic int free_slots(int bank, int set);
    int count = 0;
    for (int w = 0; w < WAYS; w++) if (slot_free(slot_index(bank, set, w))) count++;
    return count;
  endfunction

  function automatic bit has_room(int bank, int set, int kind);
    int ways = entry_ways(kind);
    for (int w = 0; w + ways <= WAYS; w += ways) begin
      bit all_free = 1;
      for (int o = 0; o < ways; o++) if (!slot_free(slot_index(bank, set, w + o))) all_free = 0;
      if (all_free) return 1;
    end
    return 0;
  endfunction

  function automatic int ovf_free_index();
    for (int i = 0; i < OVF_DEPTH; i++) if (!ovf_valid[i]) return i;
    return -1;
  endfunction

  function automatic int ovf_exact_index(int family, logic [VRF_BITS-1:0] vrf, int len,
                                         logic [ADDR_BITS-1:0] addr);
    for (int i = 0; i < OVF_DEPTH; i++) begin
      if (ovf_valid[i] && ovf_family[i] == family[0] && ovf_vrf[i] == vrf && ovf_len[i] == len &&
          mask_to(
              ovf_addr[i], len
          ) == mask_to(
              addr, len
          ))
        return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot issue and response model

  typedef struct {
    longint due;
    logic [AGENT_BITS-1:0] agent;
    logic [MOP_BITS-1:0] op;
    logic [MR_BITS-1:0] data;
  } response_t;

  response_t responses[$];
  int grant = -1;
  bit trace = $test$plusargs("trace");
  int stall_percent = 0;
  bit stall_period = 0;
  bit slot_ok = 1'b1;
  int ins_slots = 0;
  int del_slots = 0;
  int transaction_ops = 0;
  int longest_transaction = 0;
  int pending_sets = 0;
  int pending_clears = 0;
  int flush_raises = 0;
  int rollback_writes = 0;
  int ovf_spills = 0;

  // Walk bookkeeping, per insert transaction and per copy
  int moves_now = 0;
  int walk_writes_now = 0;
  int victim_rows_now[$];
  bit row_twice_now = 0;
  int walk_ok[int];
  int walk_failed[int];
  int rows_met_twice = 0;
  int copy_ops = 0;
  longint copy_first_cycle = 0;
  int worst_copy_ops = 0;
  longint worst_copy_cycles = 0;
  int ins_cmd_ops = 0;
  logic [MOP_BITS-1:0] last_ins_op;
  bit presence_check = 1;
  // Set while WRITE_SLOT has stored a copy twice on purpose
  bit repeats_allowed = 0;
  // Copies the running insert has read, and a slot written back by the
  // backdoor when the insert raises the pending register
  bit copies_read[int];
  int turn_up_slot = -1;
  logic [63:0] turn_up_data;

  // The running command, for op checks
  int cur_op = 0;
  int cur_family;
  logic [VRF_BITS-1:0] cur_vrf;
  int cur_len;
  logic [ADDR_BITS-1:0] cur_addr;
  int cur_copies;
  int cur_loc_way;
  int cur_loc_bank;
  int cur_loc_set;
  logic [ADDR_BITS-1:0] last_key_addr;

  assign ins_mq_ready = slot_ok && ins_mq_valid && (grant == AGENT_INS || grant < 0);
  assign del_mq_ready = slot_ok && del_mq_valid &&
      (grant == AGENT_DEL || (grant < 0 && !ins_mq_valid));

  function automatic logic [MR_BITS-1:0] random_bits();
    logic [MR_BITS-1:0] value;
    for (int i = 0; i < MR_BITS; i += 32) value = (value << 32) | MR_BITS'($urandom);
    return value;
  endfunction

  function automatic void fill_row(ref logic [MR_BITS-1:0] rsp, input int bank, input int set,
                                   input int c, input bit key_read, input logic [VRF_BITS-1:0] vrf,
                                   input int len, input logic [ADDR_BITS-1:0] addr);
    for (int w = 0; w < WAYS; w++) begin
      int slot = slot_index(bank, set, w);
      int base = (bank * WAYS + w) * MR_WAY_BITS;
      rsp[base+MR_WAY_DATA_LSB+:SLOT_DATA_BITS] = mem_data[slot];
      rsp[base+MR_WAY_CHK_LSB+:SLOT_CHECK_BITS] = mem_check[slot];
      rsp[base+MR_WAY_ERR_LSB+:2] = mem_err[slot];
      rsp[base+MR_WAY_EXACT] = key_read && exact_at(bank, c, set, w, vrf, len, addr);
    end
    rsp[MR_READ_LSB+bank] = 1'b1;
    rsp[MR_SETS_LSB+bank*SET_BITS+:SET_BITS] = set[SET_BITS-1:0];
  endfunction

  function automatic void check_copy_key(int agent, logic [ADDR_BITS-1:0] addr, int family,
                                         logic [VRF_BITS-1:0] vrf, int len);
    int c = class_for(cur_family, cur_len);
    int top = (c >= 0 && cfg_p[c] > cur_len) ? cfg_p[c] : cur_len;
    if (family != cur_family || vrf != cur_vrf || len != cur_len)
      fail($sformatf("agent %0d READ_KEY with the wrong route fields", agent));
    if (mask_to(addr, cur_len) != cur_addr || mask_to(addr, top) != addr)
      fail($sformatf(
           "agent %0d READ_KEY address %h is no copy of %h/%0d", agent, addr, cur_addr, cur_len));
  endfunction

  // Placement must take the bank with the most free slots, lowest first
  function automatic void check_choice(int bank);
    int c = class_for(cur_family, cur_len);
    int kind = kind_of(c);
    int best = -1;
    int best_free = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      int set;
      if (!(own_en[b] && own_class[b] == c)) continue;
      set = set_of(b, c, cur_vrf, last_key_addr);
      if (has_room(b, set, kind) && free_slots(b, set) > best_free) begin
        best = b;
        best_free = free_slots(b, set);
      end
    end
    if (best != bank) fail($sformatf("insert chose bank %0d, expected %0d", bank, best));
  endfunction

  task automatic apply_op(input int agent, input logic [MQ_BITS-1:0] mq);
    logic [MOP_BITS-1:0] op = mq[MQ_OP_LSB+:MOP_BITS];
    int family = mq[MQ_FAMILY_LSB];
    logic [VRF_BITS-1:0] vrf = mq[MQ_VRF_LSB+:VRF_BITS];
    int len = mq[MQ_LEN_LSB+:LEN_BITS];
    logic [ADDR_BITS-1:0] addr = mq[MQ_ADDR_LSB+:ADDR_BITS];
    logic [NUM_BANKS-1:0] mask = mq[MQ_MASK_LSB+:NUM_BANKS];
    logic [NH_BITS-1:0] nh = mq[MQ_NH_LSB+:NH_BITS];
    logic evalid = mq[MQ_EVALID_LSB];
    int idx = mq[MQ_OVF_IDX_LSB+:OVF_IDX_BITS];
    logic [MR_BITS-1:0] rsp = random_bits();
    response_t item;

    for (int b = 0; b < NUM_BANKS; b++) rsp[MR_READ_LSB+b] = 1'b0;
    if (trace)
      $display(
          "%0t agent %0d op %0d fam %0d vrf %0d len %0d addr %h mask %b nh %h ev %0d idx %0d last %0d",
          $time,
          agent,
          op,
          family,
          vrf,
          len,
          addr,
          mask,
          nh,
          evalid,
          idx,
          agent == AGENT_INS ? ins_mq_last : del_mq_last
      );

    case (op)
      MOP_READ_KEY: begin
        int free_index = ovf_free_index();
        int exact_index = ovf_exact_index(family, vrf, len, addr);
        if (agent != AGENT_ECC) check_copy_key(agent, addr, family, vrf, len);
        if (agent == AGENT_INS && !pend_active) begin
          for (int i = 0; i < cur_copies; i++)
          if (addr == copy_addr(family, len, cur_addr, i)) copies_read[i] = 1;
        end
        last_key_addr = addr;
        for (int b = 0; b < NUM_BANKS; b++) begin
          int c = own_class[b];
          if (own_en[b] && cfg_en[c] && family_of_class(c) == family)
            fill_row(rsp, b, set_of(b, c, vrf, addr), c, 1, vrf, len, addr);
        end
        rsp[MR_OVF_HIT_LSB] = (exact_index >= 0);
        rsp[MR_OVF_FREE_LSB] = (free_index >= 0);
        rsp[MR_OVF_FIDX_LSB+:OVF_IDX_BITS] = (free_index >= 0) ? free_index : 0;
      end

      MOP_READ_MOVE: begin
        int victim = -1;
        int c;
        int kind;
        int width;
        int set;
        bit resident = 0;
        logic [TAG_BITS-1:0] tag = '0;
        logic [SET_BITS-1:0] index;
        logic [ADDR_BITS-1:0] home;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (mask[b]) begin
            if (victim >= 0) fail("READ_MOVE with more than one bank");
            victim = b;
          end
        end
        if (victim < 0) begin
          fail("READ_MOVE with no bank");
          victim = 0;
        end
        c = own_class[victim];
        kind = kind_of(c);
        width = tag_width(kind);
        set = mq[MQ_SETS_LSB+victim*SET_BITS+:SET_BITS];
        if (family != family_of_class(c)) fail("READ_MOVE with the wrong family");
        for (int t = 0; t < width; t++) tag[width-1-t] = addr[ADDR_BITS-1-t];
        if ((addr << width) != '0) fail("READ_MOVE address has bits beyond the tag");
        index = set[SET_BITS-1:0] ^ hash_of(victim, c, vrf, tag);
        home  = address_of(c, tag, index);

        // The victim must be a whole, readable entry of the row
        for (int w = 0; w < WAYS; w++)
        if (exact_at(victim, c, set, w, vrf, len, home)) resident = 1;
        if (!resident)
          fail($sformatf("READ_MOVE of bank %0d set %0d names no resident entry", victim, set));
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (own_en[b] && own_class[b] == c && cfg_en[c])
            fill_row(rsp, b, set_of(b, c, vrf, home), c, 1, vrf, len, home);
        end
        if (agent == AGENT_INS) begin
          moves_now++;
          foreach (victim_rows_now[i])
          if (victim_rows_now[i] == victim * SETS + set) row_twice_now = 1;
          victim_rows_now.push_back(victim * SETS + set);
          if (walk_writes_now > 0) fail("READ_MOVE after a walk write");
        end
      end

      MOP_READ_SETS: begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (mask[b]) fill_row(rsp, b, mq[MQ_SETS_LSB+b*SET_BITS+:SET_BITS], 0, 0, vrf, len, addr);
        end
      end

      MOP_DEF_READ: begin
        rsp[MR_DEF_VALID] = def_valid[family][vrf];
        rsp[MR_DEF_NH_LSB+:NH_BITS] = def_nh[family][vrf];
        rsp[MR_DEF_ERR_LSB+:2] = def_err[family][vrf];
      end

      MOP_OVF_READ: begin
        rsp[MR_OVE_VALID] = ovf_valid[idx];
        rsp[MR_OVE_FAMILY] = ovf_family[idx];
        rsp[MR_OVE_VRF_LSB+:VRF_BITS] = ovf_vrf[idx];
        rsp[MR_OVE_LEN_LSB+:LEN_BITS] = ovf_len[idx];
        rsp[MR_OVE_ADDR_LSB+:ADDR_BITS] = ovf_addr[idx];
        rsp[MR_OVE_NH_LSB+:NH_BITS] = ovf_nh[idx];
      end

      MOP_WRITE_ROW: begin
        int bank = -1;
        int set;
        bit removed = 0;
        bit added = 0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (mask[b]) begin
            if (bank >= 0) fail("WRITE_ROW with more than one bank");
            bank = b;
          end
        end
        if (bank < 0) begin
          fail("WRITE_ROW with no bank");
          bank = 0;
        end
        set = mq[MQ_SETS_LSB+bank*SET_BITS+:SET_BITS];
        if (agent == AGENT_INS && moves_now == 0) check_choice_if_added(bank, set, mq);
        if (agent == AGENT_INS && moves_now > 0) walk_writes_now++;
        for (int w = 0; w < WAYS; w++) begin
          int slot = slot_index(bank, set, w);
          logic [71:0] word = mq[MQ_ROW_LSB+w*SLOT_BITS+:SLOT_BITS];
          bit raw = mq[MQ_RAW_LSB+w];
          if (mq[MQ_OLDV_LSB+w] != mem_data[slot][SLOT_VALID_BIT])
            fail($sformatf("old_valid of bank %0d set %0d way %0d is wrong", bank, set, w));
          if (raw) begin
            if (mem_err[slot] != ERR_UNC)
              fail("raw write of a slot without an uncorrectable error");
            if (word != {mem_check[slot], mem_data[slot]})
              fail("raw write changed a poisoned slot");
          end else begin
            if (mem_err[slot] == ERR_UNC &&
                !(cur_op == OP_WRITE_SLOT && w == cur_loc_way && bank == cur_loc_bank))
              fail($sformatf("poisoned slot bank %0d set %0d way %0d re-encoded", bank, set, w));
            if (mem_data[slot][SLOT_VALID_BIT] && !word[SLOT_VALID_BIT]) removed = 1;
            if (!mem_data[slot][SLOT_VALID_BIT] && word[SLOT_VALID_BIT]) added = 1;
            if (!dead.exists(slot)) begin
              mem_data[slot]  = word[63:0];
              mem_check[slot] = fake_check(word[63:0]);
              mem_err[slot]   = sticky.exists(slot) ? ERR_CORR : ERR_NONE;
            end
            if (poison_word.exists(slot)) poison_word.delete(slot);
            touched[slot] = 1;
          end
        end
        if (agent == AGENT_INS && added && cur_copies > 1 && !pend_active)
          fail("copy written while the pending register is clear");
        if (agent == AGENT_INS && removed) rollback_writes++;
        if (agent == AGENT_INS && moves_now > 0 && presence_check) routes_present();
      end

      MOP_OVF_WRITE: begin
        if (idx >= OVF_DEPTH) fail("OVF_WRITE index out of range");
        else begin
          if (agent == AGENT_INS && ovf_valid[idx]) fail("insert overwrote a valid overflow entry");
          if (agent == AGENT_INS) ovf_spills++;
          ovf_valid[idx] = evalid;
          ovf_family[idx] = family[0];
          ovf_vrf[idx] = vrf;
          ovf_len[idx] = len[LEN_BITS-1:0];
          ovf_addr[idx] = addr;
          ovf_nh[idx] = nh;
        end
      end

      MOP_OVF_FLUSH: begin
        for (int i = 0; i < OVF_DEPTH; i++) if (ovf_vrf[i] == vrf) ovf_valid[i] = 1'b0;
      end

      MOP_OVF_UPDATE: begin
        if (agent != AGENT_DEL) fail("OVF_UPDATE from another engine than delete");
        for (int i = 0; i < OVF_DEPTH; i++) begin
          if (ovf_valid[i] && ovf_family[i] == family[0] && ovf_vrf[i] == vrf &&
              ovf_len[i] == len && mask_to(ovf_addr[i], len) == mask_to(addr, len)) begin
            if (evalid) ovf_nh[i] = nh;
            else ovf_valid[i] = 1'b0;
          end
        end
      end

      MOP_DEF_WRITE: begin
        def_valid[family][vrf] = evalid;
        def_nh[family][vrf] = nh;
        def_err[family][vrf] = ERR_NONE;
      end

      MOP_FLUSH: begin
        flush_active = evalid;
        flush_vrf = vrf;
        if (evalid) flush_raises++;
      end

      MOP_PENDING: begin
        if (evalid) begin
          pending_sets++;
          if (agent == AGENT_INS && (ins_cmd_ops != cur_copies + 1 ||
                                     last_ins_op != MOP_READ_KEY || copies_read.size() != cur_copies))
            fail($sformatf("pending register raised after %0d operations, %0d of %0d copies read",
                           ins_cmd_ops, copies_read.size(), cur_copies));
          if (agent == AGENT_INS && turn_up_slot >= 0) begin
            mem_data[turn_up_slot]  = turn_up_data;
            mem_check[turn_up_slot] = fake_check(turn_up_data);
            mem_err[turn_up_slot]   = ERR_NONE;
            turn_up_slot = -1;
          end
          if (family != cur_family || vrf != cur_vrf || len != cur_len || addr != cur_addr)
            fail("pending register set to a different route");
        end else begin
          pending_clears++;
        end
        pend_active = evalid;
        pend_family = family[0];
        pend_vrf = vrf;
        pend_len = len[LEN_BITS-1:0];
        pend_addr = addr;
      end

      MOP_NOP: ;

      default: fail($sformatf("agent %0d issued unexpected op %0d", agent, op));
    endcase

    item.due = cycle + RESPONSE_DELAY;
    item.agent = agent[AGENT_BITS-1:0];
    item.op = op;
    item.data = rsp;
    responses.push_back(item);
  endtask

  function automatic void check_choice_if_added(int bank, int set, logic [MQ_BITS-1:0] mq);
    for (int w = 0; w < WAYS; w++) begin
      logic [71:0] word = mq[MQ_ROW_LSB+w*SLOT_BITS+:SLOT_BITS];
      if (!mem_data[slot_index(bank, set, w)][SLOT_VALID_BIT] && word[SLOT_VALID_BIT]) begin
        check_choice(bank);
        return;
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (stall_period) slot_ok <= (cycle % MAINT_PERIOD == 0);
    else slot_ok <= ($urandom % 100) >= stall_percent;

    if (!rst_n) begin
      grant = -1;
      responses.delete();
      mrsp_valid <= 1'b0;
    end else begin
      if (ins_mq_valid && ins_mq_ready) begin
        logic [MOP_BITS-1:0] op;
        op = ins_mq_data[MQ_OP_LSB+:MOP_BITS];
        ins_slots++;
        transaction_ops++;
        if (grant < 0 && (op == MOP_READ_KEY || op == MOP_DEF_READ)) begin
          copy_ops = 0;
          copy_first_cycle = cycle;
        end
        copy_ops++;
        if (copy_ops > worst_copy_ops) worst_copy_ops = copy_ops;
        if (cycle - copy_first_cycle > worst_copy_cycles)
          worst_copy_cycles = cycle - copy_first_cycle;
        if (copy_ops > 19) fail($sformatf("one copy took %0d maintenance slots", copy_ops));
        if (op == MOP_READ_MOVE && ins_mq_last) fail("READ_MOVE ends a transaction");
        apply_op(AGENT_INS, ins_mq_data);
        ins_cmd_ops++;
        last_ins_op = op;
        grant = ins_mq_last ? -1 : AGENT_INS;
        if (ins_mq_last) end_walk();
      end else if (del_mq_valid && del_mq_ready) begin
        del_slots++;
        transaction_ops++;
        apply_op(AGENT_DEL, del_mq_data);
        grant = del_mq_last ? -1 : AGENT_DEL;
      end
      if (grant < 0 && transaction_ops > 0) begin
        if (transaction_ops > longest_transaction) longest_transaction = transaction_ops;
        transaction_ops = 0;
      end

      // Responses, with responses of other agents in between
      if (responses.size() > 0 && responses[0].due == cycle + 1) begin
        mrsp_valid <= 1'b1;
        mrsp_agent <= responses[0].agent;
        mrsp_op <= responses[0].op;
        mrsp_data <= responses[0].data;
        void'(responses.pop_front());
      end else if ($urandom % 6 == 0) begin
        mrsp_valid <= 1'b1;
        mrsp_agent <= ($urandom % 2) ? AGENT_ECC : AGENT_CSR;
        mrsp_op <= ($urandom % 2) ? MOP_READ_KEY : MOP_READ_SETS;
        mrsp_data <= random_bits();
      end else begin
        mrsp_valid <= 1'b0;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end


  // ---------------------------------------------------------------------------
  // Reference routes and table check

  logic [NH_BITS-1:0] ref_nh[key_t];
  int bank_copies[key_t];
  int ovf_copies[key_t];
  // ---------------------------------------------------------------------------
  // Walk checks

  int cmd_walks[$];

  // End of an insert transaction: a walk either wrote one row more than it
  // moved, or nothing
  function automatic void end_walk();
    if (moves_now > 0) begin
      if (moves_now > WALK_DEPTH) fail($sformatf("walk of %0d victims", moves_now));
      if (walk_writes_now > 0) begin
        if (walk_writes_now != moves_now + 1)
          fail($sformatf("walk of %0d victims wrote %0d rows", moves_now, walk_writes_now));
        walk_ok[moves_now] = walk_ok.exists(moves_now) ? walk_ok[moves_now] + 1 : 1;
        if (row_twice_now) rows_met_twice++;
        cmd_walks.push_back(moves_now);
      end else begin
        walk_failed[moves_now] = walk_failed.exists(moves_now) ? walk_failed[moves_now] + 1 : 1;
        cmd_walks.push_back(-moves_now);
      end
    end
    moves_now = 0;
    walk_writes_now = 0;
    victim_rows_now.delete();
    row_twice_now = 0;
  endfunction

  function automatic logic [NH_BITS-1:0] nh_at(int bank, int set, int way, int c);
    int kind = kind_of(c);
    logic [V6L_PAYLOAD_BITS-1:0] payload = payload_at(bank, set, way, entry_ways(kind));
    return NH_BITS'(field_of(payload, VRF_BITS + len_width(kind) + tag_width(kind), NH_BITS));
  endfunction

  // Every committed route must be found by a search after every write
  function automatic void routes_present();
    foreach (ref_nh[key]) begin
      int family = key[KEY_BITS-1];
      logic [VRF_BITS-1:0] vrf = key[KEY_BITS-2-:VRF_BITS];
      int len = key[ADDR_BITS+:LEN_BITS];
      logic [ADDR_BITS-1:0] addr = key[ADDR_BITS-1:0];
      int c = class_for(family, len);
      int copies = copies_for(family, len);
      if (len == 0 || ovf_exact_index(family, vrf, len, addr) >= 0) continue;
      if (copies == 0) begin
        fail($sformatf("route %h/%0d is in neither the banks nor the overflow store", addr, len));
        continue;
      end
      for (int i = 0; i < copies; i++) begin
        logic [ADDR_BITS-1:0] copy = copy_addr(family, len, addr, i);
        bit found = 0;
        for (int b = 0; b < NUM_BANKS && !found; b++) begin
          int set;
          if (!(own_en[b] && own_class[b] == c)) continue;
          set = set_of(b, c, vrf, copy);
          for (int w = 0; w < WAYS; w++) begin
            if (exact_at(b, c, set, w, vrf, len, copy)) found = nh_at(b, set, w, c) == ref_nh[key];
          end
        end
        if (!found)
          fail($sformatf("copy %h of %h/%0d vrf %0d lost in a walk", copy, addr, len, vrf));
      end
    end
  endfunction


  function automatic void check_table();
    bit seen[copy_key_t];
    bank_copies.delete();
    ovf_copies.delete();

    foreach (touched[slot]) begin
      int way = slot % WAYS;
      int set = (slot / WAYS) % SETS;
      int bank = slot / (WAYS * SETS);
      int c = own_class[bank];
      int kind;
      logic [V6L_PAYLOAD_BITS-1:0] payload;
      logic [VRF_BITS-1:0] vrf;
      int len;
      logic [TAG_BITS-1:0] tag;
      logic [ADDR_BITS-1:0] addr;
      key_t key;
      copy_key_t copy_key;
      int top;
      if (!own_en[bank] || !cfg_en[c]) continue;
      kind = kind_of(c);
      if (way % entry_ways(kind) != 0) continue;
      if (mem_err[slot] == ERR_UNC) continue;
      if (!mem_data[slot][SLOT_VALID_BIT]) begin
        for (int o = 0; o < entry_ways(kind); o++) begin
          if (mem_err[slot+o] != ERR_UNC && mem_data[slot+o] != '0)
            fail($sformatf(
                 "bank %0d set %0d way %0d holds a stale slot %h",
                 bank,
                 set,
                 way + o,
                 mem_data[slot+o]
                 ));
        end
        continue;
      end
      if (!entry_ok(bank, set, way, kind)) begin
        fail($sformatf("bank %0d set %0d way %0d holds a broken entry", bank, set, way));
        continue;
      end
      payload = payload_at(bank, set, way, entry_ways(kind));
      vrf = field_of(payload, 0, VRF_BITS);
      len = field_of(payload, VRF_BITS, len_width(kind));
      tag = field_of(payload, VRF_BITS + len_width(kind), tag_width(kind));
      addr = address_of(c, tag, set[SET_BITS-1:0] ^ hash_of(bank, c, vrf, tag));
      key = make_key(family_of_class(c), vrf, len, mask_to(addr, len));
      top = (cfg_p[c] > len) ? cfg_p[c] : len;
      if (mask_to(addr, top) != addr) fail("entry tag has bits beyond its copy");
      if (!ref_nh.exists(key)) begin
        fail($sformatf(
             "bank %0d set %0d way %0d holds an unknown route %h/%0d vrf %0d",
             bank,
             set,
             way,
             addr,
             len,
             vrf
             ));
        continue;
      end
      if (field_of(payload, VRF_BITS + len_width(kind) + tag_width(kind), NH_BITS) != ref_nh[key])
        fail($sformatf("route %h/%0d has the wrong next hop", addr, len));
      if (class_for(family_of_class(c), len) != c) fail("route stored in the wrong class");
      copy_key = {key, addr};
      if (seen.exists(copy_key)) begin
        if (!repeats_allowed) fail($sformatf("copy %h of a /%0d stored twice", addr, len));
        continue;
      end
      seen[copy_key]   = 1;
      bank_copies[key] = bank_copies.exists(key) ? bank_copies[key] + 1 : 1;
    end

    for (int i = 0; i < OVF_DEPTH; i++) begin
      key_t key;
      if (!ovf_valid[i]) continue;
      key = make_key(ovf_family[i], ovf_vrf[i], ovf_len[i], mask_to(ovf_addr[i], ovf_len[i]));
      if (!ref_nh.exists(key)) fail($sformatf("overflow entry %0d holds an unknown route", i));
      else if (ovf_nh[i] != ref_nh[key]) fail($sformatf("overflow entry %0d next hop wrong", i));
      ovf_copies[key] = ovf_copies.exists(key) ? ovf_copies[key] + 1 : 1;
    end

    foreach (ref_nh[key]) begin
      int family = key[KEY_BITS-1];
      logic [VRF_BITS-1:0] vrf = key[KEY_BITS-2-:VRF_BITS];
      int len = key[ADDR_BITS+:LEN_BITS];
      int in_banks = bank_copies.exists(key) ? bank_copies[key] : 0;
      int in_ovf = ovf_copies.exists(key) ? ovf_copies[key] : 0;
      if (len == 0) begin
        if (!def_valid[family][vrf] || def_nh[family][vrf] != ref_nh[key])
          fail($sformatf("default of family %0d vrf %0d missing or wrong", family, vrf));
        continue;
      end
      if (in_ovf > 1) fail("route held twice in the overflow store");
      if (!((in_ovf == 1 && in_banks == 0) || (in_ovf == 0 && in_banks == copies_for(
              family, len
          ) && in_banks > 0)))
        fail($sformatf(
             "route %h/%0d vrf %0d: %0d bank copies (want %0d), %0d overflow",
             key[ADDR_BITS-1:0],
             len,
             vrf,
             in_banks,
             copies_for(
                 family, len
             ),
             in_ovf
             ));
    end

    for (int f = 0; f < 2; f++) begin
      for (int v = 0; v < VRFS; v++) begin
        if (def_valid[f][v] && def_err[f][v] != ERR_UNC && !ref_nh.exists(
                make_key(f, v[VRF_BITS-1:0], 0, '0)
            ))
          fail($sformatf("stale default family %0d vrf %0d", f, v));
      end
    end

    foreach (poison_word[slot]) begin
      if (mem_err[slot] != ERR_UNC || {mem_check[slot], mem_data[slot]} != poison_word[slot])
        fail($sformatf("poisoned slot %0d changed", slot));
    end

    if (pend_active) fail("pending register left set");
    if (flush_active) fail("flush register left set");
  endfunction

  // ---------------------------------------------------------------------------
  // Commands

  int stat_count[string];
  int stat_max[string];
  int stat_total[string];
  int status_seen[NUM_STATUS];

  function automatic void note_slots(string name, int slots);
    if (!stat_count.exists(name)) begin
      stat_count[name] = 0;
      stat_max[name]   = 0;
      stat_total[name] = 0;
    end
    stat_count[name]++;
    stat_total[name] += slots;
    if (slots > stat_max[name]) stat_max[name] = slots;
  endfunction

  task automatic issue_command(input int op, input int family, input logic [VRF_BITS-1:0] vrf,
                               input int len, input logic [ADDR_BITS-1:0] addr,
                               input logic [NH_BITS-1:0] nh, input bit space, input int bank,
                               input int index, input int way, input logic [63:0] wdata,
                               output int status, output int slots);
    longint start_cycle;
    int slots_before = ins_slots + del_slots;
    cur_op = op;
    cur_family = family;
    cur_vrf = vrf;
    cur_len = len;
    cur_addr = mask_to(addr, len);
    cur_copies = copies_for(family, len);
    cur_loc_way = way;
    cur_loc_bank = bank;
    cur_loc_set = index;
    ins_cmd_ops = 0;
    copies_read.delete();
    cmd_walks.delete();
    @(posedge clk);
    cmd_op <= op[3:0];
    cmd_family <= family[0];
    cmd_vrf <= vrf;
    cmd_len <= len[LEN_BITS-1:0];
    cmd_addr <= (op == OP_WRITE_SLOT) ? addr : mask_to(addr, len);
    cmd_nh <= nh;
    cmd_loc_space <= space;
    cmd_loc_bank <= bank[BANK_BITS-1:0];
    cmd_loc_index <= index[LOC_INDEX_BITS-1:0];
    cmd_loc_way <= way[WAY_BITS-1:0];
    cmd_wdata <= wdata;
    if (op == OP_INSERT) ins_start_valid <= 1'b1;
    else del_start_valid <= 1'b1;
    start_cycle = cycle;
    do
      @(posedge clk);
    while (!((ins_start_valid && ins_start_ready) || (del_start_valid && del_start_ready)));
    ins_start_valid <= 1'b0;
    del_start_valid <= 1'b0;
    do begin
      @(posedge clk);
      if (cycle - start_cycle > COMMAND_TIMEOUT) $fatal(1, "command %0d never completed", op);
    end while (!(ins_done_valid || del_done_valid));
    status = (op == OP_INSERT) ? ins_done_status : del_done_status;
    if (ins_done_valid && del_done_valid) fail("both engines completed at once");
    if ((op == OP_INSERT) != ins_done_valid) fail("completion from the wrong engine");
    slots = ins_slots + del_slots - slots_before;
    status_seen[status]++;
    cur_op = 0;
  endtask

  function automatic string status_name(int status);
    case (status)
      ST_OK: return "OK";
      ST_EXISTS: return "EXISTS";
      ST_NOT_FOUND: return "NOT_FOUND";
      ST_FULL: return "FULL";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  // Insert, delete or modify with the expected outcome from the reference
  task automatic route_command(input int op, input int family, input logic [VRF_BITS-1:0] vrf,
                               input int len, input logic [ADDR_BITS-1:0] raw_addr,
                               input logic [NH_BITS-1:0] nh, output int status);
    logic [ADDR_BITS-1:0] addr = mask_to(raw_addr, len);
    key_t key = make_key(family, vrf, len, addr);
    bit present = ref_nh.exists(key);
    int copies = copies_for(family, len);
    int c = class_for(family, len);
    bit room = 1;
    bit ovf_room = (ovf_free_index() >= 0);
    int slots;
    int sets_before;
    int clears_before;

    // Room for every copy, before any is written
    if (op == OP_INSERT && copies > 0) begin
      for (int i = 0; i < copies; i++) begin
        logic [ADDR_BITS-1:0] copy = copy_addr(family, len, addr, i);
        bit copy_room = 0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (own_en[b] && own_class[b] == c && has_room(b, set_of(b, c, vrf, copy), kind_of(c)))
            copy_room = 1;
        end
        if (!copy_room) room = 0;
      end
    end

    sets_before   = pending_sets;
    clears_before = pending_clears;
    issue_command(op, family, vrf, len, addr, nh, 0, 0, 0, 0, '0, status, slots);
    if (op == OP_INSERT && status == ST_EXISTS &&
        (pending_sets != sets_before || pending_clears != clears_before))
      fail("insert of an existing route touched the pending register");

    case (op)
      OP_INSERT: begin
        if (present) begin
          if (status != ST_EXISTS)
            fail($sformatf("insert of a present route gave %s", status_name(status)));
        end else if (status == ST_OK) begin
          ref_nh[key] = nh;
        end else if (status == ST_FULL) begin
          if (ovf_room) fail("FULL with a free overflow entry");
          if (copies == 1 && room) fail("FULL although a candidate row had room");
        end else begin
          fail($sformatf("insert gave %s", status_name(status)));
        end
      end
      OP_DELETE: begin
        if (status != (present ? ST_OK : ST_NOT_FOUND))
          fail(
              $sformatf(
              "delete of %s route gave %s", present ? "a present" : "an absent", status_name(status)
              ));
        if (present) ref_nh.delete(key);
      end
      default: begin
        if (status != (present ? ST_OK : ST_NOT_FOUND))
          fail(
              $sformatf(
              "modify of %s route gave %s", present ? "a present" : "an absent", status_name(status)
              ));
        if (present) ref_nh[key] = nh;
      end
    endcase

    check_table();

    // Where the route went and what it cost
    if (op == OP_INSERT && status == ST_OK && len > 0) begin
      if (ovf_copies.exists(key) && copies == 1 && room)
        fail("single-copy route spilled although a candidate row had room");
      if (ovf_copies.exists(key)) note_slots("insert to overflow", slots);
      else if (copies == 1) begin
        note_slots("insert, one copy", slots);
        if (slots > 18) fail($sformatf("insert of one copy took %0d slots", slots));
      end else begin
        note_slots($sformatf("insert, %0d copies", copies), slots);
        if (slots > 19 * copies + 2)
          fail($sformatf("insert of %0d copies took %0d slots", copies, slots));
      end
    end else if (op != OP_INSERT && status == ST_OK && len > 0) begin
      int n = (copies > 0) ? copies : 1;
      note_slots($sformatf("%s, %0d copies", op == OP_DELETE ? "delete" : "modify", n), slots);
      if (slots > 2 * n + 1)
        fail($sformatf("delete/modify of %0d copies took %0d slots", n, slots));
    end else if (op == OP_INSERT && status == ST_EXISTS) begin
      note_slots("insert, exists", slots);
    end else if (status == ST_NOT_FOUND) begin
      note_slots("delete/modify, not found", slots);
    end
  endtask

  task automatic expect_route(input int op, input int family, input int vrf, input int len,
                              input logic [ADDR_BITS-1:0] addr, input int nh, input int expected);
    int status;
    route_command(op, family, vrf[VRF_BITS-1:0], len, addr, nh[NH_BITS-1:0], status);
    if (status != expected)
      fail(
          $sformatf(
          "op %0d of /%0d gave %s, expected %s", op, len, status_name(status), status_name(expected)
          ));
  endtask

  // Address with the given top bits, left aligned
  function automatic logic [ADDR_BITS-1:0] addr_top(int family, longint value, int bits);
    logic [ADDR_BITS-1:0] addr = '0;
    for (int i = 0; i < bits; i++) addr[ADDR_BITS-1-i] = value[bits-1-i];
    return addr;
  endfunction

  function automatic logic [ADDR_BITS-1:0] random_addr();
    logic [ADDR_BITS-1:0] addr;
    for (int i = 0; i < ADDR_BITS; i += 32) addr = ADDR_BITS'({addr, 32'($urandom)});
    return addr;
  endfunction

  function automatic void clear_routes();
    ref_nh.delete();
    clear_table();
  endfunction

  function automatic void set_classes_off();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      cfg_en[c]  = 0;
      cfg_min[c] = 0;
      cfg_max[c] = 0;
      cfg_p[c]   = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      own_en[b] = 0;
      own_class[b] = 0;
    end
  endfunction

  function automatic void set_class(int c, int min_len, int max_len, int p, int first_bank,
                                    int last_bank);
    cfg_en[c]  = 1;
    cfg_min[c] = min_len;
    cfg_max[c] = max_len;
    cfg_p[c]   = p;
    for (int b = first_bank; b <= last_bank; b++) begin
      own_en[b] = 1;
      own_class[b] = c;
    end
  endfunction

  // A random route of the family, lengths from the list
  task automatic churn(input int family, input int commands, input int vrfs, input int lengths[$]);
    key_t keys[$];
    for (int n = 0; n < commands; n++) begin
      int choice = $urandom % 10;
      int op;
      int len;
      logic [VRF_BITS-1:0] vrf;
      logic [ADDR_BITS-1:0] addr;
      int status;
      case (n % 64)
        0: stall_percent = 0;
        16: stall_percent = 70;
        32: stall_percent = 30;
        default: ;
      endcase
      stall_period = (n % 64 >= 48);
      keys.delete();
      foreach (ref_nh[key]) if (key[KEY_BITS-1] == family[0]) keys.push_back(key);
      if (choice < 6 || keys.size() == 0) begin
        op   = OP_INSERT;
        len  = lengths[$urandom%lengths.size()];
        vrf  = $urandom % vrfs;
        addr = random_addr();
        if (choice == 0 && keys.size() > 0) begin
          key_t key = keys[$urandom%keys.size()];
          len  = key[ADDR_BITS+:LEN_BITS];
          vrf  = key[KEY_BITS-2-:VRF_BITS];
          addr = key[ADDR_BITS-1:0];
        end
      end else begin
        key_t key = keys[$urandom%keys.size()];
        op   = (choice < 8) ? OP_DELETE : OP_MODIFY;
        len  = key[ADDR_BITS+:LEN_BITS];
        vrf  = key[KEY_BITS-2-:VRF_BITS];
        addr = key[ADDR_BITS-1:0];
        if ($urandom % 8 == 0) addr = random_addr();
      end
      route_command(op, family, vrf, len, addr, NH_BITS'($urandom), status);
    end
    stall_percent = 0;
    stall_period  = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Directed pieces

  task automatic basic_route(input int family, input int len, input logic [ADDR_BITS-1:0] addr);
    expect_route(OP_INSERT, family, 1, len, addr, 3, ST_OK);
    expect_route(OP_INSERT, family, 1, len, addr, 4, ST_EXISTS);
    expect_route(OP_MODIFY, family, 1, len, addr, 7, ST_OK);
    expect_route(OP_DELETE, family, 1, len, addr, 0, ST_OK);
    expect_route(OP_DELETE, family, 1, len, addr, 0, ST_NOT_FOUND);
    expect_route(OP_MODIFY, family, 1, len, addr, 1, ST_NOT_FOUND);
  endtask

  task automatic default_route(input int family);
    int vrf = VRFS - 1;
    expect_route(OP_INSERT, family, vrf, 0, '0, 5, ST_OK);
    expect_route(OP_INSERT, family, vrf, 0, '0, 6, ST_EXISTS);
    expect_route(OP_MODIFY, family, vrf, 0, '0, 2, ST_OK);
    expect_route(OP_DELETE, family, vrf, 0, '0, 0, ST_OK);
    expect_route(OP_DELETE, family, vrf, 0, '0, 0, ST_NOT_FOUND);
    expect_route(OP_MODIFY, family, vrf, 0, '0, 0, ST_NOT_FOUND);

    // An uncorrectable default counts as absent
    def_valid[family][vrf] = 1'b1;
    def_err[family][vrf]   = ERR_UNC;
    expect_route(OP_DELETE, family, vrf, 0, '0, 0, ST_NOT_FOUND);
    expect_route(OP_INSERT, family, vrf, 0, '0, 9, ST_OK);
    if (def_err[family][vrf] != ERR_NONE) fail("poisoned default not rewritten");
    expect_route(OP_DELETE, family, vrf, 0, '0, 0, ST_OK);
  endtask

  // Error classes in a row the insert writes
  task automatic error_rows(input int family, input int len, input logic [ADDR_BITS-1:0] addr);
    int c = class_for(family, len);
    int slot;
    int poisoned;
    logic [63:0] kept;
    int status;
    expect_route(OP_INSERT, family, 2, len, addr, 1, ST_OK);

    // Mark every slot of the route's rows corrected, poison one free slot
    poisoned = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!(own_en[b] && own_class[b] == c)) continue;
      for (int w = 0; w < WAYS; w++) begin
        slot = slot_index(b, set_of(b, c, 2, mask_to(addr, len)), w);
        if (mem_data[slot][SLOT_VALID_BIT]) mem_err[slot] = ERR_CORR;
        else if (poisoned < 0) begin
          poisoned = slot;
          mem_data[slot] = 64'h8000_0000_0000_0001 | 64'(w);
          mem_err[slot] = ERR_UNC;
          poison_word[slot] = {mem_check[slot], mem_data[slot]};
        end
      end
    end
    kept = (poisoned >= 0) ? mem_data[poisoned] : '0;

    // The same row again, from a neighbour that lands on it
    route_command(OP_INSERT, family, 2, len, addr ^ (1 << (ADDR_BITS - len)), 2, status);
    check_table();
    if (poisoned >= 0 && mem_data[poisoned] != kept) fail("poisoned slot rewritten");

    // Read the poisoned slot back, then clear it through WRITE_SLOT
    if (poisoned >= 0) begin
      int slots;
      int way = poisoned % WAYS;
      int set = (poisoned / WAYS) % SETS;
      int bank = poisoned / (WAYS * SETS);
      issue_command(OP_READ_SLOT, 0, 0, 0, '0, 0, 0, bank, set, way, '0, status, slots);
      if (status != ST_OK || del_rd_data != mem_data[poisoned] || del_rd_err != ERR_UNC ||
          del_rd_check != mem_check[poisoned])
        fail("READ_SLOT of a poisoned slot");
      if (slots != 1) fail($sformatf("READ_SLOT took %0d slots", slots));
      issue_command(OP_WRITE_SLOT, 0, 0, 0, '0, 0, 0, bank, set, way, '0, status, slots);
      poison_word.delete(poisoned);
      if (status != ST_OK || mem_err[poisoned] != ERR_NONE || mem_data[poisoned] != '0)
        fail("WRITE_SLOT of a poisoned slot");
      if (slots != 2) fail($sformatf("WRITE_SLOT took %0d slots", slots));
    end
    check_table();
  endtask

  // A resident route whose copy 0 was lost to an uncorrectable error, or
  // emptied. The check phase finds a later copy, so the insert completes
  // EXISTS without touching the pending register or any slot. With turn_up,
  // copy 1 is gone too and comes back when the pending register goes up, as
  // if written between the check and its placement. The insert then takes
  // out the copy 0 it placed behind the pending register.
  task automatic late_exists(input int family, input int len, input logic [ADDR_BITS-1:0] raw_addr,
                             input bit emptied, input bit turn_up);
    logic [ADDR_BITS-1:0] addr = mask_to(raw_addr, len);
    int c = class_for(family, len);
    int copies = copies_for(family, len);
    int lost[2] = '{-1, -1};
    logic [63:0] saved_data;
    logic [7:0] saved_check;
    int status;
    int slots;

    expect_route(OP_INSERT, family, 3, len, addr, 5, ST_OK);
    for (int i = 0; i < 2; i++) begin
      logic [ADDR_BITS-1:0] copy = copy_addr(family, len, addr, i);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!(own_en[b] && own_class[b] == c)) continue;
        for (int w = 0; w < WAYS; w++)
        if (exact_at(b, c, set_of(b, c, 3, copy), w, 3, len, copy))
          lost[i] = slot_index(b, set_of(b, c, 3, copy), w);
      end
    end
    if (copies < 2 || lost[0] < 0 || lost[1] < 0) begin
      fail("late exists: copies 0 and 1 not found after the insert");
      return;
    end
    saved_data  = mem_data[lost[0]];
    saved_check = mem_check[lost[0]];
    if (emptied) begin
      mem_data[lost[0]]  = '0;
      mem_check[lost[0]] = fake_check('0);
    end else begin
      mem_err[lost[0]] = ERR_UNC;
    end
    if (turn_up) begin
      turn_up_data = mem_data[lost[1]];
      turn_up_slot = lost[1];
      mem_data[lost[1]] = '0;
      mem_check[lost[1]] = fake_check('0);
    end

    reset_stats();
    issue_command(OP_INSERT, family, 3, len, addr, 6, 0, 0, 0, 0, '0, status, slots);
    if (status != ST_EXISTS)
      fail($sformatf("late exists: insert gave %s, expected EXISTS", status_name(status)));
    if (turn_up_slot >= 0) begin
      fail("late exists: copy 1 never came back");
      turn_up_slot = -1;
    end
    if (turn_up && (pending_sets != 1 || pending_clears != 1))
      fail("late exists: pending register not set and cleared once");
    if (!turn_up && (pending_sets != 0 || pending_clears != 0))
      fail("late exists: pending register used although a copy was found in the check");
    if (!turn_up && slots > copies + 1)
      fail($sformatf("late exists: %0d slots for a check of %0d copies", slots, copies));
    if (slots > 21 * copies)
      fail($sformatf("late exists: %0d slots for %0d copies", slots, copies));
    for (int i = 0; i < copies; i++) begin
      logic [ADDR_BITS-1:0] copy = copy_addr(family, len, addr, i);
      int found = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!(own_en[b] && own_class[b] == c)) continue;
        for (int w = 0; w < WAYS; w++) begin
          int set = set_of(b, c, 3, copy);
          if (exact_at(b, c, set, w, 3, len, copy)) begin
            found++;
            if (nh_at(b, set, w, c) != 5) fail($sformatf("late exists: copy %0d next hop changed", i));
          end
        end
      end
      if (found != ((i == 0) ? 0 : 1))
        fail($sformatf("late exists: copy %0d held %0d times", i, found));
    end
    if (emptied && (mem_data[lost[0]] != '0 || mem_err[lost[0]] != ERR_NONE))
      fail("late exists: the emptied copy 0 was written");
    if (!emptied && (mem_err[lost[0]] != ERR_UNC || mem_data[lost[0]] != saved_data ||
                     mem_check[lost[0]] != saved_check))
      fail("late exists: the poisoned copy 0 was rewritten");

    // Copy 0 back in place, then the whole table must agree again
    mem_data[lost[0]] = saved_data;
    mem_check[lost[0]] = saved_check;
    mem_err[lost[0]] = ERR_NONE;
    check_table();
  endtask

  // A copy that WRITE_SLOT left in a bank of another class of the family
  // counts as present: the insert completes EXISTS with nothing written
  task automatic other_class_exists(input int len, input int copy, input logic [ADDR_BITS-1:0] raw_addr,
                                  input int other, input int bank);
    logic [ADDR_BITS-1:0] addr = mask_to(raw_addr, len);
    logic [ADDR_BITS-1:0] copy_address = copy_addr(0, len, addr, copy);
    int set = set_of(bank, other, 2, copy_address);
    int status;
    int slots;
    int placed = 0;

    put_entry(bank, 0, other, 2, len, copy_address, 7, ERR_NONE);
    reset_stats();
    issue_command(OP_INSERT, 0, 2, len, addr, 6, 0, 0, 0, 0, '0, status, slots);
    if (status != ST_EXISTS)
      fail($sformatf("other-class copy: insert of /%0d gave %s, expected EXISTS", len,
                     status_name(status)));
    if (pending_sets != 0 || pending_clears != 0)
      fail("other-class copy: pending register used");
    if (!exact_at(bank, other, set, 0, 2, len, copy_address) || nh_at(bank, set, 0, other) != 7)
      fail("other-class copy: the resident copy changed");
    foreach (touched[slot]) if (mem_data[slot][SLOT_VALID_BIT]) placed++;
    if (placed != 1)
      fail($sformatf("other-class copy: %0d valid slots after EXISTS, expected 1", placed));

    // Take it out again, so the table holds only committed routes
    for (int w = 0; w < WAYS; w++) begin
      mem_data[slot_index(bank, set, w)]  = '0;
      mem_check[slot_index(bank, set, w)] = fake_check('0);
    end
    check_table();
  endtask

  // Slot access to a route entry and an overflow entry
  task automatic slot_access(input int family, input int len, input logic [ADDR_BITS-1:0] addr);
    int c = class_for(family, len);
    int status;
    int slots;
    int found = -1;
    logic [63:0] beat;
    logic [ADDR_BITS-1:0] prefix;
    int idx;
    expect_route(OP_INSERT, family, 3, len, addr, 6, ST_OK);
    for (int b = 0; b < NUM_BANKS && found < 0; b++) begin
      int set;
      if (!(own_en[b] && own_class[b] == c)) continue;
      set = set_of(b, c, 3, mask_to(addr, len));
      for (int w = 0; w < WAYS; w++)
      if (exact_at(b, c, set, w, 3, len, mask_to(addr, len))) found = slot_index(b, set, w);
    end
    if (found < 0) fail("slot_access: route not placed");
    else begin
      mem_err[found] = ERR_CORR;
      issue_command(OP_READ_SLOT, 0, 0, 0, '0, 0, 0, found / (WAYS * SETS), (found / WAYS) % SETS,
                    found % WAYS, '0, status, slots);
      if (status != ST_OK || del_rd_data != mem_data[found] || del_rd_err != ERR_CORR ||
          del_rd_check != mem_check[found])
        fail("READ_SLOT of a route entry");
      mem_err[found] = ERR_NONE;
    end
    expect_route(OP_DELETE, family, 3, len, addr, 0, ST_OK);

    // Overflow entry written and read back, then deleted as a route
    idx = ovf_free_index();
    if (idx < 0) fail("slot_access: overflow store full");
    beat = '0;
    beat[OVE_VALID_BIT] = 1'b1;
    beat[OVE_FAMILY_BIT] = family[0];
    beat[OVE_LEN_LSB+:LEN_BITS] = len[LEN_BITS-1:0];
    beat[OVE_VRF_LSB+:VRF_BITS] = 3;
    beat[OVE_NH_LSB+:NH_BITS] = 5;
    prefix = mask_to(addr ^ {ADDR_BITS{1'b1}}, len);
    issue_command(OP_WRITE_SLOT, family, 0, 0, prefix, 0, 1, 0, idx, 0, beat, status, slots);
    if (status != ST_OK || slots != 1) fail("WRITE_SLOT of an overflow entry");
    ref_nh[make_key(family, 3, len, prefix)] = 5;
    check_table();
    issue_command(OP_READ_SLOT, 0, 0, 0, '0, 0, 1, 0, idx, 0, '0, status, slots);
    if (status != ST_OK || del_rd_data != beat || del_rd_prefix != prefix || slots != 1)
      fail($sformatf("READ_SLOT of an overflow entry: %h %h", del_rd_data, del_rd_prefix));
    expect_route(OP_MODIFY, family, 3, len, prefix, 8, ST_OK);
    expect_route(OP_DELETE, family, 3, len, prefix, 0, ST_OK);
    if (ovf_valid[idx]) fail("overflow entry not deleted");
  endtask

  // A route that WRITE_SLOT stores a second time in its own row, above the
  // entry the insert placed. MODIFY must give both the new next hop and
  // DELETE must clear both, each with the one row write of its copy. With
  // poisoned set, a third copy on an uncorrectable slot must count as absent
  // and keep its word.
  task automatic repeated_copies(input int family, input int len,
                                 input logic [ADDR_BITS-1:0] raw_addr, input bit poisoned);
    int c = class_for(family, len);
    int kind = kind_of(c);
    int ways = entry_ways(kind);
    logic [VRF_BITS-1:0] vrf = 5;
    logic [ADDR_BITS-1:0] addr = mask_to(raw_addr, len);
    int bank = -1;
    int set = 0;
    int way = -1;
    int spare = -1;
    int third = -1;
    int status;
    int slots;

    if (copies_for(family, len) != 1) fail("repeated_copies: route must be a single copy");
    expect_route(OP_INSERT, family, vrf, len, addr, 11, ST_OK);
    for (int b = 0; b < NUM_BANKS && bank < 0; b++) begin
      int row_set;
      if (!(own_en[b] && own_class[b] == c)) continue;
      row_set = set_of(b, c, vrf, addr);
      for (int w = 0; w < WAYS; w += ways) begin
        if (exact_at(b, c, row_set, w, vrf, len, addr)) begin
          bank = b;
          set  = row_set;
          way  = w;
        end
      end
    end
    if (bank < 0) begin
      fail("repeated_copies: route not placed in a bank");
      return;
    end

    // Free positions above the entry
    for (int w = way + ways; w + ways <= WAYS; w += ways) begin
      bit all_free = 1;
      for (int o = 0; o < ways; o++) if (!slot_free(slot_index(bank, set, w + o))) all_free = 0;
      if (all_free && spare < 0) spare = w;
      else if (all_free && third < 0) third = w;
    end
    if (spare < 0) begin
      fail("repeated_copies: no free position above the entry");
      return;
    end
    if (poisoned && third < 0) fail("repeated_copies: no room for the poisoned copy");

    // Second copy, and the third, through WRITE_SLOT
    for (int o = 0; o < ways; o++) begin
      logic [63:0] word = mem_data[slot_index(bank, set, way + o)];
      issue_command(OP_WRITE_SLOT, family, 0, 0, '0, 0, 0, bank, set, spare + o, word, status,
                    slots);
      if (status != ST_OK) fail("repeated_copies: WRITE_SLOT of the second copy");
      if (poisoned && third >= 0) begin
        issue_command(OP_WRITE_SLOT, family, 0, 0, '0, 0, 0, bank, set, third + o, word, status,
                      slots);
        if (status != ST_OK) fail("repeated_copies: WRITE_SLOT of the third copy");
      end
    end
    if (!exact_at(bank, c, set, spare, vrf, len, addr))
      fail("repeated_copies: second copy not stored");
    if (poisoned && third >= 0) begin
      for (int o = 0; o < ways; o++) begin
        int slot = slot_index(bank, set, third + o);
        mem_err[slot] = ERR_UNC;
        poison_word[slot] = {mem_check[slot], mem_data[slot]};
      end
    end

    repeats_allowed = 1;
    check_table();
    expect_route(OP_MODIFY, family, vrf, len, addr, 12, ST_OK);
    if (nh_at(bank, set, way, c) != 12 || nh_at(bank, set, spare, c) != 12)
      fail($sformatf("MODIFY left next hops %0d and %0d in one row", nh_at(bank, set, way, c),
                     nh_at(bank, set, spare, c)));
    expect_route(OP_DELETE, family, vrf, len, addr, 0, ST_OK);
    for (int o = 0; o < ways; o++) begin
      if (mem_data[slot_index(bank, set, way+o)][SLOT_VALID_BIT] ||
          mem_data[slot_index(bank, set, spare+o)][SLOT_VALID_BIT])
        fail("DELETE left a copy of the route in its row");
    end
    expect_route(OP_DELETE, family, vrf, len, addr, 0, ST_NOT_FOUND);
    repeats_allowed = 0;
    clear_routes();
  endtask

  // A route of class c with a second entry placed through the backdoor, as
  // WRITE_SLOT would, in the row its address gives in a bank of class other
  // of the same family, at that bank's entry width. MODIFY must rewrite both
  // entries and DELETE must empty both.
  task automatic other_class_copy(input int c, input int other, input int len,
                                  input logic [ADDR_BITS-1:0] raw_addr);
    int family = family_of_class(c);
    logic [VRF_BITS-1:0] vrf = 2;
    logic [ADDR_BITS-1:0] addr = mask_to(raw_addr, len);
    key_t key = make_key(family, vrf, len, addr);
    int bank = -1;
    int set = 0;
    int way = -1;
    int copy_bank = -1;
    int copy_set;
    int copy_way;
    int status;
    int slots;

    if (class_for(family, len) != c || copies_for(family, len) != 1)
      fail("other_class_copy: route must be a single copy of its class");
    if (family_of_class(other) != family) fail("other_class_copy: classes of two families");
    expect_route(OP_INSERT, family, vrf, len, addr, 5, ST_OK);
    for (int b = 0; b < NUM_BANKS && bank < 0; b++) begin
      int row_set;
      if (!(own_en[b] && own_class[b] == c)) continue;
      row_set = set_of(b, c, vrf, addr);
      for (int w = 0; w < WAYS; w += entry_ways(kind_of(c))) begin
        if (exact_at(b, c, row_set, w, vrf, len, addr)) begin
          bank = b;
          set  = row_set;
          way  = w;
        end
      end
    end
    for (int b = 0; b < NUM_BANKS && copy_bank < 0; b++)
      if (own_en[b] && own_class[b] == other) copy_bank = b;
    if (bank < 0 || copy_bank < 0) begin
      fail("other_class_copy: no entry placed, or no bank of the other class");
      return;
    end
    copy_set = set_of(copy_bank, other, vrf, addr);
    copy_way = free_position(copy_bank, copy_set, kind_of(other));
    if (copy_way < 0) begin
      fail("other_class_copy: no room for the copy");
      return;
    end
    put_entry(copy_bank, copy_way, other, vrf, len, addr, 5, ERR_NONE);
    if (!exact_at(copy_bank, other, copy_set, copy_way, vrf, len, addr))
      fail("other_class_copy: copy not stored");

    // The table check counts copies per class, so the commands go straight
    // to the engine while the extra entry is held
    issue_command(OP_MODIFY, family, vrf, len, addr, 6, 0, 0, 0, 0, '0, status, slots);
    if (status != ST_OK) fail($sformatf("MODIFY gave %s", status_name(status)));
    if (nh_at(bank, set, way, c) != 6 || nh_at(copy_bank, copy_set, copy_way, other) != 6)
      fail($sformatf("MODIFY left next hops %0d (class %0d) and %0d (class %0d)",
                     nh_at(bank, set, way, c), c, nh_at(copy_bank, copy_set, copy_way, other),
                     other));
    if (!exact_at(copy_bank, other, copy_set, copy_way, vrf, len, addr))
      fail("MODIFY broke the copy of the other class");
    issue_command(OP_DELETE, family, vrf, len, addr, 0, 0, 0, 0, 0, '0, status, slots);
    if (status != ST_OK) fail($sformatf("DELETE gave %s", status_name(status)));
    for (int o = 0; o < entry_ways(kind_of(c)); o++)
      if (mem_data[slot_index(bank, set, way + o)][SLOT_VALID_BIT])
        fail("DELETE left the entry of the route's own class");
    for (int o = 0; o < entry_ways(kind_of(other)); o++)
      if (mem_data[slot_index(copy_bank, copy_set, copy_way + o)][SLOT_VALID_BIT])
        fail($sformatf("DELETE left the copy in bank %0d of class %0d", copy_bank, other));
    ref_nh.delete(key);
    check_table();
    expect_route(OP_DELETE, family, vrf, len, addr, 0, ST_NOT_FOUND);
  endtask

  always @(posedge clk) begin
    if (del_fault_valid) begin
      for (int w = 0; w < WAYS; w++) begin
        if (del_fault_ways[w]) fault_seen[slot_index(del_fault_bank, del_fault_set, w)] = 1;
      end
    end
  end

  // A flush over two stuck IPv4 slots of its VRF, one that keeps its entry and
  // one that reads correctable after its write. The sweep must end, and both
  // slots and no others must be reported.
  task automatic flush_stuck_test(input int lengths[$]);
    int status;
    int slots;
    int found[$];
    key_t keys[$];
    for (int n = 0; n < 12; n++) begin
      int st;
      route_command(OP_INSERT, 0, (n % 2) ? 1 : 2, lengths[n%lengths.size()], random_addr(), n,
                    st);
    end
    for (int i = 0; i < SLOTS; i++) begin
      if (mem_data[i][SLOT_VALID_BIT] && mem_err[i] == ERR_NONE &&
          mem_data[i][SLOT_PAYLOAD_BITS-1-:VRF_BITS] == VRF_BITS'(1))
        found.push_back(i);
    end
    if (found.size() < 2) begin
      fail($sformatf("stuck-slot flush found %0d slots of VRF 1", found.size()));
      return;
    end
    dead[found[0]] = 1;
    sticky[found[found.size()-1]] = 1;
    fault_seen.delete();

    issue_command(OP_FLUSH_VRF, 0, 1, 0, '0, 0, 0, 0, 0, 0, '0, status, slots);
    if (status != ST_OK) fail("flush over stuck slots failed");
    note_slots("flush over stuck slots", slots);
    if (!fault_seen.exists(found[0])) fail("slot that kept its entry was not reported");
    if (!fault_seen.exists(found[found.size()-1])) fail("sticky slot was not reported");
    if (fault_seen.size() != 2) fail($sformatf("%0d slots reported, 2 expected", fault_seen.size()));

    // Take the stuck slots out again and empty the dead one by hand
    mem_data[found[0]] = '0;
    mem_check[found[0]] = fake_check('0);
    mem_err[found[0]] = ERR_NONE;
    mem_err[found[found.size()-1]] = ERR_NONE;
    dead.delete();
    sticky.delete();
    foreach (ref_nh[key]) if (key[KEY_BITS-2-:VRF_BITS] == 1) keys.push_back(key);
    foreach (keys[i]) ref_nh.delete(keys[i]);
    check_table();
  endtask

  // Routes in two VRFs, then a flush of one
  task automatic flush_test(input int family, input int lengths[$]);
    int status;
    int slots;
    int sets_before = flush_raises;
    key_t keys[$];
    for (int n = 0; n < 12; n++) begin
      int len = lengths[n%lengths.size()];
      int st;
      route_command(OP_INSERT, family, (n % 2) ? 1 : 2, len, random_addr(), n, st);
    end
    for (int family_index = 0; family_index < 2; family_index++) begin
      int st;
      route_command(OP_INSERT, family_index, 1, 0, '0, 4, st);
      route_command(OP_INSERT, family_index, 2, 0, '0, 6, st);
    end
    issue_command(OP_FLUSH_VRF, 0, 1, 0, '0, 0, 0, 0, 0, 0, '0, status, slots);
    if (status != ST_OK) fail("flush failed");
    if (flush_raises != sets_before + 1) fail("flush register not raised once");
    note_slots("flush", slots);
    foreach (ref_nh[key]) if (key[KEY_BITS-2-:VRF_BITS] == 1) keys.push_back(key);
    foreach (keys[i]) ref_nh.delete(keys[i]);
    check_table();
  endtask

  // Inserts until FULL, all OK before it. With fixed_bits the routes share
  // their first fixed_bits prefix bits and so one row group; otherwise they
  // are random of length 1 to len.
  task automatic fill_test(input int family, input int len, input int fixed_bits);
    logic [ADDR_BITS-1:0] base = random_addr();
    bit full_seen = 0;
    int spills_before = ovf_spills;
    for (int n = 0; n < 64 * NUM_BANKS * WAYS + OVF_DEPTH + 4 && !full_seen; n++) begin
      logic [ADDR_BITS-1:0] addr = base;
      int route_len = len;
      int rest = n;
      int status;
      if (fixed_bits < 0) begin
        addr = random_addr();
        route_len = 1 + $urandom % len;
      end else begin
        while (rest >= (1 << (route_len - fixed_bits))) begin
          rest -= 1 << (route_len - fixed_bits);
          route_len--;
        end
        for (int i = fixed_bits; i < route_len; i++) addr[ADDR_BITS-1-i] = rest[route_len-1-i];
      end
      route_command(OP_INSERT, family, 0, route_len, addr, n, status);
      if (status == ST_FULL) full_seen = 1;
      else if (status != ST_OK && status != ST_EXISTS) fail("fill: unexpected status");
    end
    if (!full_seen) fail("fill never reached FULL");
    if (ovf_spills == spills_before) fail("fill never used the overflow store");
  endtask

  // ---------------------------------------------------------------------------
  // Displacement walk cases. Rows are filled through the backdoor so the walk
  // has a known shape: every resident entry is a committed route, and a row
  // named in row_used is never given to a second purpose.

  bit row_used[int];

  function automatic int row_id(int bank, int set);
    return bank * SETS + set;
  endfunction

  function automatic logic [V6L_PAYLOAD_BITS-1:0] put_field(logic [V6L_PAYLOAD_BITS-1:0] payload,
                                                            logic [V6L_PAYLOAD_BITS-1:0] value,
                                                            int offset, int width);
    logic [V6L_PAYLOAD_BITS-1:0] mask = (V6L_PAYLOAD_BITS'(1) << width) - 1;
    return payload | ((value & mask) << (V6L_PAYLOAD_BITS - offset - width));
  endfunction

  // Backdoor entry at (bank, set, way) with the given error class on its slots
  function automatic void put_entry(int bank, int way, int c, logic [VRF_BITS-1:0] vrf, int len,
                                    logic [ADDR_BITS-1:0] copy, logic [NH_BITS-1:0] nh,
                                    logic [1:0] err);
    int kind = kind_of(c);
    int set = set_of(bank, c, vrf, copy);
    logic [V6L_PAYLOAD_BITS-1:0] payload = '0;
    payload = put_field(payload, V6L_PAYLOAD_BITS'(vrf), 0, VRF_BITS);
    payload = put_field(payload, V6L_PAYLOAD_BITS'(len), VRF_BITS, len_width(kind));
    payload = put_field(payload, V6L_PAYLOAD_BITS'(tag_of(c, copy)), VRF_BITS + len_width(kind),
                        tag_width(kind));
    payload = put_field(payload, V6L_PAYLOAD_BITS'(nh),
                        VRF_BITS + len_width(kind) + tag_width(kind), NH_BITS);
    for (int o = 0; o < entry_ways(kind); o++) begin
      int slot = slot_index(bank, set, way + o);
      int slot_type = (kind == 0) ? TYPE_V4 : (kind == 1) ? TYPE_V6S_0 + o : TYPE_V6L_0 + o;
      if (!slot_free(slot)) fail("put_entry over a used slot");
      mem_data[slot] = {
        1'b1, slot_type[2:0], payload[PAYLOAD_TOP-o*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS]
      };
      mem_check[slot] = fake_check(mem_data[slot]);
      mem_err[slot] = err;
      touched[slot] = 1;
    end
  endfunction

  function automatic void put_poison(int bank, int set, int way);
    int slot = slot_index(bank, set, way);
    mem_data[slot] = {1'b1, 63'($urandom)};
    mem_check[slot] = 8'($urandom);
    mem_err[slot] = ERR_UNC;
    poison_word[slot] = {mem_check[slot], mem_data[slot]};
    touched[slot] = 1;
  endfunction

  function automatic int room_count(int bank, int set, int kind);
    int count = 0;
    int ways = entry_ways(kind);
    for (int w = 0; w + ways <= WAYS; w += ways) begin
      bit all_free = 1;
      for (int o = 0; o < ways; o++) if (!slot_free(slot_index(bank, set, w + o))) all_free = 0;
      if (all_free) count++;
    end
    return count;
  endfunction

  function automatic int free_position(int bank, int set, int kind);
    int ways = entry_ways(kind);
    for (int w = 0; w + ways <= WAYS; w += ways) begin
      bit all_free = 1;
      for (int o = 0; o < ways; o++) if (!slot_free(slot_index(bank, set, w + o))) all_free = 0;
      if (all_free) return w;
    end
    return -1;
  endfunction

  // A route of the class whose row in bank is set
  function automatic logic [ADDR_BITS-1:0] addr_in_row(int c, int bank, int set,
                                                       logic [VRF_BITS-1:0] vrf, int len);
    logic [ADDR_BITS-1:0] addr = mask_to(random_addr(), len);
    logic [ TAG_BITS-1:0] tag = tag_of(c, addr);
    logic [ SET_BITS-1:0] index = set[SET_BITS-1:0] ^ hash_of(bank, c, vrf, tag);
    addr = mask_to(address_of(c, tag, index), len);
    if (set_of(bank, c, vrf, addr) != set) fail("addr_in_row: the route lands elsewhere");
    return addr;
  endfunction

  function automatic void class_rows(int c, logic [VRF_BITS-1:0] vrf, logic [ADDR_BITS-1:0] copy,
                                     ref int rows[$]);
    rows.delete();
    for (int b = 0; b < NUM_BANKS; b++)
    if (own_en[b] && own_class[b] == c) rows.push_back(row_id(b, set_of(b, c, vrf, copy)));
  endfunction

  function automatic bit rows_fresh(int rows[$]);
    foreach (rows[i]) if (row_used.exists(rows[i])) return 0;
    foreach (rows[i]) for (int j = 0; j < i; j++) if (rows[i] == rows[j]) return 0;
    return 1;
  endfunction

  // One committed route in (bank, set) whose rows in the other banks are fresh;
  // those rows are returned and marked used
  function automatic void add_resident(int c, int bank, int set, logic [VRF_BITS-1:0] vrf, int len,
                                       logic [1:0] err, ref int others[$]);
    int family = family_of_class(c);
    for (int tries = 0; tries < 4000; tries++) begin
      logic [ADDR_BITS-1:0] addr = addr_in_row(c, bank, set, vrf, len);
      int rows[$];
      class_rows(c, vrf, addr, rows);
      others.delete();
      foreach (rows[i]) if (rows[i] / SETS != bank) others.push_back(rows[i]);
      if (ref_nh.exists(make_key(family, vrf, len, addr)) || !rows_fresh(others)) continue;
      put_entry(bank, free_position(bank, set, kind_of(c)), c, vrf, len, addr, NH_BITS'($urandom),
                err);
      ref_nh[make_key(family, vrf, len, addr)] = mem_nh(bank, set, addr, c, vrf, len);
      foreach (others[i]) row_used[others[i]] = 1;
      return;
    end
    fail($sformatf("no route with fresh rows lands on bank %0d set %0d", bank, set));
  endfunction

  function automatic logic [NH_BITS-1:0] mem_nh(int bank, int set, logic [ADDR_BITS-1:0] addr,
                                                int c, logic [VRF_BITS-1:0] vrf, int len);
    for (int w = 0; w < WAYS; w++)
    if (exact_at(bank, c, set, w, vrf, len, addr)) return nh_at(bank, set, w, c);
    fail("mem_nh: entry not found");
    return '0;
  endfunction

  // Fills the given rows, then for levels - 1 more levels the rows their
  // entries would move to. The rows after the last level are left empty.
  function automatic void fill_levels(int c, logic [VRF_BITS-1:0] vrf, int len, int start[$],
                                      int levels, logic [1:0] err, int padding);
    int current[$] = start;
    int kind = kind_of(c);
    foreach (start[i]) row_used[start[i]] = 1;
    for (int level = 0; level < levels; level++) begin
      int next[$];
      next.delete();
      foreach (current[i]) begin
        int bank = current[i] / SETS;
        int set = current[i] % SETS;
        int spaces;
        for (int p = 0; p < padding; p++) put_poison(bank, set, WAYS - 1 - p);
        spaces = room_count(bank, set, kind);
        repeat (spaces) begin
          int others[$];
          add_resident(c, bank, set, vrf, len, err, others);
          foreach (others[j]) next.push_back(others[j]);
        end
      end
      current = next;
    end
  endfunction

  // A fresh route of the class at length len, its candidate rows marked used
  function automatic logic [ADDR_BITS-1:0] fresh_route(int c, logic [VRF_BITS-1:0] vrf, int len,
                                                       ref int rows[$]);
    for (int tries = 0; tries < 4000; tries++) begin
      logic [ADDR_BITS-1:0] addr = mask_to(random_addr(), len);
      int all_rows[$];
      all_rows.delete();
      for (int i = 0; i < copies_for(family_of_class(c), len); i++) begin
        class_rows(c, vrf, copy_addr(family_of_class(c), len, addr, i), rows);
        foreach (rows[j]) all_rows.push_back(rows[j]);
      end
      if (!rows_fresh(all_rows)) continue;
      foreach (all_rows[j]) row_used[all_rows[j]] = 1;
      class_rows(c, vrf, copy_addr(family_of_class(c), len, addr, 0), rows);
      return addr;
    end
    fail("no fresh route");
    return '0;
  endfunction

  function automatic void walk_setup();
    clear_routes();
    row_used.delete();
  endfunction

  // A copy whose walk must take exactly `levels` victims
  task automatic walk_levels(input int c, input int len, input int levels, input int padding);
    int family = family_of_class(c);
    logic [VRF_BITS-1:0] vrf = VRF_BITS'($urandom);
    int rows[$];
    logic [ADDR_BITS-1:0] addr;
    walk_setup();
    addr = fresh_route(c, vrf, len, rows);
    fill_levels(c, vrf, len, rows, levels, ERR_NONE, padding);
    expect_route(OP_INSERT, family, vrf, len, addr, 5, ST_OK);
    if (cmd_walks.size() != 1 || cmd_walks[0] != levels)
      fail($sformatf("class %0d walk of %0d levels: walks %p", c, levels, cmd_walks));
  endtask

  // Every victim on offer is one copy of an expanded route. The other copy
  // differs in the last index bit, so the twins of one row share the row next
  // to it, which is kept out of every walk.
  task automatic walk_expanded(input int c);
    int family = family_of_class(c);
    logic [VRF_BITS-1:0] vrf = VRF_BITS'($urandom);
    int len = cfg_p[c];
    int rows[$];
    logic [ADDR_BITS-1:0] addr;
    walk_setup();
    addr = fresh_route(c, vrf, len, rows);
    foreach (rows[i]) row_used[rows[i]^1] = 1;
    foreach (rows[i]) begin
      int bank = rows[i] / SETS;
      int set = rows[i] % SETS;
      int spaces = room_count(bank, set, kind_of(c));
      repeat (spaces) begin
        bit done = 0;
        for (int tries = 0; tries < 4000 && !done; tries++) begin
          logic [ADDR_BITS-1:0] copy = addr_in_row(c, bank, set, vrf, len);
          logic [ADDR_BITS-1:0] route = mask_to(copy, len - 1);
          logic [ADDR_BITS-1:0] twin = copy ^ (ADDR_BITS'(1) << (ADDR_BITS - len));
          int copy_rows[$];
          int others[$];
          others.delete();
          class_rows(c, vrf, copy, copy_rows);
          foreach (copy_rows[j]) if (copy_rows[j] != rows[i]) others.push_back(copy_rows[j]);
          if (ref_nh.exists(make_key(family, vrf, len - 1, route)) || !rows_fresh(others)) continue;
          if (set_of(bank, c, vrf, twin) != (set ^ 1)) fail("walk_expanded: twin lands elsewhere");
          put_entry(bank, free_position(bank, set, kind_of(c)), c, vrf, len - 1, copy, 9, ERR_NONE);
          put_entry(bank, free_position(bank, set ^ 1, kind_of(c)), c, vrf, len - 1, twin, 9,
                    ERR_NONE);
          ref_nh[make_key(family, vrf, len-1, route)] = 9;
          foreach (others[j]) row_used[others[j]] = 1;
          done = 1;
        end
        if (!done) fail("walk_expanded: no expanded route fits");
      end
    end
    expect_route(OP_INSERT, family, vrf, len, addr, 5, ST_OK);
    if (cmd_walks.size() != 1 || cmd_walks[0] != 1)
      fail($sformatf("expanded-copy walk: walks %p", cmd_walks));
  endtask

  // Both candidate rows full of routes that share them, so the walk can only
  // go back and forth until its depth or its victims run out. Nothing may be
  // written.
  task automatic walk_dead_end(input int c, input int len, input bit ovf_full,
                               input int expect_depth);
    int family = family_of_class(c);
    logic [VRF_BITS-1:0] vrf = VRF_BITS'($urandom);
    int base = cfg_p[c];
    int rows[$];
    logic [ADDR_BITS-1:0] head;
    logic [ADDR_BITS-1:0] addr;
    logic [63:0] data_before[int];
    int status;
    data_before.delete();
    walk_setup();
    head = fresh_route(c, vrf, base, rows);
    foreach (rows[i]) begin
      int bank = rows[i] / SETS;
      int set = rows[i] % SETS;
      int spaces = room_count(bank, set, kind_of(c));
      repeat (spaces) begin
        logic [ADDR_BITS-1:0] route;
        do
        route = mask_to(head | (random_addr() >> base), len);
        while (ref_nh.exists(
            make_key(family, vrf, len, route)
        ));
        put_entry(bank, free_position(bank, set, kind_of(c)), c, vrf, len, route, 3, ERR_NONE);
        ref_nh[make_key(family, vrf, len, route)] = 3;
      end
    end
    if (ovf_full) begin
      for (int i = 0; i < OVF_DEPTH; i++) begin
        ovf_valid[i] = 1'b1;
        ovf_family[i] = 1'b1;
        ovf_vrf[i] = '0;
        ovf_len[i] = LEN_BITS'(V6_BITS);
        ovf_addr[i] = random_addr();
        ovf_addr[i][ADDR_BITS-1-:8] = 8'(i);
        ovf_nh[i] = NH_BITS'(i);
        ref_nh[make_key(1, '0, V6_BITS, ovf_addr[i])] = ovf_nh[i];
      end
    end
    do
      addr = mask_to(head | (random_addr() >> base), len);
    while (ref_nh.exists(
        make_key(family, vrf, len, addr)
    ));
    foreach (touched[slot]) data_before[slot] = mem_data[slot];
    route_command(OP_INSERT, family, vrf, len, addr, 4, status);
    if (status != (ovf_full ? ST_FULL : ST_OK))
      fail($sformatf("dead-end walk gave %s", status_name(status)));
    if (!ovf_full && ovf_exact_index(family, vrf, len, addr) < 0)
      fail("dead-end walk: route not in the overflow store");
    foreach (touched[slot]) begin
      if (!data_before.exists(slot) || data_before[slot] != mem_data[slot])
        fail($sformatf("dead-end walk wrote slot %0d", slot));
    end
    if (cmd_walks.size() != 1 || cmd_walks[0] != -expect_depth)
      fail($sformatf(
           "dead-end walk: walks %p, expected a failed walk of %0d", cmd_walks, expect_depth));
  endtask

  // The two candidate rows hold routes that share them, except one whose other
  // row is empty. The walk goes back and forth until it picks that one, so it
  // usually meets a row twice on the way.
  task automatic walk_revisit(input int c, input int len);
    int family = family_of_class(c);
    int twice_before = rows_met_twice;
    for (int trial = 0; trial < 12 && rows_met_twice == twice_before; trial++) begin
      logic [VRF_BITS-1:0] vrf = VRF_BITS'($urandom);
      int base = cfg_p[c];
      int rows[$];
      logic [ADDR_BITS-1:0] head;
      logic [ADDR_BITS-1:0] addr;
      int others[$];
      int last_bank;
      int last_set;
      walk_setup();
      head = fresh_route(c, vrf, base, rows);
      last_bank = rows[rows.size()-1] / SETS;
      last_set = rows[rows.size()-1] % SETS;
      add_resident(c, last_bank, last_set, vrf, base, ERR_NONE, others);
      foreach (rows[i]) begin
        int bank = rows[i] / SETS;
        int set = rows[i] % SETS;
        int spaces = room_count(bank, set, kind_of(c));
        repeat (spaces) begin
          logic [ADDR_BITS-1:0] route;
          do
          route = mask_to(head | (random_addr() >> base), len);
          while (ref_nh.exists(
              make_key(family, vrf, len, route)
          ));
          put_entry(bank, free_position(bank, set, kind_of(c)), c, vrf, len, route, 6, ERR_NONE);
          ref_nh[make_key(family, vrf, len, route)] = 6;
        end
      end
      do
      addr = mask_to(head | (random_addr() >> base), len);
      while (ref_nh.exists(
          make_key(family, vrf, len, addr)
      ));
      expect_route(OP_INSERT, family, vrf, len, addr, 2, ST_OK);
      if (cmd_walks.size() != 1 || cmd_walks[0] <= 0)
        fail($sformatf("revisiting walk: walks %p", cmd_walks));
    end
    if (rows_met_twice == twice_before) fail("no walk met a row twice in 12 trials");
  endtask

  // A copy walks through single-entry rows padded with poisoned slots; the
  // entries carry corrected single-bit errors
  task automatic walk_chain(input int c, input int len, input int levels);
    int family = family_of_class(c);
    logic [VRF_BITS-1:0] vrf = VRF_BITS'($urandom);
    int rows[$];
    logic [ADDR_BITS-1:0] addr;
    int corrected = 0;
    walk_setup();
    addr = fresh_route(c, vrf, len, rows);
    fill_levels(c, vrf, cfg_p[c], rows, levels, ERR_CORR, WAYS - entry_ways(kind_of(c)));
    worst_copy_ops = 0;
    worst_copy_cycles = 0;
    expect_route(OP_INSERT, family, vrf, len, addr, 5, ST_OK);
    if (cmd_walks.size() != 1 || cmd_walks[0] != levels)
      fail($sformatf("chain walk of %0d levels: walks %p", levels, cmd_walks));

    // Moved and rewritten entries lose their corrected errors, poison stays
    foreach (touched[slot]) if (mem_err[slot] == ERR_CORR) corrected++;
    if (corrected != levels)
      fail($sformatf("chain walk left %0d corrected slots, expected %0d", corrected, levels));
    if (copies_for(family, len) > 1 && worst_copy_ops != 2 * levels + 3)
      fail($sformatf("chain walk: worst copy took %0d slots", worst_copy_ops));
    $display("chain walk of %0d (%0d copies): %0d slots and %0d cycles for the worst copy", levels,
             copies_for(family, len), worst_copy_ops, worst_copy_cycles);
  endtask

  // Earlier copies placed by walks, the last copy at a dead end: the placed
  // copies are removed again and the route spills whole
  task automatic walk_late_failure(input int c, input int len, input int long_len);
    int family = family_of_class(c);
    logic [VRF_BITS-1:0] vrf = VRF_BITS'($urandom);
    int copies = copies_for(family, len);
    int rows[$];
    logic [ADDR_BITS-1:0] addr;
    int rolled = rollback_writes;
    int status;
    walk_setup();
    addr = fresh_route(c, vrf, len, rows);
    for (int i = 0; i < copies; i++) begin
      logic [ADDR_BITS-1:0] copy = copy_addr(family, len, addr, i);
      class_rows(c, vrf, copy, rows);
      if (i < copies - 1) fill_levels(c, vrf, cfg_p[c], rows, 1, ERR_NONE, 0);
      else begin
        foreach (rows[r]) begin
          int bank = rows[r] / SETS;
          int set = rows[r] % SETS;
          int spaces = room_count(bank, set, kind_of(c));
          repeat (spaces) begin
            logic [ADDR_BITS-1:0] route;
            do
            route = mask_to(copy | (random_addr() >> cfg_p[c]), long_len);
            while (ref_nh.exists(
                make_key(family, vrf, long_len, route)
            ));
            put_entry(bank, free_position(bank, set, kind_of(c)), c, vrf, long_len, route, 7,
                      ERR_NONE);
            ref_nh[make_key(family, vrf, long_len, route)] = 7;
          end
        end
      end
    end
    route_command(OP_INSERT, family, vrf, len, addr, 8, status);
    if (status != ST_OK) fail($sformatf("late failure gave %s", status_name(status)));
    if (ovf_exact_index(family, vrf, len, addr) < 0) fail("late failure: route not spilled");
    if (rollback_writes - rolled != copies - 1)
      fail($sformatf("late failure rolled back %0d copies", rollback_writes - rolled));
    if (cmd_walks.size() != copies || cmd_walks[copies-1] >= 0)
      fail($sformatf("late failure: walks %p", cmd_walks));
    for (int i = 0; i < copies - 1; i++) if (cmd_walks[i] != 1) fail("late failure: walk not of 1");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  function automatic void reset_stats();
    pending_sets   = 0;
    pending_clears = 0;
  endfunction

  initial begin
    int lengths[$];
    clear_table();
    set_classes_off();
    cmd_op = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

`ifdef WTN_REDUCED
    // IPv4, one class on both banks
    set_class(0, 1, 8, 5, 0, NUM_BANKS - 1);
    basic_route(0, 8, addr_top(0, 'hA5, 8));
    basic_route(0, 5, addr_top(0, 'h48, 8));
    default_route(0);
    default_route(1);

    reset_stats();
    expect_route(OP_INSERT, 0, 1, 3, addr_top(0, 'h60, 8), 9, ST_OK);
    if (pending_sets != 1 || pending_clears != 1) fail("pending not set and cleared once");
    reset_stats();
    expect_route(OP_INSERT, 0, 1, 3, addr_top(0, 'h60, 8), 4, ST_EXISTS);
    if (pending_sets != 0 || pending_clears != 0) fail("pending register used for an EXISTS");
    expect_route(OP_MODIFY, 0, 1, 3, addr_top(0, 'h60, 8), 2, ST_OK);
    expect_route(OP_DELETE, 0, 1, 3, addr_top(0, 'h60, 8), 0, ST_OK);
    reset_stats();
    expect_route(OP_INSERT, 0, 1, 8, addr_top(0, 'h61, 8), 9, ST_OK);
    if (pending_sets != 0) fail("pending used for a single copy");
    late_exists(0, 3, addr_top(0, 'hA0, 8), 0, 0);
    late_exists(0, 4, addr_top(0, 'hB0, 8), 1, 0);
    late_exists(0, 4, addr_top(0, 'hC0, 8), 0, 1);

    error_rows(0, 8, addr_top(0, 'h3C, 8));
    slot_access(0, 7, addr_top(0, 'h92, 8));
    lengths = '{6, 7, 8, 2, 4, 0};
    flush_test(0, lengths);
    clear_routes();
    lengths = '{6, 7, 8, 5};
    flush_stuck_test(lengths);
    clear_routes();
    repeated_copies(0, 8, addr_top(0, 'h5A, 8), 0);

    clear_routes();
    fill_test(0, 8, 5);
    clear_routes();
    lengths = '{1, 2, 3, 4, 4, 5, 6, 7, 8, 8, 0};
    churn(0, CHURN_COMMANDS, 2, lengths);
    if (rollback_writes == 0) fail("no expansion ever rolled back");

    // Copies in a bank of the other IPv4 class, of a two-copy route and of
    // a single-copy one
    clear_routes();
    set_classes_off();
    set_class(0, 1, 4, 4, 0, 0);
    set_class(1, 5, 8, 5, 1, 1);
    other_class_exists(3, 1, addr_top(0, 'h64, 8), 1, 1);
    other_class_exists(4, 0, addr_top(0, 'h90, 8), 1, 1);

    // IPv6 two-way entries, then lengths no class covers
    clear_routes();
    set_classes_off();
    set_class(4, 1, 4, 4, 0, NUM_BANKS - 1);
    basic_route(1, 4, addr_top(1, 'h9, 4));
    basic_route(1, 7, addr_top(1, 'h9C, 8));
    expect_route(OP_INSERT, 1, 0, 2, addr_top(1, 'h8, 4), 1, ST_OK);
    fill_test(1, 4, -1);
    clear_routes();
    lengths = '{1, 2, 3, 4, 4, 6, 8, 0};
    churn(1, CHURN_COMMANDS, 4, lengths);
    lengths = '{2, 4, 6};
    flush_test(1, lengths);

    // Displacement walks on the two banks
    clear_routes();
    set_classes_off();
    set_class(0, 1, 8, 5, 0, NUM_BANKS - 1);
    walk_levels(0, 8, 1, 0);
    walk_chain(0, 5, 2);
    walk_revisit(0, 8);
    walk_dead_end(0, 8, 0, 4);
    walk_dead_end(0, 8, 1, 4);
    clear_routes();
    half_poisoned_pairs();

    // Copies in a bank of another class of the family
    clear_routes();
    set_classes_off();
    set_class(0, 1, 6, 5, 0, 0);
    set_class(1, 7, 8, 8, 1, 1);
    other_class_copy(1, 0, 7, addr_top(0, 'hC2, 8));
    other_class_copy(0, 1, 6, addr_top(0, 'h94, 8));
    clear_routes();
    set_classes_off();
    set_class(4, 1, 3, 3, 0, 0);
    set_class(5, 4, 4, 4, 1, 1);
    other_class_copy(5, 4, 4, addr_top(1, 'hB, 4));
    clear_routes();
`else
    set_class(0, 1, 24, 24, 0, 3);
    set_class(1, 25, 32, 25, 4, 5);
    set_class(4, 1, 64, 48, 6, 9);
    set_class(5, 65, 128, 80, 10, 13);
    basic_route(0, 24, addr_top(0, 'h0A0102, 24));
    basic_route(0, 32, addr_top(0, 'hC0A80101, 32));
    basic_route(1, 64, addr_top(1, 'h2001_0DB8_0000_0001, 64));
    basic_route(1, 128, random_addr());
    basic_route(1, 100, random_addr());
    default_route(0);
    default_route(1);

    // Widest expansion, and one past it
    reset_stats();
    expect_route(OP_INSERT, 0, 7, 16, addr_top(0, 'h0A0B, 16), 3, ST_OK);
    if (pending_sets != 1 || pending_clears != 1) fail("pending not set and cleared once");
    reset_stats();
    expect_route(OP_INSERT, 0, 7, 16, addr_top(0, 'h0A0B, 16), 5, ST_EXISTS);
    if (pending_sets != 0 || pending_clears != 0) fail("pending register used for an EXISTS");
    expect_route(OP_MODIFY, 0, 7, 16, addr_top(0, 'h0A0B, 16), 4, ST_OK);
    expect_route(OP_DELETE, 0, 7, 16, addr_top(0, 'h0A0B, 16), 0, ST_OK);
    expect_route(OP_INSERT, 0, 7, 15, addr_top(0, 'h0A0B, 16), 3, ST_OK);
    expect_route(OP_DELETE, 0, 7, 15, addr_top(0, 'h0A0B, 16), 0, ST_OK);
    expect_route(OP_INSERT, 1, 7, 44, addr_top(1, 'h2001_0DB8_123, 44), 3, ST_OK);
    expect_route(OP_DELETE, 1, 7, 44, addr_top(1, 'h2001_0DB8_123, 44), 0, ST_OK);

    error_rows(0, 30, addr_top(0, 'h0A0B0C0D, 32));
    error_rows(1, 100, random_addr());
    slot_access(0, 20, addr_top(0, 'h0A0B0C, 24));
    slot_access(1, 100, random_addr());
    lengths = '{24, 28, 32, 22, 0, 16};
    flush_test(0, lengths);
    clear_routes();
    lengths = '{24, 28, 32, 22};
    flush_stuck_test(lengths);
    clear_routes();
    repeated_copies(0, 24, addr_top(0, 'h0A0C0D, 24), 1);
    repeated_copies(1, 56, addr_top(1, 'h2001_0DB8_4567_89, 56), 0);

    // One row group of the /25-/32 class, then the overflow store
    clear_routes();
    fill_test(0, 32, 25);

    clear_routes();
    // Wide expansions make the per-write presence check slow, and the
    // directed walk cases below run it on every write
    presence_check = 0;
    lengths = '{8, 16, 20, 22, 23, 24, 24, 24, 26, 28, 32};
    churn(0, CHURN_COMMANDS, 3, lengths);
    lengths = '{30, 44, 48, 56, 64, 72, 96, 128, 0};
    churn(1, CHURN_COMMANDS, 3, lengths);
    presence_check = 1;

    // Displacement walks, every class on two banks
    clear_routes();
    set_classes_off();
    set_class(0, 16, 28, 24, 0, 1);
    set_class(4, 33, 64, 48, 4, 5);
    set_class(5, 65, 128, 80, 6, 7);
    walk_levels(0, 24, 1, 0);
    walk_levels(0, 24, 2, 0);
    walk_levels(0, 24, 3, 0);
    walk_levels(4, 56, 1, 0);
    walk_levels(4, 56, 2, 0);
    walk_levels(5, 96, 1, 0);
    walk_levels(5, 96, 3, 0);
    walk_expanded(0);
    walk_revisit(0, 28);
    stall_period = 1;
    walk_chain(0, 23, WALK_DEPTH);
    stall_period = 0;
    walk_chain(0, 24, 4);
    walk_dead_end(0, 28, 0, WALK_DEPTH);
    walk_dead_end(0, 28, 1, WALK_DEPTH);
    walk_late_failure(0, 22, 28);
    clear_routes();

    // Copies in a bank of another class of the family, IPv6 ones at the
    // other entry width
    set_classes_off();
    set_class(0, 1, 24, 24, 0, 3);
    set_class(1, 25, 32, 25, 4, 5);
    set_class(4, 1, 64, 48, 6, 9);
    set_class(5, 65, 128, 80, 10, 13);
    other_class_copy(1, 0, 26, addr_top(0, 'hC2A00040, 32));
    other_class_copy(4, 5, 56, addr_top(1, 'h2001_0DB8_4567_89, 56));
    clear_routes();
`endif

    // Slot report
    $display("maintenance slots per operation (count, average, worst):");
    foreach (stat_count[name]) begin
      $display("  %-28s %5d %7.2f %4d", name, stat_count[name],
               real'(stat_total[name]) / stat_count[name], stat_max[name]);
    end
    $display("statuses: OK %0d EXISTS %0d NOT_FOUND %0d FULL %0d", status_seen[ST_OK],
             status_seen[ST_EXISTS], status_seen[ST_NOT_FOUND], status_seen[ST_FULL]);
    $display("overflow spills %0d, rollback writes %0d, longest transaction %0d ops", ovf_spills,
             rollback_writes, longest_transaction);
    $display("walks by victims: placed %p, failed %p; %0d met a row twice", walk_ok, walk_failed,
             rows_met_twice);
    if (!walk_ok.exists(1) || !walk_ok.exists(2) || walk_failed.size() == 0)
      fail("walks of one and two victims and a failed walk were not all seen");
    if (status_seen[ST_FULL] == 0 || status_seen[ST_EXISTS] == 0 || status_seen[ST_NOT_FOUND] == 0)
      fail("some status never seen");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  bind wtn_ins wtn_engine_chk #(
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
      .AGENT       (AGENT_INS),
      .WALKS       (1)
  ) u_engine_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(ins_start_valid),
      .start_ready(ins_start_ready),
      .done_valid (ins_done_valid),
      .mq_valid   (ins_mq_valid),
      .mq_ready   (ins_mq_ready),
      .mq_last    (ins_mq_last),
      .mq_data    (ins_mq_data),
      .mrsp_valid (mrsp_valid),
      .mrsp_agent (mrsp_agent),
      .mrsp_op    (mrsp_op),
      .walk_depth (walk_depth),
      .class_cfg  (class_cfg),
      .cmd_op     (cmd_op),
      .cmd_family (cmd_family),
      .cmd_len    (cmd_len)
  );

  bind wtn_del wtn_flush_chk #(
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
  ) u_flush_chk (.*);

  bind wtn_del wtn_engine_chk #(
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
      .AGENT       (AGENT_DEL),
      .WALKS       (0)
  ) u_engine_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(del_start_valid),
      .start_ready(del_start_ready),
      .done_valid (del_done_valid),
      .mq_valid   (del_mq_valid),
      .mq_ready   (del_mq_ready),
      .mq_last    (del_mq_last),
      .mq_data    (del_mq_data),
      .mrsp_valid (mrsp_valid),
      .mrsp_agent (mrsp_agent),
      .mrsp_op    (mrsp_op),
      .walk_depth ('0),
      .class_cfg  (class_cfg),
      .cmd_op     (cmd_op),
      .cmd_family (cmd_family),
      .cmd_len    (cmd_len)
  );

  // Two-way IPv6 insert where every candidate pair has one poisoned way. The
  // free way beside it is no place for the entry, so the route must spill to
  // the overflow store and the poisoned slots must keep their words.
  task automatic half_poisoned_pairs();
    int c = 4;
    logic [VRF_BITS-1:0] vrf = 3;
    logic [ADDR_BITS-1:0] addr = mask_to(addr_top(1, 'h5, 4), 4);
    int status;
    clear_routes();
    set_classes_off();
    set_class(c, 1, 4, 4, 0, NUM_BANKS - 1);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int w = 0; w + 1 < WAYS; w += 2) put_poison(b, set_of(b, c, vrf, addr), w + b % 2);
    end

    route_command(OP_INSERT, 1, vrf, 4, addr, 6, status);
    if (status != ST_OK || ovf_exact_index(1, vrf, 4, addr) < 0)
      fail("two-way insert beside poisoned ways did not spill to the overflow store");
    check_table();
    clear_routes();
  endtask

endmodule
