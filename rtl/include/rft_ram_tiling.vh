// Tiling of a RAM wrapper's array over macro shapes, included after the
// wrapper's own shape table (shape_depth, shape_width, shape_footprint)

function integer shape_rows;
  input integer shape;
  begin
    shape_rows = (DEPTH + shape_depth(shape) - 1) / shape_depth(shape);
  end
endfunction

function integer shape_cols;
  input integer shape;
  begin
    shape_cols = (WIDTH + shape_width(shape) - 1) / shape_width(shape);
  end
endfunction

function integer best_shape;
  input integer count;
  integer shape;
  integer footprint;
  integer best_footprint;
  begin
    best_shape = 0;
    best_footprint = shape_rows(0) * shape_cols(0) * shape_footprint(0);
    for (shape = 1; shape < count; shape = shape + 1) begin
      footprint = shape_rows(shape) * shape_cols(shape) * shape_footprint(shape);
      if (footprint < best_footprint) begin
        best_shape = shape;
        best_footprint = footprint;
      end
    end
  end
endfunction

localparam integer USE_MACRO = (FORCE_MACRO != 0 || DEPTH * WIDTH > MACRO_MIN_BITS) ? 1 : 0;
localparam integer SHAPE = best_shape(NUM_SHAPES);
localparam integer TILE_DEPTH = shape_depth(SHAPE);
localparam integer TILE_WIDTH = shape_width(SHAPE);
localparam integer TILE_ADDR_W = $clog2(TILE_DEPTH);
localparam integer ROWS = shape_rows(SHAPE);
localparam integer COLS = shape_cols(SHAPE);
localparam integer ROW_BITS = COLS * TILE_WIDTH;
