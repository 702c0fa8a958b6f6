# =============================================================================
# bpdc_mutant_31.sby : GHASH flush flag reset value, proved unobservable
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D BPDC_NO_SVA -I common --unroll-limit=100000 --top bpdc_mutant_31_miter bpdc_crypto_pkg.sv bpdc_gf128_mul.sv bpdc_crypto_ghash.sv bpdc_crypto_ghash_mutant.sv bpdc_mutant_31_miter.sv
prep -top bpdc_mutant_31_miter

[files]
common/bpdc_assert.svh @ROOT@/rtl/common/bpdc_assert.svh
@ROOT@/rtl/crypto/bpdc_crypto_pkg.sv
@ROOT@/rtl/crypto/bpdc_gf128_mul.sv
@ROOT@/rtl/crypto/bpdc_crypto_ghash.sv
@MUTANT@/bpdc_crypto_ghash_mutant.sv
@ROOT@/dv/formal/sby/bpdc_ghash_inst.svh
@ROOT@/dv/formal/eqy/bpdc_miter_init.svh
@ROOT@/dv/formal/eqy/bpdc_mutant_31_miter.sv
