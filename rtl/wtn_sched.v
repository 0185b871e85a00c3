// Slot scheduler, cycle 0
//
// Each cycle we issue one slot, either the waiting search or one operation of
// the granted maintenance agent. Maintenance takes an idle cycle whenever it
// can, but while a search is waiting it may only force its way in once at
// least 15 cycles have passed since the previous maintenance slot. The grant
// stays with one agent from its first operation until one marked last issues.

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_sched #(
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

  reg                      grant_active_reg;
  reg     [AGENT_BITS-1:0] grant_agent_reg;
  reg     [  GAP_BITS-1:0] gap_reg;

  reg     [AGENT_BITS-1:0] first_agent;
  reg                      any_valid;
  integer                  a;

  wire    [AGENT_BITS-1:0] sel_agent;
  wire                     maint_pending;
  wire                     search_ok;
  wire                     search_waiting;
  wire                     maint_forced;
  wire                     maint_take;

  // Highest waiting agent
  always @(*) begin
    first_agent = {AGENT_BITS{1'b0}};
    any_valid   = 1'b0;
    for (a = NUM_AGENTS - 1; a >= 0; a = a - 1) begin
      if (mq_valid[a]) begin
        first_agent = a[AGENT_BITS-1:0];
        any_valid   = 1'b1;
      end
    end
  end

  assign sel_agent      = grant_active_reg ? grant_agent_reg : first_agent;
  assign maint_pending  = grant_active_reg ? mq_valid[grant_agent_reg] : any_valid;

  // Slot choice
  assign search_ok      = rst_n && init_done && !sweeping && credit_ok;
  assign search_waiting = s_search_valid && search_ok;
  assign maint_forced   = gap_reg == GAP_FULL;
  assign maint_take     = rst_n && maint_pending && (!search_waiting || maint_forced);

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

endmodule
