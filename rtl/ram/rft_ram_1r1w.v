// Simple dual-port RAM with one write and one read port on one clock.
// Arrays over MACRO_MIN_BITS, or any with FORCE_MACRO set, are tiled in width
// and depth from the fakeregfile shape of least total footprint, and smaller
// ones are built from flops. rd_data follows a read by one cycle and holds while
// rd_en is low, and a read of the word being written returns the old word.
module rft_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer FORCE_MACRO = 0
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer MACRO_MIN_BITS = 4096;
  localparam integer MAX_TILES = 32;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  // fakeregfile shapes. The footprint is the outline grown by the 2 um
  // keep-out that the layout leaves around every macro, in thousandths of a
  // square micron, so that a tiling of many small macros pays for its
  // channels.
  localparam integer NUM_SHAPES = 3;
  localparam integer SHAPE_128X64 = 0;
  localparam integer SHAPE_64X64 = 1;
  localparam integer SHAPE_32X46 = 2;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        SHAPE_128X64: shape_depth = 128;
        SHAPE_64X64: shape_depth = 64;
        default: shape_depth = 32;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        SHAPE_128X64: shape_width = 64;
        SHAPE_64X64: shape_width = 64;
        default: shape_width = 46;
      endcase
    end
  endfunction

  function integer shape_footprint;
    input integer shape;
    begin
      case (shape)
        SHAPE_128X64: shape_footprint = 464736;
        SHAPE_64X64: shape_footprint = 395520;
        default: shape_footprint = 209664;
      endcase
    end
  endfunction

  `include "rft_ram_tiling.vh"

  localparam [0:0] TILING_OK = (DEPTH >= 2) && (WIDTH >= 1) &&
      ((USE_MACRO == 0) || (ROWS * COLS <= MAX_TILES));

  genvar row;
  genvar col;

  generate
    if (!TILING_OK) begin : g_unsupported
      // No tiling fits: rd_data stays undriven, which the elaboration check
      // reports, and the bound checker stops elaboration in simulation.
    end else if (USE_MACRO == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end else begin : g_macro
      wire [     ROW_BITS-1:0] tile_wr_data;
      wire [  TILE_ADDR_W-1:0] tile_wr_addr;
      wire [  TILE_ADDR_W-1:0] tile_rd_addr;
      wire [         ROWS-1:0] tile_wr_en;
      wire [         ROWS-1:0] tile_rd_en;
      wire [ROWS*ROW_BITS-1:0] tile_rd_data;

      // width padding of the last column
      if (ROW_BITS > WIDTH) begin : g_pad
        assign tile_wr_data = {{(ROW_BITS - WIDTH) {1'b0}}, wr_data};
      end else begin : g_full
        assign tile_wr_data = wr_data;
      end

      // row decode
      if (ROWS > 1) begin : g_rows
        reg [ADDR_W-TILE_ADDR_W-1:0] rd_row_q;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_q <= rd_addr[ADDR_W-1:TILE_ADDR_W];
          end
        end

        for (row = 0; row < ROWS; row = row + 1) begin : g_row_en
          localparam [ADDR_W-TILE_ADDR_W-1:0] ROW_INDEX = row;

          assign tile_wr_en[row] = wr_en && (wr_addr[ADDR_W-1:TILE_ADDR_W] == ROW_INDEX);
          assign tile_rd_en[row] = rd_en && (rd_addr[ADDR_W-1:TILE_ADDR_W] == ROW_INDEX);
        end

        assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];
        assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
        assign rd_data = tile_rd_data[rd_row_q*ROW_BITS+:WIDTH];
      end else begin : g_one_row
        assign tile_wr_en = wr_en;
        assign tile_rd_en = rd_en;
        assign rd_data = tile_rd_data[WIDTH-1:0];

        if (TILE_ADDR_W > ADDR_W) begin : g_addr_pad
          assign tile_wr_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
          assign tile_rd_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        end else begin : g_addr_full
          assign tile_wr_addr = wr_addr;
          assign tile_rd_addr = rd_addr;
        end
      end

      // macro tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (SHAPE == SHAPE_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(tile_rd_en[row]),
                .wen_in(tile_wr_en[row]),
                .raddr_in(tile_rd_addr),
                .waddr_in(tile_wr_addr),
                .wdata_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rd_data[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(tile_rd_en[row]),
                .wen_in(tile_wr_en[row]),
                .raddr_in(tile_rd_addr),
                .waddr_in(tile_wr_addr),
                .wdata_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rd_data[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_32X46) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(tile_rd_en[row]),
                .wen_in(tile_wr_en[row]),
                .raddr_in(tile_rd_addr),
                .waddr_in(tile_wr_addr),
                .wdata_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}}),
                .rdata_out(tile_rd_data[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
