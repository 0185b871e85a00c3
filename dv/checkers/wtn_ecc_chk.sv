// wtn_ecc checkers: handshake, repair response, scrub ticks, default reports, queues
module wtn_ecc_chk #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter MQ_WIDTH     = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ecc_mq_valid,
    input logic                ecc_mq_ready,
    input logic                ecc_mq_last,
    input logic [MQ_WIDTH-1:0] ecc_mq_data,
    input logic                mrsp_valid,
    input logic [         1:0] mrsp_agent,
    input logic [         2:0] state_reg,
    input logic [         2:0] wait_reg,
    input logic                init_done,
    input logic [         4:0] fault_count,
    input logic [        31:0] scrub_rate,
    input logic                scrub_tick,
    input logic                scrub_issue,
    input logic [         3:0] scrub_owed_reg,
    input logic                scrub_last_reg,
    input logic                scrub_start,
    input logic                repair_start,
    input logic                repair_wanted,
    input logic                sweep_start,
    input logic                sweeping_reg,
    input logic [ NUM_BANKS:0] queue_pop,
    input logic [         1:0] def_err_seen,
    input logic [         1:0] def_busy,
    input logic [         1:0] def_lost,
    input logic [         1:0] def_push,
    input logic [         1:0] def_dup,
    input logic [         1:0] def_drop,
    input logic                check_fault_valid,
    input logic [    WAYS-1:0] check_ways_reg,
    input logic                check_feed
);

  `include "wtn_defs.vh"

  localparam logic [2:0] WAIT_STATE = 3'd3;
  localparam logic [3:0] OWED_LIMIT = 4'd15;
  localparam int RESPONSE_WAIT = 7;
  localparam int DEF_QUEUE = NUM_BANKS;

  wire scrub_counting = scrub_rate != 32'd0 && !sweeping_reg;

  // A flush check fault never lands on one still waiting for the fault queue
  // feed, since flush check reads are at least ten cycles apart
  check_fault_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_fault_valid |-> !(|check_ways_reg) || check_feed);

  // Scrub ticks owed: every tick is counted below the limit, only a read takes one
  owed_tick_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_counting && scrub_tick && !scrub_issue && scrub_owed_reg != OWED_LIMIT
    |=> scrub_owed_reg == $past(
      scrub_owed_reg
  ) + 4'd1);

  owed_taken_by_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_counting && scrub_issue && !scrub_tick && scrub_owed_reg != 4'd0
    |=> scrub_owed_reg == $past(
      scrub_owed_reg
  ) - 4'd1);

  owed_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_counting && (scrub_tick == scrub_issue) |=> $stable(
      scrub_owed_reg
  ));

  owed_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !scrub_counting |=> scrub_owed_reg == 4'd0);

  // Scrub and repair take turns while both wait
  scrub_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_start |-> scrub_owed_reg != 4'd0);

  scrub_not_twice_ahead_of_repair :
  assert property (@(posedge clk) disable iff (!rst_n)
    scrub_start && repair_wanted |-> !scrub_last_reg);

  owed_scrub_goes_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    repair_start && scrub_owed_reg != 4'd0 |-> scrub_last_reg);

  // No default report is lost while its queue has room
  logic [$clog2(REPAIR_DEPTH+3)-1:0] def_level_reg;
  logic [1:0] def_taken;
  logic [$clog2(REPAIR_DEPTH+3)-1:0] def_room_v4;
  logic [$clog2(REPAIR_DEPTH+3)-1:0] def_room_v6;

  assign def_taken   = def_push & ~def_dup & ~def_drop;
  assign def_room_v4 = def_level_reg - queue_pop[DEF_QUEUE];
  assign def_room_v6 = def_room_v4 + def_taken[FAMILY_V4];

  always_ff @(posedge clk) begin
    if (!rst_n || sweep_start) def_level_reg <= '0;
    else def_level_reg <= def_room_v6 + def_taken[FAMILY_V6];
  end

  default_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) def_level_reg <= REPAIR_DEPTH);

  for (genvar family = 0; family < 2; family++) begin : g_default
    default_report_pushed :
    assert property (@(posedge clk) disable iff (!rst_n)
      def_err_seen[family] && !def_busy[family] && !def_lost[family] && !sweeping_reg
      |-> def_push[family]);

    default_push_only_reported :
    assert property (@(posedge clk) disable iff (!rst_n) def_push[family] |-> def_err_seen[family]);
  end

  default_v4_kept_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    def_push[FAMILY_V4] && !def_dup[FAMILY_V4] && def_room_v4 < REPAIR_DEPTH
    |-> !def_drop[FAMILY_V4]);

  default_v6_kept_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    def_push[FAMILY_V6] && !def_dup[FAMILY_V6] && def_room_v6 < REPAIR_DEPTH
    |-> !def_drop[FAMILY_V6]);

  default_v4_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    def_drop[FAMILY_V4] |-> def_push[FAMILY_V4] && def_room_v4 >= REPAIR_DEPTH);

  default_v6_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    def_drop[FAMILY_V6] |-> def_push[FAMILY_V6] && def_room_v6 >= REPAIR_DEPTH);

  // Every transaction ends promptly: between two operations of one
  // transaction we wait only for the repair response
  logic in_transaction_reg;
  int   quiet_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_transaction_reg <= 1'b0;
      quiet_reg <= 0;
    end else begin
      if (ecc_mq_valid && ecc_mq_ready) in_transaction_reg <= !ecc_mq_last;
      quiet_reg <= (in_transaction_reg && !ecc_mq_valid) ? quiet_reg + 1 : 0;
    end
  end

  transaction_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_reg <= RESPONSE_WAIT);

  // Request handshake
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_mq_valid && !ecc_mq_ready |=> ecc_mq_valid && $stable(
      ecc_mq_data
  ) && $stable(
      ecc_mq_last
  ));

  no_request_in_reset :
  assert property (@(posedge clk) !rst_n |=> !ecc_mq_valid);

  // The repair read is answered exactly when we take the response
  response_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_reg == WAIT_STATE && wait_reg == 3'd0 |-> mrsp_valid && mrsp_agent == AGENT_ECC);

  init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  fault_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fault_count <= FAULT_DEPTH);

endmodule

module wtn_ecc_queue_chk #(
    parameter REPAIR_DEPTH = 4,
    parameter KEY_BITS     = 12
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              pop,
    input logic                              head_valid,
    input logic [ REPAIR_DEPTH*KEY_BITS-1:0] entries_reg,
    input logic [$clog2(REPAIR_DEPTH+1)-1:0] count_reg
);

  function automatic bit all_distinct(logic [REPAIR_DEPTH*KEY_BITS-1:0] entries, int count);
    for (int first = 0; first < count; first++) begin
      for (int second = first + 1; second < count; second++) begin
        if (entries[first*KEY_BITS+:KEY_BITS] == entries[second*KEY_BITS+:KEY_BITS]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  queue_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) all_distinct(entries_reg, int'(count_reg)));

  queue_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= REPAIR_DEPTH);

  queue_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

endmodule

module wtn_ecc_fault_chk #(
    parameter LOC_BITS       = 19,
    parameter FAULT_ENTRIES  = 16,
    parameter POISON_ENTRIES = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [ FAULT_ENTRIES*LOC_BITS-1:0] fault_reg,
    input logic [$clog2(FAULT_ENTRIES+1)-1:0] count_reg,
    input logic [POISON_ENTRIES*LOC_BITS-1:0] poison_reg,
    input logic [         POISON_ENTRIES-1:0] poison_valid_reg
);

  function automatic bit faults_distinct(logic [FAULT_ENTRIES*LOC_BITS-1:0] entries, int count);
    for (int first = 0; first < count; first++) begin
      for (int second = first + 1; second < count; second++) begin
        if (entries[first*LOC_BITS+:LOC_BITS] == entries[second*LOC_BITS+:LOC_BITS]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit poison_distinct(logic [POISON_ENTRIES*LOC_BITS-1:0] entries,
                                         logic [POISON_ENTRIES-1:0] valid);
    for (int first = 0; first < POISON_ENTRIES; first++) begin
      for (int second = first + 1; second < POISON_ENTRIES; second++) begin
        if (valid[first] && valid[second] &&
            entries[first*LOC_BITS+:LOC_BITS] == entries[second*LOC_BITS+:LOC_BITS]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  fault_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= FAULT_ENTRIES);

  fault_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) faults_distinct(fault_reg, int'(count_reg)));

  poison_unique :
  assert property (@(posedge clk) disable iff (!rst_n) poison_distinct(
      poison_reg, poison_valid_reg
  ));

endmodule
