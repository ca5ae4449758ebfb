// Macro choice and tiling for the RAM tiles: the least total area wins, and the fewer macros on
// a tie. Included inside a tile module that has WIDTH, DEPTH and ADDR_W and defines KINDS,
// macro_width, macro_depth, macro_addr_w and macro_area.

function integer macro_count;
  input integer kind;
  input integer width;
  input integer depth;
  integer cols;
  integer rows;
  begin
    cols = (width + macro_width(kind) - 1) / macro_width(kind);
    rows = (depth + macro_depth(kind) - 1) / macro_depth(kind);
    macro_count = cols * rows;
  end
endfunction

function integer best_kind;
  input integer width;
  input integer depth;
  integer kind;
  integer count;
  integer area;
  integer best_count;
  integer best_area;
  begin
    best_kind  = 0;
    best_count = macro_count(0, width, depth);
    best_area  = best_count * macro_area(0);
    for (kind = 1; kind < KINDS; kind = kind + 1) begin
      count = macro_count(kind, width, depth);
      area  = count * macro_area(kind);
      if ((area < best_area) || ((area == best_area) && (count < best_count))) begin
        best_kind  = kind;
        best_count = count;
        best_area  = area;
      end
    end
  end
endfunction

// TILING
localparam KIND = best_kind(WIDTH, DEPTH);
localparam MACRO_DEPTH = macro_depth(KIND);
localparam MACRO_AW = macro_addr_w(KIND);
localparam MACRO_W = macro_width(KIND);
localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
localparam PAD_W = COLS * MACRO_W;
localparam ROW_W = (ADDR_W > MACRO_AW) ? ADDR_W - MACRO_AW : 1;
