// The core reset test on the large build
`define GRD_TOP_LARGE
`include "tb_top_core_reset.sv"
