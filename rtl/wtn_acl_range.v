// One L4 port against every range checker of a pool

// Not every common parameter or shared constant is used here
/* verilator lint_off UNUSEDPARAM */
module wtn_acl_range #(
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
    port,
    range_cfg,
    hit
);

  `include "wtn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input [ACL_PORT_BITS-1:0] port;
  input [RANGE_CHECKERS*RANGE_REG_BITS-1:0] range_cfg;
  output [RANGE_CHECKERS-1:0] hit;

  // Inclusive bounds, so lo above hi hits nothing
  genvar index;
  generate
    for (index = 0; index < RANGE_CHECKERS; index = index + 1) begin : g_checker
      wire [ACL_PORT_BITS-1:0] range_lo;
      wire [ACL_PORT_BITS-1:0] range_hi;

      assign range_lo   = range_cfg[index*RANGE_REG_BITS+RANGE_LO_LSB+:ACL_PORT_BITS];
      assign range_hi   = range_cfg[index*RANGE_REG_BITS+RANGE_HI_LSB+:ACL_PORT_BITS];
      assign hit[index] = (port >= range_lo) && (port <= range_hi);
    end
  endgenerate

endmodule
