// wtn_ovf checker: overflow updates and the live count
module wtn_ovf_chk #(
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
    input logic clk,
    input logic rst_n,
    input logic s3_valid,
    input logic s3_search,
    input logic [4:0] s3_op,
    input logic s3_family,
    input logic [VRF_BITS-1:0] s3_vrf,
    input logic [7:0] s3_len,
    input logic [V6_BITS-1:0] s3_addr,
    input logic [NH_BITS-1:0] s3_nh,
    input logic s3_evalid,
    input logic [OVF_DEPTH-1:0] entry_valid,
    input logic [OVF_DEPTH-1:0] entry_family,
    input logic [OVF_DEPTH*VRF_BITS-1:0] entry_vrf,
    input logic [OVF_DEPTH*8-1:0] entry_len,
    input logic [OVF_DEPTH*V6_BITS-1:0] entry_prefix,
    input logic [OVF_DEPTH*NH_BITS-1:0] entry_nh,
    input logic [$clog2(OVF_DEPTH+1)-1:0] count
);

  `include "wtn_defs.vh"

  wire maintenance = s3_valid && !s3_search;
  wire update_op = maintenance && s3_op == MOP_OVF_UPDATE;
  wire flush_op = maintenance && s3_op == MOP_OVF_FLUSH;

  function automatic logic [ADDR_BITS-1:0] mask_of(int bits);
    logic [ADDR_BITS-1:0] ones;
    ones = '1;
    if (bits >= ADDR_BITS) return ones;
    return ~(ones >> bits);
  endfunction

  // Key of the last update, held for the check one cycle after it lands
  logic update_last;
  logic removal_last;
  logic sampled;
  logic key_family;
  logic [VRF_BITS-1:0] key_vrf;
  logic [LEN_BITS-1:0] key_len;
  logic [ADDR_BITS-1:0] key_prefix;
  logic [NH_BITS-1:0] key_nh;
  logic key_evalid;

  always_ff @(posedge clk) begin
    sampled <= rst_n;
    update_last <= rst_n && update_op;
    removal_last <= rst_n && ((update_op && !s3_evalid) || flush_op);
    key_family <= s3_family;
    key_vrf <= s3_vrf;
    key_len <= s3_len;
    key_prefix <= s3_addr & mask_of(int'(s3_len));
    key_nh <= s3_nh;
    key_evalid <= s3_evalid;
  end

  // Entries that still match the key of the last update exactly, and those
  // of them with a next hop other than the update's
  logic [OVF_DEPTH-1:0] still_exact;
  logic [OVF_DEPTH-1:0] old_nh;

  always_comb begin
    for (int e = 0; e < OVF_DEPTH; e++) begin
      still_exact[e] = entry_valid[e] && entry_family[e] == key_family &&
          entry_vrf[e*VRF_BITS+:VRF_BITS] == key_vrf && entry_len[e*8+:8] == key_len &&
          (entry_prefix[e*ADDR_BITS+:ADDR_BITS] & mask_of(int'(key_len))) == key_prefix;
      old_nh[e] = still_exact[e] && entry_nh[e*NH_BITS+:NH_BITS] != key_nh;
    end
  end

  // An update reaches every exact match in its one slot
  update_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_last && !key_evalid |-> still_exact == '0)
  else $error("entries still match an emptying update: %b", still_exact);

  update_rewrites :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_last && key_evalid |-> old_nh == '0)
  else $error("entries keep their next hop after an update: %b", old_nh);

  // Live count: the valid entries, except in the cycle after an update or
  // flush empties some, which the count drops one cycle late
  live_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sampled && !removal_last |-> int'(count) == $countones(entry_valid));

  // A route held twice, emptied by one update
  logic [OVF_DEPTH-1:0] valid_last;

  always_ff @(posedge clk) valid_last <= entry_valid;

  update_empties_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      update_last && !key_evalid && $countones(valid_last & ~entry_valid) >= 2);

endmodule
