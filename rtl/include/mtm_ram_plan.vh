// RAM wrapper macro tiling

// The including wrapper provides DEPTH, WIDTH, MACRO_TYPES and the functions
// macro_depth, macro_width, macro_area and macro_usable for its own macro table.

  localparam integer MAX_WIDTH = 255;
  localparam integer COST_W = 32;
  localparam integer CHOICE_W = 32;

  function integer column_area(input integer macro_type);
    begin
      column_area = ((DEPTH + macro_depth(macro_type) - 1) / macro_depth(macro_type)) *
          macro_area(macro_type);
    end
  endfunction

  // Pick the cheapest set of full-depth columns covering the word.
  // Entry w of the plan holds the macro type of the last column at width w.
  function [CHOICE_W*(MAX_WIDTH+1)-1:0] column_plan(input integer word_width);
    reg [  COST_W*(MAX_WIDTH+1)-1:0] cost;
    reg [CHOICE_W*(MAX_WIDTH+1)-1:0] choice;
    integer width, macro_type, rest, total;
    begin
      cost   = {(MAX_WIDTH + 1) {{COST_W{1'b0}}}};
      choice = {(MAX_WIDTH + 1) {{CHOICE_W{1'b0}}}};
      for (width = 1; width <= word_width; width = width + 1) begin
        cost[width*COST_W+:COST_W] = {1'b0, {(COST_W - 1) {1'b1}}};
        for (macro_type = 0; macro_type < MACRO_TYPES; macro_type = macro_type + 1) begin
          if (macro_usable(macro_type) != 0) begin
            rest  = (width > macro_width(macro_type)) ? width - macro_width(macro_type) : 0;
            total = cost[rest*COST_W+:COST_W] + column_area(macro_type);
            if (total < cost[width*COST_W+:COST_W]) begin
              cost[width*COST_W+:COST_W] = total;
              choice[width*CHOICE_W+:CHOICE_W] = macro_type;
            end
          end
        end
      end
      column_plan = choice;
    end
  endfunction

  localparam [CHOICE_W*(MAX_WIDTH+1)-1:0] PLAN = column_plan(WIDTH);

  function integer column_type(input integer column);
    integer width, index;
    begin
      width = WIDTH;
      for (index = 0; index < column; index = index + 1) begin
        width = width - macro_width(PLAN[width*CHOICE_W+:CHOICE_W]);
      end
      column_type = PLAN[width*CHOICE_W+:CHOICE_W];
    end
  endfunction

  // Column c starts where columns 0 to c-1 end
  function integer column_lsb(input integer column);
    integer index;
    begin
      column_lsb = 0;
      for (index = 0; index < column; index = index + 1) begin
        column_lsb = column_lsb + macro_width(column_type(index));
      end
    end
  endfunction

  function integer column_count(input integer word_width);
    integer width;
    begin
      column_count = 0;
      width = word_width;
      while (width > 0) begin
        column_count = column_count + 1;
        width = width - macro_width(PLAN[width*CHOICE_W+:CHOICE_W]);
      end
    end
  endfunction

`ifdef SYNTHESIS
  localparam integer FLOP_LIMIT_BITS = 4096;
  localparam integer USE_MACROS = (DEPTH * WIDTH > FLOP_LIMIT_BITS) ? 1 : 0;
`else
  localparam integer USE_MACROS = 0;
`endif
