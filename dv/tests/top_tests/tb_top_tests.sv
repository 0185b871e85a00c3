// One harness for every full-size top-level test, so they share one build;
// a plusarg naming the test starts it
module tb_top_tests;

  wtn_tb_top h ();

  top_lookup u_lookup ();
  top_churn u_churn ();
  top_corner u_corner ();
  top_ecc u_ecc ();
  top_mgmt u_mgmt ();
  top_reset u_reset ();
  top_fill u_fill ();
  top_walk u_walk ();

endmodule
