rtl/dmn_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/dmn_ram_1rw.sv
rtl/dmn_job_fetch.sv
rtl/dmn_job_seq.sv
rtl/dmn_job_cpl.sv
rtl/dmn_job_ctrl.sv
rtl/dmn_regs.sv
rtl/dmn_sig_store.sv
dv/checkers/dmn_job_ctrl_checker.sv
dv/checkers/dmn_host_units_checker.sv
dv/unit/tb_job_ctrl.sv
