// Stimulus and model-driving classes of the top-level testbench
package grd_tb_pkg;
  import grd_pkg::*;
  import grd_model_pkg::*;

  `include "gen/grd_rng.svh"
  `include "gen/grd_sig_gen.svh"
  `include "gen/grd_array_gen.svh"
  `include "grd_chan_runner.svh"
endpackage
