// Witney-LPM widths of ACL classification that depend on the ACL parameters
//
// Included after wtn_defs.vh by the modules that declare ACL_ID_BITS,
// RANGE_CHECKERS and ACL_OVF_DEPTH after the common parameters.

localparam ACL_MAT_BITS     = ACLM_TABLE_LSB + ACL_ID_BITS;
localparam ACL_KEY_BITS     = ACLK_TABLE_LSB + ACL_ID_BITS;
localparam CHECKER_BITS     = (RANGE_CHECKERS > 1) ? $clog2(RANGE_CHECKERS) : 1;
localparam ACL_OVF_IDX_BITS = (ACL_OVF_DEPTH > 1) ? $clog2(ACL_OVF_DEPTH) : 1;
localparam ACL_OVF_CNT_BITS = $clog2(ACL_OVF_DEPTH + 1);
