// Single-port RAM with one read or write access per cycle. Arrays over
// MACRO_MIN_BITS, or any with FORCE_MACRO set, are tiled in width and depth
// from the fakeram shape of least total area, and smaller ones are built from
// flops. rdata follows a read by one cycle and holds through write cycles and
// idle cycles.
module rft_ram_1rw #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
    parameter integer FORCE_MACRO = 0
) (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer MACRO_MIN_BITS = 4096;
  localparam integer MAX_TILES = 32;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  // fakeram shapes, area in thousandths of a square micron
  localparam integer NUM_SHAPES = 15;
  localparam integer SHAPE_RAM7_128X64 = 0;
  localparam integer SHAPE_RAM7_2048X39 = 1;
  localparam integer SHAPE_RAM7_256X256 = 2;
  localparam integer SHAPE_RAM7_256X32 = 3;
  localparam integer SHAPE_RAM7_256X34 = 4;
  localparam integer SHAPE_RAM7_64X21 = 5;
  localparam integer SHAPE_RAM7_64X25 = 6;
  localparam integer SHAPE_RAM7_64X256 = 7;
  localparam integer SHAPE_RAM7_64X28 = 8;
  localparam integer SHAPE_RAM_256X128 = 9;
  localparam integer SHAPE_RAM_256X64 = 10;
  localparam integer SHAPE_RAM_32X46 = 11;
  localparam integer SHAPE_RAM_512X8 = 12;
  localparam integer SHAPE_RAM_64X20 = 13;
  localparam integer SHAPE_RAM_64X22 = 14;

  function integer shape_depth;
    input integer shape;
    begin
      case (shape)
        SHAPE_RAM7_128X64: shape_depth = 128;
        SHAPE_RAM7_2048X39: shape_depth = 2048;
        SHAPE_RAM7_256X256: shape_depth = 256;
        SHAPE_RAM7_256X32: shape_depth = 256;
        SHAPE_RAM7_256X34: shape_depth = 256;
        SHAPE_RAM7_64X21: shape_depth = 64;
        SHAPE_RAM7_64X25: shape_depth = 64;
        SHAPE_RAM7_64X256: shape_depth = 64;
        SHAPE_RAM7_64X28: shape_depth = 64;
        SHAPE_RAM_256X128: shape_depth = 256;
        SHAPE_RAM_256X64: shape_depth = 256;
        SHAPE_RAM_32X46: shape_depth = 32;
        SHAPE_RAM_512X8: shape_depth = 512;
        SHAPE_RAM_64X20: shape_depth = 64;
        default: shape_depth = 64;
      endcase
    end
  endfunction

  function integer shape_width;
    input integer shape;
    begin
      case (shape)
        SHAPE_RAM7_128X64: shape_width = 64;
        SHAPE_RAM7_2048X39: shape_width = 39;
        SHAPE_RAM7_256X256: shape_width = 256;
        SHAPE_RAM7_256X32: shape_width = 32;
        SHAPE_RAM7_256X34: shape_width = 34;
        SHAPE_RAM7_64X21: shape_width = 21;
        SHAPE_RAM7_64X25: shape_width = 25;
        SHAPE_RAM7_64X256: shape_width = 256;
        SHAPE_RAM7_64X28: shape_width = 28;
        SHAPE_RAM_256X128: shape_width = 128;
        SHAPE_RAM_256X64: shape_width = 64;
        SHAPE_RAM_32X46: shape_width = 46;
        SHAPE_RAM_512X8: shape_width = 8;
        SHAPE_RAM_64X20: shape_width = 20;
        default: shape_width = 22;
      endcase
    end
  endfunction

  function integer shape_area;
    input integer shape;
    begin
      case (shape)
        SHAPE_RAM7_128X64: shape_area = 343985;
        SHAPE_RAM7_2048X39: shape_area = 3353857;
        SHAPE_RAM7_256X256: shape_area = 2751883;
        SHAPE_RAM7_256X32: shape_area = 343985;
        SHAPE_RAM7_256X34: shape_area = 365484;
        SHAPE_RAM7_64X21: shape_area = 56435;
        SHAPE_RAM7_64X25: shape_area = 67185;
        SHAPE_RAM7_64X256: shape_area = 1517411;
        SHAPE_RAM7_64X28: shape_area = 75247;
        SHAPE_RAM_256X128: shape_area = 1375941;
        SHAPE_RAM_256X64: shape_area = 687971;
        SHAPE_RAM_32X46: shape_area = 61810;
        SHAPE_RAM_512X8: shape_area = 171993;
        SHAPE_RAM_64X20: shape_area = 53748;
        default: shape_area = 59122;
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
      // No tiling fits: rdata stays undriven, which the elaboration check
      // reports, and the bound checker stops elaboration in simulation.
    end else if (USE_MACRO == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_q <= mem[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      wire [     ROW_BITS-1:0] tile_wdata;
      wire [  TILE_ADDR_W-1:0] tile_addr;
      wire [         ROWS-1:0] tile_en;
      wire [ROWS*ROW_BITS-1:0] tile_rdata;

      // width padding of the last column
      if (ROW_BITS > WIDTH) begin : g_pad
        assign tile_wdata = {{(ROW_BITS - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign tile_wdata = wdata;
      end

      // row decode
      if (ROWS > 1) begin : g_rows
        reg [ADDR_W-TILE_ADDR_W-1:0] rd_row_q;

        always @(posedge clk) begin
          if (en && !we) begin
            rd_row_q <= addr[ADDR_W-1:TILE_ADDR_W];
          end
        end

        for (row = 0; row < ROWS; row = row + 1) begin : g_row_en
          localparam [ADDR_W-TILE_ADDR_W-1:0] ROW_INDEX = row;

          assign tile_en[row] = en && (addr[ADDR_W-1:TILE_ADDR_W] == ROW_INDEX);
        end

        assign tile_addr = addr[TILE_ADDR_W-1:0];
        assign rdata = tile_rdata[rd_row_q*ROW_BITS+:WIDTH];
      end else begin : g_one_row
        assign tile_en = en;
        assign rdata   = tile_rdata[WIDTH-1:0];

        if (TILE_ADDR_W > ADDR_W) begin : g_addr_pad
          assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
        end else begin : g_addr_full
          assign tile_addr = addr;
        end
      end

      // macro tiles
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (SHAPE == SHAPE_RAM7_128X64) begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM7_2048X39) begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM7_256X256) begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM7_256X32) begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM7_256X34) begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM7_64X21) begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM7_64X25) begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM7_64X256) begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM7_64X28) begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM_256X128) begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM_256X64) begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM_32X46) begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM_512X8) begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM_64X20) begin : g_fakeram_64x20
            fakeram_64x20 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (SHAPE == SHAPE_RAM_64X22) begin : g_fakeram_64x22
            fakeram_64x22 u_macro (
                .clk(clk),
                .ce_in(tile_en[row]),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[row*ROW_BITS+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
