// Grant wait bound of wtn_sched against free agents and a free search stream
module sched_wait_harness #(
    parameter NUM_BANKS    = 2,
    parameter SET_BITS     = 3,
    parameter WAYS         = 2,
    parameter V4_BITS      = 8,
    parameter V6_BITS      = 8,
    parameter VRF_BITS     = 2,
    parameter NH_BITS      = 4,
    parameter OVF_DEPTH    = 4,
    parameter REPAIR_DEPTH = 2,
    parameter ACL_ID_BITS = 2,
    parameter RANGE_CHECKERS = 2,
    parameter ACL_OVF_DEPTH = 4,
    // 0 keeps only the waits and slot rules, for bounded runs on a broken copy
    parameter STRENGTHEN   = 1
) (
    input wire       clk,
    input wire       rst_n,
    input wire       init_done,
    input wire       sweeping,
    input wire       credit_ok,
    input wire       s_search_valid,
    input wire [3:0] mq_valid,
    input wire [3:0] mq_last
);
  `include "wtn_defs.vh"

  // Turn lengths and waits of the design specification
  localparam ECC_TURN = 2 * (NUM_BANKS + 1) * REPAIR_DEPTH;
  localparam ECC_LONGEST = 2;
  localparam CSR_LONGEST = 1;
  localparam INS_LONGEST = 2 * WALK_DEPTH + 3;
  localparam DEL_LONGEST = 2 * NUM_BANKS + 1;
  localparam TURN_ECC = ECC_TURN * ECC_LONGEST;
  localparam TURN_SUM = TURN_ECC + CSR_LONGEST + INS_LONGEST + DEL_LONGEST;
  localparam WAIT_ECC = MAINT_PERIOD * (TURN_SUM - TURN_ECC) + MAINT_PERIOD - 1;
  localparam WAIT_CSR = MAINT_PERIOD * (TURN_SUM - CSR_LONGEST) + MAINT_PERIOD - 1;
  localparam WAIT_INS = MAINT_PERIOD * (TURN_SUM - INS_LONGEST) + MAINT_PERIOD - 1;
  localparam WAIT_DEL = MAINT_PERIOD * (TURN_SUM - DEL_LONGEST) + MAINT_PERIOD - 1;
  localparam ECC_HOLD = 8;
  localparam COUNT_BITS = 12;
  localparam OPS_BITS = 5;

  wire s_search_ready;
  wire [3:0] mq_ready;
  wire issue_search;
  wire issue_maint;
  wire [AGENT_BITS-1:0] issue_agent;

  wtn_sched #(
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
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .sweeping      (sweeping),
      .credit_ok     (credit_ok),
      .s_search_valid(s_search_valid),
      .s_search_ready(s_search_ready),
      .mq_valid      (mq_valid),
      .mq_last       (mq_last),
      .mq_ready      (mq_ready),
      .issue_search  (issue_search),
      .issue_maint   (issue_maint),
      .issue_agent   (issue_agent)
  );

  // Reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Grant as the agents see it
  reg locked;
  reg [AGENT_BITS-1:0] locked_agent;
  always @(posedge clk) begin
    if (!rst_n) begin
      locked       <= 1'b0;
      locked_agent <= {AGENT_BITS{1'b0}};
    end else if (issue_maint) begin
      locked       <= !mq_last[issue_agent];
      locked_agent <= issue_agent;
    end
  end

  reg [COUNT_BITS-1:0] wait_count[0:3];
  reg [OPS_BITS-1:0] op_count[0:3];
  reg [3:0] offered;

  // Cycles since the last maintenance slot
  localparam GAP_COUNT_BITS = 5;
  reg [GAP_COUNT_BITS-1:0] since_maint;
  wire search_waiting = s_search_valid && init_done && !sweeping && credit_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_maint <= {GAP_COUNT_BITS{1'b1}};
    end else if (issue_maint) begin
      since_maint <= {GAP_COUNT_BITS{1'b0}};
    end else if (since_maint != {GAP_COUNT_BITS{1'b1}}) begin
      since_maint <= since_maint + 1'b1;
    end
  end

  genvar agent;
  generate
    for (agent = 0; agent < 4; agent = agent + 1) begin : g_agent
      localparam LONGEST = agent == 0 ? ECC_LONGEST : agent == 1 ? CSR_LONGEST :
          agent == 2 ? INS_LONGEST : DEL_LONGEST;
      localparam LIMIT = agent == 0 ? WAIT_ECC : agent == 1 ? WAIT_CSR :
          agent == 2 ? WAIT_INS : WAIT_DEL;

      wire mine = locked && (locked_agent == agent);
      wire waiting = mq_valid[agent] && !mine;

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_count[agent] <= {COUNT_BITS{1'b0}};
          op_count[agent]   <= {OPS_BITS{1'b0}};
          offered[agent]    <= 1'b0;
        end else begin
          offered[agent] <= mq_valid[agent] && !mq_ready[agent];
          if (!waiting || mq_ready[agent]) begin
            wait_count[agent] <= {COUNT_BITS{1'b0}};
          end else if (wait_count[agent] != {COUNT_BITS{1'b1}}) begin
            wait_count[agent] <= wait_count[agent] + 1'b1;
          end
          if (mq_ready[agent]) begin
            op_count[agent] <= mq_last[agent] ? {OPS_BITS{1'b0}} : op_count[agent] + 1'b1;
          end
        end
      end

      // Agent obligations: an offer stays until taken, a transaction ends
      // within its longest length, and each next operation of a transaction
      // is offered within 16 cycles of the previous issue. While the agent
      // holds the grant, the previous maintenance slot was its own.
      always @(*) begin
        if (rst_n && offered[agent]) assume (mq_valid[agent]);
        if (rst_n && mq_valid[agent] && op_count[agent] == LONGEST - 1) assume (mq_last[agent]);
        if (rst_n && mine && since_maint >= MAINT_PERIOD - 1) assume (mq_valid[agent]);
      end

      // Every requester is granted within its stated wait
      always @(*) begin
        if (rst_n && waiting) assert (wait_count[agent] <= LIMIT);
      end
    end
  endgenerate

  // Inductive strengthening. ahead[x] bounds the slots other agents can
  // still take before agent x is granted: the rest of the granted
  // transaction, the rest of wtn_ecc's turn and the full turns of the agents
  // between. Each slot to another agent lowers it by one or more, and the
  // next slot comes within 15 - gap cycles, so the wait plus 16 cycles per
  // slot ahead plus the time to the next slot never grows while x waits.
  localparam [COUNT_BITS-1:0] SLOTS_CSR = CSR_LONGEST;
  localparam [COUNT_BITS-1:0] SLOTS_INS = INS_LONGEST;
  localparam [COUNT_BITS-1:0] SLOTS_DEL = DEL_LONGEST;

  wire grant_active = dut.grant_active_reg;
  wire [AGENT_BITS-1:0] grant_agent = dut.grant_agent_reg;
  wire [AGENT_BITS-1:0] turn = dut.turn_reg;
  wire [COUNT_BITS-1:0] ecc_count = dut.ecc_count_reg;
  wire [COUNT_BITS-1:0] hold = dut.hold_reg;
  wire [COUNT_BITS-1:0] gap = dut.gap_reg;
  wire [COUNT_BITS-1:0] ecc_rest = 2 * (ECC_TURN - ecc_count);

  reg [COUNT_BITS-1:0] ahead[0:3];
  reg [COUNT_BITS-1:0] longest_of[0:3];
  reg [AGENT_BITS-1:0] from_agent;
  reg [AGENT_BITS-1:0] probe;
  reg reached;
  reg [COUNT_BITS-1:0] own_rest;
  integer x;
  integer k;

  always @(*) begin
    longest_of[0] = ECC_LONGEST;
    longest_of[1] = CSR_LONGEST;
    longest_of[2] = INS_LONGEST;
    longest_of[3] = DEL_LONGEST;
    own_rest = longest_of[grant_agent] - {{(COUNT_BITS - OPS_BITS) {1'b0}}, op_count[grant_agent]};
    if (grant_agent == AGENT_ECC) own_rest = own_rest + ecc_rest;
    for (x = 0; x < 4; x = x + 1) begin
      if (grant_active) begin
        ahead[x]   = own_rest;
        from_agent = grant_agent + 1'b1;
      end else begin
        ahead[x]   = {COUNT_BITS{1'b0}};
        from_agent = (turn == AGENT_ECC && ecc_count == ECC_TURN) ? AGENT_CSR : turn;
      end
      reached = 1'b0;
      for (k = 0; k < 4; k = k + 1) begin
        probe = from_agent + k[AGENT_BITS-1:0];
        if (probe == x[AGENT_BITS-1:0]) reached = 1'b1;
        if (!reached) begin
          case (probe)
            2'd0: ahead[x] = ahead[x] + ecc_rest;
            2'd1: ahead[x] = ahead[x] + SLOTS_CSR;
            2'd2: ahead[x] = ahead[x] + SLOTS_INS;
            default: ahead[x] = ahead[x] + SLOTS_DEL;
          endcase
        end
      end
    end
  end

  always @(*) begin
    if (rst_n && STRENGTHEN) begin
      // Scheduler state against the harness's view of it
      assert (grant_active == locked);
      if (locked) assert (grant_agent == locked_agent);
      assert (gap == (since_maint >= MAINT_PERIOD - 1 ? MAINT_PERIOD - 1 : since_maint));
      assert (ecc_count <= ECC_TURN);
      if (turn != AGENT_ECC) assert (ecc_count == 0);
      if (locked && locked_agent == AGENT_ECC) assert (turn == AGENT_ECC && ecc_count != 0);
      if (locked && locked_agent != AGENT_ECC) assert (turn == locked_agent + 1'b1);
      if (locked && locked_agent != AGENT_ECC) assert (ecc_count == 0);
      assert (hold <= ECC_HOLD);
      if (hold != 0) assert (hold + gap <= ECC_HOLD);
      assert (op_count[0] < ECC_LONGEST && op_count[1] < CSR_LONGEST);
      assert (op_count[2] < INS_LONGEST && op_count[3] < DEL_LONGEST);
      if (locked) assert (op_count[locked_agent] != 0);
      if (!locked || locked_agent != 0) assert (op_count[0] == 0);
      if (!locked || locked_agent != 1) assert (op_count[1] == 0);
      if (!locked || locked_agent != 2) assert (op_count[2] == 0);
      if (!locked || locked_agent != 3) assert (op_count[3] == 0);

      // Waits
      if (g_agent[0].waiting) begin
        assert (wait_count[0] + MAINT_PERIOD * ahead[0] + MAINT_PERIOD - 1 - gap <= WAIT_ECC);
      end
      if (g_agent[1].waiting) begin
        assert (wait_count[1] + MAINT_PERIOD * ahead[1] + MAINT_PERIOD - 1 - gap <= WAIT_CSR);
      end
      if (g_agent[2].waiting) begin
        assert (wait_count[2] + MAINT_PERIOD * ahead[2] + MAINT_PERIOD - 1 - gap <= WAIT_INS);
      end
      if (g_agent[3].waiting) begin
        assert (wait_count[3] + MAINT_PERIOD * ahead[3] + MAINT_PERIOD - 1 - gap <= WAIT_DEL);
      end
    end
  end

  // One grant at a time, and the slot budget while a search waits
  always @(*) begin
    if (rst_n) begin
      assert (!(issue_maint && issue_search));
      assert ((mq_ready & (mq_ready - 4'd1)) == 4'd0);
      assert ((mq_ready & ~mq_valid) == 4'd0);
      if (issue_maint && locked) assert (issue_agent == locked_agent);
      if (issue_maint && search_waiting) assert (since_maint >= MAINT_PERIOD - 1);
    end
  end

endmodule
