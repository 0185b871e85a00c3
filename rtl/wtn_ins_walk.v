// Displacement walk of the insert engine: victim choice and path buffer
//
// Each READ_KEY or READ_MOVE response of a walk is worked on in three
// registered stages: the response rows are reduced to one row (a free position
// of the entry width, or else a victim bank chosen at random), the position is
// chosen and the row is pushed on the path buffer, and the newest victim's
// stored fields are cut out for its READ_MOVE. The path buffer is a stack, so
// the write phase always works on its two top entries: the top row takes the
// entry of the row below it, and every write updates each buffered copy of the
// same row before the stack pops.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ins_walk #(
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
    kind,
    scope,
    capture,
    first,
    rsp_data,
    new_slots,
    written,
    written_row,
    busy,
    room,
    victim,
    depth,
    move_mask,
    move_set,
    move_vrf,
    move_len,
    move_addr,
    write_mask,
    write_set,
    write_row,
    write_raw,
    write_old_valid,
    write_final
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam STACK = WALK_DEPTH + 1;
  localparam COUNT_BITS = $clog2(STACK + 1);
  localparam [COUNT_BITS-1:0] MAX_VICTIMS = WALK_DEPTH[COUNT_BITS-1:0];
  localparam CHECK_ROW_BITS = WAYS * SLOT_CHECK_BITS;
  localparam ERR_ROW_BITS = WAYS * 2;
  localparam PAYLOAD_TOP = V6L_PAYLOAD_BITS - 1;
  localparam [15:0] LFSR_SEED = 16'h1D0F;
  localparam [WAY_BITS-1:0] WAY_ONE = 1;

  input clk;
  input rst_n;
  input [1:0] kind;
  input [NUM_BANKS-1:0] scope;
  input capture;
  input first;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the rows, read flags and sets of the response are used here
  input [MR_BITS-1:0] rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ROW_DATA_BITS-1:0] new_slots;
  input written;
  /* verilator lint_off UNUSEDSIGNAL */
  // Check bits of the written row are made by the encoder, so only data is kept
  input [ROW_BITS-1:0] written_row;
  /* verilator lint_on UNUSEDSIGNAL */
  output busy;
  output room;
  output victim;
  output [COUNT_BITS-1:0] depth;
  output reg [NUM_BANKS-1:0] move_mask;
  output reg [SET_BITS-1:0] move_set;
  output reg [VRF_BITS-1:0] move_vrf;
  output reg [LEN_BITS-1:0] move_len;
  output reg [ADDR_BITS-1:0] move_addr;
  output [NUM_BANKS-1:0] write_mask;
  output [SET_BITS-1:0] write_set;
  output reg [ROW_BITS-1:0] write_row;
  output reg [WAYS-1:0] write_raw;
  output reg [WAYS-1:0] write_old_valid;
  output write_final;

  // Lowest set bit, by prefix OR in log steps
  function [NUM_BANKS-1:0] lowest_bank;
    input [NUM_BANKS-1:0] value;
    reg [NUM_BANKS-1:0] below;
    integer distance;
    begin
      below = value << 1;
      for (distance = 1; distance < NUM_BANKS; distance = distance * 2) begin
        below = below | (below << distance);
      end
      lowest_bank = value & ~below;
    end
  endfunction

  function [WAYS-1:0] lowest_way;
    input [WAYS-1:0] value;
    reg [WAYS-1:0] below;
    integer distance;
    begin
      below = value << 1;
      for (distance = 1; distance < WAYS; distance = distance * 2) begin
        below = below | (below << distance);
      end
      lowest_way = value & ~below;
    end
  endfunction

  function [BANK_BITS-1:0] bank_index;
    input [NUM_BANKS-1:0] onehot;
    integer number;
    begin
      bank_index = {BANK_BITS{1'b0}};
      for (number = 0; number < NUM_BANKS; number = number + 1) begin
        if (onehot[number]) begin
          bank_index = bank_index | number[BANK_BITS-1:0];
        end
      end
    end
  endfunction

  function [WAY_BITS-1:0] way_index;
    input [WAYS-1:0] onehot;
    integer number;
    begin
      way_index = {WAY_BITS{1'b0}};
      for (number = 0; number < WAYS; number = number + 1) begin
        if (onehot[number]) begin
          way_index = way_index | number[WAY_BITS-1:0];
        end
      end
    end
  endfunction

  // Random start for the rotating priorities
  reg [15:0] lfsr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= LFSR_SEED;
    end else begin
      lfsr_reg <= {lfsr_reg[14:0], lfsr_reg[15] ^ lfsr_reg[14] ^ lfsr_reg[12] ^ lfsr_reg[3]};
    end
  end

  wire [BANK_BITS-1:0] bank_start = lfsr_reg[BANK_BITS-1:0];
  wire [WAY_BITS-1:0] way_start = lfsr_reg[8+:WAY_BITS];

  // Path buffer, entry 0 on top
  reg [COUNT_BITS-1:0] count_reg;
  reg [STACK*BANK_BITS-1:0] stack_bank_reg;
  reg [STACK*SET_BITS-1:0] stack_set_reg;
  reg [STACK*WAY_BITS-1:0] stack_way_reg;
  reg [STACK*ROW_DATA_BITS-1:0] stack_data_reg;
  reg [STACK*CHECK_ROW_BITS-1:0] stack_check_reg;
  reg [STACK*ERR_ROW_BITS-1:0] stack_err_reg;

  wire [BANK_BITS-1:0] top_bank = stack_bank_reg[0+:BANK_BITS];
  wire [SET_BITS-1:0] top_set = stack_set_reg[0+:SET_BITS];
  wire [WAY_BITS-1:0] top_way = stack_way_reg[0+:WAY_BITS];
  wire [ROW_DATA_BITS-1:0] top_data = stack_data_reg[0+:ROW_DATA_BITS];
  wire [CHECK_ROW_BITS-1:0] top_check = stack_check_reg[0+:CHECK_ROW_BITS];
  wire [ERR_ROW_BITS-1:0] top_err = stack_err_reg[0+:ERR_ROW_BITS];
  wire [WAY_BITS-1:0] next_way = stack_way_reg[WAY_BITS+:WAY_BITS];
  wire [ROW_DATA_BITS-1:0] next_data = stack_data_reg[ROW_DATA_BITS+:ROW_DATA_BITS];

  reg [NUM_BANKS-1:0] top_hot;
  integer hot_bank;

  always @* begin
    for (hot_bank = 0; hot_bank < NUM_BANKS; hot_bank = hot_bank + 1) begin
      top_hot[hot_bank] = (top_bank == hot_bank[BANK_BITS-1:0]);
    end
  end

  // Stage 1: positions of every row read
  wire [NUM_BANKS*WAYS-1:0] free_start;
  wire [NUM_BANKS*WAYS-1:0] entry_start;
  wire [NUM_BANKS*WAYS-1:0] taken;
  wire [NUM_BANKS-1:0] allowed;
  wire [NUM_BANKS-1:0] free_bank;
  wire [NUM_BANKS-1:0] victim_bank;

  genvar bank;
  genvar way;
  genvar entry;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_row
      reg [WAYS-1:0] free_way;
      reg [WAYS-1:0] good_way;
      reg [WAYS-1:0] free_mask;
      reg [WAYS-1:0] entry_mask;
      reg [SLOT_DATA_BITS-1:0] data;
      reg [2:0] expected;
      integer slot;

      always @* begin
        for (slot = 0; slot < WAYS; slot = slot + 1) begin
          data = rsp_data[(bank*WAYS+slot)*MR_WAY_BITS+MR_WAY_DATA_LSB+:SLOT_DATA_BITS];
          case (kind)
            KIND_V6S: expected = TYPE_V6S_0 + {2'b00, slot[0]};
            KIND_V6L: expected = TYPE_V6L_0 + slot[2:0];
            default:  expected = TYPE_V4;
          endcase
          free_way[slot] = !data[SLOT_VALID_BIT] &&
              (rsp_data[(bank*WAYS+slot)*MR_WAY_BITS+MR_WAY_ERR_LSB+:2] != ERR_UNC);
          good_way[slot] = data[SLOT_VALID_BIT] &&
              (rsp_data[(bank*WAYS+slot)*MR_WAY_BITS+MR_WAY_ERR_LSB+:2] != ERR_UNC) &&
              (data[SLOT_TYPE_MSB:SLOT_TYPE_LSB] == expected);
        end

        // Positions of the entry width, by their first way
        free_mask  = {WAYS{1'b0}};
        entry_mask = {WAYS{1'b0}};
        for (slot = 0; slot < WAYS; slot = slot + 1) begin
          case (kind)
            KIND_V6S: begin
              if ((slot % 2 == 0) && (slot + 1 < WAYS)) begin
                free_mask[slot]  = free_way[slot] && free_way[(slot+1)%WAYS];
                entry_mask[slot] = good_way[slot] && good_way[(slot+1)%WAYS];
              end
            end
            KIND_V6L: begin
              if ((slot == 0) && (WAYS >= 4)) begin
                free_mask[slot]  = &free_way;
                entry_mask[slot] = &good_way;
              end
            end
            default: begin
              free_mask[slot]  = free_way[slot];
              entry_mask[slot] = good_way[slot];
            end
          endcase
        end
      end

      assign free_start[bank*WAYS+:WAYS] = free_mask;
      assign entry_start[bank*WAYS+:WAYS] = entry_mask;
      assign allowed[bank] = scope[bank] && rsp_data[MR_READ_LSB+bank] && (first || !top_hot[bank]);
      assign free_bank[bank] = allowed[bank] && !first && (|free_mask);
      assign victim_bank[bank] = allowed[bank] && (|(entry_mask & ~taken[bank*WAYS+:WAYS]));
    end
  endgenerate

  // Stage 1: positions the walk already picked, per buffered row whose bank
  // was read at the same set
  wire [STACK*NUM_BANKS*WAYS-1:0] taken_by;

  generate
    for (entry = 0; entry < STACK; entry = entry + 1) begin : g_taken
      wire [BANK_BITS-1:0] entry_bank = stack_bank_reg[entry*BANK_BITS+:BANK_BITS];
      wire [SET_BITS-1:0] entry_set = stack_set_reg[entry*SET_BITS+:SET_BITS];
      wire [WAY_BITS-1:0] entry_way = stack_way_reg[entry*WAY_BITS+:WAY_BITS];
      reg [SET_BITS-1:0] read_set;
      reg [NUM_BANKS-1:0] bank_hot;
      reg [WAYS-1:0] entry_way_hot;
      reg same_row;
      integer column;

      always @* begin
        read_set = {SET_BITS{1'b0}};
        for (column = 0; column < NUM_BANKS; column = column + 1) begin
          bank_hot[column] = (entry_bank == column[BANK_BITS-1:0]);
          read_set = read_set |
              ({SET_BITS{bank_hot[column]}} & rsp_data[MR_SETS_LSB+column*SET_BITS+:SET_BITS]);
        end
        for (column = 0; column < WAYS; column = column + 1) begin
          entry_way_hot[column] = (entry_way == column[WAY_BITS-1:0]);
        end
        same_row = !first && (count_reg > entry) && (read_set == entry_set);
      end

      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
        assign taken_by[(entry*NUM_BANKS+bank)*WAYS+:WAYS] =
            {WAYS{same_row && bank_hot[bank]}} & entry_way_hot;
      end
    end

    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_taken_or
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire [STACK-1:0] column;
        for (entry = 0; entry < STACK; entry = entry + 1) begin : g_entry
          assign column[entry] = taken_by[(entry*NUM_BANKS+bank)*WAYS+way];
        end
        assign taken[bank*WAYS+way] = |column;
      end
    end
  endgenerate

  // Stage 1: one row goes on, the free row if any, else a random victim bank
  reg [NUM_BANKS-1:0] bank_after;
  integer after_bank;

  always @* begin
    for (after_bank = 0; after_bank < NUM_BANKS; after_bank = after_bank + 1) begin
      bank_after[after_bank] = (after_bank[BANK_BITS-1:0] >= bank_start);
    end
  end

  wire free_any = |free_bank;
  wire victim_any = |victim_bank;
  wire [NUM_BANKS-1:0] victim_late = victim_bank & bank_after;
  wire [NUM_BANKS-1:0] late_first = lowest_bank(victim_late);
  wire [NUM_BANKS-1:0] any_first = lowest_bank(victim_bank);
  wire [NUM_BANKS-1:0] free_first = lowest_bank(free_bank);
  wire [NUM_BANKS-1:0] victim_hot = (|victim_late) ? late_first : any_first;
  wire [NUM_BANKS-1:0] chosen_hot = free_any ? free_first : victim_hot;

  reg [ROW_DATA_BITS-1:0] chosen_data;
  reg [CHECK_ROW_BITS-1:0] chosen_check;
  reg [ERR_ROW_BITS-1:0] chosen_err;
  reg [SET_BITS-1:0] chosen_set;
  reg [WAYS-1:0] chosen_ways;
  integer row_bank;
  integer row_way;

  always @* begin
    chosen_data  = {ROW_DATA_BITS{1'b0}};
    chosen_check = {CHECK_ROW_BITS{1'b0}};
    chosen_err   = {ERR_ROW_BITS{1'b0}};
    chosen_set   = {SET_BITS{1'b0}};
    chosen_ways  = {WAYS{1'b0}};
    for (row_bank = 0; row_bank < NUM_BANKS; row_bank = row_bank + 1) begin
      for (row_way = 0; row_way < WAYS; row_way = row_way + 1) begin
        chosen_data[row_way*SLOT_DATA_BITS+:SLOT_DATA_BITS] =
            chosen_data[row_way*SLOT_DATA_BITS+:SLOT_DATA_BITS] |
            ({SLOT_DATA_BITS{chosen_hot[row_bank]}} &
             rsp_data[(row_bank*WAYS+row_way)*MR_WAY_BITS+MR_WAY_DATA_LSB+:SLOT_DATA_BITS]);
        chosen_check[row_way*SLOT_CHECK_BITS+:SLOT_CHECK_BITS] =
            chosen_check[row_way*SLOT_CHECK_BITS+:SLOT_CHECK_BITS] |
            ({SLOT_CHECK_BITS{chosen_hot[row_bank]}} &
             rsp_data[(row_bank*WAYS+row_way)*MR_WAY_BITS+MR_WAY_CHK_LSB+:SLOT_CHECK_BITS]);
        chosen_err[row_way*2+:2] = chosen_err[row_way*2+:2] |
            ({2{chosen_hot[row_bank]}} &
             rsp_data[(row_bank*WAYS+row_way)*MR_WAY_BITS+MR_WAY_ERR_LSB+:2]);
      end
      chosen_set = chosen_set |
          ({SET_BITS{chosen_hot[row_bank]}} & rsp_data[MR_SETS_LSB+row_bank*SET_BITS+:SET_BITS]);
      chosen_ways = chosen_ways | ({WAYS{chosen_hot[row_bank]}} &
          (free_any ? free_start[row_bank*WAYS+:WAYS] :
           entry_start[row_bank*WAYS+:WAYS] & ~taken[row_bank*WAYS+:WAYS]));
    end
  end

  reg s1_valid_reg;
  reg s1_first_reg;
  reg s1_room_reg;
  reg s1_found_reg;
  reg [BANK_BITS-1:0] s1_bank_reg;
  reg [SET_BITS-1:0] s1_set_reg;
  reg [WAYS-1:0] s1_ways_reg;
  reg [ROW_DATA_BITS-1:0] s1_data_reg;
  reg [CHECK_ROW_BITS-1:0] s1_check_reg;
  reg [ERR_ROW_BITS-1:0] s1_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= capture;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      s1_first_reg <= first;
      s1_room_reg  <= free_any;
      s1_found_reg <= free_any || victim_any;
      s1_bank_reg  <= bank_index(chosen_hot);
      s1_set_reg   <= chosen_set;
      s1_ways_reg  <= chosen_ways;
      s1_data_reg  <= chosen_data;
      s1_check_reg <= chosen_check;
      s1_err_reg   <= chosen_err;
    end
  end

  // Stage 2: position in the row, then push. A free position is taken
  // lowest first, a victim from a random start. After WALK_DEPTH victims only
  // a free position is pushed.
  reg [WAYS-1:0] way_after;
  integer after_way;

  always @* begin
    for (after_way = 0; after_way < WAYS; after_way = after_way + 1) begin
      way_after[after_way] = (after_way[WAY_BITS-1:0] >= way_start);
    end
  end

  wire [WAYS-1:0] ways_late = s1_ways_reg & way_after;
  wire [WAYS-1:0] late_way = lowest_way(ways_late);
  wire [WAYS-1:0] any_way = lowest_way(s1_ways_reg);
  wire [WAYS-1:0] pick_way_hot = (!s1_room_reg && (|ways_late)) ? late_way : any_way;
  wire [COUNT_BITS-1:0] held = s1_first_reg ? {COUNT_BITS{1'b0}} : count_reg;
  wire push = s1_valid_reg && s1_found_reg && (s1_room_reg || (held < MAX_VICTIMS));

  reg s2_valid_reg;
  reg room_reg;
  reg victim_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      room_reg <= 1'b0;
      victim_reg <= 1'b0;
      count_reg <= {COUNT_BITS{1'b0}};
    end else begin
      s2_valid_reg <= s1_valid_reg;
      if (s1_valid_reg) begin
        room_reg   <= push && s1_room_reg;
        victim_reg <= push && !s1_room_reg;
        count_reg  <= held + {{(COUNT_BITS - 1) {1'b0}}, push};
      end else if (written) begin
        room_reg  <= 1'b0;
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Push, or pop after a write. Every buffered copy of the written row takes
  // the written data; its uncorrectable slots went out raw and stay so.
  wire [ROW_DATA_BITS-1:0] written_data;
  wire [ ERR_ROW_BITS-1:0] no_errors = {ERR_ROW_BITS{1'b0}};

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_written
      assign written_data[way*SLOT_DATA_BITS+:SLOT_DATA_BITS] =
          written_row[way*SLOT_BITS+:SLOT_DATA_BITS];
    end

    for (entry = 0; entry < STACK; entry = entry + 1) begin : g_stack
      localparam BELOW = (entry + 1 < STACK) ? entry + 1 : entry;
      localparam ABOVE = (entry > 0) ? entry - 1 : 0;

      wire [BANK_BITS-1:0] below_bank = stack_bank_reg[BELOW*BANK_BITS+:BANK_BITS];
      wire [SET_BITS-1:0] below_set = stack_set_reg[BELOW*SET_BITS+:SET_BITS];
      wire [ERR_ROW_BITS-1:0] below_err = stack_err_reg[BELOW*ERR_ROW_BITS+:ERR_ROW_BITS];
      wire same_row = (below_bank == top_bank) && (below_set == top_set);
      reg [ERR_ROW_BITS-1:0] kept_err;
      integer slot;

      always @* begin
        kept_err = no_errors;
        for (slot = 0; slot < WAYS; slot = slot + 1) begin
          if (below_err[slot*2+:2] == ERR_UNC) begin
            kept_err[slot*2+:2] = ERR_UNC;
          end
        end
      end

      always @(posedge clk) begin
        if (push) begin
          if (entry == 0) begin
            stack_bank_reg[0+:BANK_BITS] <= s1_bank_reg;
            stack_set_reg[0+:SET_BITS] <= s1_set_reg;
            stack_way_reg[0+:WAY_BITS] <= way_index(pick_way_hot);
            stack_data_reg[0+:ROW_DATA_BITS] <= s1_data_reg;
            stack_check_reg[0+:CHECK_ROW_BITS] <= s1_check_reg;
            stack_err_reg[0+:ERR_ROW_BITS] <= s1_err_reg;
          end else begin
            stack_bank_reg[entry*BANK_BITS+:BANK_BITS] <=
                stack_bank_reg[ABOVE*BANK_BITS+:BANK_BITS];
            stack_set_reg[entry*SET_BITS+:SET_BITS] <= stack_set_reg[ABOVE*SET_BITS+:SET_BITS];
            stack_way_reg[entry*WAY_BITS+:WAY_BITS] <= stack_way_reg[ABOVE*WAY_BITS+:WAY_BITS];
            stack_data_reg[entry*ROW_DATA_BITS+:ROW_DATA_BITS] <=
                stack_data_reg[ABOVE*ROW_DATA_BITS+:ROW_DATA_BITS];
            stack_check_reg[entry*CHECK_ROW_BITS+:CHECK_ROW_BITS] <=
                stack_check_reg[ABOVE*CHECK_ROW_BITS+:CHECK_ROW_BITS];
            stack_err_reg[entry*ERR_ROW_BITS+:ERR_ROW_BITS] <=
                stack_err_reg[ABOVE*ERR_ROW_BITS+:ERR_ROW_BITS];
          end
        end else if (written) begin
          stack_bank_reg[entry*BANK_BITS+:BANK_BITS] <= below_bank;
          stack_set_reg[entry*SET_BITS+:SET_BITS] <= below_set;
          stack_way_reg[entry*WAY_BITS+:WAY_BITS] <= stack_way_reg[BELOW*WAY_BITS+:WAY_BITS];
          stack_check_reg[entry*CHECK_ROW_BITS+:CHECK_ROW_BITS] <=
              stack_check_reg[BELOW*CHECK_ROW_BITS+:CHECK_ROW_BITS];
          if (same_row) begin
            stack_data_reg[entry*ROW_DATA_BITS+:ROW_DATA_BITS] <= written_data;
            stack_err_reg[entry*ERR_ROW_BITS+:ERR_ROW_BITS] <= kept_err;
          end else begin
            stack_data_reg[entry*ROW_DATA_BITS+:ROW_DATA_BITS] <=
                stack_data_reg[BELOW*ROW_DATA_BITS+:ROW_DATA_BITS];
            stack_err_reg[entry*ERR_ROW_BITS+:ERR_ROW_BITS] <= below_err;
          end
        end
      end
    end
  endgenerate

  // Stage 3: stored fields of the newest victim for its READ_MOVE
  /* verilator lint_off UNUSEDSIGNAL */
  // A move read needs the key fields only, not the next hop
  reg [V6L_PAYLOAD_BITS-1:0] payload;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SLOT_PAYLOAD_BITS-1:0] head_slot;
  reg [SLOT_PAYLOAD_BITS-1:0] pair_slot;
  integer source_way;

  always @* begin
    head_slot = {SLOT_PAYLOAD_BITS{1'b0}};
    pair_slot = {SLOT_PAYLOAD_BITS{1'b0}};
    for (source_way = 0; source_way < WAYS; source_way = source_way + 1) begin
      if (top_way == source_way[WAY_BITS-1:0]) begin
        head_slot = top_data[source_way*SLOT_DATA_BITS+:SLOT_PAYLOAD_BITS];
      end
      if ((top_way | WAY_ONE) == source_way[WAY_BITS-1:0]) begin
        pair_slot = top_data[source_way*SLOT_DATA_BITS+:SLOT_PAYLOAD_BITS];
      end
    end

    payload = {V6L_PAYLOAD_BITS{1'b0}};
    case (kind)
      KIND_V6S: begin
        payload[PAYLOAD_TOP-:2*SLOT_PAYLOAD_BITS] = {head_slot, pair_slot};
      end
      KIND_V6L: begin
        for (source_way = 0; source_way < WAYS; source_way = source_way + 1) begin
          payload[PAYLOAD_TOP-source_way*SLOT_PAYLOAD_BITS-:SLOT_PAYLOAD_BITS] =
              top_data[source_way*SLOT_DATA_BITS+:SLOT_PAYLOAD_BITS];
        end
      end
      default: begin
        payload[PAYLOAD_TOP-:SLOT_PAYLOAD_BITS] = head_slot;
      end
    endcase
  end

  localparam V4_TAG_TOP = PAYLOAD_TOP - VRF_BITS - V4_LEN_BITS;
  localparam V6S_TAG_TOP = PAYLOAD_TOP - VRF_BITS - V6S_LEN_BITS;
  localparam V6L_TAG_TOP = PAYLOAD_TOP - VRF_BITS - V6L_LEN_BITS;

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      move_mask <= top_hot;
      move_set  <= top_set;
      move_vrf  <= payload[PAYLOAD_TOP-:VRF_BITS];
      move_len  <= {LEN_BITS{1'b0}};
      move_addr <= {ADDR_BITS{1'b0}};
      case (kind)
        KIND_V6S: begin
          move_len[V6S_LEN_BITS-1:0] <= payload[PAYLOAD_TOP-VRF_BITS-:V6S_LEN_BITS];
          move_addr[ADDR_BITS-1-:V6S_TAG_BITS] <= payload[V6S_TAG_TOP-:V6S_TAG_BITS];
        end
        KIND_V6L: begin
          move_len[V6L_LEN_BITS-1:0] <= payload[PAYLOAD_TOP-VRF_BITS-:V6L_LEN_BITS];
          move_addr[ADDR_BITS-1-:V6L_TAG_BITS] <= payload[V6L_TAG_TOP-:V6L_TAG_BITS];
        end
        default: begin
          move_len[V4_LEN_BITS-1:0] <= payload[PAYLOAD_TOP-VRF_BITS-:V4_LEN_BITS];
          move_addr[ADDR_BITS-1-:V4_TAG_BITS] <= payload[V4_TAG_TOP-:V4_TAG_BITS];
        end
      endcase
    end
  end

  // Write phase: the top row takes the entry held by the row below it at
  // that row's position, or the new copy when it is the first row
  assign write_final = (count_reg == {{(COUNT_BITS - 1) {1'b0}}, 1'b1});
  assign write_mask  = top_hot;
  assign write_set   = top_set;

  reg [WAY_BITS-1:0] from_way;
  reg [SLOT_DATA_BITS-1:0] moved_slot;
  reg [SLOT_DATA_BITS-1:0] new_slot;
  reg target;
  integer slot_way;
  integer row_slot;

  always @* begin
    for (slot_way = 0; slot_way < WAYS; slot_way = slot_way + 1) begin
      case (kind)
        KIND_V6S: begin
          target   = ((top_way | WAY_ONE) == (slot_way[WAY_BITS-1:0] | WAY_ONE));
          from_way = (next_way & ~WAY_ONE) | (slot_way[WAY_BITS-1:0] & WAY_ONE);
          new_slot = new_slots[(slot_way%2)*SLOT_DATA_BITS+:SLOT_DATA_BITS];
        end
        KIND_V6L: begin
          target   = 1'b1;
          from_way = slot_way[WAY_BITS-1:0];
          new_slot = new_slots[slot_way*SLOT_DATA_BITS+:SLOT_DATA_BITS];
        end
        default: begin
          target   = (top_way == slot_way[WAY_BITS-1:0]);
          from_way = next_way;
          new_slot = new_slots[0+:SLOT_DATA_BITS];
        end
      endcase

      moved_slot = {SLOT_DATA_BITS{1'b0}};
      for (row_slot = 0; row_slot < WAYS; row_slot = row_slot + 1) begin
        moved_slot = moved_slot | ({SLOT_DATA_BITS{from_way == row_slot[WAY_BITS-1:0]}} &
            next_data[row_slot*SLOT_DATA_BITS+:SLOT_DATA_BITS]);
      end

      write_raw[slot_way] = !target && (top_err[slot_way*2+:2] == ERR_UNC);
      write_old_valid[slot_way] = top_data[slot_way*SLOT_DATA_BITS+SLOT_VALID_BIT];
      write_row[slot_way*SLOT_BITS+SLOT_DATA_BITS+:SLOT_CHECK_BITS] =
          top_check[slot_way*SLOT_CHECK_BITS+:SLOT_CHECK_BITS];
      if (!target) begin
        write_row[slot_way*SLOT_BITS+:SLOT_DATA_BITS] =
            top_data[slot_way*SLOT_DATA_BITS+:SLOT_DATA_BITS];
      end else if (write_final) begin
        write_row[slot_way*SLOT_BITS+:SLOT_DATA_BITS] = new_slot;
      end else begin
        write_row[slot_way*SLOT_BITS+:SLOT_DATA_BITS] = moved_slot;
      end
    end
  end

  assign busy   = s1_valid_reg || s2_valid_reg;
  assign room   = room_reg;
  assign victim = victim_reg;
  assign depth  = count_reg;

endmodule
