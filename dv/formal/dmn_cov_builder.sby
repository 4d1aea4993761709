[tasks]
prove
cover
arbiter
arbiter_cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30
arbiter: mode prove
arbiter: depth 2
arbiter_cover: mode cover
arbiter_cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices
arbiter: smtbmc yices
arbiter_cover: smtbmc yices

# The prove and arbiter tasks are k-inductions of depth 2 over the
# invariants that the harness adds under COV_BUILDER_INVARIANTS. The prove
# task includes the write counts and the window already given. abc pdr did
# not decide the frames' AP order in 8 minutes once a job had a frame per AP.
# The cover task shows that the environment lets both contexts fill. The
# arbiter task joins the builder to the pass arbiter, with any source and two
# free sequencers, and proves that no source token meets a granted pass. The
# arbiter_cover task releases the window after one silent cycle instead of
# 16, at L up to 8 with up to two antennas, so that a release, a grant in it
# and the stream's wait are reached within 24 cycles.
[script]
prove: read_slang -D DMN_SMALL -D COV_BUILDER_INVARIANTS -D COV_BUILDER_COUNTS -D COV_BUILDER_WINDOW --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
cover: read_slang -D DMN_SMALL -D COV_BUILDER_COVER --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
arbiter: read_slang -D DMN_SMALL -D COV_BUILDER_INVARIANTS -D COV_BUILDER_ARBITER --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_pass_arbiter.sv dmn_cov_builder_formal.sv
arbiter_cover: read_slang -D DMN_SMALL -D COV_BUILDER_ARBITER -G RELEASE_IDLE=1 -G LENGTH_MAX=8 -G ANTENNAS_MAX=2 --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_pass_arbiter.sv dmn_cov_builder_formal.sv
prep -top dmn_cov_builder_formal

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_cov_builder.sv
../../rtl/dmn_pass_arbiter.sv
dmn_cov_builder_formal.sv
