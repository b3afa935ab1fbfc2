+incdir+rtl
+incdir+dv/tb/env
+incdir+dv/tb/tests
-f dv/macros/macros.f
dv/tb/ipn_port_if.sv
dv/tb/ipn_mgmt_if.sv
dv/tb/ipn_tb_dut.sv
dv/tb/ipn_tb_pkg.sv
dv/tb/ipn_tb_tag_checker.sv
dv/coverage/ipn_cov_pkg.sv
dv/tb/env/ipn_tb_env_pkg.sv
dv/tb/tests/ipn_tests_pkg.sv
dv/tb/ipn_tb_entry_watch.sv
dv/tb/ipn_tb_port_checker.sv
dv/tb/ipn_tb_mgmt_checker.sv
dv/tb/tb.sv
