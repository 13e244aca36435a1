// The fast-clock and enable tests on the large build
`define GRD_TOP_LARGE
`include "tb_top_array_fast.sv"
