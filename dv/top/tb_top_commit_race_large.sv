// The commit race test on the large build
`define GRD_TOP_LARGE
`include "tb_top_commit_race.sv"
