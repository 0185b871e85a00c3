// Row choice from a maintenance response, shared by the update engines
//
// Every bank in scope that was read is a candidate when it has what the mode
// asks for: a free position of the entry width, an exact-match flag, or a
// valid entry of the given VRF. An ACL rule needs the whole set free. We pick
// one candidate (most free slots first, then the lowest bank) and hand back
// its row, its set, its lowest way of interest and the mask of all of them,
// ready to be registered by the engine.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ins_pick #(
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
    rsp_data,
    scope,
    kinds,
    mode,
    vrf,
    exact_any,
    more,
    pick_valid,
    pick_bank,
    pick_way,
    pick_ways,
    pick_set,
    row_data,
    row_check,
    row_err
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] PICK_FREE = 2'd0;
  localparam [1:0] PICK_EXACT = 2'd1;
  localparam [1:0] PICK_VRF = 2'd2;
  localparam COUNT_BITS = $clog2(WAYS + 1);
  localparam VRF_MSB = SLOT_PAYLOAD_BITS - 1;

  /* verilator lint_off UNUSEDSIGNAL */
  // Overflow and default fields of the response are read by the engines
  input [MR_BITS-1:0] rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input [NUM_BANKS-1:0] scope;
  input [NUM_BANKS*2-1:0] kinds;
  input [1:0] mode;
  input [VRF_BITS-1:0] vrf;
  output reg exact_any;
  output reg more;
  output reg pick_valid;
  output reg [BANK_BITS-1:0] pick_bank;
  output reg [WAY_BITS-1:0] pick_way;
  output reg [WAYS-1:0] pick_ways;
  output reg [SET_BITS-1:0] pick_set;
  output reg [WAYS*SLOT_DATA_BITS-1:0] row_data;
  output reg [WAYS*SLOT_CHECK_BITS-1:0] row_check;
  output reg [WAYS*2-1:0] row_err;

  reg [NUM_BANKS-1:0] candidate;
  reg [NUM_BANKS-1:0] winner;
  reg [NUM_BANKS*COUNT_BITS-1:0] score;
  reg [NUM_BANKS*WAY_BITS-1:0] first_way;
  reg [NUM_BANKS*WAYS-1:0] clear;
  reg [NUM_BANKS*WAYS-1:0] ways;
  reg [WAYS-1:0] free_way;
  reg [WAYS-1:0] start_way;
  reg [WAYS-1:0] exact_way;
  reg [WAYS-1:0] interest;
  reg [COUNT_BITS-1:0] free_count;
  reg [SLOT_DATA_BITS-1:0] data;
  reg [SLOT_DATA_BITS-1:0] head;
  reg [1:0] head_err;
  reg [1:0] err;
  reg [1:0] kind;
  reg in_scope;
  integer bank;
  integer other;
  integer way;
  integer pair_way;
  integer slot;
  integer word;

  // Per-bank candidates
  always @* begin
    candidate = {NUM_BANKS{1'b0}};
    score = {(NUM_BANKS * COUNT_BITS) {1'b0}};
    first_way = {(NUM_BANKS * WAY_BITS) {1'b0}};
    clear = {(NUM_BANKS * WAYS) {1'b0}};
    ways = {(NUM_BANKS * WAYS) {1'b0}};
    exact_any = 1'b0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      in_scope = scope[bank] && rsp_data[MR_READ_LSB+bank];
      kind = kinds[bank*2+:2];
      free_count = {COUNT_BITS{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        slot = (bank * WAYS + way) * MR_WAY_BITS;
        data = rsp_data[slot+MR_WAY_DATA_LSB+:SLOT_DATA_BITS];
        err = rsp_data[slot+MR_WAY_ERR_LSB+:2];
        free_way[way] = !data[SLOT_VALID_BIT] && (err != ERR_UNC);
        exact_way[way] = rsp_data[slot+MR_WAY_EXACT];
        free_count = free_count + {{(COUNT_BITS - 1) {1'b0}}, free_way[way]};

        // Flush clears every valid way of an entry whose head way holds the VRF.
        // The three head ways are constants per way, so we mux their words by
        // kind rather than index the response with a variable.
        pair_way = way - (way % 2);
        case (kind)
          KIND_V6L: begin
            head = rsp_data[(bank*WAYS)*MR_WAY_BITS+MR_WAY_DATA_LSB+:SLOT_DATA_BITS];
            head_err = rsp_data[(bank*WAYS)*MR_WAY_BITS+MR_WAY_ERR_LSB+:2];
          end
          KIND_V6S: begin
            head = rsp_data[(bank*WAYS+pair_way)*MR_WAY_BITS+MR_WAY_DATA_LSB+:SLOT_DATA_BITS];
            head_err = rsp_data[(bank*WAYS+pair_way)*MR_WAY_BITS+MR_WAY_ERR_LSB+:2];
          end
          default: begin
            head = data;
            head_err = err;
          end
        endcase
        clear[bank*WAYS+way] = data[SLOT_VALID_BIT] && (err != ERR_UNC) &&
            head[SLOT_VALID_BIT] && (head_err != ERR_UNC) && (head[VRF_MSB-:VRF_BITS] == vrf);
      end

      // Free positions by entry width
      start_way = {WAYS{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        if (kind == KIND_V4) begin
          start_way[way] = free_way[way];
        end else if (kind == KIND_V6S) begin
          if ((way % 2 == 0) && (way + 1 < WAYS)) begin
            start_way[way] = free_way[way] && free_way[(way+1)%WAYS];
          end
        end else if ((kind == KIND_V6L) && (way == 0) && (WAYS >= 4)) begin
          start_way[way] = &free_way;
        end else if ((kind == KIND_ACL) && (way == 0)) begin
          start_way[way] = &free_way;
        end
      end

      case (mode)
        PICK_FREE: interest = start_way;
        PICK_EXACT: interest = exact_way;
        PICK_VRF: interest = clear[bank*WAYS+:WAYS];
        default: interest = {WAYS{1'b1}};
      endcase
      candidate[bank] = in_scope && (|interest);
      ways[bank*WAYS+:WAYS] = interest;
      if (mode == PICK_FREE) begin
        score[bank*COUNT_BITS+:COUNT_BITS] = free_count;
      end
      if (in_scope && (|exact_way)) begin
        exact_any = 1'b1;
      end

      // Lowest way of interest
      for (way = WAYS - 1; way >= 0; way = way - 1) begin
        if (interest[way]) begin
          first_way[bank*WAY_BITS+:WAY_BITS] = way[WAY_BITS-1:0];
        end
      end
    end
  end

  // Most free slots, lowest bank on a tie
  always @* begin
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      winner[bank] = candidate[bank];
      for (other = 0; other < NUM_BANKS; other = other + 1) begin
        if (candidate[other] && (other < bank) &&
            (score[other*COUNT_BITS+:COUNT_BITS] >= score[bank*COUNT_BITS+:COUNT_BITS])) begin
          winner[bank] = 1'b0;
        end
        if (candidate[other] && (other > bank) &&
            (score[other*COUNT_BITS+:COUNT_BITS] > score[bank*COUNT_BITS+:COUNT_BITS])) begin
          winner[bank] = 1'b0;
        end
      end
    end
  end

  // Winner's row
  always @* begin
    pick_valid = |candidate;
    more = |(candidate & ~winner);
    pick_bank = {BANK_BITS{1'b0}};
    pick_way = {WAY_BITS{1'b0}};
    pick_ways = {WAYS{1'b0}};
    pick_set = {SET_BITS{1'b0}};
    row_data = {(WAYS * SLOT_DATA_BITS) {1'b0}};
    row_check = {(WAYS * SLOT_CHECK_BITS) {1'b0}};
    row_err = {(WAYS * 2) {1'b0}};
    word = 0;
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (winner[bank]) begin
        pick_bank = pick_bank | bank[BANK_BITS-1:0];
        pick_way  = pick_way | first_way[bank*WAY_BITS+:WAY_BITS];
        pick_ways = pick_ways | ways[bank*WAYS+:WAYS];
        pick_set  = pick_set | rsp_data[MR_SETS_LSB+bank*SET_BITS+:SET_BITS];
        for (way = 0; way < WAYS; way = way + 1) begin
          word = (bank * WAYS + way) * MR_WAY_BITS;
          row_data[way*SLOT_DATA_BITS+:SLOT_DATA_BITS] =
              row_data[way*SLOT_DATA_BITS+:SLOT_DATA_BITS] |
              rsp_data[word+MR_WAY_DATA_LSB+:SLOT_DATA_BITS];
          row_check[way*SLOT_CHECK_BITS+:SLOT_CHECK_BITS] =
              row_check[way*SLOT_CHECK_BITS+:SLOT_CHECK_BITS] |
              rsp_data[word+MR_WAY_CHK_LSB+:SLOT_CHECK_BITS];
          row_err[way*2+:2] = row_err[way*2+:2] | rsp_data[word+MR_WAY_ERR_LSB+:2];
        end
      end
    end
  end

endmodule
