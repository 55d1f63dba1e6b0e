# =============================================================================
# buf-005.eqy : lane loop bound mutant against the merge engine
# =============================================================================
# Assertions are left out because they do not drive any output. The extra
# iteration writes a lane past the end of the row, which elaboration drops, so
# both copies come out with the same cells. Every register is turned into a
# pair of ports of the same name in both copies, so the proof is one
# combinational comparison rather than hundreds of partitions, which ABC's
# structural hashing settles at once.

[gold]
read_slang rtl/flw_pkg.sv gold/rtl/buf/flw_buf_merge.sv --ignore-assertions --top flw_buf_merge
prep -top flw_buf_merge
memory
dffunmap
expose -evert-dff
opt_clean -purge

[gate]
read_slang rtl/flw_pkg.sv rtl/buf/flw_buf_merge.sv --ignore-assertions --top flw_buf_merge
prep -top flw_buf_merge
memory
dffunmap
expose -evert-dff
opt_clean -purge

[partition *]
merge *

[strategy abc]
use sby
depth 1
engine abc pdr
