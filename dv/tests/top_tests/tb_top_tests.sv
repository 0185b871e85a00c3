// One harness for every top-level test, so they share one build per
// configuration; a plusarg naming the test starts it
module tb_top_tests;

  wtn_tb_top #(
      .NUM_BANKS   (wtn_tb_pkg::NUM_BANKS),
      .SET_BITS    (wtn_tb_pkg::SET_BITS),
      .WAYS        (wtn_tb_pkg::WAYS),
      .V4_BITS     (wtn_tb_pkg::V4_BITS),
      .V6_BITS     (wtn_tb_pkg::V6_BITS),
      .VRF_BITS    (wtn_tb_pkg::VRF_BITS),
      .NH_BITS     (wtn_tb_pkg::NH_BITS),
      .OVF_DEPTH   (wtn_tb_pkg::OVF_DEPTH),
      .REPAIR_DEPTH(wtn_tb_pkg::REPAIR_DEPTH),
      .ACL_ID_BITS(wtn_tb_pkg::ACL_ID_BITS),
      .RANGE_CHECKERS(wtn_tb_pkg::RANGE_CHECKERS),
      .ACL_OVF_DEPTH(wtn_tb_pkg::ACL_OVF_DEPTH)
  ) h ();

  top_lookup u_lookup ();
  top_churn u_churn ();
  top_corner u_corner ();
  top_ecc u_ecc ();
  top_mgmt u_mgmt ();
  top_reset u_reset ();
  top_fill u_fill ();
  top_flood u_flood ();
  top_cover u_cover ();
  top_hard u_hard ();
  top_stuck u_stuck ();
  top_acl u_acl ();
  top_acl_path u_acl_path ();
  top_copies u_copies ();
  top_checkers u_checkers ();

endmodule
