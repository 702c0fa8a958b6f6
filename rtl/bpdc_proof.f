// =============================================================================
// bpdc_proof.f : proof build at the formal sizes
// =============================================================================

-f rtl/bpdc_src.f
-GNUM_STREAMS=4
-GWINDOW=8
-GNUM_RECORDS=16
-GNUM_PHASORS=4
-GRETX_BYTES=65536
-GTX_ENTRIES=128
