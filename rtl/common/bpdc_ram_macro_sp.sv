// =============================================================================
// bpdc_ram_macro_sp.sv : single-port RAM tiled from fakeram macros
// =============================================================================

`include "bpdc_assert.svh"

`ifdef BPDC_MACROS

module bpdc_ram_macro_sp #(
    parameter  int unsigned DEPTH = 16384,
    parameter  int unsigned WIDTH = 144,
    // 0 picks the cheapest tile, 1 to NumKinds force one entry of the table
    parameter  int unsigned MACRO = 0,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Tile table
  // ===========================================================================

  // fakeram7_128x64, _256x32, _256x34, _64x256, _256x256, _2048x39
  localparam int unsigned NumKinds = 6;
  localparam int unsigned KindW = $clog2(NumKinds);
  localparam int unsigned TileDepthTable[NumKinds] = '{128, 256, 256, 64, 256, 2048};
  localparam int unsigned TileWidthTable[NumKinds] = '{64, 32, 34, 256, 256, 39};
  localparam int unsigned TileAreaTable[NumKinds] = '{344, 344, 365, 1517, 2752, 3354};

  // Every tile also costs its halo, straps and a leg of the read mux. This is
  // counted as a fixed area so that a few large tiles beat many small ones.
  localparam int unsigned TileOverhead = 400;

  function automatic int unsigned tile_cost(logic [KindW-1:0] kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + TileDepthTable[kind] - 1) / TileDepthTable[kind];
    cols = (WIDTH + TileWidthTable[kind] - 1) / TileWidthTable[kind];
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
  localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned FullAddrW = TileAddrW + RowW;
  localparam int unsigned WordW = Cols * TileWidth;

  if (MACRO > NumKinds) begin : g_bad_macro
    $error("MACRO out of range");
  end

  // ===========================================================================
  // Address split
  // ===========================================================================

  logic [FullAddrW-1:0] addr_full;
  logic [TileAddrW-1:0] tile_addr;
  logic [     RowW-1:0] row;
  logic [     RowW-1:0] read_row_q;
  logic [    WordW-1:0] wdata_full;

  assign addr_full  = FullAddrW'(addr_i);
  assign tile_addr  = addr_full[TileAddrW-1:0];
  assign row        = RowW'(addr_full >> TileAddrW);
  assign wdata_full = WordW'(wdata_i);

  // Row of the read in flight, for the output mux
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      read_row_q <= row;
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
    logic row_en;
    assign row_en = en_i && (row == RowW'(r));

    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [TileWidth-1:0] tile_wdata;
      logic [TileWidth-1:0] tile_rdata;

      assign tile_wdata = wdata_full[c*TileWidth+:TileWidth];
      assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

      case (Kind)
        0: begin : g_128x64
          fakeram7_128x64 u_tile (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        1: begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        2: begin : g_256x34
          fakeram7_256x34 u_tile (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        3: begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        4: begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        default:
        begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      endcase
    end
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================

  // A tile holds rd_out while it is not read, so rdata_o keeps the last read
  // word as the behavioural model does.
  assign rdata_o = row_rdata[read_row_q][WIDTH-1:0];

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)
  `BPDC_ASSERT(a_addr_range, !en_i || (32'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule

`endif
