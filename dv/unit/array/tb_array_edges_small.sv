// Array combiner limits at the small build's two elements
module tb_array_edges_small;
  tb_array_edges #(.P(2)) u_tb ();
endmodule
