+incdir+dv/tb
+incdir+dv/tests
dv/tb/sit_tb_ctl_if.sv
dv/tb/sit_axis_in_if.sv
dv/tb/sit_axis_out_if.sv
dv/tb/sit_apb_if.sv
dv/tb/sit_tb_pkg.sv
dv/tests/sit_test_pkg.sv
dv/tb/tb.sv
