`verilator_config
// The small top, verilated once for the coverage builds of its testbenches
hier_block -module "grd_gnss_small"
