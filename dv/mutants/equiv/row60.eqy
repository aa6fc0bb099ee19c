# ============================================================================
# row60.eqy : match and strategy of the row 60 proof
# ============================================================================
# run.sh writes the gold and gate sections ahead of these, because they list
# every RTL file.

[match alc_siso]
gold-nomatch *par_o
gate-nomatch *par_o

[strategy sat]
use sat
depth 5
