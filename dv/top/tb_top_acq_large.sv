// The acquisition tests on the large build
`define GRD_TOP_LARGE
`include "tb_top_acq.sv"
