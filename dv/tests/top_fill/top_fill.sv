// Dense fill of one class per entry width
module top_fill;
endmodule
