[tasks]
prove
bmc
cover
arbiter
arbiter_cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 30
arbiter: mode bmc
arbiter: depth 15
arbiter_cover: mode cover
arbiter_cover: depth 24

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices
arbiter: smtbmc yices
arbiter_cover: smtbmc yices

# The write counts, the window already given and the end of the fill were
# not decided by abc pdr in 15 minutes, so the bmc task checks them to a
# depth only, 13 cycles since the builder takes a job's frames in AP order
# (it reached 18 before). The cover task shows that the environment lets both contexts
# fill. The arbiter task joins the builder to the pass arbiter, with any
# source and two free sequencers, and checks that no source token meets a
# granted pass. abc pdr did not decide it in 5 minutes, so it is bounded: 15
# cycles from reset (24 before the frames of several APs), at L up to 8 with up to two antennas, and with the
# window released after one silent cycle instead of 16 so that a release,
# a grant in it and the stream's wait fall inside 24 cycles. The
# arbiter_cover task reaches those three events within 24 cycles.
[script]
prove: read_slang -D DMN_SMALL --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
bmc: read_slang -D DMN_SMALL -D COV_BUILDER_COUNTS -D COV_BUILDER_WINDOW --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
cover: read_slang -D DMN_SMALL -D COV_BUILDER_COVER --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
arbiter: read_slang -D DMN_SMALL -D COV_BUILDER_ARBITER -G RELEASE_IDLE=1 -G LENGTH_MAX=8 -G ANTENNAS_MAX=2 --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_pass_arbiter.sv dmn_cov_builder_formal.sv
arbiter_cover: read_slang -D DMN_SMALL -D COV_BUILDER_ARBITER -G RELEASE_IDLE=1 -G LENGTH_MAX=8 -G ANTENNAS_MAX=2 --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_pass_arbiter.sv dmn_cov_builder_formal.sv
prep -top dmn_cov_builder_formal

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_cov_builder.sv
../../rtl/dmn_pass_arbiter.sv
dmn_cov_builder_formal.sv
