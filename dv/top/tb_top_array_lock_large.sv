// The array lock test on the large build
`define GRD_TOP_LARGE
`include "tb_top_array_lock.sv"
