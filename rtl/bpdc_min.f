// =============================================================================
// bpdc_min.f : minimum build at the smallest legal sizes
// =============================================================================

-f rtl/bpdc_src.f
-GNUM_STREAMS=16
-GWINDOW=16
-GNUM_RECORDS=1024
-GNUM_PHASORS=4
-GRETX_BYTES=65536
-GTX_ENTRIES=128
