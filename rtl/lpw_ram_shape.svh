// Macro choice shared by the RAM wrappers, after the module's shape table.

`ifdef LPW_ASAP7_MACROS
localparam bit MacrosEnabled = 1'b1;
`else
localparam bit MacrosEnabled = 1'b0;
`endif
localparam int unsigned MacroMinBits = 4096;
localparam bit UseMacro = MacrosEnabled && ((Depth * Width) > MacroMinBits);

// Pick the shape whose tiling places the least footprint, then the fewest tiles
function automatic int pick_shape();
  longint unsigned best_area = '1;
  longint unsigned best_tiles = '1;
  int best = 0;
  for (int s = 0; s < NumShapes; s++) begin
    longint unsigned rows = (longint'(Depth) + ShapeDepth[s] - 1) / ShapeDepth[s];
    longint unsigned cols = (longint'(Width) + ShapeWidth[s] - 1) / ShapeWidth[s];
    longint unsigned tiles = rows * cols;
    longint unsigned area = tiles * ShapeArea[s];
    if (area < best_area || (area == best_area && tiles < best_tiles)) begin
      best_area = area;
      best_tiles = tiles;
      best = s;
    end
  end
  return best;
endfunction

localparam int Shape = pick_shape();
