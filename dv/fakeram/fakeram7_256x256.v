// Behavioural model of the ASAP7 fakeram7_256x256 macro

module fakeram7_256x256 (
    output reg [255:0] rd_out,
    input      [  7:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg     [255:0] mem   [0:255];

  // Random contents at time zero
  reg     [255:0] fill;
  integer         word;
  integer         chunk;
  initial begin
    for (word = 0; word < 256; word = word + 1) begin
      for (chunk = 0; chunk < 8; chunk = chunk + 1) begin
        fill[chunk*32+:32] = $random;
      end
      mem[word] = fill;
    end
  end

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
