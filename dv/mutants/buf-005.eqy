# =============================================================================
# buf-005.eqy : lane loop bound mutant against the merge engine
# =============================================================================
# Assertions are left out because they do not drive any output. The extra
# iteration writes a lane past the end of the row, which elaboration drops, so
# both copies come out with the same cells. Internal names are purged and the
# remaining ones numbered alike, so that the partitions stay few and each one
# pairs identical logic.

[gold]
read_slang rtl/flw_pkg.sv gold/rtl/buf/flw_buf_merge.sv --ignore-assertions --top flw_buf_merge
prep -top flw_buf_merge
memory -nomap
opt_clean -purge
autoname

[gate]
read_slang rtl/flw_pkg.sv rtl/buf/flw_buf_merge.sv --ignore-assertions --top flw_buf_merge
prep -top flw_buf_merge
memory -nomap
opt_clean -purge
autoname

[strategy sat]
use sat
depth 1
