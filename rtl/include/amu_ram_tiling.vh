// Macro tiling choice shared by the RAM wrappers. The including module
// defines macro_depth, macro_width, macro_area and MACRO_COUNT.

  function integer tiling_cost(input integer index, input integer depth, input integer width);
    begin
      tiling_cost = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index)) * macro_area(index);
    end
  endfunction

  function integer cheapest_macro(input integer depth, input integer width);
    integer index;
    begin
      cheapest_macro = 0;
      for (index = 1; index < MACRO_COUNT; index = index + 1) begin
        if (tiling_cost(index, depth, width) < tiling_cost(cheapest_macro, depth, width)) begin
          cheapest_macro = index;
        end
      end
    end
  endfunction
