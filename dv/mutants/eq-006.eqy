# =============================================================================
# eq-006.eqy : error clamp mutant against the LMS block
# =============================================================================
# Assertions are left out because they do not drive any output. The clamped
# error is named in both copies so that the multiplier is cut from the clamp.

[gold]
read_slang rtl/flw_pkg.sv rtl/eq/flw_eq_pkg.sv gold/rtl/eq/flw_eq_lms.sv --ignore-assertions --top flw_eq_lms
prep -top flw_eq_lms
autoname t:$mul %ci1:+[A] w:* %i

[gate]
read_slang rtl/flw_pkg.sv rtl/eq/flw_eq_pkg.sv rtl/eq/flw_eq_lms.sv --ignore-assertions --top flw_eq_lms
prep -top flw_eq_lms
autoname t:$mul %ci1:+[A] w:* %i

[strategy sat]
use sat
