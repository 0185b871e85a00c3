// Scheduler checker: grant, turn, wait, budget and reset rules
module wtn_sched_chk #(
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
    parameter ACL_OVF_DEPTH = 32
) (
    input logic       clk,
    input logic       rst_n,
    input logic       init_done,
    input logic       sweeping,
    input logic       credit_ok,
    input logic       s_search_valid,
    input logic       s_search_ready,
    input logic [3:0] mq_valid,
    input logic [3:0] mq_last,
    input logic [3:0] mq_ready,
    input logic       issue_search,
    input logic       issue_maint,
    input logic [1:0] issue_agent
);

  `include "wtn_defs.vh"

  // Turn rule and bounds of the design specification
  localparam int ECC_TURN = 2 * (NUM_BANKS + 1) * REPAIR_DEPTH;
  localparam int ECC_HOLD = 8;
  localparam int STEP_MAX = MAINT_PERIOD;
  localparam int ECC_LONGEST = 2;
  localparam int CSR_LONGEST = 1;
  localparam int INS_LONGEST = 2 * WALK_DEPTH + 3;
  localparam int DEL_LONGEST = 2 * NUM_BANKS + 1;
  localparam int TURN_ECC = ECC_TURN * ECC_LONGEST;
  localparam int TURN_SUM = TURN_ECC + CSR_LONGEST + INS_LONGEST + DEL_LONGEST;
  localparam int WAIT_ECC = MAINT_PERIOD * (TURN_SUM - TURN_ECC) + MAINT_PERIOD - 1;
  localparam int WAIT_CSR = MAINT_PERIOD * (TURN_SUM - CSR_LONGEST) + MAINT_PERIOD - 1;
  localparam int WAIT_INS = MAINT_PERIOD * (TURN_SUM - INS_LONGEST) + MAINT_PERIOD - 1;
  localparam int WAIT_DEL = MAINT_PERIOD * (TURN_SUM - DEL_LONGEST) + MAINT_PERIOD - 1;

  logic search_waiting;
  logic [7:0] since_maint;
  logic locked;
  logic [AGENT_BITS-1:0] locked_agent;
  logic [AGENT_BITS-1:0] turn;
  int ecc_count;
  int hold;
  int wait_count[4];
  int step_count[4];
  int op_count[4];

  logic start_now;
  logic ecc_spent;
  logic ecc_held;
  logic [AGENT_BITS-1:0] expect_agent;
  logic expect_any;

  assign search_waiting = s_search_valid && init_done && !sweeping && credit_ok;
  assign start_now = issue_maint && !locked;

  // Expected choice with no grant held
  always_comb begin
    logic [AGENT_BITS-1:0] first;
    logic [AGENT_BITS-1:0] probe;
    ecc_spent    = (turn == AGENT_ECC) && (ecc_count == ECC_TURN);
    ecc_held     = (turn == AGENT_ECC) && !ecc_spent && (hold != 0) && !mq_valid[AGENT_ECC];
    first        = ecc_spent ? AGENT_CSR : turn;
    expect_any   = 1'b0;
    expect_agent = '0;
    for (int step = 0; step < 4; step++) begin
      probe = first + AGENT_BITS'(step);
      if (!expect_any && mq_valid[probe]) begin
        expect_any   = 1'b1;
        expect_agent = probe;
      end
    end
  end

  // Model of the grant, the turns and the gap between maintenance slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_maint  <= 8'hff;
      locked       <= 1'b0;
      locked_agent <= '0;
      turn         <= AGENT_ECC;
      ecc_count    <= 0;
      hold         <= 0;
    end else begin
      if (issue_maint) begin
        since_maint  <= 8'd0;
        locked       <= !mq_last[issue_agent];
        locked_agent <= issue_agent;
      end else if (since_maint != 8'hff) begin
        since_maint <= since_maint + 8'd1;
      end

      if (start_now && issue_agent == AGENT_ECC) begin
        ecc_count <= (turn == AGENT_ECC && !ecc_spent) ? ecc_count + 1 : 1;
        turn      <= AGENT_ECC;
      end else if (start_now) begin
        ecc_count <= 0;
        turn      <= issue_agent + 2'd1;
      end

      if (issue_maint && issue_agent == AGENT_ECC && mq_last[AGENT_ECC]) begin
        hold <= ECC_HOLD;
      end else if (hold != 0) begin
        hold <= hold - 1;
      end
    end
  end

  // Waits, steps inside a transaction and transaction lengths per agent
  for (genvar agent = 0; agent < 4; agent++) begin : g_agent
    localparam int LIMIT = agent == 0 ? WAIT_ECC : agent == 1 ? WAIT_CSR :
        agent == 2 ? WAIT_INS : WAIT_DEL;
    localparam int LONGEST = agent == 0 ? ECC_LONGEST : agent == 1 ? CSR_LONGEST :
        agent == 2 ? INS_LONGEST : DEL_LONGEST;

    logic waiting;
    logic stepping;

    assign waiting  = mq_valid[agent] && !(locked && locked_agent == agent);
    assign stepping = locked && locked_agent == agent && !mq_valid[agent];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_count[agent] <= 0;
        step_count[agent] <= 0;
        op_count[agent]   <= 0;
      end else begin
        if (!waiting || mq_ready[agent]) begin
          wait_count[agent] <= 0;
        end else if (!sweeping) begin
          wait_count[agent] <= wait_count[agent] + 1;
        end

        if (stepping) begin
          step_count[agent] <= step_count[agent] + 1;
        end else begin
          step_count[agent] <= 0;
        end

        if (mq_ready[agent]) begin
          op_count[agent] <= mq_last[agent] ? 0 : op_count[agent] + 1;
        end
      end
    end

    // Every requester is granted within its stated wait, sweeps aside
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waiting |-> wait_count[agent] <= LIMIT);

    // Agent obligations the wait bound rests on
    a_valid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_valid[agent] && !mq_ready[agent] |=> mq_valid[agent]);

    a_next_op_prompt :
    assert property (@(posedge clk) disable iff (!rst_n)
        stepping |-> step_count[agent] < STEP_MAX - 1);

    a_transaction_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        mq_ready[agent] && !(agent == AGENT_ECC && sweeping) |-> op_count[agent] < LONGEST);

    c_waited_long :
    cover property (@(posedge clk) disable iff (!rst_n)
        mq_ready[agent] && wait_count[agent] > LIMIT / 2);
  end

  // One slot per cycle, one grant at a time
  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_search && issue_maint));

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mq_ready));

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (mq_ready & ~mq_valid) == 4'b0);

  a_ready_is_issue :
  assert property (@(posedge clk) disable iff (!rst_n) (|mq_ready) == issue_maint);

  a_agent_matches :
  assert property (@(posedge clk) disable iff (!rst_n) issue_maint |-> mq_ready[issue_agent]);

  // The grant is held until an operation marked last
  a_grant_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_maint && locked |-> issue_agent == locked_agent);

  // A new grant goes to the first requester from the turn on
  a_turn_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_now |-> expect_any && issue_agent == expect_agent);

  a_ecc_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !locked && ecc_held |-> !issue_maint);

  a_ecc_turn_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_now && issue_agent == AGENT_ECC && (mq_valid & 4'b1110) != 4'b0
      |-> !ecc_spent || turn != AGENT_ECC);

  // At most one maintenance slot in 16 while a search waits
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_maint && search_waiting |-> since_maint >= 8'(MAINT_PERIOD - 1));

  // A waiting search loses its cycle only to maintenance
  a_search_refused_for_maint :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_waiting && !s_search_ready |-> issue_maint);

  // Idle cycles go to maintenance
  a_idle_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      !search_waiting && (locked ? mq_valid[locked_agent] : expect_any && !ecc_held)
      |-> issue_maint);

  // A forced slot is taken whenever maintenance is pending
  a_forced_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_maint >= 8'(MAINT_PERIOD - 1) &&
      (locked ? mq_valid[locked_agent] : expect_any && !ecc_held) |-> issue_maint);

  // Nothing is accepted in reset, before init or while sweeping
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_search_ready && mq_ready == 4'b0);

  a_search_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_search_ready |-> init_done && !sweeping && credit_ok);

  c_forced_maint :
  cover property (@(posedge clk) disable iff (!rst_n) issue_maint && search_waiting);

  c_ecc_turn_spent :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_now && issue_agent != AGENT_ECC && turn == AGENT_ECC && mq_valid[AGENT_ECC]);

  c_ecc_held :
  cover property (@(posedge clk) disable iff (!rst_n) !locked && ecc_held && mq_valid != 4'b0);

endmodule
