// =============================================================================
// bpdc_default.f : default build at the largest sizes
// =============================================================================

-f rtl/bpdc_src.f
