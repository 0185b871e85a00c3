// Insert engine (maintenance agent 2)
//
// An insert reads the candidate rows of each copy with READ_KEY, checks copy 0
// for an existing route, and writes every copy into the bank of its class with
// the most free slots. A route of several copies is hidden by the pending
// register until the last copy is in, and is taken out again and spilled to
// the overflow store if a copy finds no room. /0 routes go to the default
// table, and a route no class can hold goes straight to the overflow store.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ins #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4
) (
    clk,
    rst_n,
    class_cfg,
    bank_owner,
    ins_start_valid,
    ins_start_ready,
    cmd_family,
    cmd_vrf,
    cmd_len,
    cmd_addr,
    cmd_nh,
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
  localparam DONE_GAP = 4;
  localparam [LEN_BITS-1:0] ADDR_LEN = ADDR_BITS[LEN_BITS-1:0];
  localparam [LEN_BITS-1:0] SET_LEN = SET_BITS[LEN_BITS-1:0];
  localparam WAY_PAD = 32 - WAY_BITS;
  localparam PAYLOAD_TOP = V6L_PAYLOAD_BITS - 1;
  localparam GAP_BITS = 3;

  // Engine states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DECODE = 3'd1;
  localparam [2:0] ST_STEP = 3'd2;
  localparam [2:0] ST_ISSUE = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  // Steps of an insert, each run in ST_STEP
  localparam [3:0] STEP_BEGIN = 4'd0;
  localparam [3:0] STEP_PENDING_SET = 4'd1;
  localparam [3:0] STEP_DEFAULT = 4'd2;
  localparam [3:0] STEP_SPILL_KEY = 4'd3;
  localparam [3:0] STEP_PLACE = 4'd4;
  localparam [3:0] STEP_PLACED = 4'd5;
  localparam [3:0] STEP_ROLL_START = 4'd6;
  localparam [3:0] STEP_ROLL = 4'd7;
  localparam [3:0] STEP_ROLLED = 4'd8;
  localparam [3:0] STEP_SPILL = 4'd9;
  localparam [3:0] STEP_FINISH = 4'd10;

  localparam [1:0] PICK_FREE = 2'd0;
  localparam [1:0] PICK_EXACT = 2'd1;


  input clk;
  input rst_n;
  input [NUM_CLASSES*CC_BITS-1:0] class_cfg;
  input [NUM_BANKS*BO_BITS-1:0] bank_owner;

  input ins_start_valid;
  output ins_start_ready;
  input cmd_family;
  input [VRF_BITS-1:0] cmd_vrf;
  input [LEN_BITS-1:0] cmd_len;
  input [ADDR_BITS-1:0] cmd_addr;
  input [NH_BITS-1:0] cmd_nh;
  output reg ins_done_valid;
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
  reg [2:0] state_reg;
  reg [3:0] step_reg;
  reg [COPY_BITS-1:0] copy_reg;
  reg [GAP_BITS-1:0] gap_reg;
  reg [3:0] status_reg;

  // Command and class
  reg family_reg;
  reg [VRF_BITS-1:0] vrf_reg;
  reg [LEN_BITS-1:0] len_reg;
  reg [ADDR_BITS-1:0] addr_reg;
  reg [NH_BITS-1:0] nh_reg;
  reg [1:0] kind_reg;
  reg [LEN_BITS-1:0] index_end_reg;
  reg [NUM_BANKS-1:0] scope_reg;
  reg [COPY_LOG_BITS-1:0] copy_bits_reg;
  reg spill_reg;
  reg [1:0] pick_mode_reg;

  // Captured response
  reg exists_reg;
  reg ovf_exact_reg;
  reg ovf_free_reg;
  reg [OVF_IDX_BITS-1:0] ovf_free_idx_reg;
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
  reg mq_valid_reg;
  reg mq_last_reg;
  reg [MOP_BITS-1:0] mq_op_reg;
  reg [ADDR_BITS-1:0] mq_addr_reg;
  reg [NUM_BANKS-1:0] mq_mask_reg;
  reg [SET_BITS-1:0] mq_set_reg;
  reg [ROW_BITS-1:0] mq_row_reg;
  reg [WAYS-1:0] mq_raw_reg;
  reg [WAYS-1:0] mq_old_valid_reg;
  reg mq_evalid_reg;
  reg [OVF_IDX_BITS-1:0] mq_idx_reg;

  wire issue = mq_valid_reg && ins_mq_ready;
  wire response = (state_reg == ST_WAIT) && mrsp_valid && (mrsp_agent == AGENT_INS) &&
      (mrsp_op == mq_op_reg);

  assign ins_start_ready = (state_reg == ST_IDLE);
  assign ins_done_status = status_reg;
  assign ins_mq_valid = mq_valid_reg;
  assign ins_mq_last = mq_last_reg;
  assign ins_mq_data = {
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
    len_reg,
    vrf_reg,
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
      .NUM_BANKS   (NUM_BANKS),
      .SET_BITS    (SET_BITS),
      .WAYS        (WAYS),
      .V4_BITS     (V4_BITS),
      .V6_BITS     (V6_BITS),
      .VRF_BITS    (VRF_BITS),
      .NH_BITS     (NH_BITS),
      .OVF_DEPTH   (OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH)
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

  // Response analysis
  wire pick_exact_any;
  wire pick_valid;
  wire [BANK_BITS-1:0] pick_bank;
  wire [WAY_BITS-1:0] pick_way;
  /* verilator lint_off UNUSEDSIGNAL */
  // The flush outputs of the shared picker are not needed for inserts
  wire pick_more;
  wire [WAYS-1:0] pick_clear;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SET_BITS-1:0] pick_set;
  wire [WAYS*SLOT_DATA_BITS-1:0] pick_row_data;
  wire [WAYS*SLOT_CHECK_BITS-1:0] pick_row_check;
  wire [WAYS*2-1:0] pick_row_err;

  wtn_ins_pick #(
      .NUM_BANKS   (NUM_BANKS),
      .SET_BITS    (SET_BITS),
      .WAYS        (WAYS),
      .V4_BITS     (V4_BITS),
      .V6_BITS     (V6_BITS),
      .VRF_BITS    (VRF_BITS),
      .NH_BITS     (NH_BITS),
      .OVF_DEPTH   (OVF_DEPTH),
      .REPAIR_DEPTH(REPAIR_DEPTH)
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
      .pick_clear(pick_clear),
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

  function [ADDR_BITS-1:0] copy_address;
    input [COPY_BITS-1:0] copy;
    begin
      copy_address = addr_reg | ({{(ADDR_BITS - COPY_BITS) {1'b0}}, copy} << copy_shift);
    end
  endfunction

  // New entry for the current copy
  wire [ADDR_BITS-1:0] entry_addr = copy_address(copy_reg);
  wire [ADDR_BITS-1:0] head_mask = ~({ADDR_BITS{1'b1}} >> (index_end_reg - SET_LEN));
  /* verilator lint_off UNUSEDSIGNAL */
  // The index field shifts out, so the low SET_BITS bits never reach a tag
  wire [ADDR_BITS-1:0] tag_full = (entry_addr & head_mask) |
      ((entry_addr << SET_BITS) & ~head_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [V6L_PAYLOAD_BITS-1:0] payload;
  reg [2:0] entry_type;
  integer entry_offset;
  integer entry_ways;
  integer entry_start;
  reg [ROW_BITS-1:0] write_row;
  reg [WAYS-1:0] write_raw;
  reg [WAYS-1:0] old_valid;
  reg in_entry;
  integer way;

  always @* begin
    entry_start = {{WAY_PAD{1'b0}}, pick_way_reg};
    payload = {V6L_PAYLOAD_BITS{1'b0}};
    case (kind_reg)
      KIND_V6S: begin
        payload[V6L_PAYLOAD_BITS-1-:V6S_USED_BITS] = {
          vrf_reg, len_reg[V6S_LEN_BITS-1:0], tag_full[ADDR_BITS-1-:V6S_TAG_BITS], nh_reg
        };
        entry_ways = 2;
      end
      KIND_V6L: begin
        payload[V6L_PAYLOAD_BITS-1-:V6L_USED_BITS] = {
          vrf_reg, len_reg[V6L_LEN_BITS-1:0], tag_full[ADDR_BITS-1-:V6L_TAG_BITS], nh_reg
        };
        entry_ways = 4;
      end
      default: begin
        payload[V6L_PAYLOAD_BITS-1-:V4_USED_BITS] = {
          vrf_reg, len_reg[V4_LEN_BITS-1:0], tag_full[ADDR_BITS-1-:V4_TAG_BITS], nh_reg
        };
        entry_ways = 1;
      end
    endcase

    // Rewrite the picked row: add the copy (placement) or drop it (rollback)
    for (way = 0; way < WAYS; way = way + 1) begin
      old_valid[way] = row_data_reg[way*SLOT_DATA_BITS+SLOT_VALID_BIT];
      in_entry = (way >= entry_start) && (way < entry_start + entry_ways);
      entry_offset = way - entry_start;
      if (kind_reg == KIND_V4) begin
        entry_type = TYPE_V4;
      end else if (kind_reg == KIND_V6S) begin
        entry_type = TYPE_V6S_0 + entry_offset[2:0];
      end else begin
        entry_type = TYPE_V6L_0 + entry_offset[2:0];
      end
      write_row[way*SLOT_BITS+:SLOT_BITS] = {
        row_check_reg[way*SLOT_CHECK_BITS+:SLOT_CHECK_BITS],
        row_data_reg[way*SLOT_DATA_BITS+:SLOT_DATA_BITS]
      };
      write_raw[way] = (row_err_reg[way*2+:2] == ERR_UNC);
      if (in_entry && !write_raw[way]) begin
        if (step_reg == STEP_ROLL) begin
          write_row[way*SLOT_BITS+:SLOT_DATA_BITS] = {SLOT_DATA_BITS{1'b0}};
        end else begin
          write_row[way*SLOT_BITS+:SLOT_DATA_BITS] = {
            1'b1, entry_type, payload[PAYLOAD_TOP-entry_offset*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS]
          };
        end
      end
    end
  end

  // Next operation
  reg plan_op_valid;
  reg [MOP_BITS-1:0] plan_op;
  reg plan_last;
  reg [ADDR_BITS-1:0] plan_addr;
  reg plan_evalid;
  reg [OVF_IDX_BITS-1:0] plan_idx;
  reg [3:0] plan_step;
  reg [3:0] plan_status;
  reg [1:0] plan_mode;

  always @* begin
    plan_op_valid = 1'b1;
    plan_op = MOP_NOP;
    plan_last = 1'b1;
    plan_copy = copy_reg;
    plan_addr = addr_reg;
    plan_evalid = 1'b0;
    plan_idx = ovf_free_idx_reg;
    plan_step = STEP_FINISH;
    plan_status = status_reg;
    plan_mode = PICK_FREE;

    case (step_reg)
      STEP_BEGIN: begin
        plan_last = 1'b0;
        if (len_reg == {LEN_BITS{1'b0}}) begin
          plan_op   = MOP_DEF_READ;
          plan_step = STEP_DEFAULT;
        end else if (spill_reg) begin
          plan_op   = MOP_READ_KEY;
          plan_step = STEP_SPILL_KEY;
        end else if (multi) begin
          plan_op = MOP_PENDING;
          plan_evalid = 1'b1;
          plan_last = 1'b1;
          plan_step = STEP_PENDING_SET;
        end else begin
          plan_op   = MOP_READ_KEY;
          plan_step = STEP_PLACE;
        end
      end

      STEP_PENDING_SET: begin
        plan_op   = MOP_READ_KEY;
        plan_last = 1'b0;
        plan_step = STEP_PLACE;
      end

      STEP_DEFAULT: begin
        if (def_valid_reg && (def_err_reg != ERR_UNC)) begin
          plan_status = ST_EXISTS;
        end else begin
          plan_op = MOP_DEF_WRITE;
          plan_evalid = 1'b1;
        end
      end

      STEP_SPILL_KEY: begin
        if (ovf_exact_reg) begin
          plan_status = ST_EXISTS;
        end else if (ovf_free_reg) begin
          plan_op = MOP_OVF_WRITE;
          plan_evalid = 1'b1;
        end else begin
          plan_status = ST_FULL;
        end
      end

      STEP_PLACE: begin
        if ((copy_reg == {COPY_BITS{1'b0}}) && exists_reg) begin
          plan_status = ST_EXISTS;
          if (multi) begin
            plan_op = MOP_PENDING;
          end
        end else if (pick_valid_reg) begin
          plan_op   = MOP_WRITE_ROW;
          plan_step = STEP_PLACED;
        end else if (copy_reg == {COPY_BITS{1'b0}}) begin
          // No displacement walk yet: when every candidate is full the route
          // goes to the overflow store unexpanded.
          if (multi) begin
            plan_op   = MOP_PENDING;
            plan_last = !ovf_free_reg;
            plan_step = STEP_SPILL;
          end else if (ovf_free_reg) begin
            plan_op = MOP_OVF_WRITE;
            plan_evalid = 1'b1;
          end else begin
            plan_status = ST_FULL;
          end
        end else begin
          plan_step = STEP_ROLL_START;
        end
      end

      STEP_PLACED: begin
        if (copy_reg == last_copy) begin
          plan_status = ST_OK;
          if (multi) begin
            plan_op = MOP_PENDING;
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
        if ((step_reg == STEP_ROLLED) && (copy_reg == {COPY_BITS{1'b0}})) begin
          plan_op   = MOP_PENDING;
          plan_last = !ovf_free_reg;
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

    if ((plan_op == MOP_OVF_WRITE) || (plan_op == MOP_DEF_WRITE)) begin
      plan_status = ST_OK;
    end
  end

  // Engine sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg <= STEP_BEGIN;
      mq_valid_reg <= 1'b0;
      ins_done_valid <= 1'b0;
      gap_reg <= {GAP_BITS{1'b0}};
    end else begin
      ins_done_valid <= 1'b0;
      if (issue) begin
        gap_reg <= 1;
      end else if (gap_reg < DONE_GAP) begin
        gap_reg <= gap_reg + 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (ins_start_valid) begin
            state_reg <= ST_DECODE;
            step_reg  <= STEP_BEGIN;
          end
        end

        ST_DECODE: begin
          state_reg <= ST_STEP;
        end

        ST_STEP: begin
          step_reg <= plan_step;
          if (plan_op_valid) begin
            mq_valid_reg <= 1'b1;
            state_reg <= ST_ISSUE;
          end else begin
            state_reg <= ST_DONE;
          end
        end

        ST_ISSUE: begin
          if (issue) begin
            mq_valid_reg <= 1'b0;
            if ((mq_op_reg == MOP_READ_KEY) || (mq_op_reg == MOP_DEF_READ)) begin
              state_reg <= ST_WAIT;
            end else if (step_reg == STEP_FINISH) begin
              state_reg <= ST_DONE;
            end else begin
              state_reg <= ST_STEP;
            end
          end
        end

        ST_WAIT: begin
          if (response) begin
            state_reg <= ST_STEP;
          end
        end

        ST_DONE: begin
          if (gap_reg >= DONE_GAP) begin
            ins_done_valid <= 1'b1;
            state_reg <= ST_IDLE;
          end
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Command, plan and response registers
  always @(posedge clk) begin
    if ((state_reg == ST_IDLE) && ins_start_valid) begin
      family_reg <= cmd_family;
      vrf_reg <= cmd_vrf;
      len_reg <= cmd_len;
      addr_reg <= cmd_addr & ~({ADDR_BITS{1'b1}} >> cmd_len);
      nh_reg <= cmd_nh;
      copy_reg <= {COPY_BITS{1'b0}};
      status_reg <= ST_OK;
    end

    if (state_reg == ST_DECODE) begin
      kind_reg <= class_kind;
      index_end_reg <= class_index_end;
      scope_reg <= class_banks;
      copy_bits_reg <= class_copy_bits;
      spill_reg <= class_spill || !class_found;
    end

    if (state_reg == ST_STEP) begin
      copy_reg <= plan_copy;
      status_reg <= plan_status;
      pick_mode_reg <= plan_mode;
      mq_op_reg <= plan_op;
      mq_last_reg <= plan_last;
      mq_addr_reg <= plan_addr;
      mq_mask_reg <= {NUM_BANKS{1'b0}};
      mq_mask_reg[pick_bank_reg] <= 1'b1;
      mq_set_reg <= pick_set_reg;
      mq_row_reg <= write_row;
      mq_raw_reg <= write_raw;
      mq_old_valid_reg <= old_valid;
      mq_evalid_reg <= plan_evalid;
      mq_idx_reg <= plan_idx;
    end

    if (response) begin
      exists_reg <= pick_exact_any || mrsp_data[MR_OVF_HIT_LSB];
      ovf_exact_reg <= mrsp_data[MR_OVF_HIT_LSB];
      ovf_free_reg <= mrsp_data[MR_OVF_FREE_LSB];
      ovf_free_idx_reg <= mrsp_data[MR_OVF_FIDX_LSB+:OVF_IDX_BITS];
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
