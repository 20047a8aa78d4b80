// Two-port SRAM wrapper, one read port and one write port
//
// A read returns its word on rdata in the next cycle and rdata holds until the next read. A read
// and a write of the same address in one cycle return the old word. After clear_start the array is
// zeroed one row of every tile per cycle and both ports are ignored until clear_done rises. With
// ARL_ASAP7_MACROS defined, arrays over 4,096 bits are built from fakeregfile macros, and with
// ARL_FORMAL_SIZE defined the behavioral array is a packed array of flops.
module arl_sram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned TileDepth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 rd_req,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rdata,
    input  logic                 wr_req,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wdata,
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

  assign access_read  = rd_req && !clear_busy_q;
  assign access_write = wr_req && !clear_busy_q;

  if (!UseMacros) begin : gen_behavioral
`ifdef ARL_FORMAL_SIZE
    // Flops at the formal size, so that the proofs can state what each word holds
    logic [Words-1:0][Width-1:0] mem;
`else
    logic [Width-1:0] mem[Words];
`endif
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (clear_busy_q) begin
        for (int unsigned tile = 0; tile < Tiles; tile++) begin
          mem[tile*RowsPerTile+int'(clear_row_q)] <= '0;
        end
      end else if (access_write) begin
        mem[wr_addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (access_read) begin
        rdata_q <= mem[rd_addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : gen_macros
    // Macro shape for the tile depth
    localparam int unsigned MacroWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [RowWidth-1:0] read_row;
    logic [TileWidth-1:0] read_tile;
    logic [RowWidth-1:0] write_row;
    logic [TileWidth-1:0] write_tile;
    logic [PaddedWidth-1:0] macro_wdata;
    logic [Tiles-1:0][PaddedWidth-1:0] macro_rdata;
    logic read_valid_q;
    logic [TileWidth-1:0] read_tile_q;
    logic [Width-1:0] read_word;
    logic [Width-1:0] hold_q;

    assign read_row = RowWidth'(rd_addr);
    assign read_tile = (Tiles > 1) ? TileWidth'(rd_addr >> RowWidth) : '0;
    assign write_row = clear_busy_q ? clear_row_q : RowWidth'(wr_addr);
    assign write_tile = (Tiles > 1) ? TileWidth'(wr_addr >> RowWidth) : '0;
    assign macro_wdata = clear_busy_q ? '0 : PaddedWidth'(wdata);

    for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile
      logic tile_read;
      logic tile_write;

      assign tile_read  = access_read && (read_tile == TileWidth'(tile));
      assign tile_write = clear_busy_q || (access_write && (write_tile == TileWidth'(tile)));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (TileDepth == 32) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_read),
              .raddr_in (read_row),
              .rdata_out(macro_rdata[tile][column*MacroWidth+:MacroWidth]),
              .wen_in   (tile_write),
              .waddr_in (write_row),
              .wdata_in (macro_wdata[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (TileDepth == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_read),
              .raddr_in (read_row),
              .rdata_out(macro_rdata[tile][column*MacroWidth+:MacroWidth]),
              .wen_in   (tile_write),
              .waddr_in (write_row),
              .wdata_in (macro_wdata[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (TileDepth == 128) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (tile_read),
              .raddr_in (read_row),
              .rdata_out(macro_rdata[tile][column*MacroWidth+:MacroWidth]),
              .wen_in   (tile_write),
              .waddr_in (write_row),
              .wdata_in (macro_wdata[column*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : gen_unsupported
          $error("arl_sram_1r1w: no fakeregfile macro with %0d rows", TileDepth);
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
        read_tile_q <= read_tile;
      end
    end

    assign read_word = macro_rdata[read_tile_q][Width-1:0];

    // The macro output is only valid after a read, so the last read word is kept here.
    always_ff @(posedge clk) begin
      if (read_valid_q) begin
        hold_q <= read_word;
      end
    end

    assign rdata = read_valid_q ? read_word : hold_q;
  end

endmodule
