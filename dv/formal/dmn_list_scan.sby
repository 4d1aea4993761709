[tasks]
control
control_depth32
entry_s1
entry_s2
entry_s4
entry_s8
entry_bounded
cover

[options]
control: mode prove
control_depth32: mode prove
entry_s1: mode prove
entry_s2: mode prove
entry_s4: mode prove
entry_s4: depth 24
entry_s8: mode prove
entry_s8: depth 24
entry_bounded: mode bmc
entry_bounded: depth 30
cover: mode cover
cover: depth 48

# The entry at S = 4 and 8 needs the largest, second largest and index of the
# user in hand as invariants, which abc pdr found only now and then. Those
# two tasks are k-inductions of depth 24 with a pop at least every other
# cycle while the FIFO holds entries, and entry_bounded checks every S with
# free pops for 30 cycles from reset. The other tasks are unbounded with
# free pops.
[engines]
control: abc pdr
control_depth32: abc pdr
entry_s1: abc pdr
entry_s2: abc pdr
entry_s4: smtbmc yices
entry_s8: smtbmc yices
entry_bounded: abc bmc3
cover: smtbmc yices

[script]
control: read_slang -D DMN_SMALL --top dmn_list_scan_formal dmn_pkg.sv dmn_formal_start.sv dmn_list_scan.sv dmn_list_scan_expect.sv dmn_list_scan_formal.sv
control_depth32: read_slang -D DMN_SMALL -G LIST_DEPTH=32 --top dmn_list_scan_formal dmn_pkg.sv dmn_formal_start.sv dmn_list_scan.sv dmn_list_scan_expect.sv dmn_list_scan_formal.sv
entry_s1: read_slang -D DMN_SMALL -D LIST_SCAN_ENTRY -D LIST_SCAN_SIGS=0 --top dmn_list_scan_formal dmn_pkg.sv dmn_formal_start.sv dmn_list_scan.sv dmn_list_scan_expect.sv dmn_list_scan_formal.sv
entry_s2: read_slang -D DMN_SMALL -D LIST_SCAN_ENTRY -D LIST_SCAN_SIGS=1 --top dmn_list_scan_formal dmn_pkg.sv dmn_formal_start.sv dmn_list_scan.sv dmn_list_scan_expect.sv dmn_list_scan_formal.sv
entry_s4: read_slang -D DMN_SMALL -D LIST_SCAN_ENTRY -D LIST_SCAN_SIGS=2 -D LIST_SCAN_POP_WAIT=2 --top dmn_list_scan_formal dmn_pkg.sv dmn_formal_start.sv dmn_list_scan.sv dmn_list_scan_expect.sv dmn_list_scan_formal.sv
entry_s8: read_slang -D DMN_SMALL -D LIST_SCAN_ENTRY -D LIST_SCAN_SIGS=3 -D LIST_SCAN_POP_WAIT=2 --top dmn_list_scan_formal dmn_pkg.sv dmn_formal_start.sv dmn_list_scan.sv dmn_list_scan_expect.sv dmn_list_scan_formal.sv
entry_bounded: read_slang -D DMN_SMALL -D LIST_SCAN_ENTRY --top dmn_list_scan_formal dmn_pkg.sv dmn_formal_start.sv dmn_list_scan.sv dmn_list_scan_expect.sv dmn_list_scan_formal.sv
cover: read_slang -D DMN_SMALL -D LIST_SCAN_COVER --top dmn_list_scan_formal dmn_pkg.sv dmn_formal_start.sv dmn_list_scan.sv dmn_list_scan_expect.sv dmn_list_scan_formal.sv
prep -top dmn_list_scan_formal

[files]
../../rtl/dmn_pkg.sv
dmn_formal_start.sv
../../rtl/dmn_list_scan.sv
../checkers/dmn_list_scan_expect.sv
dmn_list_scan_formal.sv
