// Insert engine (maintenance agent 2)
//
// An insert reads the candidate rows of each copy with READ_KEY and writes the
// copy into the row with the most free slots. When every candidate row is
// full, the copy walks: resident entries are moved to their rows in other
// banks of the class, up to WALK_DEPTH deep, and the writes go deepest first
// so every route stays visible. A route of several copies first reads every
// copy, CHECK_GROUP reads to a transaction, and ends with EXISTS if any copy is
// already in a route bank of its family or in the overflow store. Otherwise
// the pending register hides it from the placement of copy 0 until its last
// copy is in. If a copy finds no room, the copies placed so far are taken out
// and the route is spilled to the overflow store. An ACL rule takes one ACL_KEY read
// of its candidate sets and the ACL overflow store, then one whole-row write
// into the lowest free set or one write into the ACL overflow store.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ins #(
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
    class_cfg,
    bank_owner,
    acl_class_cfg,
    ins_start_valid,
    ins_start_ready,
    cmd_op,
    cmd_family,
    cmd_vrf,
    cmd_len,
    cmd_addr,
    cmd_nh,
    cmd_acl_key,
    cmd_prio,
    ins_done_valid,
    ins_done_status,
    ins_mq_valid,
    ins_mq_ready,
    ins_mq_last,
    ins_mq_data,
    mrsp_valid,
    mrsp_agent,
    mrsp_op,
    mrsp_data
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COPY_LOG_BITS = 4;
  localparam COPY_BITS = MAX_EXPAND_LOG;
  localparam DEPTH_BITS = $clog2(WALK_DEPTH + 2);
  localparam [LEN_BITS-1:0] ADDR_LEN = ADDR_BITS[LEN_BITS-1:0];
  localparam [LEN_BITS-1:0] SET_LEN = SET_BITS[LEN_BITS-1:0];
  localparam PAYLOAD_TOP = V6L_PAYLOAD_BITS - 1;
  localparam [WAY_BITS-1:0] WAY_ONE = 1;
  localparam [COPY_BITS-1:0] GROUP_LAST = CHECK_GROUP - 1;

  // Steps of an insert
  localparam [3:0] STEP_BEGIN = 4'd0;
  localparam [3:0] STEP_DEFAULT = 4'd1;
  localparam [3:0] STEP_SPILL_KEY = 4'd2;
  localparam [3:0] STEP_PLACE = 4'd3;
  localparam [3:0] STEP_WALK = 4'd4;
  localparam [3:0] STEP_WRITE = 4'd5;
  localparam [3:0] STEP_PLACED = 4'd6;
  localparam [3:0] STEP_ROLL_START = 4'd7;
  localparam [3:0] STEP_ROLL = 4'd8;
  localparam [3:0] STEP_ROLLED = 4'd9;
  localparam [3:0] STEP_SPILL = 4'd10;
  localparam [3:0] STEP_FINISH = 4'd11;
  localparam [3:0] STEP_ACL_KEY = 4'd12;
  localparam [3:0] STEP_CHECK = 4'd13;

  localparam [1:0] PICK_FREE = 2'd0;
  localparam [1:0] PICK_EXACT = 2'd1;

  input clk;
  input rst_n;
  input [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input [NUM_BANKS*BO_BITS-1:0] bank_owner;
  input [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;

  input ins_start_valid;
  output ins_start_ready;
  input [3:0] cmd_op;
  input cmd_family;
  input [VRF_BITS-1:0] cmd_vrf;
  input [LEN_BITS-1:0] cmd_len;
  input [ADDR_BITS-1:0] cmd_addr;
  input [NH_BITS-1:0] cmd_nh;
  input [ACL_KEY_BITS-1:0] cmd_acl_key;
  input [PRIORITY_BITS-1:0] cmd_prio;
  output ins_done_valid;
  output [3:0] ins_done_status;

  output ins_mq_valid;
  input ins_mq_ready;
  output ins_mq_last;
  output [MQ_BITS-1:0] ins_mq_data;

  input mrsp_valid;
  input [AGENT_BITS-1:0] mrsp_agent;
  input [MOP_BITS-1:0] mrsp_op;
  input [MR_BITS-1:0] mrsp_data;

  // Control state
  reg [3:0] step_reg;
  reg [COPY_BITS-1:0] copy_reg;
  reg [3:0] status_reg;
  reg pending_reg;
  reg late_exists_reg;
  reg acl_reg;

  // Command and class
  reg family_reg;
  reg [VRF_BITS-1:0] vrf_reg;
  reg [LEN_BITS-1:0] len_reg;
  reg [ADDR_BITS-1:0] addr_reg;
  reg [NH_BITS-1:0] nh_reg;
  reg [ACL_KEY_BITS-1:0] acl_key_reg;
  reg [PRIORITY_BITS-1:0] prio_reg;
  reg [1:0] kind_reg;
  reg [LEN_BITS-1:0] index_end_reg;
  reg [NUM_BANKS-1:0] scope_reg;
  reg [NUM_BANKS-1:0] family_banks_reg;
  reg [COPY_LOG_BITS-1:0] copy_bits_reg;
  reg spill_reg;
  reg [1:0] pick_mode_reg;

  // Captured key response
  reg exists_reg;
  reg ovf_free_reg;
  reg [OVF_IDX_BITS-1:0] ovf_free_idx_reg;
  reg [ACL_OVF_IDX_BITS-1:0] acl_free_idx_reg;
  reg def_valid_reg;
  reg [1:0] def_err_reg;
  reg pick_valid_reg;
  reg [BANK_BITS-1:0] pick_bank_reg;
  reg [WAY_BITS-1:0] pick_way_reg;
  reg [SET_BITS-1:0] pick_set_reg;
  reg [WAYS*SLOT_DATA_BITS-1:0] row_data_reg;
  reg [WAYS*SLOT_CHECK_BITS-1:0] row_check_reg;
  reg [WAYS*2-1:0] row_err_reg;

  // Request register
  reg mq_last_reg;
  reg mq_walk_reg;
  reg [MOP_BITS-1:0] mq_op_reg;
  reg [VRF_BITS-1:0] mq_vrf_reg;
  reg [LEN_BITS-1:0] mq_len_reg;
  reg [ADDR_BITS-1:0] mq_addr_reg;
  reg [NUM_BANKS-1:0] mq_mask_reg;
  reg [SET_BITS-1:0] mq_set_reg;
  reg [ROW_BITS-1:0] mq_row_reg;
  reg [WAYS-1:0] mq_raw_reg;
  reg [WAYS-1:0] mq_old_valid_reg;
  reg mq_evalid_reg;
  reg [OVF_IDX_BITS-1:0] mq_idx_reg;
  reg [ACL_OVF_IDX_BITS-1:0] mq_acl_idx_reg;

  wire start;
  wire decode;
  wire step;
  wire issue;
  wire response;

  assign ins_done_status = status_reg;
  assign ins_mq_last = mq_last_reg;
  assign ins_mq_data = {
    mq_acl_idx_reg,
    prio_reg,
    acl_key_reg,
    1'b0,
    mq_idx_reg,
    mq_evalid_reg,
    nh_reg,
    mq_old_valid_reg,
    mq_raw_reg,
    mq_row_reg,
    {NUM_BANKS{mq_set_reg}},
    mq_mask_reg,
    mq_addr_reg,
    mq_len_reg,
    mq_vrf_reg,
    family_reg,
    mq_op_reg
  };

  // Class of the route
  wire class_found;
  wire [1:0] class_kind;
  wire [LEN_BITS-1:0] class_index_end;
  wire [NUM_BANKS-1:0] class_banks;
  wire [COPY_LOG_BITS-1:0] class_copy_bits;
  wire class_spill;

  wtn_ins_class #(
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
  ) u_class (
      .class_cfg (class_cfg),
      .bank_owner(bank_owner),
      .family    (family_reg),
      .len       (len_reg),
      .found     (class_found),
      .kind      (class_kind),
      .index_end (class_index_end),
      .bank_mask (class_banks),
      .copy_bits (class_copy_bits),
      .spill     (class_spill)
  );

  // Route banks of the family, every enabled class
  reg [NUM_BANKS-1:0] family_banks;
  reg [BO_BITS-1:0] owner_word;
  reg [CC_BITS-1:0] owner_class;
  integer owner_bank;

  always @* begin
    for (owner_bank = 0; owner_bank < NUM_BANKS; owner_bank = owner_bank + 1) begin
      owner_word = bank_owner[owner_bank*BO_BITS+:BO_BITS];
      owner_class = class_cfg[owner_word[CLASS_BITS-1:0]*CC_BITS+:CC_BITS];
      family_banks[owner_bank] = owner_word[BO_BITS-1] && !owner_word[BO_ACL_BIT] &&
          owner_class[CC_VALID_BIT] && (owner_word[CLASS_BITS-1] == family_reg);
    end
  end

  // A copy counts as present wherever its key read flags it, so a copy that
  // WRITE_SLOT put in a bank of another class is never placed a second time
  reg family_exact;
  integer exact_bank;
  integer exact_way;

  always @* begin
    family_exact = 1'b0;
    for (exact_bank = 0; exact_bank < NUM_BANKS; exact_bank = exact_bank + 1) begin
      for (exact_way = 0; exact_way < WAYS; exact_way = exact_way + 1) begin
        if (family_banks_reg[exact_bank] && mrsp_data[MR_READ_LSB+exact_bank] &&
            mrsp_data[(exact_bank*WAYS+exact_way)*MR_WAY_BITS+MR_WAY_EXACT]) begin
          family_exact = 1'b1;
        end
      end
    end
  end

  // Class of the rule
  /* verilator lint_off UNUSEDSIGNAL */
  // The bank mask is all the insert needs
  wire acl_found;
  wire [1:0] acl_class;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_BANKS-1:0] acl_banks;

  wtn_acl_class #(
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
  ) u_acl_class (
      .acl_class_cfg(acl_class_cfg),
      .bank_owner   (bank_owner),
      .family       (family_reg),
      .dst_len      (len_reg),
      .src_len      (acl_key_reg[ACLK_SLEN_LSB+:LEN_BITS]),
      .proto_kind   (acl_key_reg[ACLK_PKIND_LSB+:ACL_KIND_BITS]),
      .dport_kind   (acl_key_reg[ACLK_DKIND_LSB+:ACL_KIND_BITS]),
      .sport_kind   (acl_key_reg[ACLK_SKIND_LSB+:ACL_KIND_BITS]),
      .found        (acl_found),
      .acl_class    (acl_class),
      .bank_mask    (acl_banks)
  );

  // Row of the rule, every way written with fresh check bits
  /* verilator lint_off UNUSEDSIGNAL */
  // A rule with no stored shape has no class, so it never reaches a row
  wire [2:0] rule_type;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_DATA_BITS-1:0] rule_data;
  reg [ROW_BITS-1:0] rule_row;
  integer rule_way;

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
  ) u_acl_pack (
      .family   (family_reg),
      .dst      (addr_reg),
      .dst_len  (len_reg),
      .acl_key  (acl_key_reg),
      .prio     (prio_reg),
      .result   (nh_reg),
      .rule_type(rule_type),
      .data     (rule_data)
  );

  always @* begin
    for (rule_way = 0; rule_way < WAYS; rule_way = rule_way + 1) begin
      rule_row[rule_way*SLOT_BITS+:SLOT_BITS] = {
        {SLOT_CHECK_BITS{1'b0}}, rule_data[rule_way*SLOT_DATA_BITS+:SLOT_DATA_BITS]
      };
    end
  end

  // Candidate row with room, or the row holding a copy for rollback
  wire pick_exact_any;
  wire pick_valid;
  wire [BANK_BITS-1:0] pick_bank;
  wire [WAY_BITS-1:0] pick_way;
  /* verilator lint_off UNUSEDSIGNAL */
  // An insert places or removes one entry per row, so it needs neither the
  // way mask nor the further candidates of the shared picker
  wire pick_more;
  wire [WAYS-1:0] pick_ways;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SET_BITS-1:0] pick_set;
  wire [WAYS*SLOT_DATA_BITS-1:0] pick_row_data;
  wire [WAYS*SLOT_CHECK_BITS-1:0] pick_row_check;
  wire [WAYS*2-1:0] pick_row_err;

  wtn_ins_pick #(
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
  ) u_pick (
      .rsp_data  (mrsp_data),
      .scope     (scope_reg),
      .kinds     ({NUM_BANKS{kind_reg}}),
      .mode      (pick_mode_reg),
      .vrf       (vrf_reg),
      .exact_any (pick_exact_any),
      .more      (pick_more),
      .pick_valid(pick_valid),
      .pick_bank (pick_bank),
      .pick_way  (pick_way),
      .pick_ways (pick_ways),
      .pick_set  (pick_set),
      .row_data  (pick_row_data),
      .row_check (pick_row_check),
      .row_err   (pick_row_err)
  );

  // Copy addresses
  wire multi = (copy_bits_reg != {COPY_LOG_BITS{1'b0}});
  wire [COPY_BITS-1:0] last_copy = ~({COPY_BITS{1'b1}} << copy_bits_reg);
  wire [LEN_BITS-1:0] copy_shift = ADDR_LEN - index_end_reg;
  reg [COPY_BITS-1:0] plan_copy;

  // The read of the last copy or of the last of a group ends a check transaction
  function check_closes;
    input [COPY_BITS-1:0] copy;
    begin
      check_closes = (copy == last_copy) || ((copy & GROUP_LAST) == GROUP_LAST);
    end
  endfunction

  function [ADDR_BITS-1:0] copy_address;
    input [COPY_BITS-1:0] copy;
    begin
      copy_address = addr_reg | ({{(ADDR_BITS - COPY_BITS) {1'b0}}, copy} << copy_shift);
    end
  endfunction

  // Slots of the current copy, first way first
  wire [ADDR_BITS-1:0] entry_addr = copy_address(copy_reg);
  wire [ADDR_BITS-1:0] head_mask = ~({ADDR_BITS{1'b1}} >> (index_end_reg - SET_LEN));
  /* verilator lint_off UNUSEDSIGNAL */
  // The index field shifts out, so the low SET_BITS bits never reach a tag
  wire [ADDR_BITS-1:0] tag_full = (entry_addr & head_mask) |
      ((entry_addr << SET_BITS) & ~head_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [V6L_PAYLOAD_BITS-1:0] payload;
  reg [ROW_DATA_BITS-1:0] copy_slots;
  reg [2:0] slot_type;
  integer slot;

  always @* begin
    payload = {V6L_PAYLOAD_BITS{1'b0}};
    case (kind_reg)
      KIND_V6S: begin
        payload[PAYLOAD_TOP-:V6S_USED_BITS] = {
          vrf_reg, len_reg[V6S_LEN_BITS-1:0], tag_full[ADDR_BITS-1-:V6S_TAG_BITS], nh_reg
        };
      end
      KIND_V6L: begin
        payload[PAYLOAD_TOP-:V6L_USED_BITS] = {
          vrf_reg, len_reg[V6L_LEN_BITS-1:0], tag_full[ADDR_BITS-1-:V6L_TAG_BITS], nh_reg
        };
      end
      default: begin
        payload[PAYLOAD_TOP-:V4_USED_BITS] = {
          vrf_reg, len_reg[V4_LEN_BITS-1:0], tag_full[ADDR_BITS-1-:V4_TAG_BITS], nh_reg
        };
      end
    endcase

    for (slot = 0; slot < WAYS; slot = slot + 1) begin
      case (kind_reg)
        KIND_V6S: slot_type = TYPE_V6S_0 + {2'b00, slot[0]};
        KIND_V6L: slot_type = TYPE_V6L_0 + slot[2:0];
        default:  slot_type = TYPE_V4;
      endcase
      copy_slots[slot*SLOT_DATA_BITS+:SLOT_DATA_BITS] = {
        1'b1, slot_type, payload[PAYLOAD_TOP-slot*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS]
      };
    end
  end

  // Row for a direct placement (copy added) or a rollback (copy removed)
  reg [ROW_BITS-1:0] place_row;
  reg [WAYS-1:0] place_raw;
  reg [WAYS-1:0] place_old_valid;
  reg [SLOT_DATA_BITS-1:0] place_slot;
  reg in_entry;
  integer way;

  always @* begin
    for (way = 0; way < WAYS; way = way + 1) begin
      case (kind_reg)
        KIND_V6S: begin
          in_entry   = ((pick_way_reg | WAY_ONE) == (way[WAY_BITS-1:0] | WAY_ONE));
          place_slot = copy_slots[(way%2)*SLOT_DATA_BITS+:SLOT_DATA_BITS];
        end
        KIND_V6L: begin
          in_entry   = 1'b1;
          place_slot = copy_slots[way*SLOT_DATA_BITS+:SLOT_DATA_BITS];
        end
        default: begin
          in_entry   = (pick_way_reg == way[WAY_BITS-1:0]);
          place_slot = copy_slots[0+:SLOT_DATA_BITS];
        end
      endcase

      place_old_valid[way] = row_data_reg[way*SLOT_DATA_BITS+SLOT_VALID_BIT];
      place_raw[way] = (row_err_reg[way*2+:2] == ERR_UNC);
      place_row[way*SLOT_BITS+:SLOT_BITS] = {
        row_check_reg[way*SLOT_CHECK_BITS+:SLOT_CHECK_BITS],
        row_data_reg[way*SLOT_DATA_BITS+:SLOT_DATA_BITS]
      };
      if (in_entry && !place_raw[way]) begin
        if (step_reg == STEP_ROLL) begin
          place_row[way*SLOT_BITS+:SLOT_DATA_BITS] = {SLOT_DATA_BITS{1'b0}};
        end else begin
          place_row[way*SLOT_BITS+:SLOT_DATA_BITS] = place_slot;
        end
      end
    end
  end

  // Displacement walk
  wire walk_capture = response && ((mq_op_reg == MOP_READ_KEY) || (mq_op_reg == MOP_READ_MOVE)) &&
      ((step_reg == STEP_PLACE) || (step_reg == STEP_WALK));
  wire walk_written = issue && mq_walk_reg;
  wire walk_busy;
  wire walk_room;
  wire walk_victim;
  /* verilator lint_off UNUSEDSIGNAL */
  // The walk depth is only watched by the bound checker
  wire [DEPTH_BITS-1:0] walk_depth;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_BANKS-1:0] move_mask;
  wire [SET_BITS-1:0] move_set;
  wire [VRF_BITS-1:0] move_vrf;
  wire [LEN_BITS-1:0] move_len;
  wire [ADDR_BITS-1:0] move_addr;
  wire [NUM_BANKS-1:0] walk_mask;
  wire [SET_BITS-1:0] walk_set;
  wire [ROW_BITS-1:0] walk_row;
  wire [WAYS-1:0] walk_raw;
  wire [WAYS-1:0] walk_old_valid;
  wire walk_final;

  wtn_ins_walk #(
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
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .kind           (kind_reg),
      .scope          (scope_reg),
      .capture        (walk_capture),
      .first          (mq_op_reg == MOP_READ_KEY),
      .rsp_data       (mrsp_data),
      .new_slots      (copy_slots),
      .written        (walk_written),
      .written_row    (mq_row_reg),
      .busy           (walk_busy),
      .room           (walk_room),
      .victim         (walk_victim),
      .depth          (walk_depth),
      .move_mask      (move_mask),
      .move_set       (move_set),
      .move_vrf       (move_vrf),
      .move_len       (move_len),
      .move_addr      (move_addr),
      .write_mask     (walk_mask),
      .write_set      (walk_set),
      .write_row      (walk_row),
      .write_raw      (walk_raw),
      .write_old_valid(walk_old_valid),
      .write_final    (walk_final)
  );

  // Next operation
  reg plan_op_valid;
  reg [MOP_BITS-1:0] plan_op;
  reg plan_last;
  reg plan_walk;
  reg [VRF_BITS-1:0] plan_vrf;
  reg [LEN_BITS-1:0] plan_len;
  reg [ADDR_BITS-1:0] plan_addr;
  reg [NUM_BANKS-1:0] plan_mask;
  reg [SET_BITS-1:0] plan_set;
  reg [ROW_BITS-1:0] plan_row;
  reg [WAYS-1:0] plan_raw;
  reg [WAYS-1:0] plan_old_valid;
  reg plan_evalid;
  reg [OVF_IDX_BITS-1:0] plan_idx;
  reg [ACL_OVF_IDX_BITS-1:0] plan_acl_idx;
  reg [3:0] plan_step;
  reg [3:0] plan_status;
  reg [1:0] plan_mode;
  reg plan_pending;
  reg plan_late_exists;
  reg copy_failed;
  integer mask_bank;

  always @* begin
    plan_op_valid = 1'b1;
    plan_op = MOP_NOP;
    plan_last = 1'b1;
    plan_walk = 1'b0;
    plan_copy = copy_reg;
    plan_vrf = vrf_reg;
    plan_len = len_reg;
    plan_addr = addr_reg;
    for (mask_bank = 0; mask_bank < NUM_BANKS; mask_bank = mask_bank + 1) begin
      plan_mask[mask_bank] = (pick_bank_reg == mask_bank[BANK_BITS-1:0]);
    end
    plan_set = pick_set_reg;
    plan_row = place_row;
    plan_raw = place_raw;
    plan_old_valid = place_old_valid;
    plan_evalid = 1'b0;
    plan_idx = ovf_free_idx_reg;
    plan_acl_idx = acl_free_idx_reg;
    plan_step = STEP_FINISH;
    plan_status = status_reg;
    plan_mode = PICK_FREE;
    plan_pending = pending_reg;
    plan_late_exists = late_exists_reg;
    copy_failed = 1'b0;

    case (step_reg)
      STEP_BEGIN: begin
        plan_last = 1'b0;
        if (acl_reg) begin
          plan_op   = MOP_ACL_KEY;
          plan_mask = scope_reg;
          plan_step = STEP_ACL_KEY;
        end else if (len_reg == {LEN_BITS{1'b0}}) begin
          plan_op   = MOP_DEF_READ;
          plan_step = STEP_DEFAULT;
        end else if (spill_reg) begin
          plan_op   = MOP_READ_KEY;
          plan_step = STEP_SPILL_KEY;
        end else if (multi) begin
          plan_op   = MOP_READ_KEY;
          plan_last = check_closes(copy_reg);
          plan_step = STEP_CHECK;
        end else begin
          plan_op   = MOP_READ_KEY;
          plan_step = STEP_PLACE;
        end
      end

      STEP_DEFAULT: begin
        if (def_valid_reg && (def_err_reg != ERR_UNC)) begin
          plan_status = ST_EXISTS;
        end else begin
          plan_op = MOP_DEF_WRITE;
          plan_evalid = 1'b1;
        end
      end

      // A rule that finds no free set spills at once
      STEP_ACL_KEY: begin
        if (exists_reg) begin
          plan_status = ST_EXISTS;
        end else if (pick_valid_reg) begin
          plan_op = MOP_WRITE_ROW;
          plan_row = rule_row;
          plan_raw = {WAYS{1'b0}};
          plan_old_valid = {WAYS{1'b0}};
          plan_status = ST_OK;
        end else if (ovf_free_reg) begin
          plan_op = MOP_ACL_OVF_WRITE;
          plan_evalid = 1'b1;
        end else begin
          plan_status = ST_FULL;
        end
      end

      STEP_SPILL_KEY: begin
        if (exists_reg) begin
          plan_status = ST_EXISTS;
        end else if (ovf_free_reg) begin
          plan_op = MOP_OVF_WRITE;
          plan_evalid = 1'b1;
        end else begin
          plan_status = ST_FULL;
        end
      end

      // Every copy is read before the pending register hides the route. A
      // copy found by the read that closed its transaction needs no closing NOP.
      STEP_CHECK: begin
        if (exists_reg) begin
          plan_op_valid = !mq_last_reg;
          plan_status   = ST_EXISTS;
        end else if (copy_reg == last_copy) begin
          plan_copy = {COPY_BITS{1'b0}};
          plan_op   = MOP_READ_KEY;
          plan_last = 1'b0;
          plan_addr = copy_address(plan_copy);
          plan_step = STEP_PLACE;
        end else begin
          plan_copy = copy_reg + 1'b1;
          plan_op   = MOP_READ_KEY;
          plan_last = check_closes(plan_copy);
          plan_addr = copy_address(plan_copy);
          plan_step = STEP_CHECK;
        end
      end

      // The pending register goes up only once copy 0 is known to be new
      STEP_PLACE: begin
        if ((copy_reg == {COPY_BITS{1'b0}}) && exists_reg) begin
          plan_status = ST_EXISTS;
        end else if (exists_reg) begin
          // A copy that appeared after the check phase. No other agent
          // writes route entries while an insert runs, so this is a
          // fallback. We take out the copies placed so far.
          plan_late_exists = 1'b1;
          plan_step = STEP_ROLL_START;
        end else if (multi && !pending_reg) begin
          plan_op = MOP_PENDING;
          plan_evalid = 1'b1;
          plan_last = 1'b0;
          plan_pending = 1'b1;
          plan_step = STEP_PLACE;
        end else if (pick_valid_reg) begin
          plan_op   = MOP_WRITE_ROW;
          plan_step = STEP_PLACED;
        end else if (walk_victim) begin
          plan_op   = MOP_READ_MOVE;
          plan_last = 1'b0;
          plan_step = STEP_WALK;
        end else begin
          copy_failed = 1'b1;
        end
      end

      STEP_WALK: begin
        if (walk_room) begin
          plan_op   = MOP_WRITE_ROW;
          plan_walk = 1'b1;
          plan_last = walk_final;
          plan_step = walk_final ? STEP_PLACED : STEP_WRITE;
        end else if (walk_victim) begin
          plan_op   = MOP_READ_MOVE;
          plan_last = 1'b0;
          plan_step = STEP_WALK;
        end else begin
          copy_failed = 1'b1;
        end
      end

      STEP_WRITE: begin
        plan_op   = MOP_WRITE_ROW;
        plan_walk = 1'b1;
        plan_last = walk_final;
        plan_step = walk_final ? STEP_PLACED : STEP_WRITE;
      end

      STEP_PLACED: begin
        if (copy_reg == last_copy) begin
          plan_status = ST_OK;
          if (multi) begin
            plan_op = MOP_PENDING;
            plan_pending = 1'b0;
          end else begin
            plan_op_valid = 1'b0;
          end
        end else begin
          plan_copy = copy_reg + 1'b1;
          plan_op   = MOP_READ_KEY;
          plan_last = 1'b0;
          plan_addr = copy_address(plan_copy);
          plan_step = STEP_PLACE;
        end
      end

      STEP_ROLL_START, STEP_ROLLED: begin
        if ((step_reg == STEP_ROLLED) && (copy_reg == {COPY_BITS{1'b0}}) && late_exists_reg) begin
          plan_op = MOP_PENDING;
          plan_pending = 1'b0;
          plan_status = ST_EXISTS;
        end else if ((step_reg == STEP_ROLLED) && (copy_reg == {COPY_BITS{1'b0}})) begin
          plan_op = MOP_PENDING;
          plan_last = !ovf_free_reg;
          plan_pending = 1'b0;
          plan_step = STEP_SPILL;
        end else begin
          plan_copy = copy_reg - 1'b1;
          plan_op   = MOP_READ_KEY;
          plan_last = 1'b0;
          plan_addr = copy_address(plan_copy);
          plan_mode = PICK_EXACT;
          plan_step = STEP_ROLL;
        end
      end

      STEP_ROLL: begin
        plan_step = STEP_ROLLED;
        if (pick_valid_reg) begin
          plan_op = MOP_WRITE_ROW;
        end
      end

      STEP_SPILL: begin
        if (ovf_free_reg) begin
          plan_op = MOP_OVF_WRITE;
          plan_evalid = 1'b1;
          plan_status = ST_OK;
        end else begin
          plan_op_valid = 1'b0;
          plan_status   = ST_FULL;
        end
      end

      default: begin
        plan_op_valid = 1'b0;
      end
    endcase

    // No room for the copy. A walk that failed has written nothing, so copy 0
    // spills at once and later copies roll back the ones already placed.
    if (copy_failed) begin
      if (copy_reg != {COPY_BITS{1'b0}}) begin
        plan_step = STEP_ROLL_START;
      end else if (multi) begin
        plan_op = MOP_PENDING;
        plan_last = !ovf_free_reg;
        plan_pending = 1'b0;
        plan_step = STEP_SPILL;
      end else if (ovf_free_reg) begin
        plan_op = MOP_OVF_WRITE;
        plan_evalid = 1'b1;
      end else begin
        plan_status = ST_FULL;
      end
    end

    // Victim fields for a move read, the walk's row for its writes
    if (plan_op == MOP_READ_MOVE) begin
      plan_vrf  = move_vrf;
      plan_len  = move_len;
      plan_addr = move_addr;
      plan_mask = move_mask;
      plan_set  = move_set;
    end
    if (plan_walk) begin
      plan_mask = walk_mask;
      plan_set = walk_set;
      plan_row = walk_row;
      plan_raw = walk_raw;
      plan_old_valid = walk_old_valid;
    end

    if ((plan_op == MOP_OVF_WRITE) || (plan_op == MOP_DEF_WRITE) ||
        (plan_op == MOP_ACL_OVF_WRITE)) begin
      plan_status = ST_OK;
    end
  end

  // Operation sequence
  wire op_read = (mq_op_reg == MOP_READ_KEY) || (mq_op_reg == MOP_READ_MOVE) ||
      (mq_op_reg == MOP_DEF_READ) || (mq_op_reg == MOP_ACL_KEY);

  wtn_eng_seq #(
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
      .AGENT         (AGENT_INS)
  ) u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(ins_start_valid),
      .start_ready(ins_start_ready),
      .plan_ready (!walk_busy),
      .plan_valid (plan_op_valid),
      .op         (mq_op_reg),
      .op_read    (op_read),
      .op_final   (step_reg == STEP_FINISH),
      .mq_valid   (ins_mq_valid),
      .mq_ready   (ins_mq_ready),
      .mrsp_valid (mrsp_valid),
      .mrsp_agent (mrsp_agent),
      .mrsp_op    (mrsp_op),
      .start      (start),
      .decode     (decode),
      .step       (step),
      .issue      (issue),
      .response   (response),
      .done_valid (ins_done_valid)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= STEP_BEGIN;
      pending_reg <= 1'b0;
      late_exists_reg <= 1'b0;
      acl_reg <= 1'b0;
    end else if (start) begin
      step_reg <= STEP_BEGIN;
      pending_reg <= 1'b0;
      late_exists_reg <= 1'b0;
      acl_reg <= (cmd_op == OP_ACL_INS);
    end else if (step) begin
      step_reg <= plan_step;
      pending_reg <= plan_pending;
      late_exists_reg <= plan_late_exists;
    end
  end

  // Command, plan and response registers
  always @(posedge clk) begin
    if (start) begin
      family_reg <= cmd_family;
      vrf_reg <= cmd_vrf;
      len_reg <= cmd_len;
      addr_reg <= cmd_addr & ~({ADDR_BITS{1'b1}} >> cmd_len);
      nh_reg <= cmd_nh;
      acl_key_reg <= cmd_acl_key;
      prio_reg <= cmd_prio;
      copy_reg <= {COPY_BITS{1'b0}};
      status_reg <= ST_OK;
    end

    if (decode) begin
      kind_reg <= acl_reg ? KIND_ACL : class_kind;
      index_end_reg <= class_index_end;
      scope_reg <= acl_reg ? acl_banks : class_banks;
      family_banks_reg <= family_banks;
      copy_bits_reg <= acl_reg ? {COPY_LOG_BITS{1'b0}} : class_copy_bits;
      spill_reg <= class_spill || !class_found;
    end

    if (step) begin
      copy_reg <= plan_copy;
      status_reg <= plan_status;
      pick_mode_reg <= plan_mode;
      mq_op_reg <= plan_op;
      mq_last_reg <= plan_last;
      mq_walk_reg <= plan_walk;
      mq_vrf_reg <= plan_vrf;
      mq_len_reg <= plan_len;
      mq_addr_reg <= plan_addr;
      mq_mask_reg <= plan_mask;
      mq_set_reg <= plan_set;
      mq_row_reg <= plan_row;
      mq_raw_reg <= plan_raw;
      mq_old_valid_reg <= plan_old_valid;
      mq_evalid_reg <= plan_evalid;
      mq_idx_reg <= plan_idx;
      mq_acl_idx_reg <= plan_acl_idx;
    end

    // Move reads carry no overflow or candidate fields of the route
    if (response && (mq_op_reg != MOP_READ_MOVE)) begin
      exists_reg <= acl_reg ? (pick_exact_any || mrsp_data[MR_AOVF_EXACT]) :
          (family_exact || mrsp_data[MR_OVF_HIT_LSB]);
      ovf_free_reg <= acl_reg ? mrsp_data[MR_AOVF_FREE] : mrsp_data[MR_OVF_FREE_LSB];
      ovf_free_idx_reg <= mrsp_data[MR_OVF_FIDX_LSB+:OVF_IDX_BITS];
      acl_free_idx_reg <= mrsp_data[MR_AOVF_FIDX_LSB+:ACL_OVF_IDX_BITS];
      def_valid_reg <= mrsp_data[MR_DEF_VALID];
      def_err_reg <= mrsp_data[MR_DEF_ERR_LSB+:2];
      pick_valid_reg <= pick_valid;
      pick_bank_reg <= pick_bank;
      pick_way_reg <= pick_way;
      pick_set_reg <= pick_set;
      row_data_reg <= pick_row_data;
      row_check_reg <= pick_row_check;
      row_err_reg <= pick_row_err;
    end
  end

endmodule
