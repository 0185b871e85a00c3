// Remembered repairs and stuck lists of the repair queues
//
// Every repair queue (each bank, and the default table, whose two families
// stand in for ways and whose VRFs stand in for sets) remembers the slots its
// last repairs corrected, with their syndromes. A correctable report that
// repeats a remembered syndrome after the repair's write makes the slot stuck:
// it is offered to the fault queue and, once taken, listed, after which its
// reports of that bit are ignored. Writes of the other agents, snooped at
// cycle 3, drop the slots they give fresh check bits. An armed slot ages on
// a shared tick and is forgotten once the stuck window has passed, so a much
// later flip of the same bit is repaired again.
// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_ecc_stuck #(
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
    parameter ACL_OVF_DEPTH  = 32,
    parameter FBANK_BITS     = 5
) (
    clk,
    rst_n,
    clear,
    rpt_valid,
    rpt_corr,
    rpt_sets,
    rpt_syn,
    poison_hit,
    def_rpt_valid,
    def_rpt_vrf,
    def_rpt_err,
    def_rpt_syn,
    def_poison_hit,
    stuck_hit,
    def_stuck_hit,
    record_valid,
    record_queue,
    record_set,
    record_ways,
    issue,
    s3_valid,
    s3_search,
    s3_op,
    s3_mask,
    s3_set,
    s3_raw,
    s3_family,
    s3_vrf,
    feed_valid,
    feed_bank,
    feed_way,
    feed_set,
    feed_take,
    add_valid,
    add_kind,
    add_bank,
    add_way,
    add_set,
    add_taken,
    lost_push,
    lost_set,
    def_lost_push,
    def_lost_key,
    list_lost,
    cnt_stuck
);
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam QUEUES = NUM_BANKS + 1;
  localparam DEF_QUEUE = NUM_BANKS;
  localparam QUEUE_BITS = $clog2(QUEUES);
  localparam DEF_KEY_BITS = VRF_BITS + 1;
  localparam STATE_BITS = 3;
  localparam ISSUE_TO_WRITE = 3;
  localparam ARM_WAIT = 4;

  // Remembered slot states
  localparam [STATE_BITS-1:0] REC_FREE = 3'd0;
  localparam [STATE_BITS-1:0] REC_WAIT = 3'd1;
  localparam [STATE_BITS-1:0] REC_ARMED = 3'd2;
  localparam [STATE_BITS-1:0] REC_PENDING = 3'd3;
  localparam [STATE_BITS-1:0] REC_OFFERED = 3'd4;

  input clk;
  input rst_n;
  input clear;
  input [NUM_BANKS-1:0] rpt_valid;
  input [NUM_BANKS*WAYS-1:0] rpt_corr;
  input [NUM_BANKS*SET_BITS-1:0] rpt_sets;
  input [NUM_BANKS*WAYS*SYN_BITS-1:0] rpt_syn;
  input [NUM_BANKS*WAYS-1:0] poison_hit;
  input [1:0] def_rpt_valid;
  input [VRF_BITS-1:0] def_rpt_vrf;
  input [3:0] def_rpt_err;
  input [2*DEF_SYN_BITS-1:0] def_rpt_syn;
  input [1:0] def_poison_hit;
  output [NUM_BANKS*WAYS-1:0] stuck_hit;
  output [1:0] def_stuck_hit;
  input record_valid;
  input [QUEUE_BITS-1:0] record_queue;
  input [SET_BITS-1:0] record_set;
  input [WAYS-1:0] record_ways;
  input issue;
  input s3_valid;
  input s3_search;
  input [MOP_BITS-1:0] s3_op;
  input [NUM_BANKS-1:0] s3_mask;
  input [SET_BITS-1:0] s3_set;
  input [WAYS-1:0] s3_raw;
  input s3_family;
  input [VRF_BITS-1:0] s3_vrf;
  output feed_valid;
  output reg [FBANK_BITS-1:0] feed_bank;
  output reg [WAY_BITS-1:0] feed_way;
  output reg [SET_BITS-1:0] feed_set;
  input feed_take;
  input add_valid;
  input [FAULT_KIND_BITS-1:0] add_kind;
  input [FBANK_BITS-1:0] add_bank;
  input [WAY_BITS-1:0] add_way;
  input [SET_BITS-1:0] add_set;
  input add_taken;
  output [NUM_BANKS-1:0] lost_push;
  output [NUM_BANKS*SET_BITS-1:0] lost_set;
  output def_lost_push;
  output [DEF_KEY_BITS-1:0] def_lost_key;
  output [QUEUES-1:0] list_lost;
  output cnt_stuck;

  // Remembered slots and stuck lists, queue q at [q*DEPTH*W +: DEPTH*W]
  reg [QUEUES*RECENT_DEPTH*STATE_BITS-1:0] rec_state_reg;
  reg [QUEUES*RECENT_DEPTH*SET_BITS-1:0] rec_set_reg;
  reg [QUEUES*RECENT_DEPTH*WAY_BITS-1:0] rec_way_reg;
  reg [QUEUES*RECENT_DEPTH*SYN_BITS-1:0] rec_syn_reg;
  reg [QUEUES*RECENT_DEPTH*STUCK_AGE_BITS-1:0] rec_age_reg;
  reg [QUEUES*STUCK_DEPTH-1:0] list_valid_reg;
  reg [QUEUES*STUCK_DEPTH*SET_BITS-1:0] list_set_reg;
  reg [QUEUES*STUCK_DEPTH*WAY_BITS-1:0] list_way_reg;
  reg [QUEUES*STUCK_DEPTH*SYN_BITS-1:0] list_syn_reg;
  wire [QUEUES*RECENT_DEPTH*STATE_BITS-1:0] rec_state_next;
  wire [QUEUES*RECENT_DEPTH*SET_BITS-1:0] rec_set_next;
  wire [QUEUES*RECENT_DEPTH*WAY_BITS-1:0] rec_way_next;
  wire [QUEUES*RECENT_DEPTH*SYN_BITS-1:0] rec_syn_next;
  wire [QUEUES*RECENT_DEPTH*STUCK_AGE_BITS-1:0] rec_age_next;
  wire [QUEUES*STUCK_DEPTH-1:0] list_valid_next;
  wire [QUEUES*STUCK_DEPTH*SET_BITS-1:0] list_set_next;
  wire [QUEUES*STUCK_DEPTH*WAY_BITS-1:0] list_way_next;
  wire [QUEUES*STUCK_DEPTH*SYN_BITS-1:0] list_syn_next;

  // Record of a repair, one corrected slot per cycle
  reg [QUEUE_BITS-1:0] record_queue_reg;
  reg [SET_BITS-1:0] record_set_reg;
  reg [WAYS-1:0] record_ways_reg;
  reg [WAYS*SYN_BITS-1:0] record_syn_reg;
  reg [WAYS-1:0] insert_pick;
  reg [WAY_BITS-1:0] insert_way;
  reg [SYN_BITS-1:0] insert_syn;
  wire insert_valid;

  // Own writes and the arming delay
  reg [ISSUE_TO_WRITE-1:0] own_reg;
  reg [ARM_WAIT-1:0] arm_reg;
  reg cnt_stuck_reg;
  reg [STUCK_TICK_BITS-1:0] tick_count_reg;
  wire tick;
  wire own_s3;
  wire own_write;
  wire other_write;
  wire row_update;
  wire def_update;
  wire arm;
  wire result_valid;
  wire bad_valid;

  // Per-queue views. The default queue uses two of its ports and VRF_BITS of
  // its sets.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUES*WAYS-1:0] port_hit;
  wire [QUEUES*SET_BITS-1:0] lost_set_all;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUEUES*WAYS*SYN_BITS-1:0] port_syn;
  wire [QUEUES-1:0] request;
  wire [QUEUES-1:0] offered;
  wire [QUEUES-1:0] listing;
  wire [QUEUES-1:0] lost_any;
  wire [QUEUES*WAY_BITS-1:0] lost_way_all;
  wire [QUEUES*FBANK_BITS-1:0] cand_bank;
  wire [QUEUES*WAY_BITS-1:0] cand_way;
  wire [QUEUES*SET_BITS-1:0] cand_set;
  reg [QUEUES-1:0] take;
  reg [QUEUE_BITS-1:0] pick;
  integer pick_index;
  integer record_index;
  integer insert_index;

  // Own slots reach cycle 3 three cycles after issue. Reports of reads made
  // up to the cycle of our write arrive within four cycles of it, so a
  // remembered slot is armed only after that.
  assign own_s3 = own_reg[ISSUE_TO_WRITE-1];
  assign own_write   = s3_valid && !s3_search && own_s3 &&
                       (s3_op == MOP_WRITE_ROW || s3_op == MOP_DEF_WRITE);
  assign other_write = s3_valid && !s3_search && !own_s3;
  assign row_update = other_write && (s3_op == MOP_WRITE_ROW);
  assign def_update = other_write && (s3_op == MOP_DEF_WRITE);
  assign arm = arm_reg[ARM_WAIT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      own_reg <= {ISSUE_TO_WRITE{1'b0}};
      arm_reg <= {ARM_WAIT{1'b0}};
    end else begin
      own_reg <= {own_reg[ISSUE_TO_WRITE-2:0], issue};
      arm_reg <= {arm_reg[ARM_WAIT-2:0], own_write && !clear};
    end
  end

  // Age tick, every eighth of the stuck window
  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count_reg <= {STUCK_TICK_BITS{1'b0}};
    end else begin
      tick_count_reg <= tick_count_reg + 1'b1;
    end
  end

  assign tick = &tick_count_reg;

  // Fault queue results and poison entries
  assign result_valid = add_valid && (add_kind == FAULT_STUCK);
  assign bad_valid    = add_valid && (add_kind != FAULT_STUCK);

  // Record buffer, lowest way first
  always @* begin
    insert_pick = {WAYS{1'b0}};
    insert_way  = {WAY_BITS{1'b0}};
    insert_syn  = {SYN_BITS{1'b0}};
    for (insert_index = WAYS - 1; insert_index >= 0; insert_index = insert_index - 1) begin
      if (record_ways_reg[insert_index]) begin
        insert_pick               = {WAYS{1'b0}};
        insert_pick[insert_index] = 1'b1;
        insert_way                = insert_index[WAY_BITS-1:0];
        insert_syn                = record_syn_reg[insert_index*SYN_BITS+:SYN_BITS];
      end
    end
  end

  assign insert_valid = |record_ways_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      record_ways_reg <= {WAYS{1'b0}};
    end else if (record_valid) begin
      record_ways_reg <= record_ways;
    end else begin
      record_ways_reg <= record_ways_reg & ~insert_pick;
    end
  end

  always @(posedge clk) begin
    if (record_valid) begin
      record_queue_reg <= record_queue;
      record_set_reg   <= record_set;
      for (record_index = 0; record_index < QUEUES; record_index = record_index + 1) begin
        if (record_queue == record_index[QUEUE_BITS-1:0]) begin
          record_syn_reg <= port_syn[record_index*WAYS*SYN_BITS+:WAYS*SYN_BITS];
        end
      end
    end
  end

  genvar gqueue;
  generate
    for (gqueue = 0; gqueue < QUEUES; gqueue = gqueue + 1) begin : g_queue
      wire [RECENT_DEPTH*STATE_BITS-1:0] state;
      wire [RECENT_DEPTH*SET_BITS-1:0] entry_set;
      wire [RECENT_DEPTH*WAY_BITS-1:0] entry_way;
      wire [RECENT_DEPTH*SYN_BITS-1:0] entry_syn;
      wire [RECENT_DEPTH*STUCK_AGE_BITS-1:0] entry_age;
      wire [STUCK_DEPTH-1:0] listed;
      wire [STUCK_DEPTH*SET_BITS-1:0] listed_set;
      wire [STUCK_DEPTH*WAY_BITS-1:0] listed_way;
      wire [STUCK_DEPTH*SYN_BITS-1:0] listed_syn;
      reg [RECENT_DEPTH*STATE_BITS-1:0] state_step;
      reg [RECENT_DEPTH*STATE_BITS-1:0] state_next;
      reg [RECENT_DEPTH*SET_BITS-1:0] set_next;
      reg [RECENT_DEPTH*WAY_BITS-1:0] way_next;
      reg [RECENT_DEPTH*SYN_BITS-1:0] syn_next;
      reg [RECENT_DEPTH*STUCK_AGE_BITS-1:0] age_step;
      reg [RECENT_DEPTH*STUCK_AGE_BITS-1:0] age_next;
      reg [RECENT_DEPTH-1:0] entry_expired;
      reg [STUCK_DEPTH-1:0] list_valid_step;
      reg [STUCK_DEPTH*SET_BITS-1:0] list_set_step;
      reg [STUCK_DEPTH*WAY_BITS-1:0] list_way_step;
      reg [STUCK_DEPTH*SYN_BITS-1:0] list_syn_step;
      reg [WAYS-1:0] hit;
      reg [RECENT_DEPTH-1:0] entry_hit;
      reg [RECENT_DEPTH-1:0] entry_gone;
      reg [STUCK_DEPTH-1:0] list_gone;
      reg [STUCK_DEPTH-1:0] list_same;
      reg [STUCK_DEPTH-1:0] list_free;
      reg [STUCK_DEPTH-1:0] list_pick;
      reg cand_valid;
      reg [RECENT_DEPTH-1:0] cand_pick;
      reg [SET_BITS-1:0] cand_entry_set;
      reg [WAY_BITS-1:0] cand_entry_way;
      reg cand_room;
      reg offer_valid;
      reg [RECENT_DEPTH-1:0] offer_pick;
      reg [SET_BITS-1:0] offer_set;
      reg [WAY_BITS-1:0] offer_way;
      reg [SYN_BITS-1:0] offer_syn;
      reg offer_gone;
      reg list_now;
      reg lost_result;
      reg lost_local;
      reg insert_found;
      reg insert_skip;
      reg [RECENT_DEPTH-1:0] insert_target;
      wire [WAYS-1:0] corr;
      wire [SET_BITS-1:0] set;
      wire [WAYS*SYN_BITS-1:0] syn;
      wire write_valid;
      wire [SET_BITS-1:0] write_set;
      wire [WAYS-1:0] write_ways;
      wire bad_here;
      wire [WAY_BITS-1:0] bad_way;
      wire insert_here;
      integer entry;
      integer port;
      integer slot;
      reg shift;

      // Reports, updates and poison entries of this queue
      if (gqueue == DEF_QUEUE) begin : g_default
        reg [SET_BITS-1:0] vrf_set;
        reg [SET_BITS-1:0] write_vrf_set;
        reg [WAY_BITS-1:0] family_way;

        always @* begin
          vrf_set                     = {SET_BITS{1'b0}};
          vrf_set[VRF_BITS-1:0]       = def_rpt_vrf;
          write_vrf_set               = {SET_BITS{1'b0}};
          write_vrf_set[VRF_BITS-1:0] = s3_vrf;
          family_way                  = {WAY_BITS{1'b0}};
          family_way[0]               = (add_bank != NUM_BANKS[FBANK_BITS-1:0]);
        end

        assign set = vrf_set;
        assign corr[0] = def_rpt_valid[0] && (def_rpt_err[1:0] == ERR_CORR) && !def_poison_hit[0];
        assign corr[1] = def_rpt_valid[1] && (def_rpt_err[3:2] == ERR_CORR) && !def_poison_hit[1];
        assign syn[0+:SYN_BITS] = {
          {(SYN_BITS - DEF_SYN_BITS) {1'b0}}, def_rpt_syn[0+:DEF_SYN_BITS]
        };
        assign syn[SYN_BITS+:SYN_BITS] = {
          {(SYN_BITS - DEF_SYN_BITS) {1'b0}}, def_rpt_syn[DEF_SYN_BITS+:DEF_SYN_BITS]
        };
        assign write_valid = def_update;
        assign write_set = write_vrf_set;
        assign write_ways[0] = (s3_family == FAMILY_V4);
        assign write_ways[1] = (s3_family == FAMILY_V6);
        assign bad_here = bad_valid && ((add_bank == NUM_BANKS[FBANK_BITS-1:0]) ||
                                        (add_bank == NUM_BANKS[FBANK_BITS-1:0] + 1'b1));
        assign bad_way = family_way;
        if (WAYS > 2) begin : g_unused
          assign corr[WAYS-1:2] = {(WAYS - 2) {1'b0}};
          assign syn[WAYS*SYN_BITS-1:2*SYN_BITS] = {(WAYS - 2) * SYN_BITS{1'b0}};
          assign write_ways[WAYS-1:2] = {(WAYS - 2) {1'b0}};
        end
      end else begin : g_bank
        assign set = rpt_sets[gqueue*SET_BITS+:SET_BITS];
        assign corr        = rpt_valid[gqueue] ?
                             rpt_corr[gqueue*WAYS+:WAYS] & ~poison_hit[gqueue*WAYS+:WAYS] :
                             {WAYS{1'b0}};
        assign syn = rpt_syn[gqueue*WAYS*SYN_BITS+:WAYS*SYN_BITS];
        assign write_valid = row_update && s3_mask[gqueue];
        assign write_set = s3_set;
        assign write_ways = ~s3_raw;
        assign bad_here = bad_valid && (add_bank == gqueue);
        assign bad_way = add_way;
      end

      assign insert_here = insert_valid && (record_queue_reg == gqueue);
      assign state = rec_state_reg[gqueue*RECENT_DEPTH*STATE_BITS+:RECENT_DEPTH*STATE_BITS];
      assign entry_set = rec_set_reg[gqueue*RECENT_DEPTH*SET_BITS+:RECENT_DEPTH*SET_BITS];
      assign entry_way = rec_way_reg[gqueue*RECENT_DEPTH*WAY_BITS+:RECENT_DEPTH*WAY_BITS];
      assign entry_syn = rec_syn_reg[gqueue*RECENT_DEPTH*SYN_BITS+:RECENT_DEPTH*SYN_BITS];
      assign entry_age = rec_age_reg[gqueue*RECENT_DEPTH*STUCK_AGE_BITS+:RECENT_DEPTH*STUCK_AGE_BITS];
      assign listed = list_valid_reg[gqueue*STUCK_DEPTH+:STUCK_DEPTH];
      assign listed_set = list_set_reg[gqueue*STUCK_DEPTH*SET_BITS+:STUCK_DEPTH*SET_BITS];
      assign listed_way = list_way_reg[gqueue*STUCK_DEPTH*WAY_BITS+:STUCK_DEPTH*WAY_BITS];
      assign listed_syn = list_syn_reg[gqueue*STUCK_DEPTH*SYN_BITS+:STUCK_DEPTH*SYN_BITS];
      assign port_syn[gqueue*WAYS*SYN_BITS+:WAYS*SYN_BITS] = syn;

      // Report lookup. A hit on an armed slot is a repeat.
      always @* begin
        hit = {WAYS{1'b0}};
        for (entry = 0; entry < RECENT_DEPTH; entry = entry + 1) begin
          entry_hit[entry] = 1'b0;
          for (port = 0; port < WAYS; port = port + 1) begin
            if (corr[port] && (entry_way[entry*WAY_BITS+:WAY_BITS] == port[WAY_BITS-1:0]) &&
                (entry_set[entry*SET_BITS+:SET_BITS] == set) &&
                (entry_syn[entry*SYN_BITS+:SYN_BITS] == syn[port*SYN_BITS+:SYN_BITS])) begin
              entry_hit[entry] = 1'b1;
              if (state[entry*STATE_BITS+:STATE_BITS] >= REC_ARMED) begin
                hit[port] = 1'b1;
              end
            end
          end
        end
        for (slot = 0; slot < STUCK_DEPTH; slot = slot + 1) begin
          for (port = 0; port < WAYS; port = port + 1) begin
            if (corr[port] && listed[slot] &&
                (listed_way[slot*WAY_BITS+:WAY_BITS] == port[WAY_BITS-1:0]) &&
                (listed_set[slot*SET_BITS+:SET_BITS] == set) &&
                (listed_syn[slot*SYN_BITS+:SYN_BITS] == syn[port*SYN_BITS+:SYN_BITS])) begin
              hit[port] = 1'b1;
            end
          end
        end
      end

      assign port_hit[gqueue*WAYS+:WAYS] = hit;

      // Oldest entry waiting for the fault queue, and the one offered
      always @* begin
        cand_valid     = 1'b0;
        cand_pick      = {RECENT_DEPTH{1'b0}};
        cand_entry_set = {SET_BITS{1'b0}};
        cand_entry_way = {WAY_BITS{1'b0}};
        offer_valid    = 1'b0;
        offer_pick     = {RECENT_DEPTH{1'b0}};
        offer_set      = {SET_BITS{1'b0}};
        offer_way      = {WAY_BITS{1'b0}};
        offer_syn      = {SYN_BITS{1'b0}};
        for (entry = 0; entry < RECENT_DEPTH; entry = entry + 1) begin
          if (state[entry*STATE_BITS+:STATE_BITS] == REC_PENDING) begin
            cand_valid       = 1'b1;
            cand_pick        = {RECENT_DEPTH{1'b0}};
            cand_pick[entry] = 1'b1;
            cand_entry_set   = entry_set[entry*SET_BITS+:SET_BITS];
            cand_entry_way   = entry_way[entry*WAY_BITS+:WAY_BITS];
          end
          if (state[entry*STATE_BITS+:STATE_BITS] == REC_OFFERED) begin
            offer_valid       = 1'b1;
            offer_pick        = {RECENT_DEPTH{1'b0}};
            offer_pick[entry] = 1'b1;
            offer_set         = entry_set[entry*SET_BITS+:SET_BITS];
            offer_way         = entry_way[entry*WAY_BITS+:WAY_BITS];
            offer_syn         = entry_syn[entry*SYN_BITS+:SYN_BITS];
          end
        end
      end

      // Slots dropped by an update, an uncorrectable or flush fault, or a sweep
      always @* begin
        for (entry = 0; entry < RECENT_DEPTH; entry = entry + 1) begin
          entry_gone[entry] = clear ||
              (write_valid && (entry_set[entry*SET_BITS+:SET_BITS] == write_set) &&
               write_ways[entry_way[entry*WAY_BITS+:WAY_BITS]]) ||
              (bad_here && (entry_set[entry*SET_BITS+:SET_BITS] == add_set) &&
               (entry_way[entry*WAY_BITS+:WAY_BITS] == bad_way));
        end
        for (slot = 0; slot < STUCK_DEPTH; slot = slot + 1) begin
          list_gone[slot] = clear ||
              (write_valid && (listed_set[slot*SET_BITS+:SET_BITS] == write_set) &&
               write_ways[listed_way[slot*WAY_BITS+:WAY_BITS]]) ||
              (bad_here && (listed_set[slot*SET_BITS+:SET_BITS] == add_set) &&
               (listed_way[slot*WAY_BITS+:WAY_BITS] == bad_way));
          list_same[slot] = listed[slot] &&
              (listed_set[slot*SET_BITS+:SET_BITS] == cand_entry_set) &&
              (listed_way[slot*WAY_BITS+:WAY_BITS] == cand_entry_way);
        end
        cand_room = (|list_same) || !(&listed);
        offer_gone = |(offer_pick & entry_gone);
        list_now = result_valid && offer_valid && add_taken && !offer_gone;
        lost_result = result_valid && offer_valid && !add_taken && !offer_gone;
        lost_local  = cand_valid && !cand_room && !(result_valid && offer_valid) &&
                      !(|(cand_pick & entry_gone));
      end

      assign request[gqueue] = cand_valid && cand_room;
      assign offered[gqueue] = offer_valid;
      assign listing[gqueue] = list_now;
      assign list_lost[gqueue] = lost_local;
      assign lost_any[gqueue] = lost_result || lost_local;
      assign lost_set_all[gqueue*SET_BITS+:SET_BITS] = lost_result ? offer_set : cand_entry_set;
      assign lost_way_all[gqueue*WAY_BITS+:WAY_BITS] = lost_result ? offer_way : cand_entry_way;

      // Remembered slots. State changes apply in place, then a new record
      // goes in at entry 0 and moves the newer entries down over the one it
      // replaces.
      always @* begin
        for (entry = 0; entry < RECENT_DEPTH; entry = entry + 1) begin
          state_step[entry*STATE_BITS+:STATE_BITS] = state[entry*STATE_BITS+:STATE_BITS];
          age_step[entry*STUCK_AGE_BITS+:STUCK_AGE_BITS] = {STUCK_AGE_BITS{1'b0}};
          entry_expired[entry] = 1'b0;
          case (state[entry*STATE_BITS+:STATE_BITS])
            REC_WAIT: begin
              if (arm) begin
                state_step[entry*STATE_BITS+:STATE_BITS] = REC_ARMED;
              end
            end
            REC_ARMED: begin
              age_step[entry*STUCK_AGE_BITS+:STUCK_AGE_BITS] =
                  entry_age[entry*STUCK_AGE_BITS+:STUCK_AGE_BITS] +
                  {{(STUCK_AGE_BITS - 1) {1'b0}}, tick};
              entry_expired[entry] = tick && (&entry_age[entry*STUCK_AGE_BITS+:STUCK_AGE_BITS]);
              if (entry_hit[entry]) begin
                state_step[entry*STATE_BITS+:STATE_BITS] = REC_PENDING;
              end else if (entry_expired[entry]) begin
                state_step[entry*STATE_BITS+:STATE_BITS] = REC_FREE;
              end
            end
            REC_PENDING: begin
              if (cand_pick[entry] && take[gqueue]) begin
                state_step[entry*STATE_BITS+:STATE_BITS] = REC_OFFERED;
              end else if (cand_pick[entry] && lost_local) begin
                state_step[entry*STATE_BITS+:STATE_BITS] = REC_FREE;
              end
            end
            REC_OFFERED: begin
              if (result_valid) begin
                state_step[entry*STATE_BITS+:STATE_BITS] = REC_FREE;
              end
            end
            default: begin
              state_step[entry*STATE_BITS+:STATE_BITS] = REC_FREE;
            end
          endcase
          if (entry_gone[entry]) begin
            state_step[entry*STATE_BITS+:STATE_BITS] = REC_FREE;
          end
        end

        // The slot's own entry, else the newest free one, else the oldest
        // that is not waiting for the fault queue
        insert_found  = 1'b0;
        insert_skip   = 1'b0;
        insert_target = {RECENT_DEPTH{1'b0}};
        for (entry = 0; entry < RECENT_DEPTH; entry = entry + 1) begin
          if (!insert_found && state_step[entry*STATE_BITS+:STATE_BITS] != REC_FREE &&
              entry_set[entry*SET_BITS+:SET_BITS] == record_set_reg &&
              entry_way[entry*WAY_BITS+:WAY_BITS] == insert_way) begin
            insert_found = 1'b1;
            insert_skip = state_step[entry*STATE_BITS+:STATE_BITS] >= REC_PENDING;
            insert_target[entry] = 1'b1;
          end
        end
        for (entry = 0; entry < RECENT_DEPTH; entry = entry + 1) begin
          if (!insert_found && state_step[entry*STATE_BITS+:STATE_BITS] == REC_FREE) begin
            insert_found = 1'b1;
            insert_target[entry] = 1'b1;
          end
        end
        for (entry = RECENT_DEPTH - 1; entry >= 0; entry = entry - 1) begin
          if (!insert_found && state_step[entry*STATE_BITS+:STATE_BITS] < REC_PENDING) begin
            insert_found = 1'b1;
            insert_target[entry] = 1'b1;
          end
        end

        state_next = state_step;
        set_next   = entry_set;
        way_next   = entry_way;
        syn_next   = entry_syn;
        age_next   = age_step;
        shift      = 1'b0;
        if (insert_here && insert_found && !insert_skip && !clear) begin
          for (entry = RECENT_DEPTH - 1; entry >= 1; entry = entry - 1) begin
            shift = 1'b0;
            for (slot = 0; slot < RECENT_DEPTH; slot = slot + 1) begin
              if (insert_target[slot] && slot >= entry) begin
                shift = 1'b1;
              end
            end
            if (shift) begin
              state_next[entry*STATE_BITS+:STATE_BITS] = state_step[(entry-1)*STATE_BITS+:STATE_BITS];
              set_next[entry*SET_BITS+:SET_BITS] = entry_set[(entry-1)*SET_BITS+:SET_BITS];
              way_next[entry*WAY_BITS+:WAY_BITS] = entry_way[(entry-1)*WAY_BITS+:WAY_BITS];
              syn_next[entry*SYN_BITS+:SYN_BITS] = entry_syn[(entry-1)*SYN_BITS+:SYN_BITS];
              age_next[entry*STUCK_AGE_BITS+:STUCK_AGE_BITS] =
                  age_step[(entry-1)*STUCK_AGE_BITS+:STUCK_AGE_BITS];
            end
          end
          state_next[0+:STATE_BITS]   = REC_WAIT;
          set_next[0+:SET_BITS]       = record_set_reg;
          way_next[0+:WAY_BITS]       = insert_way;
          syn_next[0+:SYN_BITS]       = insert_syn;
          age_next[0+:STUCK_AGE_BITS] = {STUCK_AGE_BITS{1'b0}};
        end
      end

      // Stuck list, into the slot's own entry or the lowest free one
      always @* begin
        list_free = {STUCK_DEPTH{1'b0}};
        list_pick = {STUCK_DEPTH{1'b0}};
        for (slot = STUCK_DEPTH - 1; slot >= 0; slot = slot - 1) begin
          if (!listed[slot]) begin
            list_free       = {STUCK_DEPTH{1'b0}};
            list_free[slot] = 1'b1;
          end
        end
        for (slot = 0; slot < STUCK_DEPTH; slot = slot + 1) begin
          if (listed[slot] && (listed_set[slot*SET_BITS+:SET_BITS] == offer_set) &&
              (listed_way[slot*WAY_BITS+:WAY_BITS] == offer_way)) begin
            list_pick[slot] = 1'b1;
          end
        end
        if (!(|list_pick)) begin
          list_pick = list_free;
        end

        list_valid_step = listed & ~list_gone;
        list_set_step   = listed_set;
        list_way_step   = listed_way;
        list_syn_step   = listed_syn;
        for (slot = 0; slot < STUCK_DEPTH; slot = slot + 1) begin
          if (list_now && list_pick[slot]) begin
            list_valid_step[slot]                  = 1'b1;
            list_set_step[slot*SET_BITS+:SET_BITS] = offer_set;
            list_way_step[slot*WAY_BITS+:WAY_BITS] = offer_way;
            list_syn_step[slot*SYN_BITS+:SYN_BITS] = offer_syn;
          end
        end
      end

      // Fault queue location of the candidate
      if (gqueue == DEF_QUEUE) begin : g_default_loc
        assign cand_bank[gqueue*FBANK_BITS+:FBANK_BITS] =
            NUM_BANKS[FBANK_BITS-1:0] + {{(FBANK_BITS - 1) {1'b0}}, cand_entry_way[0]};
        assign cand_way[gqueue*WAY_BITS+:WAY_BITS] = {WAY_BITS{1'b0}};
      end else begin : g_bank_loc
        assign cand_bank[gqueue*FBANK_BITS+:FBANK_BITS] = gqueue;
        assign cand_way[gqueue*WAY_BITS+:WAY_BITS] = cand_entry_way;
      end
      assign cand_set[gqueue*SET_BITS+:SET_BITS] = cand_entry_set;

      assign rec_state_next[gqueue*RECENT_DEPTH*STATE_BITS+:RECENT_DEPTH*STATE_BITS] = state_next;
      assign rec_set_next[gqueue*RECENT_DEPTH*SET_BITS+:RECENT_DEPTH*SET_BITS] = set_next;
      assign rec_way_next[gqueue*RECENT_DEPTH*WAY_BITS+:RECENT_DEPTH*WAY_BITS] = way_next;
      assign rec_syn_next[gqueue*RECENT_DEPTH*SYN_BITS+:RECENT_DEPTH*SYN_BITS] = syn_next;
      assign rec_age_next[gqueue*RECENT_DEPTH*STUCK_AGE_BITS+:RECENT_DEPTH*STUCK_AGE_BITS] = age_next;
      assign list_valid_next[gqueue*STUCK_DEPTH+:STUCK_DEPTH] = list_valid_step;
      assign list_set_next[gqueue*STUCK_DEPTH*SET_BITS+:STUCK_DEPTH*SET_BITS] = list_set_step;
      assign list_way_next[gqueue*STUCK_DEPTH*WAY_BITS+:STUCK_DEPTH*WAY_BITS] = list_way_step;
      assign list_syn_next[gqueue*STUCK_DEPTH*SYN_BITS+:STUCK_DEPTH*SYN_BITS] = list_syn_step;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_state_reg  <= {QUEUES * RECENT_DEPTH * STATE_BITS{1'b0}};
      rec_age_reg    <= {QUEUES * RECENT_DEPTH * STUCK_AGE_BITS{1'b0}};
      list_valid_reg <= {QUEUES * STUCK_DEPTH{1'b0}};
    end else begin
      rec_state_reg  <= rec_state_next;
      rec_age_reg    <= rec_age_next;
      list_valid_reg <= list_valid_next;
    end
  end

  always @(posedge clk) begin
    rec_set_reg  <= rec_set_next;
    rec_way_reg  <= rec_way_next;
    rec_syn_reg  <= rec_syn_next;
    list_set_reg <= list_set_next;
    list_way_reg <= list_way_next;
    list_syn_reg <= list_syn_next;
  end

  // Hits for the report intake
  assign stuck_hit     = port_hit[0+:NUM_BANKS*WAYS];
  assign def_stuck_hit = port_hit[DEF_QUEUE*WAYS+:2];

  // One slot at a time goes to the fault queue, lowest queue first
  assign feed_valid    = (|request) && !(|offered) && !clear;

  always @* begin
    pick      = {QUEUE_BITS{1'b0}};
    feed_bank = {FBANK_BITS{1'b0}};
    feed_way  = {WAY_BITS{1'b0}};
    feed_set  = {SET_BITS{1'b0}};
    for (pick_index = QUEUES - 1; pick_index >= 0; pick_index = pick_index - 1) begin
      if (request[pick_index]) begin
        pick      = pick_index[QUEUE_BITS-1:0];
        feed_bank = cand_bank[pick_index*FBANK_BITS+:FBANK_BITS];
        feed_way  = cand_way[pick_index*WAY_BITS+:WAY_BITS];
        feed_set  = cand_set[pick_index*SET_BITS+:SET_BITS];
      end
    end
    take = {QUEUES{1'b0}};
    for (pick_index = 0; pick_index < QUEUES; pick_index = pick_index + 1) begin
      if (feed_take && feed_valid && pick == pick_index[QUEUE_BITS-1:0]) begin
        take[pick_index] = 1'b1;
      end
    end
  end

  // Repeats the fault queue or the list could not take go back to repair
  assign lost_push = lost_any[0+:NUM_BANKS];
  assign lost_set = lost_set_all[0+:NUM_BANKS*SET_BITS];
  assign def_lost_push = lost_any[DEF_QUEUE];
  assign def_lost_key = {
    lost_way_all[DEF_QUEUE*WAY_BITS], lost_set_all[DEF_QUEUE*SET_BITS+:VRF_BITS]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_stuck_reg <= 1'b0;
    end else begin
      cnt_stuck_reg <= |listing;
    end
  end

  assign cnt_stuck = cnt_stuck_reg;

endmodule
