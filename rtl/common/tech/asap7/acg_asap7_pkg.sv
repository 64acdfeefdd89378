// acg_asap7_pkg: ASAP7 RAM macro shapes and the tile-shape choice of the RAM wrappers.
// Function: lists every single-port macro of the platform (fakeram7_*, fakeram_*) and every
//   one-read one-write macro (fakeregfile_*) that the wrappers may use (words, bits,
//   footprint from the platform LEF), and chooses, at elaboration, the shape that tiles
//   WORDS x WIDTH with the fewest macros; ties go to the fewest unused bits, then to the
//   least macro area including the placement halo, then to the lower table index.
// Latency: none (package).
// Handshakes: none.
package acg_asap7_pkg;

  // Placement halo on each side of a macro (flow setting MACRO_PLACE_HALO), in 0.01 um.
  localparam longint unsigned HALO = 200;

  // Macro shape: words, bits and the footprint width and height in 0.01 um.
  typedef struct packed {
    int unsigned words;
    int unsigned bits;
    int unsigned w_cu;
    int unsigned h_cu;
  } shape_t;

  // Single-port macros: no write mask, read latency 1, the same pins (clk, ce_in, we_in,
  // addr_in, wd_in, rd_out). Index order is the tile module's case order.
  localparam int unsigned SP_SHAPES = 15;
  localparam shape_t SP[SP_SHAPES] = '{
      '{64, 21, 551, 1120},  // 0 fakeram7_64x21
      '{64, 25, 1311, 600},  // 1 fakeram7_64x25
      '{64, 28, 1463, 600},  // 2 fakeram7_64x28
      '{64, 256, 3325, 4680},  // 3 fakeram7_64x256
      '{128, 64, 1672, 2160},  // 4 fakeram7_128x64
      '{256, 32, 836, 4200},  // 5 fakeram7_256x32
      '{256, 34, 893, 4200},  // 6 fakeram7_256x34
      '{256, 256, 3325, 8400},  // 7 fakeram7_256x256
      '{2048, 39, 2033, 16660},  // 8 fakeram7_2048x39
      '{256, 128, 1672, 8400},  // 9 fakeram_256x128
      '{256, 64, 1672, 4200},  // 10 fakeram_256x64
      '{32, 46, 608, 1120},  // 11 fakeram_32x46
      '{512, 8, 418, 4200},  // 12 fakeram_512x8
      '{64, 20, 532, 1120},  // 13 fakeram_64x20
      '{64, 22, 589, 1120}  // 14 fakeram_64x22
  };

  // One-read one-write macros (fakeregfile): bit write mask, read latency 1.
  localparam int unsigned RF_SHAPES = 3;
  localparam shape_t RF[RF_SHAPES] = '{
      '{32, 46, 608, 1680},  // 0 fakeregfile_32x46
      '{64, 64, 836, 2800},  // 1 fakeregfile_64x64
      '{128, 64, 836, 3360}  // 2 fakeregfile_128x64
  };

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint unsigned tiles(int unsigned words, int unsigned width,
                                            int unsigned m_words, int unsigned m_bits);
    return longint'(ceil_div(words, m_words)) * longint'(ceil_div(width, m_bits));
  endfunction

  // Macro bits left unused when n tiles of m_words x m_bits hold words x width.
  function automatic longint unsigned unused_bits(longint unsigned n, int unsigned words,
                                                  int unsigned width, int unsigned m_words,
                                                  int unsigned m_bits);
    return n * longint'(m_words) * longint'(m_bits) - longint'(words) * longint'(width);
  endfunction

  function automatic longint unsigned halo_area(int unsigned w_cu, int unsigned h_cu);
    return (longint'(w_cu) + 2 * HALO) * (longint'(h_cu) + 2 * HALO);
  endfunction

  // Order of two tilings: 1 when (n, unused, area) comes before (best_n, best_unused,
  // best_area), compared in that order; equal tilings keep the earlier (lower index) shape.
  function automatic bit better(longint unsigned n, longint unsigned unused, longint unsigned area,
                                longint unsigned best_n, longint unsigned best_unused,
                                longint unsigned best_area);
    if (n != best_n) begin
      return n < best_n;
    end
    if (unused != best_unused) begin
      return unused < best_unused;
    end
    return area < best_area;
  endfunction

  // Index of the single-port shape for a WORDS x WIDTH array.
  function automatic int unsigned sp_choose(int unsigned words, int unsigned width);
    int unsigned     best;
    longint unsigned best_n;
    longint unsigned best_unused;
    longint unsigned best_area;
    best        = 0;
    best_n      = '1;
    best_unused = '1;
    best_area   = '1;
    for (int unsigned s = 0; s < SP_SHAPES; s++) begin
      longint unsigned n;
      longint unsigned unused;
      longint unsigned area;
      n      = tiles(words, width, SP[s].words, SP[s].bits);
      unused = unused_bits(n, words, width, SP[s].words, SP[s].bits);
      area   = n * halo_area(SP[s].w_cu, SP[s].h_cu);
      if (better(n, unused, area, best_n, best_unused, best_area)) begin
        best        = s;
        best_n      = n;
        best_unused = unused;
        best_area   = area;
      end
    end
    return best;
  endfunction

  // Index of the one-read one-write shape for a WORDS x WIDTH array.
  function automatic int unsigned rf_choose(int unsigned words, int unsigned width);
    int unsigned     best;
    longint unsigned best_n;
    longint unsigned best_unused;
    longint unsigned best_area;
    best        = 0;
    best_n      = '1;
    best_unused = '1;
    best_area   = '1;
    for (int unsigned s = 0; s < RF_SHAPES; s++) begin
      longint unsigned n;
      longint unsigned unused;
      longint unsigned area;
      n      = tiles(words, width, RF[s].words, RF[s].bits);
      unused = unused_bits(n, words, width, RF[s].words, RF[s].bits);
      area   = n * halo_area(RF[s].w_cu, RF[s].h_cu);
      if (better(n, unused, area, best_n, best_unused, best_area)) begin
        best        = s;
        best_n      = n;
        best_unused = unused;
        best_area   = area;
      end
    end
    return best;
  endfunction

endpackage
