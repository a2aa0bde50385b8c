// no include guard, because each RAM wrapper includes this in its body after
// its own macro table (NUM_MACROS, macro_depth, macro_width, macro_area)

// Every macro also costs its halo, power ring and pin access, so a fixed
// area per macro keeps large arrays from tiling into thousands of small ones.
localparam integer MACRO_OVERHEAD = 500000;

function integer tiled_area;
  input integer kind;
  begin
    tiled_area = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * (macro_area(kind) + MACRO_OVERHEAD);
  end
endfunction

function integer best_macro;
  input integer unused;
  integer kind;
  begin
    best_macro = 0;
    for (kind = 1; kind < NUM_MACROS; kind = kind + 1) begin
      if (tiled_area(kind) < tiled_area(best_macro)) best_macro = kind;
    end
  end
endfunction
