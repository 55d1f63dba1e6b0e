# =============================================================================
# itr-005.eqy : error width cast mutant against the CORDIC
# =============================================================================
# Assertions are left out because they do not drive any output. The solver
# works on an and-inverter graph, which merges the shift-add rotation that
# both copies share and that plain SAT does not finish in minutes.

[gold]
read_slang rtl/flw_pkg.sv rtl/itr/flw_itr_pkg.sv gold/rtl/itr/flw_itr_cordic.sv --ignore-assertions --top flw_itr_cordic
prep -top flw_itr_cordic

[gate]
read_slang rtl/flw_pkg.sv rtl/itr/flw_itr_pkg.sv rtl/itr/flw_itr_cordic.sv --ignore-assertions --top flw_itr_cordic
prep -top flw_itr_cordic

[strategy pdr]
use sby
engine abc pdr
