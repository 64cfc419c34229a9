// Macro shape choice shared by the ASAP7 RAM wrappers. The includer defines KINDS,
// macro_depth, macro_width and macro_area for its own macro family.

function integer macro_count;
  input integer kind;
  begin
    macro_count = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
  end
endfunction

// Fewest macros first, then the least area
function integer macro_pick;
  input integer unused;
  integer kind;
  integer best;
  integer count;
  integer best_count;
  integer area;
  integer best_area;
  begin
    best = 0;
    for (kind = 1; kind < KINDS; kind = kind + 1) begin
      count = macro_count(kind);
      best_count = macro_count(best);
      area = count * macro_area(kind);
      best_area = best_count * macro_area(best);
      if (count < best_count || (count == best_count && area < best_area)) best = kind;
    end
    macro_pick = best;
  end
endfunction
