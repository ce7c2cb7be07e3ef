// ============================================================================
// ms_ram_tiling.vh : cheapest macro tiling of a RAM wrapper
// ============================================================================

// Included inside a macro wrapper after its macro_depth, macro_width and
// macro_cost functions and MACRO_KINDS, with DEPTH and WIDTH as parameters.

function integer tiling_cost;
  input integer kind;
  begin
    tiling_cost = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * macro_cost(kind);
  end
endfunction

function integer cheapest_macro;
  input integer first_kind;
  integer kind;
  begin
    cheapest_macro = first_kind;
    for (kind = first_kind + 1; kind < MACRO_KINDS; kind = kind + 1) begin
      if (tiling_cost(kind) < tiling_cost(cheapest_macro)) begin
        cheapest_macro = kind;
      end
    end
  end
endfunction

// Tiling
localparam MACRO = cheapest_macro(0);
localparam MACRO_DEPTH = macro_depth(MACRO);
localparam MACRO_WIDTH = macro_width(MACRO);
localparam MACRO_AW = $clog2(MACRO_DEPTH);
localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
localparam AW = $clog2(DEPTH);
localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
localparam PADDED_W = COLUMNS * MACRO_WIDTH;
