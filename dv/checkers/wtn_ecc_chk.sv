// wtn_ecc checkers: handshake, repair response, scrub ticks, default reports, queues, stuck slots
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
    parameter ACL_ID_BITS = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH = 32,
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
    input logic                stuck_def_lost_push,
    input logic                def_lost_dup,
    input logic                def_lost_drop,
    input logic                check_fault_valid,
    input logic [    WAYS-1:0] check_ways_reg,
    input logic                check_feed,
    input logic [    WAYS-1:0] add_ways_reg,
    input logic [         1:0] add_kind_reg,
    input logic                stuck_take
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

  // No default report is lost while its queue has room. A repeat that the
  // fault queue or its stuck list did not take is pushed ahead of the reports.
  logic [$clog2(REPAIR_DEPTH+4)-1:0] def_level_reg;
  logic [1:0] def_taken;
  logic def_lost_taken;
  logic [$clog2(REPAIR_DEPTH+4)-1:0] def_room_v4;
  logic [$clog2(REPAIR_DEPTH+4)-1:0] def_room_v6;

  assign def_taken      = def_push & ~def_dup & ~def_drop;
  assign def_lost_taken = stuck_def_lost_push && !def_lost_dup && !def_lost_drop;
  assign def_room_v4    = def_level_reg - queue_pop[DEF_QUEUE] + def_lost_taken;
  assign def_room_v6    = def_room_v4 + def_taken[FAMILY_V4];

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

  // A stuck slot taken from wtn_ecc_stuck is offered to the fault queue alone
  // in the next cycle
  stuck_offered_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    stuck_take |=> add_kind_reg == FAULT_STUCK && $onehot(
      add_ways_reg
  ));

  stuck_offered_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    add_kind_reg == FAULT_STUCK && (|add_ways_reg) |=> !(|add_ways_reg));

endmodule

module wtn_ecc_queue_chk #(
    parameter REPAIR_DEPTH = 4,
    parameter ACL_ID_BITS = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH = 32,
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

module wtn_ecc_stuck_chk #(
    parameter NUM_BANKS  = 16,
    parameter SET_BITS   = 12,
    parameter WAY_W      = 2,
    parameter FBANK_BITS = 5,
    parameter RECENT     = 2,
    parameter LISTS      = 2,
    parameter STATE_BITS = 3,
    parameter KIND_STUCK = 1,
    parameter REPORT_LAG = 4,
    parameter WAYS       = 1 << WAY_W,
    parameter SYN_W      = 7,
    parameter AGE_BITS   = 3
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       clear,
    input logic [(NUM_BANKS+1)*RECENT*STATE_BITS-1:0] rec_state_reg,
    input logic [  (NUM_BANKS+1)*RECENT*SET_BITS-1:0] rec_set_reg,
    input logic [     (NUM_BANKS+1)*RECENT*WAY_W-1:0] rec_way_reg,
    input logic [     (NUM_BANKS+1)*RECENT*SYN_W-1:0] rec_syn_reg,
    input logic [  (NUM_BANKS+1)*RECENT*AGE_BITS-1:0] rec_age_reg,
    input logic                                       tick,
    input logic [            $clog2(NUM_BANKS+1)-1:0] record_queue_reg,
    input logic [                      NUM_BANKS-1:0] rpt_valid,
    input logic [                 NUM_BANKS*WAYS-1:0] rpt_corr,
    input logic [             NUM_BANKS*SET_BITS-1:0] rpt_sets,
    input logic [           NUM_BANKS*WAYS*SYN_W-1:0] rpt_syn,
    input logic [                 NUM_BANKS*WAYS-1:0] poison_hit,
    input logic [                                1:0] def_stuck_hit,
    input logic                                       row_update,
    input logic                                       def_update,
    input logic                                       bad_valid,
    input logic [                      NUM_BANKS-1:0] s3_mask,
    input logic [                       SET_BITS-1:0] s3_set,
    input logic [            (NUM_BANKS+1)*LISTS-1:0] list_valid_reg,
    input logic [   (NUM_BANKS+1)*LISTS*SET_BITS-1:0] list_set_reg,
    input logic [      (NUM_BANKS+1)*LISTS*WAY_W-1:0] list_way_reg,
    input logic                                       issue,
    input logic                                       own_write,
    input logic                                       arm,
    input logic [                     REPORT_LAG-1:0] arm_reg,
    input logic                                       record_valid,
    input logic                                       insert_valid,
    input logic                                       feed_valid,
    input logic                                       feed_take,
    input logic                                       add_valid,
    input logic [                                1:0] add_kind,
    input logic [                     FBANK_BITS-1:0] add_bank,
    input logic [                          WAY_W-1:0] add_way,
    input logic [                       SET_BITS-1:0] add_set,
    input logic                                       add_taken,
    input logic                                       cnt_stuck
);

  localparam int QUEUES = NUM_BANKS + 1;
  localparam int DEF_QUEUE = NUM_BANKS;
  localparam int ISSUE_TO_ACCESS = 3;
  localparam logic [STATE_BITS-1:0] REC_FREE = 3'd0;
  localparam logic [STATE_BITS-1:0] REC_WAIT = 3'd1;
  localparam logic [STATE_BITS-1:0] REC_ARMED = 3'd2;
  localparam logic [STATE_BITS-1:0] REC_PENDING = 3'd3;
  localparam logic [STATE_BITS-1:0] REC_OFFERED = 3'd4;

  function automatic logic [STATE_BITS-1:0] state_of(int queue, int entry);
    return rec_state_reg[(queue*RECENT+entry)*STATE_BITS+:STATE_BITS];
  endfunction

  function automatic logic [SET_BITS+WAY_W-1:0] entry_slot(int queue, int entry);
    return {
      rec_way_reg[(queue*RECENT+entry)*WAY_W+:WAY_W],
      rec_set_reg[(queue*RECENT+entry)*SET_BITS+:SET_BITS]
    };
  endfunction

  function automatic logic [SET_BITS+WAY_W-1:0] list_slot(int queue, int slot);
    return {
      list_way_reg[(queue*LISTS+slot)*WAY_W+:WAY_W],
      list_set_reg[(queue*LISTS+slot)*SET_BITS+:SET_BITS]
    };
  endfunction

  // Fault queue location {bank, way, set} of a slot of a queue
  function automatic logic [FBANK_BITS+WAY_W+SET_BITS-1:0] fault_loc(
      int queue, logic [SET_BITS+WAY_W-1:0] slot);
    logic [WAY_W-1:0] way = slot[SET_BITS+:WAY_W];
    if (queue == DEF_QUEUE) begin
      return {FBANK_BITS'(NUM_BANKS + int'(way[0])), WAY_W'(0), slot[SET_BITS-1:0]};
    end
    return {FBANK_BITS'(queue), way, slot[SET_BITS-1:0]};
  endfunction

  function automatic int offered_count();
    int count = 0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      for (int entry = 0; entry < RECENT; entry++) begin
        if (state_of(queue, entry) == REC_OFFERED) count++;
      end
    end
    return count;
  endfunction

  function automatic bit waiting_any();
    for (int queue = 0; queue < QUEUES; queue++) begin
      for (int entry = 0; entry < RECENT; entry++) begin
        if (state_of(queue, entry) == REC_WAIT) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The offered slot is the one at the fault queue port, and its list has
  // room for it
  function automatic bit offered_matches();
    for (int queue = 0; queue < QUEUES; queue++) begin
      for (int entry = 0; entry < RECENT; entry++) begin
        if (state_of(
                queue, entry
            ) == REC_OFFERED && fault_loc(
                queue, entry_slot(queue, entry)
            ) != {add_bank, add_way, add_set}) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit offered_has_room();
    for (int queue = 0; queue < QUEUES; queue++) begin
      for (int entry = 0; entry < RECENT; entry++) begin
        if (state_of(queue, entry) == REC_OFFERED) begin
          bit room = 1'b0;
          for (int slot = 0; slot < LISTS; slot++) begin
            if (!list_valid_reg[queue*LISTS+slot] || list_slot(
                    queue, slot
                ) == entry_slot(
                    queue, entry
                )) begin
              room = 1'b1;
            end
          end
          if (!room) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  wire  stuck_result = add_valid && add_kind == KIND_STUCK;

  logic tick_last;

  always_ff @(posedge clk) tick_last <= tick;

  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    // A queue remembers and lists each slot once
    for (genvar first = 0; first < RECENT; first++) begin : g_recent
      for (genvar second = first + 1; second < RECENT; second++) begin : g_pair
        recent_unique :
        assert property (@(posedge clk) disable iff (!rst_n) state_of(
            queue, first
        ) != REC_FREE && state_of(
            queue, second
        ) != REC_FREE |-> entry_slot(
            queue, first
        ) != entry_slot(
            queue, second
        ));
      end
    end

    for (genvar first = 0; first < LISTS; first++) begin : g_list
      for (genvar second = first + 1; second < LISTS; second++) begin : g_pair
        list_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
          list_valid_reg[queue*LISTS+first] && list_valid_reg[queue*LISTS+second]
          |-> list_slot(
            queue, first
        ) != list_slot(
            queue, second
        ));
      end
    end

    // Ageing of the remembered slots
    logic [    STATE_BITS-1:0] state_last   [RECENT];
    logic [SET_BITS+WAY_W-1:0] slot_last    [RECENT];
    logic [      AGE_BITS-1:0] age_last     [RECENT];
    logic [      AGE_BITS-1:0] age          [RECENT];
    logic [        RECENT-1:0] last_tick;
    logic [        RECENT-1:0] repeat_hit;
    logic [        RECENT-1:0] maybe_hit;
    logic [        RECENT-1:0] dropped;
    logic [        RECENT-1:0] age_ok;
    logic [        RECENT-1:0] stay_due_reg;
    logic [        RECENT-1:0] free_due_reg;
    logic                      moved;

    assign moved = insert_valid && int'(record_queue_reg) == queue;

    // A report repeating the entry's bit, and the writes and faults that may
    // drop it. Default reports are not decoded here, so for them we only see
    // the hit returned to the intake, which may also come from the stuck list.
    localparam int BANK = queue < NUM_BANKS ? queue : 0;

    always_comb begin
      for (int entry = 0; entry < RECENT; entry++) begin
        logic [SET_BITS-1:0] set;
        logic [WAY_W-1:0] way;
        logic [SYN_W-1:0] syn;
        int port;
        set = rec_set_reg[(queue*RECENT+entry)*SET_BITS+:SET_BITS];
        way = rec_way_reg[(queue*RECENT+entry)*WAY_W+:WAY_W];
        syn = rec_syn_reg[(queue*RECENT+entry)*SYN_W+:SYN_W];
        port = BANK * WAYS + int'(way);
        age[entry] = rec_age_reg[(queue*RECENT+entry)*AGE_BITS+:AGE_BITS];
        last_tick[entry] = tick && (&age[entry]);
        if (queue == DEF_QUEUE) begin
          repeat_hit[entry] = 1'b0;
          maybe_hit[entry] = def_stuck_hit[way[0]];
          dropped[entry] = clear || def_update ||
              (bad_valid && int'(add_bank) >= NUM_BANKS && add_set == set);
        end else begin
          repeat_hit[entry] = rpt_valid[BANK] && rpt_corr[port] && !poison_hit[port] &&
              rpt_sets[BANK*SET_BITS+:SET_BITS] == set && rpt_syn[port*SYN_W+:SYN_W] == syn;
          maybe_hit[entry] = repeat_hit[entry];
          dropped[entry] = clear || (row_update && s3_mask[BANK] && s3_set == set) ||
              (bad_valid && int'(add_bank) == queue && add_set == set);
        end

        // The age an armed entry must have, found by its slot among the
        // entries of the cycle before, since a record can move it: one more
        // on a tick, or 0 if it was just armed
        age_ok[entry] = 1'b0;
        for (int earlier = 0; earlier < RECENT; earlier++) begin
          if ((state_last[earlier] == REC_WAIT || state_last[earlier] == REC_ARMED) &&
              slot_last[earlier] == entry_slot(
                  queue, entry
              )) begin
            age_ok[entry] = state_last[earlier] == REC_WAIT ? age[entry] == '0 :
                age[entry] == age_last[earlier] + AGE_BITS'(tick_last);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int entry = 0; entry < RECENT; entry++) begin
        state_last[entry] <= state_of(queue, entry);
        slot_last[entry]  <= entry_slot(queue, entry);
        age_last[entry]   <= age[entry];
        if (!rst_n || state_of(queue, entry) != REC_ARMED || moved || dropped[entry]) begin
          stay_due_reg[entry] <= 1'b0;
          free_due_reg[entry] <= 1'b0;
        end else begin
          stay_due_reg[entry] <= !(last_tick[entry] && !repeat_hit[entry]);
          free_due_reg[entry] <= last_tick[entry] && !maybe_hit[entry];
        end
      end
    end

    // A remembered slot is armed only by the arm pulse, and only an armed
    // slot can repeat. Moves of entries by a record are left out.
    for (genvar entry = 0; entry < RECENT; entry++) begin : g_entry
      armed_by_pulse :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          insert_valid
      ) && $past(
          state_of(queue, entry)
      ) == REC_WAIT && state_of(
          queue, entry
      ) == REC_ARMED |-> $past(
          arm
      ));

      repeat_only_armed :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          insert_valid
      ) && state_of(
          queue, entry
      ) == REC_PENDING && $past(
          state_of(queue, entry)
      ) != REC_PENDING |-> $past(
          state_of(queue, entry)
      ) == REC_ARMED);

      // Ageing. An armed entry is freed on its eighth tick unless a repeat
      // comes in that cycle, and at no other time short of an update, a
      // fault, a sweep or a record that moves it.
      armed_freed_only_on_last_tick :
      assert property (@(posedge clk) disable iff (!rst_n) stay_due_reg[entry] |-> state_of(
          queue, entry
      ) != REC_FREE);

      armed_freed_on_last_tick :
      assert property (@(posedge clk) disable iff (!rst_n) free_due_reg[entry] |-> state_of(
          queue, entry
      ) == REC_FREE);

      armed_age_steps_on_tick :
      assert property (@(posedge clk) disable iff (!rst_n) state_of(
          queue, entry
      ) == REC_ARMED |-> age_ok[entry]);

      waiting_at_age_zero :
      assert property (@(posedge clk) disable iff (!rst_n) state_of(
          queue, entry
      ) == REC_WAIT |-> age[entry] == '0);
    end
  end

  // A slot accesses the RAM in cycle 3 and reports in cycle 7, so our write
  // is the cycle-3 slot three cycles after our issue, the pulse that arms its
  // slots comes four cycles after that, and the next repair is recorded only
  // after it
  own_write_is_ours :
  assert property (@(posedge clk) disable iff (!rst_n) own_write |-> $past(issue, ISSUE_TO_ACCESS));

  arm_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> $past(own_write, REPORT_LAG));

  record_after_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_valid |-> !waiting_any() && arm_reg == '0 && !insert_valid);

  // One slot at a time is offered, and its result comes in the next cycle
  offered_single :
  assert property (@(posedge clk) disable iff (!rst_n) offered_count() <= 1);

  offer_answered :
  assert property (@(posedge clk) disable iff (!rst_n) offered_count() != 0 |-> stuck_result);

  offer_location :
  assert property (@(posedge clk) disable iff (!rst_n) stuck_result |-> offered_matches());

  offer_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) stuck_result |-> offered_has_room());

  take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    feed_valid && feed_take && !clear |=> stuck_result);

  // A slot is counted only when the fault queue took it as stuck
  stuck_counted_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_stuck |-> $past(
      stuck_result && add_taken
  ));

endmodule

// Stuck lists against the known-poison list, across the two submodules
module wtn_ecc_list_chk #(
    parameter NUM_BANKS  = 16,
    parameter SET_BITS   = 12,
    parameter WAY_BITS   = 2,
    parameter FBANK_BITS = 5,
    parameter LISTS      = 2,
    parameter POISONS    = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [POISONS*(FBANK_BITS+WAY_BITS+SET_BITS)-1:0] poison_reg,
    input logic [POISONS-1:0] poison_valid_reg,
    input logic [(NUM_BANKS+1)*LISTS-1:0] list_valid_reg,
    input logic [(NUM_BANKS+1)*LISTS*SET_BITS-1:0] list_set_reg,
    input logic [(NUM_BANKS+1)*LISTS*WAY_BITS-1:0] list_way_reg
);

  localparam int LOC_BITS = FBANK_BITS + WAY_BITS + SET_BITS;

  function automatic bit listed_and_poisoned();
    for (int queue = 0; queue <= NUM_BANKS; queue++) begin
      for (int slot = 0; slot < LISTS; slot++) begin
        logic [WAY_BITS-1:0] way = list_way_reg[(queue*LISTS+slot)*WAY_BITS+:WAY_BITS];
        logic [SET_BITS-1:0] set = list_set_reg[(queue*LISTS+slot)*SET_BITS+:SET_BITS];
        logic [LOC_BITS-1:0] loc = queue == NUM_BANKS ?
            {FBANK_BITS'(NUM_BANKS + int'(way[0])), WAY_BITS'(0), set} :
            {FBANK_BITS'(queue), way, set};
        if (!list_valid_reg[queue*LISTS+slot]) continue;
        for (int entry = 0; entry < POISONS; entry++) begin
          if (poison_valid_reg[entry] && poison_reg[entry*LOC_BITS+:LOC_BITS] == loc) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  listed_never_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n) !listed_and_poisoned());

endmodule
