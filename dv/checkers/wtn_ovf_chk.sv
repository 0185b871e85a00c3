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
    // MOP_BITS, LEN_BITS and ADDR_BITS (V6_BITS), spelled out ahead of the includes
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

  // Key of the last update and the entries before it, held for the check one
  // cycle after it lands
  logic update_last;
  logic removal_last;
  logic sampled;
  logic key_family;
  logic [VRF_BITS-1:0] key_vrf;
  logic [LEN_BITS-1:0] key_len;
  logic [ADDR_BITS-1:0] key_prefix;
  logic [NH_BITS-1:0] key_nh;
  logic key_evalid;
  logic [OVF_DEPTH-1:0] valid_last;
  logic [OVF_DEPTH-1:0] family_last;
  logic [OVF_DEPTH*VRF_BITS-1:0] vrf_last;
  logic [OVF_DEPTH*LEN_BITS-1:0] len_last;
  logic [OVF_DEPTH*ADDR_BITS-1:0] prefix_last;
  logic [OVF_DEPTH*NH_BITS-1:0] nh_last;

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
    valid_last <= entry_valid;
    family_last <= entry_family;
    vrf_last <= entry_vrf;
    len_last <= entry_len;
    prefix_last <= entry_prefix;
    nh_last <= entry_nh;
  end

  // Entries against the key of the last update, before and after it
  logic [OVF_DEPTH-1:0] was_exact;
  logic [OVF_DEPTH-1:0] changed;
  logic [OVF_DEPTH-1:0] still_exact;
  logic [OVF_DEPTH-1:0] old_nh;
  int live_entries;
  int emptied_entries;

  always_comb begin
    live_entries = 0;
    emptied_entries = 0;
    for (int e = 0; e < OVF_DEPTH; e++) begin
      was_exact[e] = valid_last[e] && family_last[e] == key_family &&
          vrf_last[e*VRF_BITS+:VRF_BITS] == key_vrf && len_last[e*LEN_BITS+:LEN_BITS] == key_len &&
          (prefix_last[e*ADDR_BITS+:ADDR_BITS] & mask_of(int'(key_len))) == key_prefix;
      changed[e] = entry_valid[e] != valid_last[e] || entry_family[e] != family_last[e] ||
          entry_vrf[e*VRF_BITS+:VRF_BITS] != vrf_last[e*VRF_BITS+:VRF_BITS] ||
          entry_len[e*LEN_BITS+:LEN_BITS] != len_last[e*LEN_BITS+:LEN_BITS] ||
          entry_prefix[e*ADDR_BITS+:ADDR_BITS] != prefix_last[e*ADDR_BITS+:ADDR_BITS] ||
          entry_nh[e*NH_BITS+:NH_BITS] != nh_last[e*NH_BITS+:NH_BITS];
      still_exact[e] = entry_valid[e] && entry_family[e] == key_family &&
          entry_vrf[e*VRF_BITS+:VRF_BITS] == key_vrf &&
          entry_len[e*LEN_BITS+:LEN_BITS] == key_len &&
          (entry_prefix[e*ADDR_BITS+:ADDR_BITS] & mask_of(int'(key_len))) == key_prefix;
      old_nh[e] = still_exact[e] && entry_nh[e*NH_BITS+:NH_BITS] != key_nh;
      live_entries += int'(entry_valid[e]);
      emptied_entries += int'(valid_last[e] && !entry_valid[e]);
    end
  end

  // An update reaches every exact match in its one slot and no other entry
  update_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_last && !key_evalid |-> still_exact == '0)
  else $error("entries still match an emptying update: %b", still_exact);

  update_rewrites :
  assert property (@(posedge clk) disable iff (!rst_n) update_last && key_evalid |-> old_nh == '0)
  else $error("entries keep their next hop after an update: %b", old_nh);

  update_untouched :
  assert property (@(posedge clk) disable iff (!rst_n) update_last |-> (changed & ~was_exact) == '0)
  else $error("entries changed by an update they do not match exactly: %b", changed & ~was_exact);

  // Live count: the valid entries, except in the cycle after an update or
  // flush empties some, which the count drops one cycle late
  live_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sampled && !removal_last |-> int'(count) == live_entries);

  // A route held twice, emptied by one update
  update_empties_two :
  cover property (@(posedge clk) disable iff (!rst_n)
      update_last && !key_evalid && emptied_entries >= 2);

endmodule
