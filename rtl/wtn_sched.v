// Slot scheduler, cycle 0
//
// Each cycle we issue one slot, either the waiting search or one operation of
// the granted maintenance agent. Maintenance takes an idle cycle whenever it
// can, but while a search is waiting it may only force its way in once at
// least 15 cycles have passed since the previous maintenance slot. The grant
// stays with one agent from its first operation until one marked last issues,
// and the agents take turns in agent order, wtn_ecc for up to ECC_TURN
// transactions and every other agent for one.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_sched #(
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
    init_done,
    sweeping,
    credit_ok,
    s_search_valid,
    s_search_ready,
    mq_valid,
    mq_last,
    mq_ready,
    issue_search,
    issue_maint,
    issue_agent
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_AGENTS = 1 << AGENT_BITS;

  input wire clk;
  input wire rst_n;

  input wire init_done;
  input wire sweeping;
  input wire credit_ok;

  input wire s_search_valid;
  output wire s_search_ready;

  input wire [NUM_AGENTS-1:0] mq_valid;
  input wire [NUM_AGENTS-1:0] mq_last;
  output wire [NUM_AGENTS-1:0] mq_ready;

  output wire issue_search;
  output wire issue_maint;
  output wire [AGENT_BITS-1:0] issue_agent;

  localparam GAP_BITS = $clog2(MAINT_PERIOD);
  localparam [GAP_BITS-1:0] GAP_FULL = {GAP_BITS{1'b1}};

  // Turn lengths. wtn_ecc's turn covers every row its repair queues can hold
  // twice over, so scrub reads taken between repairs do not split it.
  localparam ECC_TURN = 2 * (NUM_BANKS + 1) * REPAIR_DEPTH;
  localparam COUNT_BITS = $clog2(ECC_TURN + 1);
  localparam [COUNT_BITS-1:0] COUNT_FULL = ECC_TURN[COUNT_BITS-1:0];
  localparam [COUNT_BITS-1:0] COUNT_ONE = {{(COUNT_BITS - 1) {1'b0}}, 1'b1};

  // wtn_ecc needs up to WAYS + 1 cycles to offer its next repair, so we keep
  // its turn that long after each of its transactions ends.
  localparam ECC_HOLD = 8;
  localparam HOLD_BITS = $clog2(ECC_HOLD + 1);
  localparam [HOLD_BITS-1:0] HOLD_FULL = ECC_HOLD[HOLD_BITS-1:0];

  reg                      grant_active_reg;
  reg     [AGENT_BITS-1:0] grant_agent_reg;
  reg     [  GAP_BITS-1:0] gap_reg;
  reg     [AGENT_BITS-1:0] turn_reg;
  reg     [COUNT_BITS-1:0] ecc_count_reg;
  reg     [ HOLD_BITS-1:0] hold_reg;

  reg     [AGENT_BITS-1:0] first_agent;
  reg     [AGENT_BITS-1:0] look_agent;
  reg                      any_valid;
  integer                  a;

  wire                     ecc_turn;
  wire                     ecc_spent;
  wire                     ecc_held;
  wire    [AGENT_BITS-1:0] look_start;
  wire    [AGENT_BITS-1:0] sel_agent;
  wire                     maint_pending;
  wire                     search_ok;
  wire                     search_waiting;
  wire                     maint_forced;
  wire                     maint_take;
  wire                     grant_start;

  // Turn state
  assign ecc_turn = turn_reg == AGENT_ECC;
  assign ecc_spent = ecc_turn && (ecc_count_reg == COUNT_FULL);
  assign ecc_held = ecc_turn && !ecc_spent && (hold_reg != {HOLD_BITS{1'b0}}) &&
      !mq_valid[AGENT_ECC];
  assign look_start = ecc_spent ? AGENT_CSR : turn_reg;

  // First requesting agent from the turn on
  always @(*) begin
    first_agent = {AGENT_BITS{1'b0}};
    look_agent  = {AGENT_BITS{1'b0}};
    any_valid   = 1'b0;
    for (a = NUM_AGENTS - 1; a >= 0; a = a - 1) begin
      look_agent = look_start + a[AGENT_BITS-1:0];
      if (mq_valid[look_agent]) begin
        first_agent = look_agent;
        any_valid   = 1'b1;
      end
    end
  end

  assign sel_agent      = grant_active_reg ? grant_agent_reg : first_agent;
  assign maint_pending  = grant_active_reg ? mq_valid[grant_agent_reg] : any_valid && !ecc_held;

  // Slot choice
  assign search_ok      = rst_n && init_done && !sweeping && credit_ok;
  assign search_waiting = s_search_valid && search_ok;
  assign maint_forced   = gap_reg == GAP_FULL;
  assign maint_take     = rst_n && maint_pending && (!search_waiting || maint_forced);
  assign grant_start    = maint_take && !grant_active_reg;

  assign s_search_ready = search_ok && !maint_take;
  assign issue_search   = s_search_valid && s_search_ready;
  assign issue_maint    = maint_take;
  assign issue_agent    = sel_agent;

  genvar g;
  generate
    for (g = 0; g < NUM_AGENTS; g = g + 1) begin : g_ready
      assign mq_ready[g] = maint_take && (sel_agent == g);
    end
  endgenerate

  // Grant and maintenance gap
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_active_reg <= 1'b0;
      grant_agent_reg  <= {AGENT_BITS{1'b0}};
      gap_reg          <= GAP_FULL;
    end else begin
      if (maint_take) begin
        grant_active_reg <= !mq_last[sel_agent];
        grant_agent_reg  <= sel_agent;
        gap_reg          <= {GAP_BITS{1'b0}};
      end else if (gap_reg != GAP_FULL) begin
        gap_reg <= gap_reg + 1'b1;
      end
    end
  end

  // Turns
  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg      <= AGENT_ECC;
      ecc_count_reg <= {COUNT_BITS{1'b0}};
    end else if (grant_start) begin
      if (sel_agent == AGENT_ECC) begin
        turn_reg <= AGENT_ECC;
        if (ecc_turn && !ecc_spent) begin
          ecc_count_reg <= ecc_count_reg + 1'b1;
        end else begin
          ecc_count_reg <= COUNT_ONE;
        end
      end else begin
        turn_reg      <= sel_agent + 1'b1;
        ecc_count_reg <= {COUNT_BITS{1'b0}};
      end
    end
  end

  // Hold after a wtn_ecc transaction
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= {HOLD_BITS{1'b0}};
    end else if (maint_take && (sel_agent == AGENT_ECC) && mq_last[AGENT_ECC]) begin
      hold_reg <= HOLD_FULL;
    end else if (hold_reg != {HOLD_BITS{1'b0}}) begin
      hold_reg <= hold_reg - 1'b1;
    end
  end

endmodule
