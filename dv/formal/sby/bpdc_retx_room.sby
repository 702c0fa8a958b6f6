# =============================================================================
# bpdc_retx_room.sby : a settled grant always finds room in its buffer
# =============================================================================

[tasks]
cover
prove
pdr

[options]
cover: mode cover
prove: mode prove
pdr: mode prove
cover: depth 20
prove: depth 12

[engines]
~pdr: smtbmc yices
pdr: abc pdr

[script]
read_slang -D BPDC_NO_SVA -I common --top bpdc_retx_room_fv bpdc_pkg.sv bpdc_ram_macro_1r1w.sv bpdc_ram_macro_sp.sv bpdc_ram_1r1w.sv bpdc_ram_read_stage.sv bpdc_ram_sp.sv bpdc_fifo_sync.sv bpdc_tx_retx_ack.sv bpdc_tx_retx_read.sv bpdc_tx_retx_epoch.sv bpdc_tx_retx_walk.sv bpdc_tx_retx_search.sv bpdc_tx_retx_timer.sv bpdc_tx_retx.sv bpdc_retx_room_fv.sv
prep -top bpdc_retx_room_fv
flatten
cutpoint w:*u_read.u_ring.rdata_o
opt_clean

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
bpdc_retx_room_fv.sv
