# =============================================================================
# bpdc_ctrl_host_rx.eqy : host receive buffer against one mutated copy
# =============================================================================

[gold]
read_slang -DBPDC_NO_SVA -I@ROOT@/rtl/common @ROOT@/rtl/pkg/bpdc_pkg.sv @ROOT@/rtl/common/bpdc_ram_1r1w.sv @ROOT@/rtl/common/bpdc_fifo_sync.sv @ROOT@/rtl/ctrl/bpdc_ctrl_host_rx.sv --top bpdc_ctrl_host_rx
prep -top bpdc_ctrl_host_rx
memory -nomap

[gate]
read_slang -DBPDC_NO_SVA -I@ROOT@/rtl/common @ROOT@/rtl/pkg/bpdc_pkg.sv @ROOT@/rtl/common/bpdc_ram_1r1w.sv @ROOT@/rtl/common/bpdc_fifo_sync.sv @MUTANT@/bpdc_ctrl_host_rx.sv --top bpdc_ctrl_host_rx
prep -top bpdc_ctrl_host_rx
memory -nomap

[strategy sat]
use sat
depth 5
