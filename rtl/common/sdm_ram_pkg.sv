// Macro shapes of the ASAP7 platform and the rule that tiles a RAM with them.
package sdm_ram_pkg;

  // FLOPS OR MACROS
  localparam int FLOP_LIMIT_BITS = 4096;  // largest array kept in flops, parity included
  localparam int HALO_10NM = 200;  // placement halo on each side

  // MACRO TABLE
  // Register files (1R1W) come first, then the single-port SRAMs. Sizes are the LEF
  // outlines in units of 10 nm.
  localparam int NUM_MACRO = 8;
  localparam int FIRST_SRAM = 3;
  localparam int MACRO_DEPTH[NUM_MACRO] = '{32, 64, 128, 32, 128, 256, 256, 2048};
  localparam int MACRO_WIDTH[NUM_MACRO] = '{46, 64, 64, 46, 64, 32, 256, 39};
  localparam int MACRO_X_10NM[NUM_MACRO] = '{608, 836, 836, 608, 1672, 836, 3325, 2033};
  localparam int MACRO_Y_10NM[NUM_MACRO] = '{1680, 2800, 3360, 1120, 2160, 4200, 8400, 16660};

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic longint tiling_cost(int depth, int bits, int macro_depth, int macro_width,
                                         int x_10nm, int y_10nm);
    longint tiles;
    longint footprint;
    tiles = longint'(ceil_div(depth, macro_depth)) * longint'(ceil_div(bits, macro_width));
    footprint = (longint'(x_10nm) + longint'(2 * HALO_10NM))
        * (longint'(y_10nm) + longint'(2 * HALO_10NM));
    return tiles * footprint;
  endfunction

  // Smallest total footprint wins, ties go to the earlier table entry
  function automatic int pick_shape(int depth, int bits, bit one_port);
    int first;
    int last;
    int best;
    longint best_cost;
    longint cost;
    first = one_port ? FIRST_SRAM : 0;
    last = one_port ? NUM_MACRO - 1 : FIRST_SRAM - 1;
    best = first;
    best_cost = tiling_cost(
        depth,
        bits,
        MACRO_DEPTH[first],
        MACRO_WIDTH[first],
        MACRO_X_10NM[first],
        MACRO_Y_10NM[first]
    );
    for (int shape = first + 1; shape <= last; shape++) begin
      cost = tiling_cost(
          depth,
          bits,
          MACRO_DEPTH[shape],
          MACRO_WIDTH[shape],
          MACRO_X_10NM[shape],
          MACRO_Y_10NM[shape]
      );
      if (cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
