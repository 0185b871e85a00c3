// Directed displacement-walk cases
module top_walk;
endmodule
