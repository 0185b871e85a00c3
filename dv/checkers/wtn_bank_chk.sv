// Bank checker: access control known, read rows returned two cycles later
module wtn_bank_chk #(
    parameter NUM_BANKS    = 16,
    parameter SET_BITS     = 12,
    parameter WAYS         = 4,
    parameter V4_BITS      = 32,
    parameter V6_BITS      = 128,
    parameter VRF_BITS     = 10,
    parameter NH_BITS      = 20,
    parameter OVF_DEPTH    = 128,
    parameter REPAIR_DEPTH = 4,
    parameter ACL_ID_BITS = 8,
    parameter RANGE_CHECKERS = 16,
    parameter ACL_OVF_DEPTH = 32
) (
    clk,
    rst_n,
    en,
    we,
    set,
    wdata,
    rd_valid,
    rd_set
);

  `include "wtn_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic en;
  input logic we;
  input logic [SET_BITS-1:0] set;
  input logic [ROW_BITS-1:0] wdata;
  input logic rd_valid;
  input logic [SET_BITS-1:0] rd_set;

  // Access control
  a_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en));

  a_we_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(we));

  a_we_with_en :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> en);

  a_set_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(set));

  a_wdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) en && we |-> !$isunknown(wdata));

  // Read return
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      en && !we |-> ##2 rd_valid && rd_set == $past(
      set, 2
  ));

  a_no_stray_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> $past(en && !we, 2));

  c_write_after_read :
  cover property (@(posedge clk) disable iff (!rst_n) en && !we ##1 en && we && set == $past(set));

  c_back_to_back_reads :
  cover property (@(posedge clk) disable iff (!rst_n) en && !we ##1 en && !we);

endmodule
