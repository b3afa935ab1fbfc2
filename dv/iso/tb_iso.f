-f rtl/ipn.f
-f dv/macros/macros.f
dv/tb/ipn_port_if.sv
dv/tb/ipn_mgmt_if.sv
dv/tb/ipn_tb_dut.sv
dv/iso/iso_pkg.sv
dv/iso/tb_iso.sv
