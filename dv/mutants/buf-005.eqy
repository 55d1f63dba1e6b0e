# =============================================================================
# buf-005.eqy : lane loop bound mutant against the merge engine
# =============================================================================
# Assertions are left out because they do not drive any output. The extra
# iteration writes a lane past the end of the row, which elaboration drops, so
# both copies come out with the same cells.
#
# With every register as a cut point the engine falls into hundreds of
# partitions, more than the partitioner writes in the time limit, so the
# whole engine is one partition. Both copies start from zero with every
# undefined value at zero, so that register correspondence can pair their
# registers before the property search.

[gold]
read_slang rtl/flw_pkg.sv gold/rtl/buf/flw_buf_merge.sv --ignore-assertions --top flw_buf_merge
prep -top flw_buf_merge
setundef -zero -init

[gate]
read_slang rtl/flw_pkg.sv rtl/buf/flw_buf_merge.sv --ignore-assertions --top flw_buf_merge
prep -top flw_buf_merge
setundef -zero -init

[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *_r

[partition *]
merge *

[strategy abc]
use sby
engine abc &get -n; &scorr; &put; pdr
xprop off
