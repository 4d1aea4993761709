# M58 against the product: the register file captures the APB bus in every
# cycle but the completing access phases, instead of in setup and waiting
# cycles only
#
# The mutant also loads the idle bus and, as an access phase completes, the
# request the register already holds. The idle values are loaded again by
# the next setup phase, and before that they reach only PRDATA and decode
# terms that every write and PSLVERR gate with the access phase. The register
# file is therefore proved inside a master that keeps the bus sequence, holds
# the request of the setup phase through the access phase and reads PRDATA
# only as the transfer completes (dmn_regs_env.sv). That master also holds
# the write data of a read. A read's captured write data is never used,
# because every use is gated by a write decoded from the captured direction.
# The model has no transfer whose setup phase falls in reset. Both designs
# capture such a transfer in every cycle while PREADY is low.
#
# The capture, the captured request and the terms decoded from it are left
# unmatched, as is the master's held request, and the whole design is one
# partition, so that the proof holds both captured requests and the held one.
[gold]
read_slang dmn_pkg.sv gold.sv dmn_regs_env.sv --top dmn_regs_env
prep -top dmn_regs_env
flatten
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[gate]
read_slang dmn_pkg.sv gate.sv dmn_regs_env.sv --top dmn_regs_env
prep -top dmn_regs_env
flatten
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[match dmn_regs_env]
gold-nomatch u_regs.apb_capture
gold-nomatch u_regs.apb_request_q
gold-nomatch u_regs.apb_word_addr
gold-nomatch u_regs.apb_access_kind
gold-nomatch u_regs.apb_error
gold-nomatch u_regs.apb_strb_full
gold-nomatch u_regs.apb_byte_mask
gold-nomatch u_regs.merge_*
gold-nomatch u_regs.in_ctx_bank
gold-nomatch u_regs.ctx_offset
gold-nomatch u_regs.bank_*
gold-nomatch u_regs.ctx_read_data
gold-nomatch u_regs.clear_*
gold-nomatch u_regs.regs_read_data
gold-nomatch u_regs.apb_prdata
gold-nomatch regs_prdata
gold-nomatch hold_*

[collect dmn_regs_env]
group *

[strategy sby]
use sby
xprop off
engine abc pdr
