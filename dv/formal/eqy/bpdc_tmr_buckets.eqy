# =============================================================================
# bpdc_tmr_buckets.eqy : timer buckets against one mutated copy
# =============================================================================

[gold]
read_slang -DBPDC_NO_SVA -I@ROOT@/rtl/common @ROOT@/rtl/pkg/bpdc_pkg.sv @ROOT@/rtl/common/bpdc_ram_1r1w.sv @ROOT@/rtl/common/bpdc_fifo_sync.sv @ROOT@/rtl/timer_wheel/bpdc_tmr_buckets.sv --top bpdc_tmr_buckets
prep -top bpdc_tmr_buckets
memory -nomap

[gate]
read_slang -DBPDC_NO_SVA -I@ROOT@/rtl/common @ROOT@/rtl/pkg/bpdc_pkg.sv @ROOT@/rtl/common/bpdc_ram_1r1w.sv @ROOT@/rtl/common/bpdc_fifo_sync.sv @MUTANT@/bpdc_tmr_buckets.sv --top bpdc_tmr_buckets
prep -top bpdc_tmr_buckets
memory -nomap

[strategy sat]
use sat
depth 5
