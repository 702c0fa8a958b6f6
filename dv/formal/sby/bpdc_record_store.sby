# =============================================================================
# bpdc_record_store.sby : records owned once, reservations covered
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 33

[engines]
smtbmc bitwuzla

[script]
read_slang -D BPDC_NO_SVA -I common --top bpdc_record_store_fv bpdc_pkg.sv bpdc_ram_1r1w.sv bpdc_record_store_free.sv bpdc_record_store_fv.sv
prep -top bpdc_record_store_fv

[files]
common/bpdc_assert.svh ../../../rtl/common/bpdc_assert.svh
../../../rtl/pkg/bpdc_pkg.sv
../../../rtl/common/bpdc_ram_1r1w.sv
../../../rtl/record_store/bpdc_record_store_free.sv
bpdc_record_store_fv.sv
