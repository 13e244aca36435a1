// The nulling targets on the large build
`define GRD_TOP_LARGE
`include "tb_top_array_null.sv"
