# =============================================================================
# bpdc_rx_transport.sby : delivery at most once, inside the window
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 21

[engines]
smtbmc bitwuzla

[script]
read_slang -D BPDC_NO_SVA -I common --top bpdc_rx_transport_fv bpdc_pkg.sv bpdc_ram_1r1w.sv bpdc_fifo_sync.sv bpdc_rxt_pkg.sv bpdc_rxt_rules.sv bpdc_rxt_ctl_build.sv bpdc_rx_transport.sv bpdc_rx_transport_fv.sv
prep -top bpdc_rx_transport_fv

[files]
common/bpdc_assert.svh ../../../rtl/common/bpdc_assert.svh
../../../rtl/pkg/bpdc_pkg.sv
../../../rtl/common/bpdc_ram_1r1w.sv
../../../rtl/common/bpdc_fifo_sync.sv
../../../rtl/rx_transport/bpdc_rxt_pkg.sv
../../../rtl/rx_transport/bpdc_rxt_rules.sv
../../../rtl/rx_transport/bpdc_rxt_ctl_build.sv
../../../rtl/rx_transport/bpdc_rx_transport.sv
bpdc_rx_transport_inst.svh
bpdc_rx_transport_fv.sv
