// =============================================================================
// bpdc_ram_macro_sp.sv : single-port RAM tiled from fakeram macros
// =============================================================================

`include "bpdc_assert.svh"

`ifdef BPDC_MACROS

module bpdc_ram_macro_sp #(
    parameter  int unsigned DEPTH        = 16384,
    parameter  int unsigned WIDTH        = 144,
    // 0 picks the cheapest tile, 1 to NumKinds force one entry of the table
    parameter  int unsigned MACRO        = 0,
    // 1 to 4 cycles from en_i to rdata_o
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned AddrW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Tile choice
  // ===========================================================================

  localparam int unsigned First = bpdc_ram_macro_pkg::SpFirst;
  localparam int unsigned NumKinds = bpdc_ram_macro_pkg::SpKinds;

  localparam int unsigned Kind = (MACRO != 0) ? MACRO - 1 : bpdc_ram_macro_pkg::cheapest_kind(
      First, NumKinds, DEPTH, WIDTH
  );
  localparam int unsigned TileDepth = bpdc_ram_macro_pkg::TileDepths[First+Kind];
  localparam int unsigned TileWidth = bpdc_ram_macro_pkg::TileWidths[First+Kind];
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

  // Rows are placed in groups of up to eight. Each group has its own copy of
  // the input registers and its own registered read mux, so only the last
  // mux and the inputs of the group registers cross the array.
  localparam bit InStage = (READ_LATENCY >= 2);
  localparam bit MuxStage = (READ_LATENCY >= 3);
  localparam bit OutStage = (READ_LATENCY >= 4);
  localparam int unsigned LowW = (RowW > 3) ? 3 : RowW;
  localparam int unsigned GroupW = (RowW > 3) ? RowW - 3 : 1;
  localparam int unsigned Groups = 2 ** (RowW - LowW);

  if (READ_LATENCY < 1 || READ_LATENCY > 4) begin : g_bad_latency
    $error("READ_LATENCY out of range");
  end

  logic [FullAddrW-1:0] addr_full;
  logic [TileAddrW-1:0] tile_addr;
  logic [     RowW-1:0] row;
  logic [     LowW-1:0] row_low;
  logic [   GroupW-1:0] row_group;

  assign addr_full = FullAddrW'(addr_i);
  assign tile_addr = addr_full[TileAddrW-1:0];
  assign row       = RowW'(addr_full >> TileAddrW);
  assign row_low   = row[LowW-1:0];
  assign row_group = GroupW'(32'(row) >> LowW);

  // ===========================================================================
  // Read tracking
  // ===========================================================================

  logic tile_read;

  if (InStage) begin : g_track_in
    logic read_q;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        read_q <= 1'b0;
      end else begin
        read_q <= en_i && !we_i;
      end
    end

    assign tile_read = read_q;
  end else begin : g_track_direct
    assign tile_read = en_i && !we_i;
  end

  // ===========================================================================
  // Tile groups
  // ===========================================================================

  logic [WordW-1:0] group_rdata[Groups];

  for (genvar g = 0; g < Groups; g++) begin : g_group
    logic                 group_en;
    logic                 group_we;
    logic [TileAddrW-1:0] group_addr;
    logic [     LowW-1:0] group_low;
    logic [    WordW-1:0] group_wdata;
    logic [     LowW-1:0] read_low_q;
    logic [    WordW-1:0] row_rdata   [2**LowW];

    if (InStage) begin : g_in_stage
      logic                 en_q;
      logic                 we_q;
      logic [TileAddrW-1:0] addr_q;
      logic [     LowW-1:0] low_q;
      logic [    WIDTH-1:0] wdata_q;

      always_ff @(posedge clk_i or negedge rst_n_i) begin
        if (!rst_n_i) begin
          en_q <= 1'b0;
        end else begin
          en_q <= en_i && (row_group == GroupW'(g));
        end
      end

      // Each copy loads only for its own group. A shared load enable would
      // let synthesis merge the copies back into one. Write data loads only
      // on writes, which keeps the read address path off its wide enable.
      // Only the data bits are registered and the pad of the tile word is
      // tied to zero. An unreset pad register would leave the tile pins
      // unknown until the first write.
      always_ff @(posedge clk_i) begin
        if (en_i && (row_group == GroupW'(g))) begin
          we_q   <= we_i;
          addr_q <= tile_addr;
          low_q  <= row_low;
        end
        if (en_i && we_i && (row_group == GroupW'(g))) begin
          wdata_q <= wdata_i;
        end
      end

      assign group_en    = en_q;
      assign group_we    = we_q;
      assign group_addr  = addr_q;
      assign group_low   = low_q;
      assign group_wdata = WordW'(wdata_q);
    end else begin : g_in_direct
      assign group_en    = en_i && (row_group == GroupW'(g));
      assign group_we    = we_i;
      assign group_addr  = tile_addr;
      assign group_low   = row_low;
      assign group_wdata = WordW'(wdata_i);
    end

    // Row of the group read in flight, and whether the last read was here
    logic own_read_q;

    always_ff @(posedge clk_i) begin
      if (group_en && !group_we) begin
        read_low_q <= group_low;
      end
      if (tile_read) begin
        own_read_q <= group_en && !group_we;
      end
    end

    for (genvar l = 0; l < 2 ** LowW; l++) begin : g_row
      localparam int unsigned RowIndex = g * (2 ** LowW) + l;

      if (RowIndex >= Rows) begin : g_pad
        // Rows past the last tile read zero, so the mux needs no range check
        assign row_rdata[l] = '0;
      end else begin : g_tiles
        logic tile_en;
        assign tile_en = group_en && (group_low == LowW'(l));

        for (genvar c = 0; c < Cols; c++) begin : g_col
          logic [TileWidth-1:0] tile_wdata;
          logic [TileWidth-1:0] tile_rdata;

          assign tile_wdata = group_wdata[c*TileWidth+:TileWidth];
          assign row_rdata[l][c*TileWidth+:TileWidth] = tile_rdata;

          case (Kind)
            0: begin : g_128x64
              fakeram7_128x64 u_tile (
                  .clk    (clk_i),
                  .ce_in  (tile_en),
                  .we_in  (group_we),
                  .addr_in(group_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            1: begin : g_256x32
              fakeram7_256x32 u_tile (
                  .clk    (clk_i),
                  .ce_in  (tile_en),
                  .we_in  (group_we),
                  .addr_in(group_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            2: begin : g_256x34
              fakeram7_256x34 u_tile (
                  .clk    (clk_i),
                  .ce_in  (tile_en),
                  .we_in  (group_we),
                  .addr_in(group_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            3: begin : g_64x256
              fakeram7_64x256 u_tile (
                  .clk    (clk_i),
                  .ce_in  (tile_en),
                  .we_in  (group_we),
                  .addr_in(group_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            4: begin : g_256x256
              fakeram7_256x256 u_tile (
                  .clk    (clk_i),
                  .ce_in  (tile_en),
                  .we_in  (group_we),
                  .addr_in(group_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
            default:
            begin : g_2048x39
              fakeram7_2048x39 u_tile (
                  .clk    (clk_i),
                  .ce_in  (tile_en),
                  .we_in  (group_we),
                  .addr_in(group_addr),
                  .wd_in  (tile_wdata),
                  .rd_out (tile_rdata)
              );
            end
          endcase
        end
      end
    end

    // A tile holds rd_out while it is not read, so every stage below keeps
    // the last read word as the behavioural model does. Groups not read last
    // give zero, so the last mux is an OR with no select across the array.
    if (MuxStage) begin : g_mux_stage
      logic             any_read_q;
      logic [WordW-1:0] rdata_q;

      always_ff @(posedge clk_i or negedge rst_n_i) begin
        if (!rst_n_i) begin
          any_read_q <= 1'b0;
        end else begin
          any_read_q <= tile_read;
        end
      end

      always_ff @(posedge clk_i) begin
        if (any_read_q) begin
          rdata_q <= own_read_q ? row_rdata[read_low_q] : '0;
        end
      end

      assign group_rdata[g] = rdata_q;
    end else begin : g_mux_direct
      assign group_rdata[g] = own_read_q ? row_rdata[read_low_q] : '0;
    end
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================

  logic [WIDTH-1:0] read_word;

  always_comb begin
    read_word = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      read_word = read_word | group_rdata[g][WIDTH-1:0];
    end
  end

  // The stages before hold their words between reads
  bpdc_ram_pipe_stage #(
      .WIDTH   (WIDTH),
      .REGISTER(OutStage)
  ) u_out_stage (
      .clk_i (clk_i),
      .data_i(read_word),
      .data_o(rdata_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_en_known, en_i, clk_i, 1'b1)
  `BPDC_ASSERT(a_addr_range, !en_i || (32'(addr_i) < DEPTH), clk_i, 1'b1)

endmodule

`endif
