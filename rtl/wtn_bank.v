// One bank of slots: RAM access in cycle 3, read row registered in cycle 4

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_bank #(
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
    en,
    we,
    set,
    wdata,
    rd_valid,
    rd_set,
    rd_row
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input en;
  input we;
  input [SET_BITS-1:0] set;
  input [ROW_BITS-1:0] wdata;
  output reg rd_valid;
  output reg [SET_BITS-1:0] rd_set;
  output reg [ROW_BITS-1:0] rd_row;

  wire [ROW_BITS-1:0] ram_rdata;

  wtn_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (set),
      .wdata(wdata),
      .rdata(ram_rdata)
  );

  // Cycle 4
  reg                s4_read;
  reg [SET_BITS-1:0] s4_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_read <= 1'b0;
    end else begin
      s4_read <= en && !we;
    end
  end

  always @(posedge clk) begin
    s4_set <= set;
  end

  // Cycle 5
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= s4_read;
    end
  end

  always @(posedge clk) begin
    if (s4_read) begin
      rd_set <= s4_set;
      rd_row <= ram_rdata;
    end
  end

endmodule
