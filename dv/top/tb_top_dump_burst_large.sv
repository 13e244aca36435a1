// The dump burst test on the large build
`define GRD_TOP_LARGE
`include "tb_top_dump_burst.sv"
