// =============================================================================
// bpdc_ram_macro_1r1w.sv : one-read one-write RAM tiled from fakeregfile
// =============================================================================

`include "bpdc_assert.svh"

`ifdef BPDC_MACROS

module bpdc_ram_macro_1r1w #(
    parameter  int unsigned DEPTH        = 16384,
    parameter  int unsigned WIDTH        = 14,
    // 0 picks the cheapest tile, 1 to NumKinds force one entry of the table
    parameter  int unsigned MACRO        = 0,
    // 1 to 4 cycles from re_i to rdata_o
    parameter  int unsigned READ_LATENCY = 1,
    localparam int unsigned AddrW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Tile choice
  // ===========================================================================

  localparam int unsigned First = bpdc_ram_macro_pkg::RegfileFirst;
  localparam int unsigned NumKinds = bpdc_ram_macro_pkg::RegfileKinds;

  localparam int unsigned Kind = (MACRO != 0) ? MACRO - 1 : bpdc_ram_macro_pkg::cheapest_kind(
      First, NumKinds, DEPTH, WIDTH
  );
  localparam int unsigned TileDepth = bpdc_ram_macro_pkg::TileDepths[First+Kind];
  localparam int unsigned TileWidth = bpdc_ram_macro_pkg::TileWidths[First+Kind];
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Pack = bpdc_ram_macro_pkg::pack_count(First + Kind, WIDTH);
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
  // Input stage
  // ===========================================================================

  localparam bit InStage = (READ_LATENCY >= 2);
  localparam bit MuxStage = (READ_LATENCY >= 3);
  localparam bit OutStage = (READ_LATENCY >= 4);

  if (READ_LATENCY < 1 || READ_LATENCY > 4) begin : g_bad_latency
    $error("READ_LATENCY out of range");
  end

  logic             tile_we;
  logic [AddrW-1:0] tile_waddr;
  logic [WIDTH-1:0] tile_wdata_in;
  logic             tile_re;
  logic [AddrW-1:0] tile_raddr;

  if (InStage) begin : g_in_stage
    logic             we_q;
    logic [AddrW-1:0] waddr_q;
    logic [WIDTH-1:0] wdata_q;
    logic             re_q;
    logic [AddrW-1:0] raddr_q;

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        we_q <= 1'b0;
        re_q <= 1'b0;
      end else begin
        we_q <= we_i;
        re_q <= re_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        waddr_q <= waddr_i;
        wdata_q <= wdata_i;
      end
      if (re_i) begin
        raddr_q <= raddr_i;
      end
    end

    assign tile_we       = we_q;
    assign tile_waddr    = waddr_q;
    assign tile_wdata_in = wdata_q;
    assign tile_re       = re_q;
    assign tile_raddr    = raddr_q;
  end else begin : g_in_direct
    assign tile_we       = we_i;
    assign tile_waddr    = waddr_i;
    assign tile_wdata_in = wdata_i;
    assign tile_re       = re_i;
    assign tile_raddr    = raddr_i;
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
  logic [     RowW-1:0] read_row_q;

  assign waddr_full      = FullAddrW'(tile_waddr);
  assign raddr_full      = FullAddrW'(tile_raddr);
  assign write_tile_addr = TileAddrW'(waddr_full >> PackW);
  assign read_tile_addr  = TileAddrW'(raddr_full >> PackW);
  assign write_row       = RowW'(waddr_full >> (PackW + TileAddrW));
  assign read_row        = RowW'(raddr_full >> (PackW + TileAddrW));
  assign write_slot      = (Pack > 1) ? SlotW'(waddr_full) : '0;

  // Row of the read in flight, for the output mux
  always_ff @(posedge clk_i) begin
    if (tile_re) begin
      read_row_q <= read_row;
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
      wdata_full[slot*WIDTH+:WIDTH] = tile_wdata_in;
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
    assign row_we = tile_we && (write_row == RowW'(r));
    assign row_re = tile_re && (read_row == RowW'(r));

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

  // A tile holds rdata_out while it is not read, so rdata_o keeps the last
  // read entry as the behavioural model does.
  logic [Pack*WIDTH-1:0] read_word;
  logic [WIDTH-1:0] read_entry;

  if (MuxStage) begin : g_mux_stage
    localparam int unsigned LowW = (RowW > 3) ? 3 : RowW;
    localparam int unsigned GroupW = (RowW > 3) ? RowW - 3 : 1;
    localparam int unsigned Groups = 2 ** (RowW - LowW);

    logic              read_q;
    logic [GroupW-1:0] group_q;
    logic [ WordW-1:0] group_rdata_q[Groups];

    always_ff @(posedge clk_i or negedge rst_n_i) begin
      if (!rst_n_i) begin
        read_q <= 1'b0;
      end else begin
        read_q <= tile_re;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        for (int unsigned g = 0; g < Groups; g++) begin
          group_rdata_q[g] <= row_rdata[g*(2**LowW)+32'(read_row_q[LowW-1:0])];
        end
        group_q <= GroupW'(32'(read_row_q) >> LowW);
      end
    end

    assign read_word = group_rdata_q[group_q][Pack*WIDTH-1:0];
  end else begin : g_mux_direct
    assign read_word = row_rdata[read_row_q][Pack*WIDTH-1:0];
  end

  if (Pack > 1) begin : g_unpack
    logic [SlotW-1:0] read_slot_q;
    logic [SlotW-1:0] out_slot;
    logic [Pack-1:0][WIDTH-1:0] read_entries;

    always_ff @(posedge clk_i) begin
      if (tile_re) begin
        read_slot_q <= SlotW'(raddr_full);
      end
    end

    // read_slot_q only moves with a read, so this copy follows the groups
    bpdc_ram_pipe_stage #(
        .WIDTH   (SlotW),
        .REGISTER(MuxStage)
    ) u_slot_stage (
        .clk_i (clk_i),
        .data_i(read_slot_q),
        .data_o(out_slot)
    );

    assign read_entries = read_word;
    assign read_entry   = read_entries[out_slot];
  end else begin : g_whole
    assign read_entry = read_word;
  end

  // The stages before hold their words between reads
  bpdc_ram_pipe_stage #(
      .WIDTH   (WIDTH),
      .REGISTER(OutStage)
  ) u_out_stage (
      .clk_i (clk_i),
      .data_i(read_entry),
      .data_o(rdata_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT_KNOWN(a_we_known, we_i, clk_i, 1'b1)
  `BPDC_ASSERT_KNOWN(a_re_known, re_i, clk_i, 1'b1)
  `BPDC_ASSERT(a_waddr_range, !we_i || (32'(waddr_i) < DEPTH), clk_i, 1'b1)
  `BPDC_ASSERT(a_raddr_range, !re_i || (32'(raddr_i) < DEPTH), clk_i, 1'b1)

endmodule

`endif
