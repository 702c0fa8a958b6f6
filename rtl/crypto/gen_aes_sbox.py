#!/usr/bin/env python3
# =============================================================================
# gen_aes_sbox.py : writes the AES S-box table module
# =============================================================================
"""Write bpdc_aes_sbox.sv from the S-box definition (inverse in GF(2^8), then
the affine map), so the table is computed here and not typed in."""

import pathlib
import sys


def gf_mul(a, b):
    product = 0
    for _ in range(8):
        if b & 1:
            product ^= a
        carry = a & 0x80
        a = (a << 1) & 0xFF
        if carry:
            a ^= 0x1B
        b >>= 1
    return product


def sbox_entry(x):
    inverse = 0
    if x:
        inverse = next(y for y in range(1, 256) if gf_mul(x, y) == 1)
    result = 0x63
    for shift in range(5):
        result ^= ((inverse << shift) | (inverse >> (8 - shift))) & 0xFF
    return result


def main():
    table = [sbox_entry(x) for x in range(256)]
    assert table[0x00] == 0x63 and table[0x53] == 0xED
    rows = "\n".join(f"      8'h{x:02X}:   out_o = 8'h{table[x]:02X};" for x in range(255))
    rows += f"\n      default: out_o = 8'h{table[255]:02X};"
    text = f"""// =============================================================================
// bpdc_aes_sbox.sv : AES S-box table
// =============================================================================

// Written by rtl/crypto/gen_aes_sbox.py. Do not edit.

module bpdc_aes_sbox (
    input  logic [7:0] in_i,
    output logic [7:0] out_o
);

  // Coverage is off over the table, because each of its 256 entries in
  // every instance of the pipeline would be a cover point of its own, and
  // the coverage build would take over an hour to compile
  // verilator coverage_off
  always_comb begin
    case (in_i)
{rows}
    endcase
  end
  // verilator coverage_on

endmodule
"""
    out = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else
                       pathlib.Path(__file__).with_name("bpdc_aes_sbox.sv"))
    out.write_text(text)


if __name__ == "__main__":
    main()
