# =============================================================================
# bpdc_tmr_delivery.sby : transport timers delivered within the bound
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 68

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D BPDC_NO_SVA -I common --top bpdc_tmr_delivery_fv bpdc_pkg.sv bpdc_ram_1r1w.sv bpdc_fifo_sync.sv bpdc_tmr_buckets.sv bpdc_tmr_delivery_fv.sv
prep -top bpdc_tmr_delivery_fv

[files]
common/bpdc_assert.svh ../../../rtl/common/bpdc_assert.svh
../../../rtl/pkg/bpdc_pkg.sv
../../../rtl/common/bpdc_ram_1r1w.sv
../../../rtl/common/bpdc_fifo_sync.sv
../../../rtl/timer_wheel/bpdc_tmr_buckets.sv
bpdc_tmr_delivery_fv.sv
