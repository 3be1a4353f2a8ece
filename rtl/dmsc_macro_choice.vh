// Choice of the macro with the smallest footprint, included by each RAM wrapper after its macro tables.
  function integer macro_choice;
    input integer width;
    input integer depth;
    integer macro;
    integer tiles;
    integer cost;
    integer best_cost;
    begin
      macro_choice = 0;
      best_cost = 0;
      for (macro = 0; macro < MACROS; macro = macro + 1) begin
        tiles = ((width + macro_width(macro) - 1) / macro_width(macro)) *
            ((depth + macro_depth(macro) - 1) / macro_depth(macro));
        cost = tiles * macro_footprint(macro);
        if (macro == 0 || cost < best_cost) begin
          macro_choice = macro;
          best_cost = cost;
        end
      end
    end
  endfunction
