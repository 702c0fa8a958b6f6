# =============================================================================
# bpdc_mutant_23.sby : frame end flag reset value, proved unobservable
# =============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D BPDC_NO_SVA -I common --top bpdc_mutant_23_miter bpdc_pkg.sv bpdc_tx_mac_side.sv bpdc_tx_mac_side_mutant.sv bpdc_mutant_23_miter.sv
prep -top bpdc_mutant_23_miter

[files]
common/bpdc_assert.svh @ROOT@/rtl/common/bpdc_assert.svh
@ROOT@/rtl/pkg/bpdc_pkg.sv
@ROOT@/rtl/tx_path/bpdc_tx_mac_side.sv
@MUTANT@/bpdc_tx_mac_side_mutant.sv
@ROOT@/dv/formal/eqy/bpdc_miter_init.svh
@ROOT@/dv/formal/eqy/bpdc_mutant_23_miter.sv
