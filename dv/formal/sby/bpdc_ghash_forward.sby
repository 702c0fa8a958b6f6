# =============================================================================
# bpdc_ghash_forward.sby : no GHASH take meets its lane's product
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D BPDC_NO_SVA -I common --unroll-limit=100000 --top bpdc_ghash_forward_fv bpdc_crypto_pkg.sv bpdc_gf128_mul.sv bpdc_crypto_ghash.sv bpdc_ghash_forward_fv.sv
prep -top bpdc_ghash_forward_fv

[files]
common/bpdc_assert.svh ../../../rtl/common/bpdc_assert.svh
../../../rtl/crypto/bpdc_crypto_pkg.sv
../../../rtl/crypto/bpdc_gf128_mul.sv
../../../rtl/crypto/bpdc_crypto_ghash.sv
bpdc_ghash_inst.svh
bpdc_ghash_forward_fv.sv
