// =============================================================================
// bpdc_macro_models.sv : behavioural models of the platform RAM macros
// =============================================================================

// Pins follow the platform's Liberty files. Contents start unknown. A tile
// holds its read data while it is not read, and a register file read of the
// word written in the same cycle returns the old word, as the RAM wrappers
// expect.

`timescale 1ps / 1ps

// -----------------------------------------------------------------------------
// One-port RAM
// -----------------------------------------------------------------------------

module bpdc_model_ram_sp #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned BITS  = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(WORDS)-1:0] addr_in,
    input  logic [         BITS-1:0] wd_in,
    output logic [         BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else if (we_in === 1'b0) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= 'x;
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end
  end

endmodule

// -----------------------------------------------------------------------------
// One-read-one-write register file with a bit mask
// -----------------------------------------------------------------------------

module bpdc_model_regfile #(
    parameter int unsigned WORDS = 128,
    parameter int unsigned BITS  = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(WORDS)-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(WORDS)-1:0] raddr_in,
    output logic [         BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule

// -----------------------------------------------------------------------------
// Macros by name
// -----------------------------------------------------------------------------

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  bpdc_model_ram_sp #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  bpdc_model_ram_sp #(
      .WORDS(256),
      .BITS (32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  bpdc_model_ram_sp #(
      .WORDS(256),
      .BITS (34)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  bpdc_model_ram_sp #(
      .WORDS(64),
      .BITS (256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  bpdc_model_ram_sp #(
      .WORDS(256),
      .BITS (256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  bpdc_model_ram_sp #(
      .WORDS(2048),
      .BITS (39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );
endmodule

module fakeregfile_32x46 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);
  bpdc_model_regfile #(
      .WORDS(32),
      .BITS (46)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);
  bpdc_model_regfile #(
      .WORDS(64),
      .BITS (64)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);
  bpdc_model_regfile #(
      .WORDS(128),
      .BITS (64)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );
endmodule
