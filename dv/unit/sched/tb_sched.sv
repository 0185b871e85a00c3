// wtn_sched unit testbench: random agents, search streams and grant waits
module tb_sched #(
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
);
  `include "wtn_defs.vh"

  localparam int AGENTS = 4;
  localparam int ECC = int'(AGENT_ECC);
  localparam int CSR = int'(AGENT_CSR);
  localparam int INS = int'(AGENT_INS);
  localparam int DEL = int'(AGENT_DEL);

  // Turns and waits as the design specification states them
  localparam int PERIOD = 16;
  localparam int ECC_TURN = 2 * (NUM_BANKS + 1) * REPAIR_DEPTH;
  localparam int LONGEST_ECC = 2;
  localparam int LONGEST_CSR = 1;
  localparam int LONGEST_INS = 19;
  localparam int LONGEST_DEL = 2 * NUM_BANKS + 1;
  localparam int SWEEP_OPS = 40;
  localparam int SWEEP_TAIL = 3;
  localparam int ECC_HOLD = 8;

  localparam int SEARCH_FULL = 0;
  localparam int SEARCH_RANDOM = 1;
  localparam int SEARCH_OFF = 2;
  localparam int SEARCH_GAPS = 3;

  int longest[AGENTS];
  int turn_slots[AGENTS];
  int wait_limit[AGENTS];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic init_done;
  logic sweeping;
  logic credit_ok;
  logic s_search_valid;
  logic s_search_ready;
  logic [AGENTS-1:0] mq_valid;
  logic [AGENTS-1:0] mq_last;
  logic [AGENTS-1:0] mq_ready;
  logic issue_search;
  logic issue_maint;
  logic [AGENT_BITS-1:0] issue_agent;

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

  // Agent settings, changed per phase
  int request_percent[AGENTS];
  int length_min[AGENTS];
  int length_max[AGENTS];
  int step_max[AGENTS];
  int restart_max[AGENTS];
  bit flood[AGENTS];
  bit sweep_request;
  int search_mode;
  int search_percent;
  int credit_percent;

  // Results
  int errors = 0;
  int max_wait[AGENTS];
  int grants[AGENTS];
  longint waiting_cycles = 0;
  longint period_long = PERIOD;
  longint accepted = 0;

  // Random transaction generators, one per agent. After an operation that is
  // not last, the next one is offered 1 to step_max cycles later.
  typedef enum int {
    AG_IDLE,
    AG_OFFER,
    AG_STEP
  } agent_state_t;

  agent_state_t state[AGENTS];
  int ops_left[AGENTS];
  int delay[AGENTS];
  bit first_op[AGENTS];
  int wait_count[AGENTS];
  bit sweep_transaction;
  int sweep_tail;

  function automatic int pick(input int low, input int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        state[a]      <= AG_IDLE;
        mq_valid[a]   <= 1'b0;
        mq_last[a]    <= 1'b0;
        ops_left[a]   <= 0;
        delay[a]      <= 0;
        first_op[a]   <= 1'b0;
        wait_count[a] <= 0;
      end
      sweep_transaction <= 1'b0;
      sweep_tail        <= 0;
      sweeping          <= 1'b0;
    end else begin
      if (sweep_tail > 0) begin
        sweep_tail <= sweep_tail - 1;
        if (sweep_tail == 1) sweeping <= 1'b0;
      end

      for (int a = 0; a < AGENTS; a++) begin
        // Grant wait of a transaction's first operation, sweeps aside
        if (first_op[a] && mq_valid[a] && !mq_ready[a] && !sweeping) begin
          wait_count[a] <= wait_count[a] + 1;
          if (wait_count[a] == wait_limit[a] && !(a == ECC && sweep_transaction)) begin
            $error("agent %0d still waits for the grant after %0d cycles", a, wait_limit[a] + 1);
            errors++;
          end
        end

        case (state[a])
          AG_IDLE: begin
            if (delay[a] > 0) begin
              delay[a] <= delay[a] - 1;
            end else if (a == ECC && sweep_request && !sweeping) begin
              sweep_transaction <= 1'b1;
              sweeping          <= 1'b1;
              ops_left[a]       <= SWEEP_OPS;
              mq_valid[a]       <= 1'b1;
              mq_last[a]        <= 1'b0;
              first_op[a]       <= 1'b1;
              wait_count[a]     <= 0;
              state[a]          <= AG_OFFER;
            end else if (flood[a] || pick(1, 100) <= request_percent[a]) begin
              automatic int length = pick(length_min[a], length_max[a]);
              ops_left[a]   <= length;
              mq_valid[a]   <= 1'b1;
              mq_last[a]    <= (length == 1);
              first_op[a]   <= 1'b1;
              wait_count[a] <= 0;
              state[a]      <= AG_OFFER;
            end
          end

          AG_OFFER: begin
            if (mq_ready[a]) begin
              if (first_op[a]) begin
                if (!(a == ECC && sweep_transaction)) begin
                  if (wait_count[a] > max_wait[a]) max_wait[a] = wait_count[a];
                  if (wait_count[a] > wait_limit[a]) begin
                    $error("agent %0d waited %0d cycles for the grant, limit %0d", a,
                           wait_count[a], wait_limit[a]);
                    errors++;
                  end
                end
                grants[a]++;
              end
              first_op[a] <= 1'b0;
              if (ops_left[a] == 1) begin
                mq_valid[a] <= 1'b0;
                mq_last[a]  <= 1'b0;
                state[a]    <= AG_IDLE;
                delay[a]    <= pick(0, restart_max[a]);
                if (a == ECC && sweep_transaction) begin
                  sweep_transaction <= 1'b0;
                  sweep_tail        <= SWEEP_TAIL;
                end
              end else begin
                automatic int step = (a == ECC && sweep_transaction) ? 1 : pick(1, step_max[a]);
                ops_left[a] <= ops_left[a] - 1;
                mq_last[a]  <= (ops_left[a] == 2);
                if (step == 1) begin
                  mq_valid[a] <= 1'b1;
                end else begin
                  mq_valid[a] <= 1'b0;
                  delay[a]    <= step - 2;
                  state[a]    <= AG_STEP;
                end
              end
            end
          end

          AG_STEP: begin
            if (delay[a] == 0) begin
              mq_valid[a] <= 1'b1;
              state[a]    <= AG_OFFER;
            end else begin
              delay[a] <= delay[a] - 1;
            end
          end

          default: state[a] <= AG_IDLE;
        endcase
      end
    end
  end

  // Search stream and result credit
  int search_clock;
  always @(posedge clk) begin
    search_clock <= search_clock + 1;
    credit_ok    <= pick(1, 100) <= credit_percent;
    case (search_mode)
      SEARCH_FULL: s_search_valid <= 1'b1;
      SEARCH_OFF: s_search_valid <= 1'b0;
      // Bursts with single free cycles, the pattern that lets another agent
      // in between two wtn_ecc transactions unless the hold keeps its turn
      SEARCH_GAPS: s_search_valid <= (search_clock % 17) != 9 && (search_clock % 23) != 4;
      default: s_search_valid <= pick(1, 100) <= search_percent;
    endcase
  end

  // Scoreboard: one grant at a time, held to the last operation, and at
  // least 15 of every 16 cycles to a waiting search
  bit locked;
  int locked_agent;
  bit [PERIOD-1:0] recent_maint;
  bit [PERIOD-1:0] recent_waiting;
  logic search_waiting;
  int ecc_since;
  int window_slots;

  assign search_waiting = s_search_valid && init_done && !sweeping && credit_ok;
  assign window_slots   = $countones({recent_maint[PERIOD-2:0], issue_maint});

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_since      <= ECC_HOLD + 1;
      locked         <= 1'b0;
      locked_agent   <= 0;
      recent_maint   <= '0;
      recent_waiting <= '0;
      if (s_search_ready || mq_ready != '0) begin
        $error("ready in reset");
        errors++;
      end
    end else begin
      recent_maint   <= {recent_maint[PERIOD-2:0], issue_maint};
      recent_waiting <= {recent_waiting[PERIOD-2:0], search_waiting};

      if (!$onehot0(mq_ready) || (mq_ready & ~mq_valid) != '0) begin
        $error("bad grant: ready %b valid %b", mq_ready, mq_valid);
        errors++;
      end
      if (issue_maint && issue_search) begin
        $error("search and maintenance in one cycle");
        errors++;
      end
      if (issue_maint && locked && int'(issue_agent) != locked_agent) begin
        $error("agent %0d issued inside agent %0d's transaction", issue_agent, locked_agent);
        errors++;
      end
      if (issue_maint) begin
        locked       <= !mq_last[issue_agent];
        locked_agent <= int'(issue_agent);
      end
      if (issue_maint && int'(issue_agent) == ECC && mq_last[ECC]) begin
        ecc_since <= 1;
      end else if (ecc_since <= ECC_HOLD) begin
        ecc_since <= ecc_since + 1;
      end

      // Budget over every 16-cycle window in which a search waited throughout
      if (search_waiting && (&recent_waiting[PERIOD-2:0]) && window_slots > 1) begin
        $error("two maintenance slots within 16 cycles of waiting searches");
        errors++;
      end
      if (search_waiting) begin
        waiting_cycles <= waiting_cycles + 1;
        if (issue_search) accepted <= accepted + 1;
        if (!issue_search && !issue_maint) begin
          $error("waiting search refused with no maintenance slot");
          errors++;
        end
      end

      // A lone requester with no search waiting is issued at once, except
      // in the hold that keeps wtn_ecc's turn after each of its transactions
      if (!search_waiting && !locked && mq_valid != '0 && !issue_maint &&
          (mq_valid[ECC] || ecc_since > ECC_HOLD)) begin
        $error("lone requester %b not issued", mq_valid);
        errors++;
      end
    end
  end

  task automatic agents_off();
    for (int a = 0; a < AGENTS; a++) begin
      request_percent[a] = 0;
      flood[a] = 1'b0;
    end
    sweep_request = 1'b0;
  endtask

  task automatic agents_longest(input int step);
    for (int a = 0; a < AGENTS; a++) begin
      length_min[a] = longest[a];
      length_max[a] = longest[a];
      step_max[a] = step;
      restart_max[a] = 0;
      flood[a] = 1'b1;
    end
  endtask

  task automatic agents_random();
    for (int a = 0; a < AGENTS; a++) begin
      length_min[a] = 1;
      length_max[a] = longest[a];
      step_max[a] = pick(1, PERIOD);
      restart_max[a] = pick(0, 40);
      request_percent[a] = pick(0, 30);
      flood[a] = pick(0, 3) == 0;
    end
    // Repairs are two operations with the response wait between them
    length_min[ECC]  = pick(1, 2);
    restart_max[ECC] = pick(0, 5);
  endtask

  task automatic clear_results();
    for (int a = 0; a < AGENTS; a++) begin
      max_wait[a] = 0;
      grants[a]   = 0;
    end
    waiting_cycles = 0;
    accepted = 0;
  endtask

  task automatic report(input string phase);
    $display("%s: waits ecc %0d/%0d csr %0d/%0d ins %0d/%0d del %0d/%0d, grants %0d %0d %0d %0d",
             phase, max_wait[0], wait_limit[0], max_wait[1], wait_limit[1], max_wait[2],
             wait_limit[2], max_wait[3], wait_limit[3], grants[0], grants[1], grants[2], grants[3]);
    if (waiting_cycles > 0) begin
      $display("%s: %0d of %0d waiting cycles accepted a search (%0.4f)", phase, accepted,
               waiting_cycles, real'(accepted) / real'(waiting_cycles));
      if (accepted * period_long < waiting_cycles * (period_long - 1) - period_long) begin
        $error("%s: fewer than 15 of 16 waiting cycles accepted", phase);
        errors++;
      end
    end
  endtask

  task automatic run_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Let every agent finish its transaction, searches held off
  task automatic drain();
    agents_off();
    search_mode = SEARCH_OFF;
    repeat (2000) begin
      @(posedge clk);
      if (mq_valid == '0 && !locked && !sweeping) break;
    end
    run_cycles(40);
  endtask

  initial begin
    int sum;

    longest[ECC] = LONGEST_ECC;
    longest[CSR] = LONGEST_CSR;
    longest[INS] = LONGEST_INS;
    longest[DEL] = LONGEST_DEL;
    turn_slots[ECC] = ECC_TURN * LONGEST_ECC;
    turn_slots[CSR] = LONGEST_CSR;
    turn_slots[INS] = LONGEST_INS;
    turn_slots[DEL] = LONGEST_DEL;
    sum = 0;
    for (int a = 0; a < AGENTS; a++) sum += turn_slots[a];
    for (int a = 0; a < AGENTS; a++) wait_limit[a] = PERIOD * (sum - turn_slots[a]) + PERIOD - 1;
    $display("wait limits: ecc %0d csr %0d ins %0d del %0d", wait_limit[0], wait_limit[1],
             wait_limit[2], wait_limit[3]);

    for (int a = 0; a < AGENTS; a++) begin
      length_min[a] = 1;
      length_max[a] = 1;
      step_max[a] = 1;
      restart_max[a] = 0;
    end
    agents_off();
    search_mode = SEARCH_OFF;
    search_percent = 0;
    credit_percent = 100;
    init_done = 1'b0;
    clear_results();

    // Reset, then a sweep before init_done with the others queued behind it
    rst_n = 1'b0;
    run_cycles(5);
    rst_n = 1'b1;
    sweep_request = 1'b1;
    run_cycles(3);
    sweep_request = 1'b0;
    for (int a = INS; a < AGENTS; a++) request_percent[a] = 100;
    run_cycles(200);
    init_done = 1'b1;
    drain();
    report("sweep");

    // Every agent at its longest transactions and slowest steps under
    // saturating search load. Each agent must then wait almost exactly the
    // other agents' turns, which shows the turn lengths are as stated.
    clear_results();
    agents_longest(PERIOD);
    search_mode = SEARCH_FULL;
    run_cycles(12 * wait_limit[CSR]);
    report("longest");
    for (int a = 0; a < AGENTS; a++) begin
      if (max_wait[a] < wait_limit[a] - 2 * PERIOD) begin
        $error("agent %0d waited at most %0d cycles, expected nearly %0d", a, max_wait[a],
               wait_limit[a]);
        errors++;
      end
    end
    drain();

    // The same with searches that leave single free cycles
    clear_results();
    agents_longest(PERIOD);
    search_mode = SEARCH_GAPS;
    run_cycles(8 * wait_limit[CSR]);
    report("gaps");
    drain();

    // Repair flood: wtn_ecc always has a repair, the others random
    clear_results();
    for (int round = 0; round < 20; round++) begin
      agents_random();
      flood[ECC] = 1'b1;
      length_min[ECC] = 2;
      step_max[ECC] = 8;
      restart_max[ECC] = 1;
      search_mode = (round % 3 == 0) ? SEARCH_FULL : SEARCH_RANDOM;
      search_percent = pick(50, 100);
      run_cycles(6000);
    end
    report("flood");
    drain();

    // Random agents, search loads, credit and sweeps, with resets in between
    clear_results();
    for (int round = 0; round < 120; round++) begin
      agents_random();
      search_mode = pick(0, 3);
      search_percent = pick(0, 100);
      credit_percent = (pick(0, 3) == 0) ? pick(20, 100) : 100;
      sweep_request = pick(0, 15) == 0;
      run_cycles(pick(200, 4000));
      sweep_request = 1'b0;
      if (pick(0, 9) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        run_cycles(pick(1, 4));
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    credit_percent = 100;
    report("random");
    drain();

    // A lone requester gets back-to-back slots without searches
    clear_results();
    agents_off();
    length_min[INS] = LONGEST_INS;
    length_max[INS] = LONGEST_INS;
    step_max[INS] = 1;
    restart_max[INS] = 0;
    flood[INS] = 1'b1;
    search_mode = SEARCH_OFF;
    run_cycles(500);
    report("alone");
    if (grants[INS] < 500 / (LONGEST_INS + 2) - 1) begin
      $error("a lone requester got %0d transactions in 500 cycles", grants[INS]);
      errors++;
    end
    drain();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

bind wtn_sched wtn_sched_chk #(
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
) u_sched_chk (.*);
