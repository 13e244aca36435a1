// The re-edge reset test on the large build
`define GRD_TOP_LARGE
`include "tb_top_port_reedge.sv"
