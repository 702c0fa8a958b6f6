// =============================================================================
// bpdc_crypto_keys.sv : key slots, key commit and GHASH powers
// =============================================================================

`include "bpdc_assert.svh"

module bpdc_crypto_keys
  import bpdc_pkg::*;
  import bpdc_crypto_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 514
) (
    input  logic                               clk_i,
    input  logic                               rst_n_i,
    input  logic                               key_wr_valid_i,
    input  bpdc_key_wr_t                       key_wr_i,
    output logic                               busy_o,
    // Hash key through the AES pipeline
    output logic                               aes_req_o,
    output logic         [ AesKeyW-1:0]        aes_key_o,
    input  logic                               aes_gnt_i,
    input  logic                               aes_done_i,
    input  logic         [  BlockW-1:0]        aes_block_i,
    // Powers through the transmit GHASH multiplier
    output logic                               mul_valid_o,
    input  logic                               mul_ready_i,
    output logic         [  BlockW-1:0]        mul_a_o,
    output logic         [  BlockW-1:0]        mul_b_o,
    input  logic                               mul_done_i,
    input  logic         [  BlockW-1:0]        mul_product_i,
    // Lookups, receive first
    input  logic                               rx_lookup_i,
    input  logic         [KeySlotW-1:0]        rx_slot_i,
    input  logic                               rx_phase_i,
    output logic                               rx_valid_o,
    input  logic                               tx_lookup_i,
    input  logic         [KeySlotW-1:0]        tx_slot_i,
    input  logic                               tx_phase_i,
    output logic                               tx_grant_o,
    output logic                               tx_valid_o,
    // Key and powers of the last granted lookup, one cycle after it
    output logic         [ AesKeyW-1:0]        key_o,
    output logic         [         3:0][127:0] powers_o
);

  localparam int unsigned Entries = 2 * NUM_SLOTS;
  localparam int unsigned AddrW = $clog2(Entries);
  localparam int unsigned EntryW = AesKeyW + 4 * BlockW;

  typedef enum logic [2:0] {
    COMMIT_IDLE,
    COMMIT_HASH_KEY,
    COMMIT_WAIT_KEY,
    COMMIT_SQUARE,
    COMMIT_WAIT_SQUARE,
    COMMIT_CUBE,
    COMMIT_FOURTH,
    COMMIT_WRITE
  } commit_state_e;

  commit_state_e                      state_q;
  logic          [  AddrW-1:0]        commit_addr_q;
  logic          [AesKeyW-1:0]        commit_key_q;
  logic          [        3:0][127:0] commit_powers_q;
  logic          [        1:0]        products_q;
  logic          [Entries-1:0]        valid_q;

  logic                               products_done;
  logic                               write_waits;
  logic                               write;
  logic          [  AddrW-1:0]        waddr;
  logic                               read;
  logic          [  AddrW-1:0]        raddr;
  logic          [ EntryW-1:0]        rdata;

  // ===========================================================================
  // Commit
  // ===========================================================================

  // The slot and phase become unusable at the commit and usable again only
  // with the write of the key and all four powers
  assign waddr = {(AddrW - 1)'(key_wr_i.slot), key_wr_i.phase};

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q    <= COMMIT_IDLE;
      products_q <= '0;
    end else begin
      unique case (state_q)
        COMMIT_IDLE: begin
          if (key_wr_valid_i) begin
            state_q <= COMMIT_HASH_KEY;
          end
        end
        COMMIT_HASH_KEY: begin
          if (aes_gnt_i) begin
            state_q <= COMMIT_WAIT_KEY;
          end
        end
        COMMIT_WAIT_KEY: begin
          if (aes_done_i) begin
            state_q <= COMMIT_SQUARE;
          end
        end
        COMMIT_SQUARE: begin
          if (mul_ready_i) begin
            state_q <= COMMIT_WAIT_SQUARE;
          end
        end
        COMMIT_WAIT_SQUARE: begin
          if (mul_done_i) begin
            state_q <= COMMIT_CUBE;
          end
        end
        COMMIT_CUBE: begin
          if (mul_ready_i) begin
            state_q    <= COMMIT_FOURTH;
            products_q <= 2'd0;
          end
        end
        COMMIT_FOURTH: begin
          if (mul_ready_i) begin
            state_q <= COMMIT_WRITE;
          end
          if (mul_done_i) begin
            products_q <= products_q + 2'd1;
          end
        end
        COMMIT_WRITE: begin
          if (mul_done_i) begin
            products_q <= products_q + 2'd1;
          end
          if (write) begin
            state_q <= COMMIT_IDLE;
          end
        end
        default: state_q <= COMMIT_IDLE;
      endcase
    end
  end

  // Products return in issue order: square, then cube, then fourth power
  always_ff @(posedge clk_i) begin
    if (state_q == COMMIT_IDLE && key_wr_valid_i) begin
      commit_addr_q <= waddr;
      commit_key_q  <= key_wr_i.key;
    end
    if (state_q == COMMIT_WAIT_KEY && aes_done_i) begin
      commit_powers_q[0] <= aes_block_i;
    end
    if (mul_done_i) begin
      if (state_q == COMMIT_WAIT_SQUARE) begin
        commit_powers_q[1] <= mul_product_i;
      end else if (products_q == 2'd0) begin
        commit_powers_q[2] <= mul_product_i;
      end else begin
        commit_powers_q[3] <= mul_product_i;
      end
    end
  end

  assign busy_o = state_q != COMMIT_IDLE;
  assign aes_req_o = state_q == COMMIT_HASH_KEY;
  assign aes_key_o = commit_key_q;

  assign mul_valid_o = (state_q == COMMIT_SQUARE) || (state_q == COMMIT_CUBE)
      || (state_q == COMMIT_FOURTH);
  assign mul_a_o = (state_q == COMMIT_SQUARE) ? commit_powers_q[0] : commit_powers_q[1];
  assign mul_b_o = (state_q == COMMIT_FOURTH) ? commit_powers_q[1] : commit_powers_q[0];

  // Lookups own the port, so the write waits for a cycle without one. The
  // fourth power is held in its register while it waits.
  assign products_done = products_q + 2'(mul_done_i) == 2'd2;
  assign write_waits = (state_q == COMMIT_WRITE) && products_done && read;
  assign write = (state_q == COMMIT_WRITE) && products_done && !read;

  // ===========================================================================
  // Key RAM and phase valid bits
  // ===========================================================================

  logic [EntryW-1:0] wdata;

  always_comb begin
    wdata = {commit_key_q, commit_powers_q};
    if (mul_done_i) begin
      wdata[4*BlockW-1-:BlockW] = mul_product_i;
    end
  end

  assign read = rx_lookup_i || tx_lookup_i;
  assign raddr = rx_lookup_i ? {(AddrW - 1)'(rx_slot_i), rx_phase_i}
                             : {(AddrW - 1)'(tx_slot_i), tx_phase_i};
  assign tx_grant_o = tx_lookup_i && !rx_lookup_i;

  bpdc_ram_sp #(
      .DEPTH(Entries),
      .WIDTH(EntryW)
  ) u_key_ram (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .en_i   (read || write),
      .we_i   (write),
      .addr_i (write ? commit_addr_q : raddr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  assign key_o    = rdata[EntryW-1-:AesKeyW];
  assign powers_o = rdata[4*BlockW-1:0];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= '0;
    end else if (state_q == COMMIT_IDLE && key_wr_valid_i) begin
      valid_q[waddr] <= 1'b0;
    end else if (write) begin
      valid_q[commit_addr_q] <= 1'b1;
    end
  end

  // Sampled in the cycle of the RAM read. A write never shares that cycle,
  // so the bit and the data always belong to the same commit.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rx_valid_o <= 1'b0;
      tx_valid_o <= 1'b0;
    end else begin
      if (rx_lookup_i) begin
        rx_valid_o <= valid_q[raddr];
      end
      if (tx_grant_o) begin
        tx_valid_o <= valid_q[raddr];
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `BPDC_ASSERT(a_slot_range, key_wr_valid_i |-> 32'(key_wr_i.slot) < NUM_SLOTS, clk_i, rst_n_i)
  `BPDC_ASSERT(a_commit_idle, key_wr_valid_i |-> !busy_o, clk_i, rst_n_i)
  `BPDC_ASSERT(a_rx_range, rx_lookup_i |-> 32'(rx_slot_i) < NUM_SLOTS, clk_i, rst_n_i)
  `BPDC_ASSERT(a_tx_range, tx_lookup_i |-> 32'(tx_slot_i) < NUM_SLOTS, clk_i, rst_n_i)
  `BPDC_ASSERT(a_aes_expected, aes_done_i |-> state_q == COMMIT_WAIT_KEY, clk_i, rst_n_i)
  `BPDC_ASSERT_KNOWN(a_ctrl_known, {key_wr_valid_i, rx_lookup_i, tx_lookup_i, aes_gnt_i,
                                    aes_done_i, mul_ready_i, mul_done_i}, clk_i, rst_n_i)

  `BPDC_ASSERT(a_write_alone, write |-> !read, clk_i, rst_n_i)

  // Receive lookups are two cycles apart and transmit lookups four, so the
  // write waits at most three cycles
  `BPDC_ASSERT(a_write_wait, not (write_waits [* 4]), clk_i, rst_n_i)

  `BPDC_COVER(c_hash_key_waits, aes_req_o && !aes_gnt_i, clk_i, rst_n_i)
  `BPDC_COVER(c_write_waits, write_waits, clk_i, rst_n_i)
  `BPDC_COVER(c_tx_lookup_waits, tx_lookup_i && rx_lookup_i, clk_i, rst_n_i)

endmodule
