# =============================================================================
# bpdc_timer_wheel.sby : slots close in increasing time
# =============================================================================

[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 110
cover: mode cover
cover: depth 110
prove: mode prove
prove: depth 2

[engines]
smtbmc yices

[script]
bmc: read_slang -D BPDC_NO_SVA -I common --top bpdc_timer_wheel_fv bpdc_pkg.sv bpdc_ram_1r1w.sv bpdc_fifo_sync.sv bpdc_mul_pipe.sv bpdc_slot_delay.sv bpdc_slot_map.sv bpdc_slot_back.sv bpdc_close_track.sv bpdc_tmr_buckets.sv bpdc_timer_wheel.sv bpdc_timer_wheel_fv.sv
~bmc: read_slang -D BPDC_NO_SVA -D BPDC_FV_MAP_CONTRACT -I common --top bpdc_timer_wheel_fv bpdc_pkg.sv bpdc_ram_1r1w.sv bpdc_fifo_sync.sv bpdc_mul_pipe.sv bpdc_slot_delay.sv bpdc_slot_map.sv bpdc_slot_back.sv bpdc_close_track.sv bpdc_tmr_buckets.sv bpdc_timer_wheel.sv bpdc_timer_wheel_fv.sv
prep -top bpdc_timer_wheel_fv

[files]
common/bpdc_assert.svh ../../../rtl/common/bpdc_assert.svh
../../../rtl/pkg/bpdc_pkg.sv
../../../rtl/common/bpdc_ram_1r1w.sv
../../../rtl/common/bpdc_fifo_sync.sv
../../../rtl/common/bpdc_mul_pipe.sv
../../../rtl/aligner/bpdc_slot_delay.sv
../../../rtl/aligner/bpdc_slot_map.sv
../../../rtl/aligner/bpdc_slot_back.sv
../../../rtl/timer_wheel/bpdc_close_track.sv
../../../rtl/timer_wheel/bpdc_tmr_buckets.sv
../../../rtl/timer_wheel/bpdc_timer_wheel.sv
bpdc_timer_wheel_fv.sv
