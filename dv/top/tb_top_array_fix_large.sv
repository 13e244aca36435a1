// The fast-rate array cases on the large build
`define GRD_TOP_LARGE
`include "tb_top_array_fix.sv"
