[tasks]
no_builder_gate
builder_gate
one_context

[options]
mode prove

[engines]
abc pdr

# The covariance top has no builder gate, the sample top has one. Both ship
# with two contexts; the last task takes the single-context build.
[script]
no_builder_gate: read_slang -D DMN_SMALL -G BUILDER_GATE=0 --top dmn_power_ctrl_formal dmn_pkg.sv dmn_power_ctrl_clock_gate.sv dmn_power_ctrl.sv dmn_power_ctrl_formal.sv
builder_gate: read_slang -D DMN_SMALL -G BUILDER_GATE=1 --top dmn_power_ctrl_formal dmn_pkg.sv dmn_power_ctrl_clock_gate.sv dmn_power_ctrl.sv dmn_power_ctrl_formal.sv
one_context: read_slang -D DMN_SMALL -G BUILDER_GATE=1 -G CONTEXTS=1 --top dmn_power_ctrl_formal dmn_pkg.sv dmn_power_ctrl_clock_gate.sv dmn_power_ctrl.sv dmn_power_ctrl_formal.sv
prep -top dmn_power_ctrl_formal

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_power_ctrl.sv
dmn_power_ctrl_clock_gate.sv
dmn_power_ctrl_formal.sv
