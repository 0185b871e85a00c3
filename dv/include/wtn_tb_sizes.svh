// Full and reduced sizes of the unit testbenches, the reduced one with WTN_REDUCED

`ifdef WTN_REDUCED
  localparam NUM_BANKS = 2;
  localparam SET_BITS = 3;
  localparam WAYS = 2;
  localparam V4_BITS = 8;
  localparam V6_BITS = 8;
  localparam VRF_BITS = 2;
  localparam NH_BITS = 4;
  localparam OVF_DEPTH = 4;
  localparam REPAIR_DEPTH = 2;
  localparam ACL_ID_BITS = 2;
  localparam RANGE_CHECKERS = 2;
  localparam ACL_OVF_DEPTH = 4;
`else
  localparam NUM_BANKS = 16;
  localparam SET_BITS = 12;
  localparam WAYS = 4;
  localparam V4_BITS = 32;
  localparam V6_BITS = 128;
  localparam VRF_BITS = 10;
  localparam NH_BITS = 20;
  localparam OVF_DEPTH = 128;
  localparam REPAIR_DEPTH = 4;
  localparam ACL_ID_BITS = 8;
  localparam RANGE_CHECKERS = 16;
  localparam ACL_OVF_DEPTH = 32;
`endif
