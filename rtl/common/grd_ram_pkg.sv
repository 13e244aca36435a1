// Macro table and tiling choice for the RAM wrappers
package grd_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int FLOP_MAX_BITS = 4096;

  // One-port macros (fakeram7_*, fakeram_*)
  localparam int NUM_1RW = 15;
  localparam int RAM_1RW_DEPTH[NUM_1RW] = '{
      128,
      2048,
      256,
      256,
      256,
      64,
      64,
      64,
      64,
      256,
      256,
      32,
      512,
      64,
      64
  };
  localparam int RAM_1RW_WIDTH[NUM_1RW] = '{
      64,
      39,
      256,
      32,
      34,
      21,
      25,
      256,
      28,
      128,
      64,
      46,
      8,
      20,
      22
  };

  // Two-port register files (fakeregfile_*)
  localparam int NUM_1R1W = 3;
  localparam int RAM_1R1W_DEPTH[NUM_1R1W] = '{128, 32, 64};
  localparam int RAM_1R1W_WIDTH[NUM_1R1W] = '{64, 46, 64};

  // Footprint of each macro with its 2 um placement halo, in um^2 from the LEF sizes
  localparam int RAM_1RW_AREA[NUM_1RW] = '{
      530,
      4151,
      3278,
      569,
      595,
      145,
      171,
      1892,
      186,
      1823,
      953,
      153,
      376,
      142,
      150
  };
  localparam int RAM_1R1W_AREA[NUM_1R1W] = '{465, 210, 396};

  function automatic int tiles(int size, int macro_size);
    return (size + macro_size - 1) / macro_size;
  endfunction

  // Smallest total footprint, the earlier entry on a tie
  function automatic int pick_1rw(int width, int depth);
    int best = 0;
    longint best_area = 0;
    for (int i = 0; i < NUM_1RW; i++) begin
      longint area = longint'(tiles(
          depth, RAM_1RW_DEPTH[i]
      )) * tiles(
          width, RAM_1RW_WIDTH[i]
      ) * RAM_1RW_AREA[i];
      if (i == 0 || area < best_area) begin
        best = i;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int pick_1r1w(int width, int depth);
    int best = 0;
    longint best_area = 0;
    for (int i = 0; i < NUM_1R1W; i++) begin
      longint area = longint'(tiles(
          depth, RAM_1R1W_DEPTH[i]
      )) * tiles(
          width, RAM_1R1W_WIDTH[i]
      ) * RAM_1R1W_AREA[i];
      if (i == 0 || area < best_area) begin
        best = i;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
