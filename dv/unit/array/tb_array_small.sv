// Smoke test of grd_array at the small build's two elements
module tb_array_small;
  tb_array #(.P(2)) u_tb ();
endmodule
