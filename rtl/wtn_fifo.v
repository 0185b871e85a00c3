// Flop FIFO with valid/ready on both sides
module wtn_fifo #(
    parameter NUM_BANKS      = 16,
    parameter SET_BITS       = 12,
    parameter WAYS           = 4,
    parameter V4_BITS        = 32,
    parameter V6_BITS        = 128,
    parameter VRF_BITS       = 10,
    parameter NH_BITS        = 20,
    parameter OVF_DEPTH      = 128,
    // Taken with the common set to keep instances uniform
    /* verilator lint_off UNUSEDPARAM */
    parameter REPAIR_DEPTH   = 4,
    parameter ACL_ID_BITS    = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH  = 32,
    /* verilator lint_on UNUSEDPARAM */
    parameter WIDTH          = 8,
    parameter DEPTH          = 4
) (
    clk,
    rst_n,
    s_valid,
    s_ready,
    s_data,
    m_valid,
    m_ready,
    m_data,
    count
);
  // Each unit uses a subset of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [PTR_BITS-1:0] LAST_PTR = LAST_ENTRY[PTR_BITS-1:0];
  localparam [COUNT_BITS-1:0] FULL_COUNT = DEPTH[COUNT_BITS-1:0];

  input clk;
  input rst_n;
  input s_valid;
  output s_ready;
  input [WIDTH-1:0] s_data;
  output m_valid;
  input m_ready;
  output [WIDTH-1:0] m_data;
  output [COUNT_BITS-1:0] count;

  reg  [DEPTH*WIDTH-1:0] entries_reg;
  reg  [   PTR_BITS-1:0] wr_ptr_reg;
  reg  [   PTR_BITS-1:0] rd_ptr_reg;
  reg  [ COUNT_BITS-1:0] count_reg;

  wire                   push = s_valid && s_ready;
  wire                   pop = m_valid && m_ready;

  assign s_ready = (count_reg != FULL_COUNT);
  assign m_valid = (count_reg != {COUNT_BITS{1'b0}});
  assign m_data  = entries_reg[rd_ptr_reg*WIDTH+:WIDTH];
  assign count   = count_reg;

  // Pointers and occupancy
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_BITS{1'b0}};
      rd_ptr_reg <= {PTR_BITS{1'b0}};
      count_reg  <= {COUNT_BITS{1'b0}};
    end else begin
      if (push) wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_BITS{1'b0}} : wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_BITS{1'b0}} : rd_ptr_reg + 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

  // Storage, one enable per entry
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [PTR_BITS-1:0] INDEX = entry;

      always @(posedge clk) begin
        if (push && wr_ptr_reg == INDEX) entries_reg[entry*WIDTH+:WIDTH] <= s_data;
      end
    end
  endgenerate

endmodule
