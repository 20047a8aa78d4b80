// Single-port SRAM wrapper
//
// One read or write per cycle. A read returns its word on rdata in the next cycle, and rdata
// then holds until the next read. After clear_start the array is zeroed one row of every tile per
// cycle, so the clear takes one tile depth whatever the total depth, and requests are ignored until
// clear_done rises. With ARL_ASAP7_MACROS defined, arrays over 4,096 bits are built from fakeram7
// macros, otherwise a behavioral array is used.
module arl_sram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 1024,
    parameter int unsigned TileDepth = 2048,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 req,
    input  logic                 write,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata,
    input  logic                 clear_start,
    output logic                 clear_done
);

`ifdef ARL_ASAP7_MACROS
  localparam bit UseMacros = (Width * Depth) > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Tile geometry
  localparam int unsigned DepthPow2 = 1 << AddrWidth;
  localparam int unsigned RowsPerTile = UseMacros ? TileDepth
      : ((DepthPow2 < TileDepth) ? DepthPow2 : TileDepth);
  localparam int unsigned RowWidth = (RowsPerTile > 1) ? $clog2(RowsPerTile) : 1;
  localparam int unsigned Tiles = (Depth + RowsPerTile - 1) / RowsPerTile;
  localparam int unsigned TileWidth = (Tiles > 1) ? $clog2(Tiles) : 1;
  localparam int unsigned Words = Tiles * RowsPerTile;

  // Clear sequencer
  logic                clear_busy_q;
  logic [RowWidth-1:0] clear_row_q;
  logic                clear_done_q;
  logic                clear_last;

  assign clear_last = clear_row_q == RowWidth'(RowsPerTile - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy_q <= 1'b0;
      clear_row_q  <= '0;
      clear_done_q <= 1'b0;
    end else if (clear_start) begin
      clear_busy_q <= 1'b1;
      clear_row_q  <= '0;
      clear_done_q <= 1'b0;
    end else if (clear_busy_q) begin
      clear_row_q <= clear_row_q + RowWidth'(1);
      if (clear_last) begin
        clear_busy_q <= 1'b0;
        clear_done_q <= 1'b1;
      end
    end
  end

  assign clear_done = clear_done_q;

  // Access decode
  logic access_read;
  logic access_write;

  assign access_read  = req && !write && !clear_busy_q;
  assign access_write = req && write && !clear_busy_q;

  if (!UseMacros) begin : gen_behavioral
    logic [Width-1:0] mem[Words];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (clear_busy_q) begin
        for (int unsigned tile = 0; tile < Tiles; tile++) begin
          mem[tile*RowsPerTile+int'(clear_row_q)] <= '0;
        end
      end else if (access_write) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (access_read) begin
        rdata_q <= mem[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : gen_macros
    // Macro shape for the tile depth
    localparam int unsigned MacroWidth = (TileDepth == 2048) ? 39
        : (TileDepth == 256) ? ((Width <= 32) ? 32 : (Width <= 34) ? 34 : 256)
        : (TileDepth == 128) ? 64
        : (Width <= 21) ? 21 : (Width <= 25) ? 25 : (Width <= 28) ? 28 : 256;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [RowWidth-1:0] access_row;
    logic [TileWidth-1:0] access_tile;
    logic [PaddedWidth-1:0] macro_wdata;
    logic [Tiles-1:0][PaddedWidth-1:0] macro_rdata;
    logic read_valid_q;
    logic [TileWidth-1:0] read_tile_q;
    logic [Width-1:0] read_word;
    logic [Width-1:0] hold_q;

    assign access_row  = clear_busy_q ? clear_row_q : RowWidth'(addr);
    assign access_tile = (Tiles > 1) ? TileWidth'(addr >> RowWidth) : '0;
    assign macro_wdata = clear_busy_q ? '0 : PaddedWidth'(wdata);

    for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile
      logic tile_enable;
      logic tile_write;
      logic tile_selected;

      assign tile_selected = access_tile == TileWidth'(tile);
      assign tile_enable = clear_busy_q || ((access_read || access_write) && tile_selected);
      assign tile_write = clear_busy_q || access_write;

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (TileDepth == 2048) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else if (TileDepth == 256 && MacroWidth == 32) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else if (TileDepth == 256 && MacroWidth == 34) begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else if (TileDepth == 256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else if (TileDepth == 128) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else if (TileDepth == 64 && MacroWidth == 21) begin : gen_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else if (TileDepth == 64 && MacroWidth == 25) begin : gen_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else if (TileDepth == 64 && MacroWidth == 28) begin : gen_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else if (TileDepth == 64) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_enable),
              .we_in  (tile_write),
              .addr_in(access_row),
              .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (macro_rdata[tile][column*MacroWidth+:MacroWidth])
          );
        end else begin : gen_unsupported
          $error("arl_sram_sp: no fakeram7 macro with %0d rows", TileDepth);
        end
      end
    end

    // Read select and hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= access_read;
      end
    end

    always_ff @(posedge clk) begin
      if (access_read) begin
        read_tile_q <= access_tile;
      end
    end

    assign read_word = macro_rdata[read_tile_q][Width-1:0];

    // The macro output changes on every enabled cycle, so the last read word is kept here.
    always_ff @(posedge clk) begin
      if (read_valid_q) begin
        hold_q <= read_word;
      end
    end

    assign rdata = read_valid_q ? read_word : hold_q;
  end

endmodule
