// The harness with the walk cases alone. The cases name the harness through
// tb_top_tests, so this build keeps that top-level name.
module tb_top_tests;

  wtn_tb_top h ();

  top_walk u_walk ();

endmodule
