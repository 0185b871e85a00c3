// Single-port synchronous RAM wrapper

module wtn_ram_sp #(
    parameter DEPTH = 4096,
    parameter WIDTH = 288
) (
    input                      clk,
    input                      en,
    input                      we,
    input  [$clog2(DEPTH)-1:0] addr,
    input  [        WIDTH-1:0] wdata,
    output [        WIDTH-1:0] rdata
);

  localparam ADDR_BITS = $clog2(DEPTH);

`ifdef WTN_ASAP7_MACROS
  localparam MACRO_LIMIT = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH > MACRO_LIMIT);
`else
  localparam USE_MACROS = 0;
`endif

  // The array sits at module level so that the testbench backdoor reaches
  // it as u_ram.mem in every build. It shrinks to one unused word when the
  // macros take over.
  localparam FLOP_DEPTH = USE_MACROS ? 1 : DEPTH;

  /* verilator lint_off UNUSEDSIGNAL */
  reg [WIDTH-1:0] mem[0:FLOP_DEPTH-1];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (!USE_MACROS) begin : g_flops
      reg [WIDTH-1:0] rdata_reg;

`ifndef SYNTHESIS
      // Random contents at time zero, drawn in whole 32-bit words
      localparam FILL_WORDS = (WIDTH + 31) / 32;
      /* verilator lint_off UNUSEDSIGNAL */
      reg     [FILL_WORDS*32-1:0] fill;
      /* verilator lint_on UNUSEDSIGNAL */
      integer                     word;
      integer                     chunk;
      initial begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          for (chunk = 0; chunk < FILL_WORDS; chunk = chunk + 1) begin
            fill[chunk*32+:32] = $random;
          end
          mem[word] = fill[WIDTH-1:0];
        end
      end
`endif

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else if (WIDTH == 288) begin : g_bank_row
      localparam ROW_ADDR_BITS = 8;
      localparam GROUPS = (DEPTH + 255) / 256;
      localparam GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;

      wire    [ GROUPS*WIDTH-1:0] group_rdata;
      wire    [ROW_ADDR_BITS-1:0] row_addr;
      wire    [   GROUP_BITS-1:0] group;
      wire    [       GROUPS-1:0] group_enable;
      reg     [       GROUPS-1:0] group_select_reg;
      reg     [        WIDTH-1:0] group_out;
      integer                     select_index;

      if (ADDR_BITS > ROW_ADDR_BITS) begin : g_split
        assign row_addr = addr[ROW_ADDR_BITS-1:0];
        assign group = addr[ADDR_BITS-1:ROW_ADDR_BITS];
      end else begin : g_single
        assign row_addr = {{(ROW_ADDR_BITS - ADDR_BITS) {1'b0}}, addr};
        assign group = 1'b0;
      end

      // One-hot group select, so the output mux is a plain AND-OR
      always @(posedge clk) begin
        if (en && !we) begin
          group_select_reg <= group_enable;
        end
      end

      genvar g;
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        localparam [GROUP_BITS-1:0] GROUP_ID = g;
        assign group_enable[g] = (group == GROUP_ID);

        fakeram7_256x256 u_low (
            .clk    (clk),
            .ce_in  (en && group_enable[g]),
            .we_in  (we),
            .addr_in(row_addr),
            .wd_in  (wdata[255:0]),
            .rd_out (group_rdata[g*WIDTH+:256])
        );

        fakeram7_256x32 u_high (
            .clk    (clk),
            .ce_in  (en && group_enable[g]),
            .we_in  (we),
            .addr_in(row_addr),
            .wd_in  (wdata[287:256]),
            .rd_out (group_rdata[g*WIDTH+256+:32])
        );
      end

      always @(*) begin
        group_out = {WIDTH{1'b0}};
        for (select_index = 0; select_index < GROUPS; select_index = select_index + 1) begin
          group_out = group_out |
              ({WIDTH{group_select_reg[select_index]}} & group_rdata[select_index*WIDTH+:WIDTH]);
        end
      end

      assign rdata = group_out;
    end else if (WIDTH == 27) begin : g_default_entry
      localparam ROW_ADDR_BITS = 6;
      localparam GROUPS = (DEPTH + 63) / 64;
      localparam GROUP_BITS = (GROUPS > 1) ? $clog2(GROUPS) : 1;

      wire    [    GROUPS*28-1:0] group_rdata;
      wire    [ROW_ADDR_BITS-1:0] row_addr;
      wire    [   GROUP_BITS-1:0] group;
      wire    [       GROUPS-1:0] group_enable;
      reg     [       GROUPS-1:0] group_select_reg;
      reg     [             27:0] group_out;
      integer                     select_index;

      if (ADDR_BITS > ROW_ADDR_BITS) begin : g_split
        assign row_addr = addr[ROW_ADDR_BITS-1:0];
        assign group = addr[ADDR_BITS-1:ROW_ADDR_BITS];
      end else begin : g_single
        assign row_addr = {{(ROW_ADDR_BITS - ADDR_BITS) {1'b0}}, addr};
        assign group = 1'b0;
      end

      // One-hot group select, so the output mux is a plain AND-OR
      always @(posedge clk) begin
        if (en && !we) begin
          group_select_reg <= group_enable;
        end
      end

      // There is no 27-bit macro, so the top column of each 64x28 macro is
      // written with zero and never read.
      genvar g;
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        localparam [GROUP_BITS-1:0] GROUP_ID = g;
        assign group_enable[g] = (group == GROUP_ID);

        fakeram7_64x28 u_ram (
            .clk    (clk),
            .ce_in  (en && group_enable[g]),
            .we_in  (we),
            .addr_in(row_addr),
            .wd_in  ({1'b0, wdata}),
            .rd_out (group_rdata[g*28+:28])
        );
      end

      always @(*) begin
        group_out = 28'd0;
        for (select_index = 0; select_index < GROUPS; select_index = select_index + 1) begin
          group_out = group_out |
              ({28{group_select_reg[select_index]}} & group_rdata[select_index*28+:28]);
        end
      end

      assign rdata = group_out[26:0];

      /* verilator lint_off UNUSEDSIGNAL */
      // Spare macro column, always zero
      wire unused_column = group_out[27];
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_no_tiling
      // A missing module stands in for $error, which Verilog-2005 lacks
      wtn_ram_sp_no_fakeram7_tiling u_no_tiling ();
    end
  endgenerate

endmodule
