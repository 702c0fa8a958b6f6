-f rtl/bpdc_src.f
