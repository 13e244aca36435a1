// The port drift test on the large build
`define GRD_TOP_LARGE
`include "tb_top_port_drift.sv"
