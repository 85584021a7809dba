// Macro tiling choice shared by the memory wrappers
  function integer macro_count;
    input integer kind;
    input integer depth;
    input integer width;
    begin
      macro_count = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((width + macro_width(kind) - 1) / macro_width(kind));
    end
  endfunction

  // Pick the shape of least area plus overhead, the first on a tie
  function integer best_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = macro_count(0, depth, width) * (macro_area(0) + MACRO_OVERHEAD);
      for (kind = 1; kind < MACRO_KINDS; kind = kind + 1) begin
        cost = macro_count(kind, depth, width) * (macro_area(kind) + MACRO_OVERHEAD);
        if (cost < best_cost) begin
          best_cost = cost;
          best_kind = kind;
        end
      end
    end
  endfunction

  function integer log2_ceil;
    input integer value;
    integer bits;
    begin
      bits = 0;
      while ((1 << bits) < value) bits = bits + 1;
      log2_ceil = bits;
    end
  endfunction
