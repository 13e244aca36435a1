// The clock-domain reset test on the large build
`define GRD_TOP_LARGE
`include "tb_top_e2e_reset.sv"
