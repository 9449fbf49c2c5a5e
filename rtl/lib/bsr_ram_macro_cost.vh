// RAM macro kind choice

// Include inside a macro wrapper after its KIND_COUNT and its kind_depth,
// kind_width, kind_area, kind_size_x and kind_size_y tables.

// The floorplan keeps a 2 um halo free of cells around every macro
// (MACRO_PLACE_HALO in syn/config.mk), so each macro is charged that ring on
// top of its own area. Without it a deep narrow array is split into dozens of
// small macros, such as 32 of 64x28 where one 256x256 has 15% more area but
// takes less floor, and a wide shallow register file takes many 32x46 macros
// where fewer 64-bit ones would do.
localparam HALO = 200;  // 2 um in outline units

function integer kind_cost;
  input integer kind;
  begin
    kind_cost = kind_area(kind) +
        (2 * HALO * (kind_size_x(kind) + kind_size_y(kind)) + 4 * HALO * HALO) / 10000;
  end
endfunction

// pick the macro with the least total area and halo
function integer best_kind;
  input integer depth;
  input integer width;
  integer kind;
  integer cost;
  integer best_cost;
  begin
    best_kind = 0;
    best_cost = 0;
    for (kind = 0; kind < KIND_COUNT; kind = kind + 1) begin
      cost = ((width + kind_width(kind) - 1) / kind_width(kind)) *
          ((depth + kind_depth(kind) - 1) / kind_depth(kind)) * kind_cost(kind);
      if (kind == 0 || cost < best_cost) begin
        best_kind = kind;
        best_cost = cost;
      end
    end
  end
endfunction
