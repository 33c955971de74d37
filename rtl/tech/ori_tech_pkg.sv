// ori_tech_pkg: memory macros of the ASAP7 platform that the RAM wrappers tile from, and the
// rule that chooses between macros and flops. Areas are the liberty cell areas in 1/1000
// square micrometre. An array of at least MinMacroBits bits goes to macros when its cheapest
// tiling has less area than its bits in flops (FlopBitArea each, the flop alone, before its
// write and read multiplexing); a smaller one, or one whose tiling costs more, stays in flops.
// ori_tech_ram_1p / _2p apply the rule under SYNTHESIS or ORI_MACRO_MODELS; callers that need
// to know the outcome in every build (to add a read stage only where a macro sits) ask
// ram_1p_macro_fits / ram_2p_macro_fits, which do not depend on the build.
// No logic.
package ori_tech_pkg;

  localparam int unsigned MinMacroBits = 1024;
  localparam int unsigned FlopBitArea = 290;  // DFFHQNx1

  // One-port SRAMs fakeram7_<D>x<W>: kind 0 64x28, 1 128x64, 2 256x32, 3 2048x39.
  localparam int unsigned NumSramKinds = 4;
  // Register files fakeregfile_<D>x<W> (one read, one write port): kind 0 32x46, 1 64x64,
  // 2 128x64.
  localparam int unsigned NumRegfileKinds = 3;

  function automatic int unsigned sram_depth(int unsigned kind);
    case (kind)
      0:       return 64;
      1:       return 128;
      2:       return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned sram_width(int unsigned kind);
    case (kind)
      0:       return 28;
      1:       return 64;
      2:       return 32;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned sram_area(int unsigned kind);
    case (kind)
      0:       return 75247;
      1:       return 343985;
      2:       return 343985;
      default: return 3353857;
    endcase
  endfunction

  function automatic int unsigned regfile_depth(int unsigned kind);
    case (kind)
      0:       return 32;
      1:       return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned regfile_width(int unsigned kind);
    case (kind)
      0:       return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned regfile_area(int unsigned kind);
    case (kind)
      0:       return 82413;
      1:       return 229324;
      default: return 275188;
    endcase
  endfunction

  // Macros of one kind for Depth words of Lanes lanes: banks over the depth, columns over the
  // width of each lane (a lane never shares a macro word).
  function automatic int unsigned tile_count(int unsigned kind_depth, int unsigned kind_width,
                                             int unsigned width, int unsigned depth,
                                             int unsigned lanes);
    return ((depth + kind_depth - 1) / kind_depth) * lanes *
        ((width / lanes + kind_width - 1) / kind_width);
  endfunction

  function automatic int unsigned sram_count(int unsigned kind, int unsigned width,
                                             int unsigned depth, int unsigned lanes);
    return tile_count(sram_depth(kind), sram_width(kind), width, depth, lanes);
  endfunction

  function automatic int unsigned regfile_count(int unsigned kind, int unsigned width,
                                                int unsigned depth, int unsigned lanes);
    return tile_count(regfile_depth(kind), regfile_width(kind), width, depth, lanes);
  endfunction

  // Kind of least total area; on a tie, fewer macros.
  function automatic int unsigned sram_kind(int unsigned width, int unsigned depth,
                                            int unsigned lanes);
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned area;
    best      = 0;
    best_area = longint'(sram_count(0, width, depth, lanes)) * sram_area(0);
    for (int unsigned k = 1; k < NumSramKinds; k++) begin
      area = longint'(sram_count(k, width, depth, lanes)) * sram_area(k);
      if ((area < best_area) || ((area == best_area) && (sram_count(
              k, width, depth, lanes
          ) < sram_count(
              best, width, depth, lanes
          )))) begin
        best      = k;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int unsigned regfile_kind(int unsigned width, int unsigned depth,
                                               int unsigned lanes);
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned area;
    best      = 0;
    best_area = longint'(regfile_count(0, width, depth, lanes)) * regfile_area(0);
    for (int unsigned k = 1; k < NumRegfileKinds; k++) begin
      area = longint'(regfile_count(k, width, depth, lanes)) * regfile_area(k);
      if ((area < best_area) || ((area == best_area) && (regfile_count(
              k, width, depth, lanes
          ) < regfile_count(
              best, width, depth, lanes
          )))) begin
        best      = k;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic longint unsigned flop_area(int unsigned width, int unsigned depth);
    return longint'(width) * depth * FlopBitArea;
  endfunction

  // The rule: at least MinMacroBits bits, and a tiling cheaper than the flops.
  function automatic bit ram_1p_macro_fits(int unsigned width, int unsigned depth,
                                           int unsigned lanes);
    int unsigned k;
    k = sram_kind(width, depth, lanes);
    return ((width * depth) >= MinMacroBits) && ((longint'(sram_count(
        k, width, depth, lanes
    )) * sram_area(
        k
    )) < flop_area(
        width, depth
    ));
  endfunction

  function automatic bit ram_2p_macro_fits(int unsigned width, int unsigned depth,
                                           int unsigned lanes);
    int unsigned k;
    k = regfile_kind(width, depth, lanes);
    return ((width * depth) >= MinMacroBits) && ((longint'(regfile_count(
        k, width, depth, lanes
    )) * regfile_area(
        k
    )) < flop_area(
        width, depth
    ));
  endfunction

endpackage
