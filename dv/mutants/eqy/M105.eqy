# M105 against the product: the turn order of the pass arbiter
#
# The owner index is one bit wide, and last_q - offset has the parity of
# last_q + offset, so both sides pick the same context for every offset. The
# remainder of a negative number is negative in SystemVerilog, but the cast
# to one bit drops the sign. The proof is made at the package's two
# contexts. With one context both sides always pick context 0.
[gold]
read_slang dmn_pkg.sv gold.sv --top dmn_pass_arbiter
prep -top dmn_pass_arbiter

[gate]
read_slang dmn_pkg.sv gate.sv --top dmn_pass_arbiter
prep -top dmn_pass_arbiter

[collect *]
group *

[strategy sat]
use sat
depth 1
