// The BOC tracking tests on the large build
`define GRD_TOP_LARGE
`include "tb_top_track.sv"
