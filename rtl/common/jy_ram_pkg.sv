// RAM macro tables

package jy_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FlopMaxBits = 4096;

  // Macro families
  localparam int unsigned FamilyOnePort = 0;
  localparam int unsigned FamilyTwoPort = 1;

  // One-port macros, no write mask
  localparam int unsigned Ram256x256 = 0;
  localparam int unsigned Ram64x256 = 1;
  localparam int unsigned Ram256x128 = 2;
  localparam int unsigned Ram256x64 = 3;
  localparam int unsigned Ram128x64 = 4;
  localparam int unsigned OnePortKinds = 5;

  // Register files, one read and one write port
  localparam int unsigned Regfile128x64 = 0;
  localparam int unsigned Regfile64x64 = 1;
  localparam int unsigned Regfile32x46 = 2;
  localparam int unsigned TwoPortKinds = 3;

  function automatic int unsigned kind_count(int unsigned family);
    return (family == FamilyOnePort) ? OnePortKinds : TwoPortKinds;
  endfunction

  function automatic int unsigned kind_depth(int unsigned family, int unsigned kind);
    if (family == FamilyOnePort) begin
      case (kind)
        Ram256x256: return 256;
        Ram64x256:  return 64;
        Ram256x128: return 256;
        Ram256x64:  return 256;
        default:    return 128;
      endcase
    end
    case (kind)
      Regfile128x64: return 128;
      Regfile64x64:  return 64;
      default:       return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned family, int unsigned kind);
    if (family == FamilyOnePort) begin
      case (kind)
        Ram256x256: return 256;
        Ram64x256:  return 256;
        Ram256x128: return 128;
        default:    return 64;
      endcase
    end
    case (kind)
      Regfile128x64: return 64;
      Regfile64x64:  return 64;
      default:       return 46;
    endcase
  endfunction

  // Area from the Liberty files, in thousandths of a square micron
  function automatic longint unsigned kind_area(int unsigned family, int unsigned kind);
    if (family == FamilyOnePort) begin
      case (kind)
        Ram256x256: return 2751883;
        Ram64x256:  return 1517411;
        Ram256x128: return 1375941;
        Ram256x64:  return 687971;
        default:    return 343985;
      endcase
    end
    case (kind)
      Regfile128x64: return 275188;
      Regfile64x64:  return 229324;
      default:       return 82413;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic int unsigned index_bits(int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  // Areas within 1% count as equal, so that rounding in the Liberty areas never decides
  function automatic logic clearly_smaller(longint unsigned area, longint unsigned other);
    return area * 100 < other * 99;
  endfunction

  function automatic logic about_equal(longint unsigned area, longint unsigned other);
    return !clearly_smaller(area, other) && !clearly_smaller(other, area);
  endfunction

  // Pick the cheapest kind for one column of the given width
  function automatic int unsigned tail_kind(int unsigned family, int unsigned depth,
                                            int unsigned bits);
    longint unsigned best_area = 0;
    int unsigned     best_rows = 0;
    int unsigned     best = 0;
    for (int unsigned kind = 0; kind < kind_count(family); kind++) begin
      int unsigned     rows = ceil_div(depth, kind_depth(family, kind));
      longint unsigned area = longint'(rows) * kind_area(family, kind);
      if (kind_width(
          family, kind
        ) >= bits && (best_rows == 0 || clearly_smaller(
          area, best_area
        ) || (about_equal(
          area, best_area
        ) && rows < best_rows))) begin
        best_area = area;
        best_rows = rows;
        best      = kind;
      end
    end
    return best;
  endfunction

  // Cost of full columns of one kind plus the cheapest column for the rest
  function automatic longint unsigned tiling_area(int unsigned family, int unsigned depth,
                                                  int unsigned width, int unsigned kind);
    int unsigned     columns = width / kind_width(family, kind);
    int unsigned     rest = width % kind_width(family, kind);
    int unsigned     rows = ceil_div(depth, kind_depth(family, kind));
    longint unsigned area = longint'(columns * rows) * kind_area(family, kind);
    if (rest != 0) begin
      int unsigned tail = tail_kind(family, depth, rest);
      area += longint'(ceil_div(depth, kind_depth(family, tail))) * kind_area(family, tail);
    end
    return area;
  endfunction

  function automatic int unsigned tiling_count(int unsigned family, int unsigned depth,
                                               int unsigned width, int unsigned kind);
    int unsigned columns = width / kind_width(family, kind);
    int unsigned rest = width % kind_width(family, kind);
    int unsigned count = columns * ceil_div(depth, kind_depth(family, kind));
    if (rest != 0) begin
      count += ceil_div(depth, kind_depth(family, tail_kind(family, depth, rest)));
    end
    return count;
  endfunction

  // Pick the kind for the full columns: least area, then fewest macros
  function automatic int unsigned main_kind(int unsigned family, int unsigned depth,
                                            int unsigned width);
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < kind_count(family); kind++) begin
      longint unsigned area = tiling_area(family, depth, width, kind);
      longint unsigned best_area = tiling_area(family, depth, width, best);
      if (clearly_smaller(
          area, best_area
        ) || (about_equal(
          area, best_area
        ) && tiling_count(
          family, depth, width, kind
        ) < tiling_count(
          family, depth, width, best
        ))) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
