# =============================================================================
# bpdc_tx_transport.sby : retransmit entry freed by ack or abandon, never resent
# =============================================================================

[tasks]
bmc
cover
prove
pdr

[options]
bmc: mode bmc
cover: mode cover
prove: mode prove
pdr: mode prove
bmc: depth 22
cover: depth 22
prove: depth 8

[engines]
~pdr: smtbmc yices
pdr: abc pdr

[script]
bmc: read_slang -D BPDC_NO_SVA -G READ_LATENCY=1 -I common --top bpdc_tx_transport_fv bpdc_pkg.sv bpdc_ram_macro_1r1w.sv bpdc_ram_macro_sp.sv bpdc_ram_1r1w.sv bpdc_ram_read_stage.sv bpdc_ram_sp.sv bpdc_fifo_sync.sv bpdc_tx_retx_ack.sv bpdc_tx_retx_read.sv bpdc_tx_retx_epoch.sv bpdc_tx_retx_walk.sv bpdc_tx_retx_search.sv bpdc_tx_retx_timer.sv bpdc_tx_retx.sv bpdc_tx_transport.sv bpdc_tx_transport_fv.sv
cover: read_slang -D BPDC_NO_SVA -G READ_LATENCY=1 -I common --top bpdc_tx_transport_fv bpdc_pkg.sv bpdc_ram_macro_1r1w.sv bpdc_ram_macro_sp.sv bpdc_ram_1r1w.sv bpdc_ram_read_stage.sv bpdc_ram_sp.sv bpdc_fifo_sync.sv bpdc_tx_retx_ack.sv bpdc_tx_retx_read.sv bpdc_tx_retx_epoch.sv bpdc_tx_retx_walk.sv bpdc_tx_retx_search.sv bpdc_tx_retx_timer.sv bpdc_tx_retx.sv bpdc_tx_transport.sv bpdc_tx_transport_fv.sv
prove: read_slang -D BPDC_NO_SVA -G READ_LATENCY=4 -I common --top bpdc_tx_transport_fv bpdc_pkg.sv bpdc_ram_macro_1r1w.sv bpdc_ram_macro_sp.sv bpdc_ram_1r1w.sv bpdc_ram_read_stage.sv bpdc_ram_sp.sv bpdc_fifo_sync.sv bpdc_tx_retx_ack.sv bpdc_tx_retx_read.sv bpdc_tx_retx_epoch.sv bpdc_tx_retx_walk.sv bpdc_tx_retx_search.sv bpdc_tx_retx_timer.sv bpdc_tx_retx.sv bpdc_tx_transport.sv bpdc_tx_transport_fv.sv
pdr: read_slang -D BPDC_NO_SVA -G READ_LATENCY=4 -I common --top bpdc_tx_transport_fv bpdc_pkg.sv bpdc_ram_macro_1r1w.sv bpdc_ram_macro_sp.sv bpdc_ram_1r1w.sv bpdc_ram_read_stage.sv bpdc_ram_sp.sv bpdc_fifo_sync.sv bpdc_tx_retx_ack.sv bpdc_tx_retx_read.sv bpdc_tx_retx_epoch.sv bpdc_tx_retx_walk.sv bpdc_tx_retx_search.sv bpdc_tx_retx_timer.sv bpdc_tx_retx.sv bpdc_tx_transport.sv bpdc_tx_transport_fv.sv
prep -top bpdc_tx_transport_fv
prove: flatten
pdr: flatten
prove: cutpoint w:*u_read.u_ring.rdata_o
pdr: cutpoint w:*u_read.u_ring.rdata_o
prove: opt_clean
pdr: opt_clean

[files]
common/bpdc_assert.svh ../../../rtl/common/bpdc_assert.svh
../../../rtl/pkg/bpdc_pkg.sv
../../../rtl/common/bpdc_ram_macro_1r1w.sv
../../../rtl/common/bpdc_ram_macro_sp.sv
../../../rtl/common/bpdc_ram_1r1w.sv
../../../rtl/common/bpdc_ram_read_stage.sv
../../../rtl/common/bpdc_ram_sp.sv
../../../rtl/common/bpdc_fifo_sync.sv
../../../rtl/tx_transport/bpdc_tx_retx_ack.sv
../../../rtl/tx_transport/bpdc_tx_retx_read.sv
../../../rtl/tx_transport/bpdc_tx_retx_epoch.sv
../../../rtl/tx_transport/bpdc_tx_retx_walk.sv
../../../rtl/tx_transport/bpdc_tx_retx_search.sv
../../../rtl/tx_transport/bpdc_tx_retx_timer.sv
../../../rtl/tx_transport/bpdc_tx_retx.sv
../../../rtl/tx_transport/bpdc_tx_transport.sv
bpdc_tx_transport_fv.sv
