// The relost-port test on the large build
`define GRD_TOP_LARGE
`include "tb_top_port_relost.sv"
