# M86 against the product: the default of the column's row sum select
#
# Every token's context bit matches exactly one of the two contexts, so the
# loop below the default always overrides it. The proof is made at the
# package's two contexts. A one-context build has the override too, from a
# match that is always true.
[gold]
read_slang dmn_pkg.sv dmn_add_select.sv gold.sv --top dmn_mac_column
prep -top dmn_mac_column

[gate]
read_slang dmn_pkg.sv dmn_add_select.sv gate.sv --top dmn_mac_column
prep -top dmn_mac_column

[collect *]
group *

[strategy sat]
use sat
depth 1
