# =============================================================================
# sync-010.eqy : delay-line bound mutant against the sync unit
# =============================================================================
# The mutant's extra step writes past the top of the packed delay line, which
# has no effect, so the two copies keep the same registers. The capture side
# is left as a black box in both, because the mutant does not reach it.

[gold]
read_slang rtl/flw_pkg.sv rtl/flw_code_pkg.sv rtl/sync/flw_sync_pkg.sv rtl/common/flw_fifo.sv rtl/sync/flw_sync_capture.sv gold/rtl/sync/flw_sync.sv --ignore-assertions --blackboxed-module flw_sync_capture --top flw_sync
prep -top flw_sync

[gate]
read_slang rtl/flw_pkg.sv rtl/flw_code_pkg.sv rtl/sync/flw_sync_pkg.sv rtl/common/flw_fifo.sv rtl/sync/flw_sync_capture.sv rtl/sync/flw_sync.sv --ignore-assertions --blackboxed-module flw_sync_capture --top flw_sync
prep -top flw_sync

[strategy sat]
use sat
