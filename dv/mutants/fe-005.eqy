# =============================================================================
# fe-005.eqy : TA background level cast mutant against the front end
# =============================================================================
# Assertions are left out because they do not drive any output. The level is
# cut to DEV_W - 1 bits by its declaration whatever width the cast gives, so
# both copies keep the same registers and the same logic into them.

[gold]
read_slang rtl/flw_pkg.sv rtl/regs/flw_regs_pkg.sv rtl/fe/flw_fe_pkg.sv gold/rtl/fe/flw_fe.sv --ignore-assertions --top flw_fe
prep -top flw_fe

[gate]
read_slang rtl/flw_pkg.sv rtl/regs/flw_regs_pkg.sv rtl/fe/flw_fe_pkg.sv rtl/fe/flw_fe.sv --ignore-assertions --top flw_fe
prep -top flw_fe

[strategy sat]
use sat
