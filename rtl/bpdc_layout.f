// =============================================================================
// bpdc_layout.f : layout build at the sizes placed and routed
// =============================================================================

-f rtl/bpdc_src.f
-GNUM_STREAMS=64
-GWINDOW=64
-GNUM_RECORDS=1024
-GNUM_PHASORS=12
-GRETX_BYTES=65536
-GTX_ENTRIES=128
