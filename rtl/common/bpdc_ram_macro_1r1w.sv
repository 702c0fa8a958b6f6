// =============================================================================
// bpdc_ram_macro_1r1w.sv : one-read one-write RAM tiled from fakeregfile
// =============================================================================

`include "bpdc_assert.svh"

`ifdef BPDC_MACROS

module bpdc_ram_macro_1r1w #(
    parameter  int unsigned DEPTH = 16384,
    parameter  int unsigned WIDTH = 14,
    // 0 picks the cheapest tile, 1 to NumKinds force one entry of the table
    parameter  int unsigned MACRO = 0,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Tile table
  // ===========================================================================

  // fakeregfile_32x46, _64x64, _128x64
  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindW = $clog2(NumKinds);
  localparam int unsigned TileDepthTable[NumKinds] = '{32, 64, 128};
  localparam int unsigned TileWidthTable[NumKinds] = '{46, 64, 64};
  localparam int unsigned TileAreaTable[NumKinds] = '{82, 229, 275};

  // Every tile also costs its halo, straps and a leg of the read mux. This is
  // counted as a fixed area so that a few large tiles beat many small ones.
  localparam int unsigned TileOverhead = 400;

  // Narrow entries are packed several to a tile word and written under the
  // tile's bit mask. The count is a power of two so that the address splits.
  function automatic int unsigned pack_count(logic [KindW-1:0] kind);
    int unsigned count;
    count = 1;
    while (2 * count * WIDTH <= TileWidthTable[kind]) begin
      count = 2 * count;
    end
    return count;
  endfunction

  function automatic int unsigned tile_cost(logic [KindW-1:0] kind);
    int unsigned words;
    int unsigned rows;
    int unsigned cols;
    words = (DEPTH + pack_count(kind) - 1) / pack_count(kind);
    rows  = (words + TileDepthTable[kind] - 1) / TileDepthTable[kind];
    cols  = (pack_count(kind) * WIDTH + TileWidthTable[kind] - 1) / TileWidthTable[kind];
    return rows * cols * (TileAreaTable[kind] + TileOverhead);
  endfunction

  function automatic int unsigned cheapest_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (tile_cost(KindW'(kind)) < tile_cost(KindW'(best))) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = (MACRO != 0) ? MACRO - 1 : cheapest_kind();
  localparam int unsigned TileDepth = TileDepthTable[Kind];
  localparam int unsigned TileWidth = TileWidthTable[Kind];
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Pack = pack_count(KindW'(Kind));
  localparam int unsigned PackW = (Pack > 1) ? $clog2(Pack) : 0;
  localparam int unsigned SlotW = (Pack > 1) ? $clog2(Pack) : 1;
  localparam int unsigned Words = (DEPTH + Pack - 1) / Pack;
  localparam int unsigned Rows = (Words + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Pack * WIDTH + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned FullAddrW = PackW + TileAddrW + RowW;
  localparam int unsigned WordW = Cols * TileWidth;

  if (MACRO > NumKinds) begin : g_bad_macro
    $error("MACRO out of range");
  end

  // ===========================================================================
  // Address split
  // ===========================================================================

  logic [FullAddrW-1:0] waddr_full;
  logic [FullAddrW-1:0] raddr_full;
  logic [TileAddrW-1:0] write_tile_addr;
  logic [TileAddrW-1:0] read_tile_addr;
  logic [     RowW-1:0] write_row;
  logic [     RowW-1:0] read_row;
  logic [    SlotW-1:0] write_slot;
  logic [    SlotW-1:0] read_slot;
  logic [     RowW-1:0] read_row_q;
  logic [    SlotW-1:0] read_slot_q;

  assign waddr_full      = FullAddrW'(waddr_i);
  assign raddr_full      = FullAddrW'(raddr_i);
  assign write_tile_addr = TileAddrW'(waddr_full >> PackW);
  assign read_tile_addr  = TileAddrW'(raddr_full >> PackW);
  assign write_row       = RowW'(waddr_full >> (PackW + TileAddrW));
  assign read_row        = RowW'(raddr_full >> (PackW + TileAddrW));
  assign write_slot      = (Pack > 1) ? SlotW'(waddr_full) : '0;
  assign read_slot       = (Pack > 1) ? SlotW'(raddr_full) : '0;

  // Row and slot of the read in flight, for the output mux
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_row_q  <= read_row;
      read_slot_q <= read_slot;
    end
  end

  // ===========================================================================
  // Write data and mask
  // ===========================================================================

  logic [WordW-1:0] wdata_full;
  logic [WordW-1:0] wmask_full;

  always_comb begin
    wdata_full = '0;
    wmask_full = '0;
    for (int unsigned slot = 0; slot < Pack; slot++) begin
      wdata_full[slot*WIDTH+:WIDTH] = wdata_i;
      if (write_slot == SlotW'(slot)) begin
        wmask_full[slot*WIDTH+:WIDTH] = '1;
      end
    end
  end

  // ===========================================================================
  // Tiles
  // ===========================================================================

  // Rows past the last tile read zero, so the mux needs no range check
  logic [WordW-1:0] row_rdata[2**RowW];

  for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_pad
    assign row_rdata[r] = '0;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic row_we;
    logic row_re;
    assign row_we = we_i && (write_row == RowW'(r));
    assign row_re = re_i && (read_row == RowW'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [TileWidth-1:0] tile_wdata;
      logic [TileWidth-1:0] tile_wmask;
      logic [TileWidth-1:0] tile_rdata;

      assign tile_wdata = wdata_full[c*TileWidth+:TileWidth];
      assign tile_wmask = wmask_full[c*TileWidth+:TileWidth];
      assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

      case (Kind)
        0: begin : g_32x46
          fakeregfile_32x46 u_tile (
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata)
          );
        end
        1: begin : g_64x64
          fakeregfile_64x64 u_tile (
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata)
          );
        end
        default:
        begin : g_128x64
          fakeregfile_128x64 u_tile (
              .wclk     (clk_i),
              .wen_in   (row_we),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask),
              .rclk     (clk_i),
              .ren_in   (row_re),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_rdata)
          );
        end
      endcase
    end
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================

  logic [WordW-1:0] read_word;

  // A tile holds rdata_out while it is not read, so rdata_o keeps the last
  // read entry as the behavioural model does.
  assign read_word = row_rdata[read_row_q];

  if (Pack > 1) begin : g_unpack
    logic [Pack-1:0][WIDTH-1:0] read_entries;
    assign read_entries = read_word[Pack*WIDTH-1:0];
    assign rdata_o = read_entries[read_slot_q];
  end else begin : g_whole
    assign rdata_o = read_word[WIDTH-1:0];
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_we_known, we_i, clk_i, 1'b1)
  `BPDC_ASSERT_KNOWN(a_re_known, re_i, clk_i, 1'b1)
  `BPDC_ASSERT(a_waddr_range, !we_i || (32'(waddr_i) < DEPTH), clk_i, 1'b1)
  `BPDC_ASSERT(a_raddr_range, !re_i || (32'(raddr_i) < DEPTH), clk_i, 1'b1)

endmodule

`endif
