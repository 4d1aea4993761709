[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D DMN_SMALL --top dmn_power_ctrl_formal dmn_pkg.sv dmn_power_ctrl_clock_gate.sv dmn_power_ctrl.sv dmn_power_ctrl_formal.sv
prep -top dmn_power_ctrl_formal

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_power_ctrl.sv
dmn_power_ctrl_clock_gate.sv
dmn_power_ctrl_formal.sv
