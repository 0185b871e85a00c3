// Delete, modify, slot access and VRF flush engine (maintenance agent 3)
//
// Delete and modify read the candidate rows of every copy of the route with
// READ_KEY in every route bank of the family, and rewrite each row holding an
// exact match in one write at that bank's entry width. Copy 0 ends with one
// OVF_UPDATE if the overflow store holds the route, which changes every
// overflow entry of it.
// ACL_DELETE and ACL_MODIFY do the same with one ACL_KEY per bank holding the
// rule, and one ACL_OVF_UPDATE when the ACL overflow store holds it. Slot reads
// and writes go straight to one bank row or overflow entry. A flush raises the
// flush register, sweeps every set of the route banks clearing the VRF's
// entries, then clears its overflow entries and both defaults before dropping
// the register. Each set is read again after every row write, which checks that
// row and finds the next bank; a bank is written once per set, and a row that
// reads back wrong goes to the fault queue.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_del #(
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
    acl_class_cfg,
    bank_owner,
    del_start_valid,
    del_start_ready,
    cmd_op,
    cmd_family,
    cmd_vrf,
    cmd_len,
    cmd_addr,
    cmd_nh,
    cmd_loc_space,
    cmd_loc_bank,
    cmd_loc_index,
    cmd_loc_way,
    cmd_wdata,
    cmd_acl_key,
    cmd_prio,
    cmd_evalid,
    del_done_valid,
    del_done_status,
    del_rd_data,
    del_rd_check,
    del_rd_err,
    del_rd_prefix,
    del_rd_aoe,
    del_fault_valid,
    del_fault_bank,
    del_fault_set,
    del_fault_ways,
    del_mq_valid,
    del_mq_ready,
    del_mq_last,
    del_mq_data,
    mrsp_valid,
    mrsp_agent,
    mrsp_op,
    mrsp_data
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COPY_LOG_BITS = 4;
  localparam COPY_BITS = MAX_EXPAND_LOG;
  localparam [LEN_BITS-1:0] ADDR_LEN = ADDR_BITS[LEN_BITS-1:0];
  localparam [LEN_BITS-1:0] V6_HALF_LEN = V6_HALF[LEN_BITS-1:0];
  localparam WAY_PAD = 32 - WAY_BITS;
  localparam PAYLOAD_TOP = V6L_PAYLOAD_BITS - 1;

  // Steps, each run in ST_STEP
  localparam [3:0] STEP_BEGIN = 4'd0;
  localparam [3:0] STEP_DEFAULT = 4'd1;
  localparam [3:0] STEP_KEY = 4'd2;
  localparam [3:0] STEP_KEY_WROTE = 4'd3;
  localparam [3:0] STEP_COPY_DONE = 4'd4;
  localparam [3:0] STEP_READ_SLOT = 4'd5;
  localparam [3:0] STEP_WRITE_SLOT = 4'd6;
  localparam [3:0] STEP_FLUSH_SET = 4'd7;
  localparam [3:0] STEP_FLUSH_ROW = 4'd8;
  localparam [3:0] STEP_FLUSH_WROTE = 4'd9;
  localparam [3:0] STEP_FLUSH_DEF0 = 4'd10;
  localparam [3:0] STEP_FLUSH_DEF1 = 4'd11;
  localparam [3:0] STEP_FLUSH_END = 4'd12;
  localparam [3:0] STEP_FINISH = 4'd13;
  localparam [3:0] STEP_ACL_KEY = 4'd14;
  localparam [3:0] STEP_ACL_WROTE = 4'd15;

  localparam RULE_TOP = ACL_RULE_BITS - 1;

  localparam [1:0] PICK_EXACT = 2'd1;
  localparam [1:0] PICK_VRF = 2'd2;
  localparam [1:0] PICK_ANY = 2'd3;

  input clk;
  input rst_n;
  input [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input [NUM_ACL_CLASSES*ACC_BITS-1:0] acl_class_cfg;
  input [NUM_BANKS*BO_BITS-1:0] bank_owner;

  input del_start_valid;
  output del_start_ready;
  input [3:0] cmd_op;
  input cmd_family;
  input [VRF_BITS-1:0] cmd_vrf;
  input [LEN_BITS-1:0] cmd_len;
  input [ADDR_BITS-1:0] cmd_addr;
  input [NH_BITS-1:0] cmd_nh;
  input [1:0] cmd_loc_space;
  input [BANK_BITS-1:0] cmd_loc_bank;
  input [LOC_INDEX_BITS-1:0] cmd_loc_index;
  input [WAY_BITS-1:0] cmd_loc_way;
  input [SLOT_DATA_BITS-1:0] cmd_wdata;
  input [ACL_KEY_BITS-1:0] cmd_acl_key;
  input [PRIORITY_BITS-1:0] cmd_prio;
  input cmd_evalid;
  output del_done_valid;
  output [3:0] del_done_status;
  output reg [SLOT_DATA_BITS-1:0] del_rd_data;
  output reg [SLOT_CHECK_BITS-1:0] del_rd_check;
  output reg [1:0] del_rd_err;
  output reg [ADDR_BITS-1:0] del_rd_prefix;
  output reg [AOR_BITS-1:0] del_rd_aoe;
  output reg del_fault_valid;
  output reg [BANK_BITS-1:0] del_fault_bank;
  output reg [SET_BITS-1:0] del_fault_set;
  output reg [WAYS-1:0] del_fault_ways;

  output del_mq_valid;
  input del_mq_ready;
  output del_mq_last;
  output [MQ_BITS-1:0] del_mq_data;

  input mrsp_valid;
  input [AGENT_BITS-1:0] mrsp_agent;
  input [MOP_BITS-1:0] mrsp_op;
  input [MR_BITS-1:0] mrsp_data;

  // Control state
  reg [3:0] step_reg;
  reg [COPY_BITS-1:0] copy_reg;
  reg [SET_BITS-1:0] sweep_set_reg;
  reg [NUM_BANKS-1:0] skip_reg;
  reg found_reg;
  reg ovf_done_reg;
  reg [3:0] status_reg;

  // Flush row written in the last transaction, checked by the next read
  reg wrote_reg;
  reg [BANK_BITS-1:0] wrote_bank_reg;
  reg [WAYS-1:0] wrote_raw_reg;
  reg [WAYS-1:0] wrote_clear_reg;

  // Command and class
  reg [3:0] op_reg;
  reg family_reg;
  reg [VRF_BITS-1:0] vrf_reg;
  reg [LEN_BITS-1:0] len_reg;
  reg [ADDR_BITS-1:0] addr_reg;
  reg [NH_BITS-1:0] nh_reg;
  reg [1:0] space_reg;
  reg [BANK_BITS-1:0] loc_bank_reg;
  reg [LOC_INDEX_BITS-1:0] loc_index_reg;
  reg [WAY_BITS-1:0] loc_way_reg;
  reg [SLOT_DATA_BITS-1:0] wdata_reg;
  reg [ACL_KEY_BITS-1:0] acl_key_reg;
  reg [PRIORITY_BITS-1:0] prio_reg;
  reg evalid_reg;
  reg [LEN_BITS-1:0] index_end_reg;
  reg [NUM_BANKS-1:0] scope_banks_reg;
  reg [COPY_LOG_BITS-1:0] copy_bits_reg;
  reg [NUM_BANKS-1:0] owned_reg;
  reg [NUM_BANKS*2-1:0] bank_kinds_reg;
  reg [1:0] pick_mode_reg;
  reg [NUM_BANKS-1:0] pick_scope_reg;

  // Captured response
  reg ovf_exact_reg;
  reg acl_ovf_exact_reg;
  reg def_valid_reg;
  reg [1:0] def_err_reg;
  reg pick_valid_reg;
  reg more_reg;
  reg [BANK_BITS-1:0] pick_bank_reg;
  reg [WAYS-1:0] pick_ways_reg;
  reg [SET_BITS-1:0] pick_set_reg;
  reg [WAYS*SLOT_DATA_BITS-1:0] row_data_reg;
  reg [WAYS*SLOT_CHECK_BITS-1:0] row_check_reg;
  reg [WAYS*2-1:0] row_err_reg;
  reg ove_valid_reg;
  reg ove_family_reg;
  reg [VRF_BITS-1:0] ove_vrf_reg;
  reg [LEN_BITS-1:0] ove_len_reg;
  reg [ADDR_BITS-1:0] ove_addr_reg;
  reg [NH_BITS-1:0] ove_nh_reg;

  // Request register
  reg mq_last_reg;
  reg [MOP_BITS-1:0] mq_op_reg;
  reg mq_family_reg;
  reg [VRF_BITS-1:0] mq_vrf_reg;
  reg [LEN_BITS-1:0] mq_len_reg;
  reg [ADDR_BITS-1:0] mq_addr_reg;
  reg [NUM_BANKS-1:0] mq_mask_reg;
  reg [SET_BITS-1:0] mq_set_reg;
  reg [ROW_BITS-1:0] mq_row_reg;
  reg [WAYS-1:0] mq_raw_reg;
  reg [WAYS-1:0] mq_old_valid_reg;
  reg [NH_BITS-1:0] mq_nh_reg;
  reg mq_evalid_reg;
  reg [OVF_IDX_BITS-1:0] mq_idx_reg;

  wire start;
  wire decode;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every write is planned from a step, so the issue strobe is not needed
  wire issue;
  /* verilator lint_on UNUSEDSIGNAL */
  wire step;
  wire response;
  wire is_modify = (op_reg == OP_MODIFY);
  wire is_route = (op_reg == OP_DELETE) || is_modify;
  wire is_acl_modify = (op_reg == OP_ACL_MOD);
  wire is_acl = (op_reg == OP_ACL_DEL) || is_acl_modify;
  wire acl_space = (space_reg == SPACE_ACL_OVF);
  wire route_ovf_space = (space_reg == LOC_ROUTE_OVF);
  wire acl_ovf_left = acl_ovf_exact_reg && !ovf_done_reg;

  assign del_done_status = status_reg;
  assign del_mq_last = mq_last_reg;
  // The ACL fields are held for the whole command, so they need no request
  // register of their own
  assign del_mq_data = {
    loc_index_reg[ACL_OVF_IDX_BITS-1:0],
    prio_reg,
    acl_key_reg,
    1'b0,
    mq_idx_reg,
    mq_evalid_reg,
    mq_nh_reg,
    mq_old_valid_reg,
    mq_raw_reg,
    mq_row_reg,
    {NUM_BANKS{mq_set_reg}},
    mq_mask_reg,
    mq_addr_reg,
    mq_len_reg,
    mq_vrf_reg,
    mq_family_reg,
    mq_op_reg
  };

  // Class of the route, for its copy addresses
  /* verilator lint_off UNUSEDSIGNAL */
  // A copy may sit in any bank of the family at that bank's own width, so
  // only the copy count and the index end of the route's class are used. A
  // route no class covers, or one that spills, has a copy count of one.
  wire class_found;
  wire [1:0] class_kind;
  wire [NUM_BANKS-1:0] class_banks;
  wire class_spill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LEN_BITS-1:0] class_index_end;
  wire [COPY_LOG_BITS-1:0] class_copy_bits;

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

  // Class of the rule
  /* verilator lint_off UNUSEDSIGNAL */
  // A rule no class takes has an empty bank mask already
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

  // Owned and family banks, entry widths
  reg [NUM_BANKS-1:0] owned;
  reg [NUM_BANKS-1:0] family_banks;
  reg [NUM_BANKS*2-1:0] bank_kinds;
  reg [BO_BITS-1:0] owner_word;
  reg [CC_BITS-1:0] owner_class;
  integer bank;

  always @* begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      owner_word = bank_owner[bank*BO_BITS+:BO_BITS];
      owner_class = class_cfg[owner_word[CLASS_BITS-1:0]*CC_BITS+:CC_BITS];
      owned[bank] = owner_word[BO_BITS-1] && !owner_word[BO_ACL_BIT] && owner_class[CC_VALID_BIT];
      family_banks[bank] = owned[bank] && (owner_word[CLASS_BITS-1] == family_reg);
      if (owner_word[CLASS_BITS-1] == FAMILY_V4) begin
        bank_kinds[bank*2+:2] = KIND_V4;
      end else if (owner_class[CC_MAX_LSB+:LEN_BITS] <= V6_HALF_LEN) begin
        bank_kinds[bank*2+:2] = KIND_V6S;
      end else begin
        bank_kinds[bank*2+:2] = KIND_V6L;
      end
    end
  end

  // An ACL bank flags the identity on way 0 only. A rule with an
  // uncorrectable way counts as absent, so we drop its flag here as well
  // rather than trust the compare alone.
  reg [MR_BITS-1:0] pick_rsp;
  reg row_unc;
  integer rsp_bank;
  integer rsp_way;

  always @* begin
    pick_rsp = mrsp_data;
    for (rsp_bank = 0; rsp_bank < NUM_BANKS; rsp_bank = rsp_bank + 1) begin
      row_unc = 1'b0;
      for (rsp_way = 0; rsp_way < WAYS; rsp_way = rsp_way + 1) begin
        if (mrsp_data[(rsp_bank*WAYS+rsp_way)*MR_WAY_BITS+MR_WAY_ERR_LSB+:2] == ERR_UNC) begin
          row_unc = 1'b1;
        end
      end
      if (is_acl) begin
        for (rsp_way = 0; rsp_way < WAYS; rsp_way = rsp_way + 1) begin
          if (row_unc || (rsp_way != 0)) begin
            pick_rsp[(rsp_bank*WAYS+rsp_way)*MR_WAY_BITS+MR_WAY_EXACT] = 1'b0;
          end
        end
      end
    end
  end

  // Response analysis
  wire pick_valid;
  wire pick_more;
  wire [BANK_BITS-1:0] pick_bank;
  wire [WAYS-1:0] pick_ways;
  wire [SET_BITS-1:0] pick_set;
  wire [WAYS*SLOT_DATA_BITS-1:0] pick_row_data;
  wire [WAYS*SLOT_CHECK_BITS-1:0] pick_row_check;
  wire [WAYS*2-1:0] pick_row_err;
  /* verilator lint_off UNUSEDSIGNAL */
  // Existence is an insert question, and a row write acts on every way of
  // the mask rather than on the lowest
  wire pick_exact_any;
  wire [WAY_BITS-1:0] pick_way;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .rsp_data  (pick_rsp),
      .scope     (pick_scope_reg),
      .kinds     (bank_kinds_reg),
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
  wire [COPY_BITS-1:0] last_copy = ~({COPY_BITS{1'b1}} << copy_bits_reg);
  wire [LEN_BITS-1:0] copy_shift = ADDR_LEN - index_end_reg;
  wire [ADDR_BITS-1:0] next_copy_addr = addr_reg |
      ({{(ADDR_BITS - COPY_BITS) {1'b0}}, copy_reg + 1'b1} << copy_shift);
  wire [ADDR_BITS-1:0] this_copy_addr = addr_reg |
      ({{(ADDR_BITS - COPY_BITS) {1'b0}}, copy_reg} << copy_shift);
  wire ovf_hit_now = ovf_exact_reg && (copy_reg == {COPY_BITS{1'b0}}) && !ovf_done_reg;

  // Rewrite of every flagged entry of the row. The exact flag sits on the
  // first way of an aligned entry, so each way looks up the flag of its own
  // entry and places its slot in a left-aligned payload to find the next hop.
  wire [1:0] row_kind = bank_kinds_reg[pick_bank_reg*2+:2];
  reg [V6L_PAYLOAD_BITS-1:0] payload;
  integer entry_start;
  integer entry_offset;
  reg [ROW_BITS-1:0] write_row;
  reg [WAYS-1:0] write_raw;
  reg [WAYS-1:0] old_valid;
  reg in_entry;
  reg [SLOT_DATA_BITS-1:0] slot_data;
  reg [ACL_RULE_BITS-1:0] rule_payload;
  integer way;

  always @* begin
    // Rule payload with priority and result rewritten
    for (way = 0; way < WAYS; way = way + 1) begin
      rule_payload[RULE_TOP-way*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
          row_data_reg[way*SLOT_DATA_BITS+:SLOT_PAYLOAD_BITS];
    end
    rule_payload[RULE_TOP-ACLR_PRIO_OFF-:PRIORITY_BITS] = prio_reg;
    rule_payload[RULE_TOP-ACLR_RESULT_OFF-:NH_BITS] = nh_reg;

    for (way = 0; way < WAYS; way = way + 1) begin
      case (row_kind)
        KIND_V6S: entry_start = way - (way % 2);
        KIND_V6L: entry_start = way - (way % 4);
        default:  entry_start = way;
      endcase
      entry_offset = way - entry_start;
      in_entry = pick_ways_reg[entry_start];

      // This way's part of its entry's payload, next hop replaced
      payload = {V6L_PAYLOAD_BITS{1'b0}};
      payload[PAYLOAD_TOP-entry_offset*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
          row_data_reg[way*SLOT_DATA_BITS+:SLOT_PAYLOAD_BITS];
      case (row_kind)
        KIND_V6S: payload[V6L_PAYLOAD_BITS-V6S_USED_BITS+:NH_BITS] = nh_reg;
        KIND_V6L: payload[V6L_PAYLOAD_BITS-V6L_USED_BITS+:NH_BITS] = nh_reg;
        default:  payload[V6L_PAYLOAD_BITS-V4_USED_BITS+:NH_BITS] = nh_reg;
      endcase

      old_valid[way] = row_data_reg[way*SLOT_DATA_BITS+SLOT_VALID_BIT];
      slot_data = row_data_reg[way*SLOT_DATA_BITS+:SLOT_DATA_BITS];
      write_raw[way] = (row_err_reg[way*2+:2] == ERR_UNC);
      if ((op_reg == OP_WRITE_SLOT) && (way == {{WAY_PAD{1'b0}}, loc_way_reg})) begin
        slot_data = wdata_reg;
        write_raw[way] = 1'b0;
      end else if (op_reg == OP_FLUSH_VRF) begin
        if (pick_ways_reg[way]) begin
          slot_data = {SLOT_DATA_BITS{1'b0}};
        end
      end else if (is_route && in_entry && !write_raw[way]) begin
        if (is_modify) begin
          slot_data[SLOT_PAYLOAD_BITS-1:0] =
              payload[PAYLOAD_TOP-entry_offset*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS];
        end else begin
          slot_data = {SLOT_DATA_BITS{1'b0}};
        end
      end else if (is_acl && !write_raw[way]) begin
        if (is_acl_modify) begin
          slot_data[SLOT_PAYLOAD_BITS-1:0] =
              rule_payload[RULE_TOP-way*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS];
        end else begin
          slot_data = {SLOT_DATA_BITS{1'b0}};
        end
      end
      write_row[way*SLOT_BITS+:SLOT_BITS] = {
        row_check_reg[way*SLOT_CHECK_BITS+:SLOT_CHECK_BITS], slot_data
      };
    end
  end

  // Next operation
  reg plan_op_valid;
  reg [MOP_BITS-1:0] plan_op;
  reg plan_last;
  reg plan_family;
  reg [ADDR_BITS-1:0] plan_addr;
  reg [LEN_BITS-1:0] plan_len;
  reg [VRF_BITS-1:0] plan_vrf;
  reg [NUM_BANKS-1:0] plan_mask;
  reg [SET_BITS-1:0] plan_set;
  reg [NH_BITS-1:0] plan_nh;
  reg plan_evalid;
  reg [OVF_IDX_BITS-1:0] plan_idx;
  reg [3:0] plan_step;
  reg [3:0] plan_status;
  reg [1:0] plan_mode;
  reg [NUM_BANKS-1:0] plan_scope;
  reg [COPY_BITS-1:0] plan_copy;
  reg [SET_BITS-1:0] plan_sweep_set;
  reg [NUM_BANKS-1:0] plan_skip;
  reg plan_found;
  reg plan_ovf_done;
  reg plan_wrote;
  reg copy_done;

  always @* begin
    plan_op_valid = 1'b1;
    plan_op = MOP_NOP;
    plan_last = 1'b1;
    plan_family = family_reg;
    plan_addr = this_copy_addr;
    plan_len = len_reg;
    plan_vrf = vrf_reg;
    plan_mask = {NUM_BANKS{1'b0}};
    plan_mask[pick_bank_reg] = 1'b1;
    plan_set = pick_set_reg;
    plan_nh = is_modify ? nh_reg : {NH_BITS{1'b0}};
    plan_evalid = is_modify;
    plan_idx = {OVF_IDX_BITS{1'b0}};
    plan_step = STEP_FINISH;
    plan_status = status_reg;
    plan_mode = PICK_EXACT;
    plan_scope = scope_banks_reg & ~skip_reg;
    plan_copy = copy_reg;
    plan_sweep_set = sweep_set_reg;
    plan_skip = skip_reg;
    plan_found = found_reg;
    plan_ovf_done = ovf_done_reg;
    plan_wrote = wrote_reg;
    copy_done = 1'b0;

    case (step_reg)
      STEP_BEGIN: begin
        case (op_reg)
          OP_READ_SLOT, OP_WRITE_SLOT: begin
            plan_mask = {NUM_BANKS{1'b0}};
            plan_mask[loc_bank_reg] = 1'b1;
            plan_set = loc_index_reg[SET_BITS-1:0];
            plan_idx = loc_index_reg[OVF_IDX_BITS-1:0];
            plan_mode = PICK_ANY;
            plan_scope = plan_mask;
            plan_step = (op_reg == OP_READ_SLOT) ? STEP_READ_SLOT : STEP_WRITE_SLOT;
            if (acl_space) begin
              if (op_reg == OP_READ_SLOT) begin
                plan_op = MOP_ACL_OVF_READ;
              end else begin
                plan_op = MOP_ACL_OVF_WRITE;
                plan_evalid = evalid_reg;
                plan_nh = nh_reg;
                plan_addr = addr_reg;
                plan_status = ST_OK;
                plan_step = STEP_FINISH;
              end
            end else if (route_ovf_space) begin
              if (op_reg == OP_READ_SLOT) begin
                plan_op = MOP_OVF_READ;
              end else begin
                plan_op = MOP_OVF_WRITE;
                plan_evalid = wdata_reg[OVE_VALID_BIT];
                plan_family = wdata_reg[OVE_FAMILY_BIT];
                plan_len = wdata_reg[OVE_LEN_LSB+:LEN_BITS];
                plan_vrf = wdata_reg[OVE_VRF_LSB+:VRF_BITS];
                plan_nh = wdata_reg[OVE_NH_LSB+:NH_BITS];
                plan_addr = addr_reg;
                plan_status = ST_OK;
                plan_step = STEP_FINISH;
              end
            end else begin
              plan_op   = MOP_READ_SETS;
              plan_last = (op_reg == OP_READ_SLOT);
            end
          end

          OP_FLUSH_VRF: begin
            plan_op = MOP_FLUSH;
            plan_evalid = 1'b1;
            plan_step = STEP_FLUSH_SET;
          end

          OP_ACL_DEL, OP_ACL_MOD: begin
            plan_op = MOP_ACL_KEY;
            plan_last = 1'b0;
            plan_mask = scope_banks_reg;
            plan_status = ST_NOT_FOUND;
            plan_step = STEP_ACL_KEY;
          end

          default: begin
            plan_last   = 1'b0;
            plan_status = ST_NOT_FOUND;
            if (len_reg == {LEN_BITS{1'b0}}) begin
              plan_op   = MOP_DEF_READ;
              plan_step = STEP_DEFAULT;
            end else begin
              plan_op   = MOP_READ_KEY;
              plan_step = STEP_KEY;
            end
          end
        endcase
      end

      STEP_DEFAULT: begin
        if (def_valid_reg && (def_err_reg != ERR_UNC)) begin
          plan_op = MOP_DEF_WRITE;
          plan_status = ST_OK;
        end
      end

      STEP_KEY: begin
        if (pick_valid_reg) begin
          plan_op = MOP_WRITE_ROW;
          plan_last = !(more_reg || ovf_hit_now);
          plan_skip = skip_reg;
          plan_skip[pick_bank_reg] = 1'b1;
          plan_found = 1'b1;
          plan_step = STEP_KEY_WROTE;
        end else if (ovf_hit_now) begin
          plan_op = MOP_OVF_UPDATE;
          plan_found = 1'b1;
          plan_ovf_done = 1'b1;
          plan_step = STEP_COPY_DONE;
        end else begin
          plan_step = STEP_COPY_DONE;
        end
      end

      STEP_KEY_WROTE: begin
        if (more_reg) begin
          plan_op   = MOP_READ_KEY;
          plan_last = 1'b0;
          plan_step = STEP_KEY;
        end else if (ovf_hit_now) begin
          plan_op = MOP_OVF_UPDATE;
          plan_ovf_done = 1'b1;
          plan_step = STEP_COPY_DONE;
        end else begin
          copy_done = 1'b1;
        end
      end

      STEP_COPY_DONE: begin
        copy_done = 1'b1;
      end

      // Banks are taken lowest first, each written once, and the ACL overflow
      // store last. NOT_FOUND is known from the first response.
      STEP_ACL_KEY: begin
        plan_nh = nh_reg;
        plan_evalid = is_acl_modify;
        if (pick_valid_reg) begin
          plan_op = MOP_WRITE_ROW;
          plan_last = !(more_reg || acl_ovf_left);
          plan_skip[pick_bank_reg] = 1'b1;
          plan_found = 1'b1;
          plan_status = ST_OK;
          plan_step = plan_last ? STEP_FINISH : STEP_ACL_WROTE;
        end else if (acl_ovf_left) begin
          plan_op = MOP_ACL_OVF_UPDATE;
          plan_found = 1'b1;
          plan_ovf_done = 1'b1;
          plan_status = ST_OK;
        end
      end

      STEP_ACL_WROTE: begin
        plan_nh = nh_reg;
        plan_evalid = is_acl_modify;
        if (more_reg) begin
          plan_op = MOP_ACL_KEY;
          plan_last = 1'b0;
          plan_mask = scope_banks_reg & ~skip_reg;
          plan_scope = scope_banks_reg & ~skip_reg;
          plan_step = STEP_ACL_KEY;
        end else begin
          plan_op = MOP_ACL_OVF_UPDATE;
          plan_ovf_done = 1'b1;
        end
      end

      STEP_READ_SLOT: begin
        plan_op_valid = 1'b0;
        plan_status   = ST_OK;
      end

      STEP_WRITE_SLOT: begin
        plan_op = MOP_WRITE_ROW;
        plan_status = ST_OK;
      end

      // A set is left once a read finds no bank left to clear
      STEP_FLUSH_SET, STEP_FLUSH_WROTE: begin
        if ((step_reg == STEP_FLUSH_WROTE) && !wrote_reg) begin
          plan_skip = {NUM_BANKS{1'b0}};
          if (sweep_set_reg == {SET_BITS{1'b1}}) begin
            plan_op   = MOP_OVF_FLUSH;
            plan_step = STEP_FLUSH_DEF0;
          end else begin
            plan_sweep_set = sweep_set_reg + 1'b1;
            plan_op = MOP_READ_SETS;
            plan_last = 1'b0;
            plan_step = STEP_FLUSH_ROW;
          end
        end else begin
          plan_op   = MOP_READ_SETS;
          plan_last = 1'b0;
          plan_step = STEP_FLUSH_ROW;
        end
        plan_mask  = owned_reg;
        plan_set   = plan_sweep_set;
        plan_mode  = PICK_VRF;
        plan_scope = owned_reg & ~plan_skip;
      end

      // Banks already written in this set are out of scope, so a row that
      // does not take its write cannot hold the sweep
      STEP_FLUSH_ROW: begin
        plan_step  = STEP_FLUSH_WROTE;
        plan_wrote = pick_valid_reg;
        if (pick_valid_reg) begin
          plan_op = MOP_WRITE_ROW;
          plan_skip[pick_bank_reg] = 1'b1;
        end
      end

      STEP_FLUSH_DEF0, STEP_FLUSH_DEF1: begin
        plan_op = MOP_DEF_WRITE;
        plan_evalid = 1'b0;
        plan_nh = {NH_BITS{1'b0}};
        plan_family = (step_reg == STEP_FLUSH_DEF1);
        plan_step = (step_reg == STEP_FLUSH_DEF1) ? STEP_FLUSH_END : STEP_FLUSH_DEF1;
      end

      STEP_FLUSH_END: begin
        plan_op = MOP_FLUSH;
        plan_evalid = 1'b0;
        plan_status = ST_OK;
      end

      default: begin
        plan_op_valid = 1'b0;
      end
    endcase

    // Next copy, or the end of a delete or modify
    if (copy_done) begin
      if (copy_reg == last_copy) begin
        plan_op_valid = 1'b0;
        plan_status   = found_reg ? ST_OK : ST_NOT_FOUND;
      end else begin
        plan_copy = copy_reg + 1'b1;
        plan_addr = next_copy_addr;
        plan_skip = {NUM_BANKS{1'b0}};
        plan_op = MOP_READ_KEY;
        plan_last = 1'b0;
        plan_scope = scope_banks_reg;
        plan_step = STEP_KEY;
      end
    end
  end

  // Check of the flush row written last: every way written with fresh check
  // bits must read clean, and a cleared way must read empty
  reg [WAYS-1:0] check_bad;
  reg [1:0] check_err;
  reg check_valid_bit;
  integer check_bank;
  integer check_way;

  always @* begin
    check_bad = {WAYS{1'b0}};
    check_err = ERR_NONE;
    check_valid_bit = 1'b0;
    for (check_bank = 0; check_bank < NUM_BANKS; check_bank = check_bank + 1) begin
      if ((wrote_bank_reg == check_bank[BANK_BITS-1:0]) && mrsp_data[MR_READ_LSB+check_bank]) begin
        for (check_way = 0; check_way < WAYS; check_way = check_way + 1) begin
          check_err = mrsp_data[(check_bank*WAYS+check_way)*MR_WAY_BITS+MR_WAY_ERR_LSB+:2];
          check_valid_bit =
              mrsp_data[(check_bank*WAYS+check_way)*MR_WAY_BITS+MR_WAY_DATA_LSB+SLOT_VALID_BIT];
          check_bad[check_way] = !wrote_raw_reg[check_way] &&
              ((check_err != ERR_NONE) || (wrote_clear_reg[check_way] && check_valid_bit));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      del_fault_valid <= 1'b0;
    end else begin
      del_fault_valid <= response && (step_reg == STEP_FLUSH_ROW) && wrote_reg && (|check_bad);
    end
  end

  always @(posedge clk) begin
    del_fault_bank <= wrote_bank_reg;
    del_fault_set  <= sweep_set_reg;
    del_fault_ways <= check_bad;
  end

  // Operation sequence
  wire op_read = (mq_op_reg == MOP_READ_KEY) || (mq_op_reg == MOP_READ_SETS) ||
      (mq_op_reg == MOP_DEF_READ) || (mq_op_reg == MOP_OVF_READ) ||
      (mq_op_reg == MOP_ACL_KEY) || (mq_op_reg == MOP_ACL_OVF_READ);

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
      .AGENT         (AGENT_DEL)
  ) u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(del_start_valid),
      .start_ready(del_start_ready),
      .plan_ready (1'b1),
      .plan_valid (plan_op_valid),
      .op         (mq_op_reg),
      .op_read    (op_read),
      .op_final   (step_reg == STEP_FINISH),
      .mq_valid   (del_mq_valid),
      .mq_ready   (del_mq_ready),
      .mrsp_valid (mrsp_valid),
      .mrsp_agent (mrsp_agent),
      .mrsp_op    (mrsp_op),
      .start      (start),
      .decode     (decode),
      .step       (step),
      .issue      (issue),
      .response   (response),
      .done_valid (del_done_valid)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= STEP_BEGIN;
    end else if (start) begin
      step_reg <= STEP_BEGIN;
    end else if (step) begin
      step_reg <= plan_step;
    end
  end

  // Command, plan and response registers
  always @(posedge clk) begin
    if (start) begin
      op_reg <= cmd_op;
      family_reg <= cmd_family;
      vrf_reg <= cmd_vrf;
      len_reg <= cmd_len;
      nh_reg <= cmd_nh;
      space_reg <= cmd_loc_space;
      loc_bank_reg <= cmd_loc_bank;
      loc_index_reg <= cmd_loc_index;
      loc_way_reg <= cmd_loc_way;
      wdata_reg <= cmd_wdata;
      acl_key_reg <= cmd_acl_key;
      prio_reg <= cmd_prio;
      evalid_reg <= cmd_evalid;
      if (cmd_op == OP_WRITE_SLOT) begin
        addr_reg <= cmd_addr;
      end else begin
        addr_reg <= cmd_addr & ~({ADDR_BITS{1'b1}} >> cmd_len);
      end
      copy_reg <= {COPY_BITS{1'b0}};
      sweep_set_reg <= {SET_BITS{1'b0}};
      skip_reg <= {NUM_BANKS{1'b0}};
      found_reg <= 1'b0;
      ovf_done_reg <= 1'b0;
      status_reg <= ST_OK;
      wrote_reg <= 1'b0;
    end

    if (decode) begin
      index_end_reg <= class_index_end;
      copy_bits_reg <= class_copy_bits;
      owned_reg <= owned;
      bank_kinds_reg <= bank_kinds;
      if (is_acl) begin
        scope_banks_reg <= acl_banks;
        pick_scope_reg  <= acl_banks;
      end else begin
        scope_banks_reg <= family_banks;
        pick_scope_reg  <= family_banks;
      end
    end

    if (step) begin
      copy_reg <= plan_copy;
      sweep_set_reg <= plan_sweep_set;
      skip_reg <= plan_skip;
      found_reg <= plan_found;
      ovf_done_reg <= plan_ovf_done;
      status_reg <= plan_status;
      wrote_reg <= plan_wrote;
      if (step_reg == STEP_FLUSH_ROW) begin
        wrote_bank_reg  <= pick_bank_reg;
        wrote_raw_reg   <= write_raw;
        wrote_clear_reg <= pick_ways_reg;
      end
      pick_mode_reg <= plan_mode;
      pick_scope_reg <= plan_scope;
      mq_op_reg <= plan_op;
      mq_last_reg <= plan_last;
      mq_family_reg <= plan_family;
      mq_vrf_reg <= plan_vrf;
      mq_len_reg <= plan_len;
      mq_addr_reg <= plan_addr;
      mq_mask_reg <= plan_mask;
      mq_set_reg <= plan_set;
      mq_row_reg <= write_row;
      mq_raw_reg <= write_raw;
      mq_old_valid_reg <= old_valid;
      mq_nh_reg <= plan_nh;
      mq_evalid_reg <= plan_evalid;
      mq_idx_reg <= plan_idx;
      if (step_reg == STEP_READ_SLOT) begin
        if (acl_space) begin
          del_rd_data <= {SLOT_DATA_BITS{1'b0}};
          del_rd_check <= {SLOT_CHECK_BITS{1'b0}};
          del_rd_err <= ERR_NONE;
          del_rd_prefix <= {ADDR_BITS{1'b0}};
        end else if (route_ovf_space) begin
          del_rd_data <= {SLOT_DATA_BITS{1'b0}};
          del_rd_data[OVE_VALID_BIT] <= ove_valid_reg;
          del_rd_data[OVE_FAMILY_BIT] <= ove_family_reg;
          del_rd_data[OVE_LEN_LSB+:LEN_BITS] <= ove_len_reg;
          del_rd_data[OVE_VRF_LSB+:VRF_BITS] <= ove_vrf_reg;
          del_rd_data[OVE_NH_LSB+:NH_BITS] <= ove_nh_reg;
          del_rd_check <= {SLOT_CHECK_BITS{1'b0}};
          del_rd_err <= ERR_NONE;
          del_rd_prefix <= ove_addr_reg;
        end else begin
          del_rd_data <= row_data_reg[loc_way_reg*SLOT_DATA_BITS+:SLOT_DATA_BITS];
          del_rd_check <= row_check_reg[loc_way_reg*SLOT_CHECK_BITS+:SLOT_CHECK_BITS];
          del_rd_err <= row_err_reg[loc_way_reg*2+:2];
          del_rd_prefix <= {ADDR_BITS{1'b0}};
        end
      end
    end

    if (response) begin
      ovf_exact_reg <= mrsp_data[MR_OVF_HIT_LSB];
      acl_ovf_exact_reg <= mrsp_data[MR_AOVF_EXACT];
      if (mq_op_reg == MOP_ACL_OVF_READ) begin
        del_rd_aoe <= mrsp_data[MR_AOE_VALID+:AOR_BITS];
      end
      def_valid_reg <= mrsp_data[MR_DEF_VALID];
      def_err_reg <= mrsp_data[MR_DEF_ERR_LSB+:2];
      pick_valid_reg <= pick_valid;
      more_reg <= pick_more;
      pick_bank_reg <= pick_bank;
      pick_ways_reg <= pick_ways;
      pick_set_reg <= pick_set;
      row_data_reg <= pick_row_data;
      row_check_reg <= pick_row_check;
      row_err_reg <= pick_row_err;
      ove_valid_reg <= mrsp_data[MR_OVE_VALID];
      ove_family_reg <= mrsp_data[MR_OVE_FAMILY];
      ove_vrf_reg <= mrsp_data[MR_OVE_VRF_LSB+:VRF_BITS];
      ove_len_reg <= mrsp_data[MR_OVE_LEN_LSB+:LEN_BITS];
      ove_addr_reg <= mrsp_data[MR_OVE_ADDR_LSB+:ADDR_BITS];
      ove_nh_reg <= mrsp_data[MR_OVE_NH_LSB+:NH_BITS];
    end
  end

endmodule
