# =============================================================================
# bpdc_subst_reread.sby : no job ends on an anchor after a record
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D BPDC_NO_SVA -I common --unroll-limit=100000 --top bpdc_subst_reread_fv bpdc_pkg.sv bpdc_mul_pipe.sv bpdc_ram_1r1w.sv bpdc_ram_sp.sv bpdc_ram_read_stage.sv bpdc_secded_enc.sv bpdc_secded_dec_free.sv bpdc_fifo_sync.sv bpdc_subst_add.sv bpdc_subst_cordic_stage.sv bpdc_subst_rotate.sv bpdc_subst_vector.sv bpdc_subst_interp.sv bpdc_subst_angle.sv bpdc_subst_issue.sv bpdc_subst_copy.sv bpdc_subst_front.sv bpdc_subst_back.sv bpdc_subst_fill.sv bpdc_subst_out.sv bpdc_subst.sv bpdc_subst_reread_fv.sv
prep -top bpdc_subst_reread_fv

[files]
common/bpdc_assert.svh ../../../rtl/common/bpdc_assert.svh
../../../rtl/pkg/bpdc_pkg.sv
../../../rtl/common/bpdc_mul_pipe.sv
../../../rtl/common/bpdc_ram_1r1w.sv
../../../rtl/common/bpdc_ram_sp.sv
../../../rtl/common/bpdc_ram_read_stage.sv
../../../rtl/common/bpdc_secded_enc.sv
bpdc_secded_dec_free.sv
../../../rtl/common/bpdc_fifo_sync.sv
../../../rtl/subst/bpdc_subst_add.sv
../../../rtl/subst/bpdc_subst_cordic_stage.sv
../../../rtl/subst/bpdc_subst_rotate.sv
../../../rtl/subst/bpdc_subst_vector.sv
../../../rtl/subst/bpdc_subst_interp.sv
../../../rtl/subst/bpdc_subst_angle.sv
../../../rtl/subst/bpdc_subst_issue.sv
../../../rtl/subst/bpdc_subst_copy.sv
../../../rtl/subst/bpdc_subst_front.sv
../../../rtl/subst/bpdc_subst_back.sv
../../../rtl/subst/bpdc_subst_fill.sv
../../../rtl/subst/bpdc_subst_out.sv
../../../rtl/subst/bpdc_subst.sv
bpdc_subst_inst.svh
bpdc_subst_reread_fv.sv
