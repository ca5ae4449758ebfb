// Macro choice for the RAM tiles: the least total area wins, and the fewer macros on a tie.
// Included inside a tile module that defines KINDS, macro_width, macro_depth and macro_area.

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
