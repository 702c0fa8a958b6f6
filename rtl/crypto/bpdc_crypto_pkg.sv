// =============================================================================
// bpdc_crypto_pkg.sv : AES and GF(2^128) helpers
// =============================================================================

package bpdc_crypto_pkg;

  localparam int unsigned AesRounds = 14;
  localparam int unsigned BlockW = 128;
  localparam int unsigned AesKeyW = 256;

  // Requesters of the AES pipeline
  typedef enum logic [1:0] {
    AES_RX     = 2'd0,
    AES_TX     = 2'd1,
    AES_COMMIT = 2'd2
  } bpdc_aes_user_e;

  typedef struct packed {
    bpdc_aes_user_e user;
    logic           j0;
  } bpdc_aes_tag_t;

  // Marks carried beside each delayed receive word
  typedef struct packed {
    logic key_ok;
    logic decrypt;
    logic upper;
    logic pop;
    logic skip;
    logic tag_end;
  } bpdc_rx_mark_t;

  // ===========================================================================
  // AES round steps (byte 0 in bits 127:120, column-major state)
  // ===========================================================================

  function automatic logic [7:0] xtime(input logic [7:0] b);
    return {b[6:0], 1'b0} ^ (b[7] ? 8'h1B : 8'h00);
  endfunction

  function automatic logic [31:0] mix_column(input logic [31:0] col);
    logic [7:0] a0, a1, a2, a3;
    {a0, a1, a2, a3} = col;
    return {
      xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3,
      a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3,
      a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3,
      xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3)
    };
  endfunction

  function automatic logic [127:0] shift_rows(input logic [127:0] state);
    logic [127:0] shifted;
    for (int col = 0; col < 4; col++) begin
      for (int row = 0; row < 4; row++) begin
        shifted[127-8*(row+4*col)-:8] = state[127-8*(row+4*((col+row)%4))-:8];
      end
    end
    return shifted;
  endfunction

  function automatic logic [127:0] mix_columns(input logic [127:0] state);
    logic [127:0] mixed;
    for (int col = 0; col < 4; col++) begin
      mixed[127-32*col-:32] = mix_column(state[127-32*col-:32]);
    end
    return mixed;
  endfunction

  // Round constant of round key 2j (j = 1 to 7)
  function automatic logic [7:0] rcon(input int unsigned j);
    return 8'(1 << (j - 1));
  endfunction

  // ===========================================================================
  // GF(2^128) in GCM bit order (bit 127 of a block is the x^0 coefficient)
  // ===========================================================================

  function automatic logic [127:0] reflect128(input logic [127:0] value);
    logic [127:0] reflected;
    for (int i = 0; i < 128; i++) begin
      reflected[i] = value[127-i];
    end
    return reflected;
  endfunction

  function automatic logic [62:0] clmul32(input logic [31:0] a, input logic [31:0] b);
    logic [62:0] product;
    product = '0;
    for (int i = 0; i < 32; i++) begin
      for (int j = 0; j < 32; j++) begin
        product[i+j] ^= a[i] & b[j];
      end
    end
    return product;
  endfunction

  // One Karatsuba step: r = h.z^2w + (m + h + l).z^w + l
  function automatic logic [126:0] karatsuba64(input logic [62:0] high, input logic [62:0] mid,
                                               input logic [62:0] low);
    logic [126:0] result;
    result = {64'd0, low} ^ {high, 64'd0};
    result[94:32] ^= mid ^ high ^ low;
    return result;
  endfunction

  function automatic logic [254:0] karatsuba128(input logic [126:0] high, input logic [126:0] mid,
                                                input logic [126:0] low);
    logic [254:0] result;
    result = {128'd0, low} ^ {high, 128'd0};
    result[190:64] ^= mid ^ high ^ low;
    return result;
  endfunction

  // Reduction modulo x^128 + x^7 + x^2 + x + 1, in polynomial bit order
  function automatic logic [127:0] gf_reduce(input logic [254:0] product);
    logic [254:0] folded;
    folded = product;
    for (int i = 254; i >= 128; i--) begin
      folded[i-128] ^= folded[i];
      folded[i-127] ^= folded[i];
      folded[i-126] ^= folded[i];
      folded[i-121] ^= folded[i];
    end
    return folded[127:0];
  endfunction

endpackage
